// Acknowledgment and retransmission cover points
module mr_reliability_cov (
    input logic clk,
    input logic rst,
    input logic dup_resp,
    input logic bad_ack,
    input logic timeout,
    input logic retransmit,
    input logic retx_take,
    input logic fast_round,
    input logic fast_drop,
    input logic retire_held,
    input logic hw_down,
    input logic retry_done,
    input logic throttle,
    input logic sack_beyond
);
  // Duplicate RESP dropped
  c_dup_resp_dropped :
  cover property (@(posedge clk) disable iff (rst) dup_resp);

  // ACK outside the sent range dropped
  c_ack_out_of_range :
  cover property (@(posedge clk) disable iff (rst) bad_ack);

  // SACK bit at or above the sent PSN ignored
  c_sack_beyond_sent :
  cover property (@(posedge clk) disable iff (rst) sack_beyond);

  // Deadline expired
  c_timeout :
  cover property (@(posedge clk) disable iff (rst) timeout);

  // Frame handed to the packer again, and sent
  c_retx_taken :
  cover property (@(posedge clk) disable iff (rst) retx_take);
  c_retransmit_sent :
  cover property (@(posedge clk) disable iff (rst) retransmit);

  // Fast round started, and a frame of a round found no longer open
  c_fast_round :
  cover property (@(posedge clk) disable iff (rst) fast_round);
  c_retx_dropped :
  cover property (@(posedge clk) disable iff (rst) fast_drop);

  // Retire of a frame parked while its copy reads
  c_retire_held :
  cover property (@(posedge clk) disable iff (rst) retire_held);

  // Retry limit reached and a WQE completed with RETRY_EXCEEDED
  c_retry_limit :
  cover property (@(posedge clk) disable iff (rst) hw_down);
  c_retry_exceeded_done :
  cover property (@(posedge clk) disable iff (rst) retry_done);

  // Credit window halved
  c_throttle :
  cover property (@(posedge clk) disable iff (rst) throttle);
endmodule

bind mr_reliability mr_reliability_cov u_reliability_cov (
    .clk(clk),
    .rst(rst),
    .dup_resp(cnt_dup_resp),
    .bad_ack(cnt_bad_ack),
    .timeout(cnt_timeout),
    .retransmit(cnt_retransmit),
    .retx_take(m_retx_valid && m_retx_ready),
    .fast_round(fast_valid && fast_ready),
    .fast_drop(retx_res_valid && !retx_res_send),
    .retire_held(u_retire.park),
    .hw_down(hw_down_valid),
    .retry_done(m_done_valid && m_done_ready && (m_done_status == 8'h11)),
    .throttle(s_ack_valid && s_ack_ready && s_ack_throttle),
    .sack_beyond(u_ack.bad_ack_reg && (u_ack.ack_state == u_ack.A_CUM))
);
