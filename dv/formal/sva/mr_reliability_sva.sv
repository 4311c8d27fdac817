// Reliability engine properties
module mr_reliability_sva #(
    parameter integer NUM_PEERS = 32,
    parameter integer OUT_W = 9,
    parameter integer PEER_W = 5
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       peer_open_valid,
    input logic [                7:0] peer_open_index,
    input logic                       s_frm_valid,
    input logic                       s_frm_ready,
    input logic [                7:0] s_frm_peer,
    input logic [                6:0] s_frm_count,
    input logic [                6:0] s_frm_resp_records,
    input logic [               23:0] s_frm_psn,
    input logic                       frm_to_ring,
    input logic [      NUM_PEERS-1:0] rel_window_open,
    input logic [    9*NUM_PEERS-1:0] credit_window,
    input logic                       rchk_rvalid,
    input logic                       rchk_ok,
    input logic                       m_done_valid,
    input logic                       m_done_ready,
    input logic                       retired_valid,
    input logic [                6:0] retired_count,
    input logic [               23:0] next_psn         [NUM_PEERS],
    input logic [               23:0] base_psn         [NUM_PEERS],
    input logic [NUM_PEERS*OUT_W-1:0] out_flat,
    input logic                       dq_retire,
    input logic                       rchk_answer,
    input logic [         PEER_W-1:0] dq_peer,
    input logic [               23:0] dq_psn
);

  localparam int OPEN = 1;
  localparam int ANSWERED = 2;
  localparam int RETIRED = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  // Model every descriptor by peer and PSN
  typedef logic [PEER_W+23:0] desc_key_t;
  int state[desc_key_t];
  bit has_resp[desc_key_t];
  longint records_in;
  longint records_done;
  longint records_retired;
  int dq_state_seen;
  bit dq_resp_seen;
  desc_key_t dq_key;

  assign dq_key = {dq_peer, dq_psn};

  always_comb begin
    dq_state_seen = state.exists(dq_key) ? state[dq_key] : 0;
    dq_resp_seen = has_resp.exists(dq_key) ? has_resp[dq_key] : 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state.delete();
      has_resp.delete();
      records_in <= 0;
      records_done <= 0;
      records_retired <= 0;
    end else begin
      if (s_frm_valid && s_frm_ready) records_in <= records_in + s_frm_count;
      if (m_done_valid && m_done_ready) records_done <= records_done + 1;
      if (retired_valid) records_retired <= records_retired + retired_count;
      if (rchk_answer) state[dq_key] = ANSWERED;
      if (dq_retire) state[dq_key] = RETIRED;
      if (frm_to_ring) begin
        state[{s_frm_peer[PEER_W-1:0], s_frm_psn}] = OPEN;
        has_resp[{s_frm_peer[PEER_W-1:0], s_frm_psn}] = (s_frm_resp_records != 0);
      end
      if (peer_open_valid) begin
        foreach (state[key]) if (key[PEER_W+23:24] == peer_open_index[PEER_W-1:0]) state[key] = 0;
      end
    end
  end

  // Window per peer
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_peer
    logic [23:0] in_flight;
    assign in_flight = next_psn[p] - base_psn[p];

    a_window :
    assert property (in_flight == 24'(out_flat[p*OUT_W+:OUT_W]) && in_flight <= 24'd255 &&
                     rel_window_open[p] == (in_flight < 24'd255 &&
                                            in_flight < 24'(credit_window[9*p+:9])))
      checks++;
    else begin
      failures++;
      $error("reliability: peer %0d has %0d in flight, window open %0b", p, in_flight,
             rel_window_open[p]);
    end
  end

  // A descriptor retires once, and only out of open or answered
  a_retire_once :
  assert property (dq_retire |-> dq_state_seen == OPEN || dq_state_seen == ANSWERED)
    checks++;
  else begin
    failures++;
    $error("reliability: peer %0d PSN %h retired in state %0d", dq_peer, dq_psn, dq_state_seen);
  end

  // RESP checks pass only for open descriptors with responses
  a_rchk_open :
  assert property (rchk_answer |-> dq_state_seen == OPEN && dq_resp_seen)
    checks++;
  else begin
    failures++;
    $error("reliability: RESP accepted for peer %0d PSN %h in state %0d", dq_peer, dq_psn,
           dq_state_seen);
  end

  a_rchk_result :
  assert property (disable iff (rst || settled <= 1) rchk_ok |-> rchk_rvalid && $past(rchk_answer))
    checks++;
  else begin
    failures++;
    $error("reliability: rchk_ok without an answered descriptor");
  end

  // Reported records never exceed the records pushed
  a_records :
  assert property (records_retired <= records_in && records_done <= records_in)
    checks++;
  else begin
    failures++;
    $error("reliability: %0d retired, %0d done of %0d pushed", records_retired, records_done,
           records_in);
  end

endmodule

bind mr_reliability mr_reliability_sva #(
    .NUM_PEERS(NUM_PEERS),
    .OUT_W(OUT_W),
    .PEER_W(PEER_W)
) u_reliability_sva (
    .clk(clk),
    .rst(rst),
    .peer_open_valid(peer_open_valid),
    .peer_open_index(peer_open_index),
    .s_frm_valid(s_frm_valid),
    .s_frm_ready(s_frm_ready),
    .s_frm_peer(s_frm_peer),
    .s_frm_count(s_frm_count),
    .s_frm_resp_records(s_frm_resp_records),
    .s_frm_psn(s_frm_psn),
    .frm_to_ring(u_ring.frm_to_ring),
    .rel_window_open(rel_window_open),
    .credit_window(credit_window),
    .rchk_rvalid(rchk_rvalid),
    .rchk_ok(rchk_ok),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .retired_valid(retired_valid),
    .retired_count(retired_count),
    .next_psn(u_ring.next_psn),
    .base_psn(u_ring.base_psn),
    .out_flat(u_ring.out_flat),
    .dq_retire(u_ring.dq_retire),
    .rchk_answer(u_ring.rchk_answer),
    .dq_peer(u_ring.dq_peer),
    .dq_psn(u_ring.dq_psn)
);
