// Sent PSN properties of the reliability engine
module mr_rel_sent_sva #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input logic              clk,
    input logic              rst,
    input logic              peer_open_valid,
    input logic [       7:0] peer_open_index,
    input logic              peer_down_valid,
    input logic [       7:0] peer_down_index,
    input logic              s_sent_valid,
    input logic [       7:0] s_sent_peer,
    input logic [      23:0] s_sent_psn,
    input logic              s_sent_retx,
    input logic              m_retx_valid,
    input logic [       7:0] m_retx_peer,
    input logic [      23:0] m_retx_psn,
    input logic              ack_retire,
    input logic              land_retire,
    input logic              rchk_answer,
    input logic [PEER_W-1:0] dq_peer,
    input logic [      23:0] dq_psn,
    input logic [      23:0] base_psn       [NUM_PEERS],
    input logic              ret_push_valid,
    input logic              ret_push_down,
    input logic              walk_take,
    input logic              walk_end,
    input logic              m_done_valid,
    input logic              m_done_ready,
    input logic [       7:0] m_done_status
);
  `include "mr_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;
  int normal_retires = 0;

  // Frames sent since each peer opened, and a DOWN seen since then
  int unsigned sent_count[NUM_PEERS];
  bit downed[NUM_PEERS];

  // Retire pushes in queue order, each marked when it retires normally a frame that was not sent
  bit unsent_queue[$];
  bit walk_unsent;
  bit walk_normal;

  function automatic int unsigned offset(logic [23:0] psn);
    return int'(24'(psn - OPEN_PSN));
  endfunction

  wire normal = ack_retire || land_retire;
  wire dq_unsent = offset(dq_psn) >= sent_count[dq_peer];

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (sent_count[p]) begin
        sent_count[p] <= 0;
        downed[p] <= 1'b0;
      end
      unsent_queue.delete();
      walk_unsent <= 1'b0;
      walk_normal <= 1'b0;
    end else begin
      if (s_sent_valid && !s_sent_retx)
        sent_count[s_sent_peer[PEER_W-1:0]] <= sent_count[s_sent_peer[PEER_W-1:0]] + 1;
      if (peer_down_valid) downed[peer_down_index[PEER_W-1:0]] <= 1'b1;
      if (peer_open_valid) begin
        sent_count[peer_open_index[PEER_W-1:0]] <= 0;
        downed[peer_open_index[PEER_W-1:0]] <= 1'b0;
      end
      if (normal) normal_retires++;
      if (ret_push_valid) unsent_queue.push_back(normal && dq_unsent && !ret_push_down);
      if (walk_take && unsent_queue.size() > 0) begin
        walk_unsent <= unsent_queue.pop_front();
        walk_normal <= 1'b1;
      end
    end
  end

  // Answers and normal retirements only below the sent PSN
  a_decide_sent :
  assert property ((normal || rchk_answer) |-> !dq_unsent) checks++;
  else begin
    failures++;
    $error("rel_sent: peer %0d PSN %h answered or retired with %0d frames sent", $sampled(dq_peer),
           $sampled(dq_psn), $sampled(sent_count[dq_peer]));
  end

  // Retransmit requests only below the sent PSN
  a_retx_sent :
  assert property (m_retx_valid |-> offset(
      m_retx_psn
  ) < sent_count[m_retx_peer[PEER_W-1:0]])
    checks++;
  else begin
    failures++;
    $error("rel_sent: retransmit of peer %0d PSN %h with %0d frames sent", $sampled(m_retx_peer),
           $sampled(m_retx_psn), $sampled(sent_count[m_retx_peer[PEER_W-1:0]]));
  end

  // Done slots and retired reports with OK status only for sent frames
  a_done_sent :
  assert property ((m_done_valid && m_done_ready && m_done_status == MR_ST_OK) |-> !walk_unsent)
    checks++;
  else begin
    failures++;
    $error("rel_sent: done slot with OK status for a frame that was not sent");
  end

  a_report_sent :
  assert property (walk_end |-> !walk_unsent) checks++;
  else begin
    failures++;
    $error("rel_sent: retired report for a frame that was not sent");
  end

  // No ACK moves the base past the sent PSN
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_peer
    a_base_sent :
    assert property (!downed[p] |-> offset(base_psn[p]) <= sent_count[p]) checks++;
    else begin
      failures++;
      $error("rel_sent: peer %0d base %h passes %0d frames sent", p, $sampled(base_psn[p]),
             $sampled(sent_count[p]));
    end
  end

endmodule

bind mr_reliability mr_rel_sent_sva #(
    .NUM_PEERS(NUM_PEERS),
    .PEER_W(PEER_W),
    .OPEN_PSN(OPEN_PSN)
) u_rel_sent_sva (
    .clk(clk),
    .rst(rst),
    .peer_open_valid(peer_open_valid),
    .peer_open_index(peer_open_index),
    .peer_down_valid(peer_down_valid),
    .peer_down_index(peer_down_index),
    .s_sent_valid(s_sent_valid),
    .s_sent_peer(s_sent_peer),
    .s_sent_psn(s_sent_psn),
    .s_sent_retx(s_sent_retx),
    .m_retx_valid(m_retx_valid),
    .m_retx_peer(m_retx_peer),
    .m_retx_psn(m_retx_psn),
    .ack_retire(u_ring.ack_retire),
    .land_retire(u_ring.land_retire),
    .rchk_answer(u_ring.rchk_answer),
    .dq_peer(u_ring.dq_peer),
    .dq_psn(u_ring.dq_psn),
    .base_psn(u_ring.base_psn),
    .ret_push_valid(ret_push_valid),
    .ret_push_down(ret_push_down),
    .walk_take(u_retire.walk_take),
    .walk_end(u_retire.walk_end),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_status(m_done_status)
);
