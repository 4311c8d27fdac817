// Acknowledgment cover points
module mr_reliability_cov (
    input logic clk,
    input logic rst,
    input logic dup_resp,
    input logic bad_ack
);
  // Duplicate RESP dropped
  c_dup_resp_dropped :
  cover property (@(posedge clk) disable iff (rst) dup_resp);

  // ACK outside the sent range dropped
  c_ack_out_of_range :
  cover property (@(posedge clk) disable iff (rst) bad_ack);
endmodule

bind mr_reliability mr_reliability_cov u_reliability_cov (
    .clk(clk),
    .rst(rst),
    .dup_resp(cnt_dup_resp),
    .bad_ack(cnt_bad_ack)
);
