// Simple dual-port RAM wrapper with byte enables
module mr_ram_1r1w_be #(
    parameter integer WIDTH = 512,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8
) (
    input wire clk,

    input wire               wr_en,
    input wire [ ADDR_W-1:0] wr_addr,
    input wire [  WIDTH-1:0] wr_data,
    input wire [WIDTH/8-1:0] wr_be,

    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer b;

  always @(posedge clk) begin
    if (wr_en) begin
      for (b = 0; b < WIDTH / 8; b = b + 1) begin
        if (wr_be[b]) mem[wr_addr][b*8+:8] <= wr_data[b*8+:8];
      end
    end
  end

  // Read returns the old word when the write hits the same address
  always @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
