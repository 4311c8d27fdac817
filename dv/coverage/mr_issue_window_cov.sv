// Fence cover points
module mr_issue_window_cov (
    input logic clk,
    input logic rst,
    input logic dec_valid,
    input logic dec_fence,
    input logic next_started
);
  // Fence waits while the next epoch is already open
  c_fence_next_epoch_held :
  cover property (@(posedge clk) disable iff (rst) dec_valid && dec_fence && next_started);
endmodule

bind mr_issue_window mr_issue_window_cov u_issue_window_cov (
    .clk(clk),
    .rst(rst),
    .dec_valid(s_dec_valid),
    .dec_fence(s_dec_fence),
    .next_started(next_started)
);
