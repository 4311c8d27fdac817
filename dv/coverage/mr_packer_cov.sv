// Packer cover points
module mr_packer_cov (
    input logic clk,
    input logic rst,
    input logic frame_take,
    input logic frame_retx,
    input logic table_empty
);
  // Spare frame sent ahead of new frames
  c_retx_ahead_of_new :
  cover property (@(posedge clk) disable iff (rst) frame_take && frame_retx && !table_empty);
endmodule

bind mr_packer mr_packer_cov u_packer_cov (
    .clk(clk),
    .rst(rst),
    .frame_take(m_frame_valid && m_frame_ready),
    .frame_retx(m_frame_retx),
    .table_empty(table_empty)
);
