// Retransmit queue checks
module mr_rel_retx_chk #(
    parameter int NUM_PEERS = 32,
    parameter int PEER_W = 5,
    parameter int SLOT_W = 10
) (
    input logic clk,
    input logic rst,
    input logic m_retx_valid,
    input logic m_retx_ready,
    input logic [7:0] m_retx_peer,
    input logic [23:0] m_retx_psn,
    input logic [SLOT_W-1:0] m_retx_head_slot,
    input logic [6:0] m_retx_count,
    input logic s_exp_valid,
    input logic s_exp_ready,
    input logic [PEER_W-1:0] s_exp_peer,
    input logic fast_valid,
    input logic fast_ready,
    input logic q_push,
    input logic q_push_ready,
    input logic rd_req,
    input logic rd_grant,
    input logic rd_busy_reg,
    input logic res_valid,
    input logic res_take,
    input logic [SLOT_W-1:0] res_head,
    input logic retx_fetched,
    input logic hold_valid,
    input logic [SLOT_W-1:0] hold_slot,
    input logic hw_down_valid,
    input logic [NUM_PEERS-1:0] arm_pend_reg,
    input logic [NUM_PEERS-1:0] disarm_pend_reg,
    input logic exp_valid_reg,
    input logic exp_probe_reg,
    input logic res_probe,
    input logic retry_inc
);

  // Handshakes hold until taken
  a_retx_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_retx_valid && !m_retx_ready |=>
      m_retx_valid && $stable(
      m_retx_peer
  ) && $stable(
      m_retx_psn
  ) && $stable(
      m_retx_head_slot
  ) && $stable(
      m_retx_count
  ));
  a_exp_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) s_exp_valid && !s_exp_ready |=>
      s_exp_valid && $stable(
      s_exp_peer
  ));
  a_fast_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      fast_valid && !fast_ready |=> fast_valid);

  a_round_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) q_push |-> q_push_ready);

  // One descriptor read at a time, and only while no copy is offered or held
  a_read_alone :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      rd_req |-> !rd_busy_reg && !m_retx_valid && !hold_valid);
  a_read_result :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) res_valid |-> rd_busy_reg);

  // The decision that sends a frame holds it at once, and the hold lasts
  // until the packer has fetched the copy
  a_take_holds :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      res_take |=> hold_valid && m_retx_valid && hold_slot == $past(
      res_head
  ));
  a_offer_held :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_retx_valid |-> hold_valid && m_retx_head_slot == hold_slot);
  a_hold_kept :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      hold_valid && !retx_fetched |=> hold_valid && $stable(
      hold_slot
  ));
  a_fetched_after_take :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      retx_fetched |-> hold_valid && !m_retx_valid);

  a_retx_peer :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_retx_valid |-> m_retx_peer < NUM_PEERS);

  // A peer waits for an arm or a disarm, never both
  a_deadline_one :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      (arm_pend_reg & disarm_pend_reg) == '0);

  a_down_pulse :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      hw_down_valid |=> !hw_down_valid);

  // A probe neither raises the retry count nor takes its peer down
  a_probe_no_retry :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      res_valid && res_probe |-> !retry_inc);
  a_probe_no_down :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      exp_valid_reg && exp_probe_reg |=>
      !hw_down_valid);

endmodule

bind mr_rel_retx mr_rel_retx_chk #(
    .NUM_PEERS(NUM_PEERS),
    .PEER_W(PEER_W),
    .SLOT_W(SLOT_W)
) u_retx_chk (
    .clk(clk),
    .rst(rst),
    .m_retx_valid(m_retx_valid),
    .m_retx_ready(m_retx_ready),
    .m_retx_peer(m_retx_peer),
    .m_retx_psn(m_retx_psn),
    .m_retx_head_slot(m_retx_head_slot),
    .m_retx_count(m_retx_count),
    .s_exp_valid(s_exp_valid),
    .s_exp_ready(s_exp_ready),
    .s_exp_peer(s_exp_peer),
    .fast_valid(fast_valid),
    .fast_ready(fast_ready),
    .q_push(exp_push || fast_take),
    .q_push_ready(q_push_ready),
    .rd_req(rd_req),
    .rd_grant(rd_grant),
    .rd_busy_reg(rd_busy_reg),
    .res_valid(res_valid),
    .res_take(res_take),
    .res_head(res_head),
    .retx_fetched(retx_fetched),
    .hold_valid(hold_valid),
    .hold_slot(hold_slot),
    .hw_down_valid(hw_down_valid),
    .arm_pend_reg(arm_pend_reg),
    .disarm_pend_reg(disarm_pend_reg),
    .exp_valid_reg(exp_valid_reg),
    .exp_probe_reg(exp_probe_reg),
    .res_probe(res_probe),
    .retry_inc(retry_inc)
);
