// RX buffer cover points
module mr_rx_parser_cov (
    input logic clk,
    input logic rst,
    input logic rx_valid,
    input logic rx_ready
);
  logic rst_past;

  always_ff @(posedge clk) rst_past <= rst;

  // Beat offered while the buffer is full
  c_rx_buffer_full :
  cover property (@(posedge clk) disable iff (rst || rst_past) rx_valid && !rx_ready);
endmodule

bind mr_rx_parser mr_rx_parser_cov u_rx_parser_cov (
    .clk(clk),
    .rst(rst),
    .rx_valid(s_axis_rx_tvalid),
    .rx_ready(tready_reg)
);
