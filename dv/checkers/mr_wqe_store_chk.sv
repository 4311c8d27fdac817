// WQE image checks
module mr_wqe_store_chk (
    input logic clk,
    input logic rst,
    input logic s_rd0_valid,
    input logic s_rd0_ready,
    input logic s_rd1_valid,
    input logic s_rd1_ready,
    input logic rd0_rvalid,
    input logic rd1_rvalid
);

  // Data exactly three cycles after a read accepted out of reset
  a_rd0_latency :
  assert property (@(posedge clk) disable iff (rst) rd0_rvalid == $past(
      s_rd0_valid && s_rd0_ready && !rst, 3
  ));
  a_rd1_latency :
  assert property (@(posedge clk) disable iff (rst) rd1_rvalid == $past(
      s_rd1_valid && s_rd1_ready && !rst, 3
  ));

  // Port 1 is never refused
  a_rd1_ready :
  assert property (@(posedge clk) disable iff (rst) s_rd1_valid |-> s_rd1_ready);

endmodule

bind mr_wqe_store mr_wqe_store_chk u_wqe_store_chk (
    .clk(clk),
    .rst(rst),
    .s_rd0_valid(s_rd0_valid),
    .s_rd0_ready(s_rd0_ready),
    .s_rd1_valid(s_rd1_valid),
    .s_rd1_ready(s_rd1_ready),
    .rd0_rvalid(rd0_rvalid),
    .rd1_rvalid(rd1_rvalid)
);
