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
    input logic out_push,
    input logic out_push_ready,
    input logic [2:0] inflight_reg,
    input logic rd_grant,
    input logic res_valid,
    input logic hw_down_valid,
    input logic [NUM_PEERS-1:0] arm_pend_reg,
    input logic [NUM_PEERS-1:0] disarm_pend_reg,
    input logic exp_valid_reg,
    input logic exp_probe_reg,
    input logic res_probe,
    input logic retry_inc,
    input logic probe_flag_ready,
    input logic probe_flag_valid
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

  // Queues never overflow, and every read has room for its result
  a_round_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) q_push |-> q_push_ready);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) out_push |-> out_push_ready);
  a_inflight :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) inflight_reg <= 3'd4 &&
      !(res_valid && inflight_reg == 3'd0 && !rd_grant));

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
  a_probe_flag_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) rd_grant |-> probe_flag_ready);
  a_probe_flag_held :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      res_valid |-> probe_flag_valid);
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
    .out_push(res_valid && res_send),
    .out_push_ready(out_push_ready),
    .inflight_reg(inflight_reg),
    .rd_grant(rd_grant),
    .res_valid(res_valid),
    .hw_down_valid(hw_down_valid),
    .arm_pend_reg(arm_pend_reg),
    .disarm_pend_reg(disarm_pend_reg),
    .exp_valid_reg(exp_valid_reg),
    .exp_probe_reg(exp_probe_reg),
    .res_probe(res_probe),
    .retry_inc(retry_inc),
    .probe_flag_ready(probe_flag_ready),
    .probe_flag_valid(probe_flag_valid)
);
