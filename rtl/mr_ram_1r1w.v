// Simple dual-port RAM wrapper
module mr_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8
) (
    input wire clk,

    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write first, registered read
  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // Read returns the old word when the write hits the same address
  always @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
