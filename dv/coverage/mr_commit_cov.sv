// Completion cover points
module mr_commit_cov (
    input logic       clk,
    input logic       rst,
    input logic       cqe_valid,
    input logic [7:0] cqe_status,
    input logic       cq_full_stall
);
  `include "mr_defs.vh"

  // CQE status written
  c_status_ok :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_OK);
  c_status_bad_opcode :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_BAD_OPCODE);
  c_status_bad_flags :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_BAD_FLAGS);
  c_status_bad_blocks :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_BAD_BLOCKS);
  c_status_bad_length :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_BAD_LENGTH);
  c_status_bad_align :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_BAD_ALIGN);
  c_status_bad_dest :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_BAD_DEST);
  c_status_dest_not_up :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_DEST_NOT_UP);
  c_status_over_mtu :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_OVER_MTU);
  c_status_peer_down :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_PEER_DOWN);
  c_status_retry_exceeded :
  cover property (@(posedge clk) disable iff (rst) cqe_valid && cqe_status == MR_ST_RETRY_EXCEEDED);

  // Head done but the CQ is full
  c_cq_full_stall :
  cover property (@(posedge clk) disable iff (rst) cq_full_stall);
endmodule

bind mr_commit mr_commit_cov u_commit_cov (
    .clk(clk),
    .rst(rst),
    .cqe_valid(s_valid_reg),
    .cqe_status(s_status),
    .cq_full_stall(cnt_cq_full_stall)
);
