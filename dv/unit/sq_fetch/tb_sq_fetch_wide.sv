// Fetcher and WQE image testbench, 1024-bit build
`timescale 1ns / 1ps

module tb_sq_fetch_wide;

  tb_sq_fetch #(
      .DATA_W(1024),
      .SLOT_W(12)
  ) u_tb ();

endmodule
