// Decoder checks
module mr_wqe_decode_chk #(
    parameter int SLOT_W = 10
) (
    input logic clk,
    input logic rst,
    input logic s_wqe_valid,
    input logic s_wqe_ready,
    input logic m_dec_valid,
    input logic m_dec_ready,
    input logic [SLOT_W-1:0] m_dec_slot,
    input logic [3:0] m_dec_opcode,
    input logic m_dec_fence,
    input logic [2:0] m_dec_blocks,
    input logic [7:0] m_dec_dest,
    input logic [12:0] m_dec_length,
    input logic [7:0] m_dec_status,
    input logic cnt_wqe_error,
    input logic [8:0] cnt_wqe_bad,
    input logic result_push,
    input logic result_ready
);

  // Output holds until taken
  a_dec_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_dec_valid && !m_dec_ready |=> m_dec_valid && $stable(
      {m_dec_slot, m_dec_opcode, m_dec_fence, m_dec_blocks, m_dec_dest, m_dec_length, m_dec_status}
  ));

  // Block count is always 1 to 4
  a_dec_blocks :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_dec_valid |-> (m_dec_blocks >= 3'd1) && (m_dec_blocks <= 3'd4));

  // Full rate: an empty pipeline never refuses a header
  a_dec_ready :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) !m_dec_valid |-> s_wqe_ready);

  // Every result that waits finds room in the FIFO
  a_dec_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) result_push |-> result_ready);

  // One status pulse a failing WQE, and the total follows them
  a_dec_bad_pulse :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) $onehot0(
      cnt_wqe_bad
  ) && (cnt_wqe_error == (cnt_wqe_bad != 9'd0)));

  // Quiet in reset and the cycle after
  a_dec_reset :
  assert property (@(posedge clk) $past(
      rst
  ) |-> !m_dec_valid && !cnt_wqe_error && cnt_wqe_bad == 9'd0);

endmodule

bind mr_wqe_decode mr_wqe_decode_chk #(
    .SLOT_W(SLOT_W)
) u_wqe_decode_chk (
    .clk(clk),
    .rst(rst),
    .s_wqe_valid(s_wqe_valid),
    .s_wqe_ready(s_wqe_ready),
    .m_dec_valid(m_dec_valid),
    .m_dec_ready(m_dec_ready),
    .m_dec_slot(m_dec_slot),
    .m_dec_opcode(m_dec_opcode),
    .m_dec_fence(m_dec_fence),
    .m_dec_blocks(m_dec_blocks),
    .m_dec_dest(m_dec_dest),
    .m_dec_length(m_dec_length),
    .m_dec_status(m_dec_status),
    .cnt_wqe_error(cnt_wqe_error),
    .cnt_wqe_bad(cnt_wqe_bad),
    .result_push(hold),
    .result_ready(result_ready)
);
