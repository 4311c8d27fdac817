// Register-file macro tile
module mr_ram_tile_macro #(
    parameter integer TILE_DEPTH = 128,
    parameter integer TILE_ADDR_W = 7,
    parameter integer TILE_W = 64
) (
    input wire clk,

    input wire                   wr_en,
    input wire [TILE_ADDR_W-1:0] wr_addr,
    input wire [     TILE_W-1:0] wr_data,
    input wire [     TILE_W-1:0] wr_mask,

    input  wire                   rd_en,
    input  wire [TILE_ADDR_W-1:0] rd_addr,
    output wire [     TILE_W-1:0] rd_data
);

  generate
    if (TILE_DEPTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr),
          .wdata_in(wr_data),
          .wmask_in(wr_mask),
          .ren_in(rd_en),
          .raddr_in(rd_addr),
          .rdata_out(rd_data)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk(clk),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr),
          .wdata_in(wr_data),
          .wmask_in(wr_mask),
          .ren_in(rd_en),
          .raddr_in(rd_addr),
          .rdata_out(rd_data)
      );
    end
  endgenerate

endmodule
