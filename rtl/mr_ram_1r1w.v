// Simple dual-port RAM wrapper
module mr_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter integer FLOP_MAX_BITS = 4096
) (
    input wire clk,

    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_data,

    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Arrays over FLOP_MAX_BITS go to macro tiles in synthesis only
`ifdef MR_MACROS
  localparam MACROS = 1;
`else
  localparam MACROS = 0;
`endif
  localparam USE_TILES = MACROS && (WIDTH * DEPTH > FLOP_MAX_BITS);

  generate
    if (USE_TILES) begin : g_tiles
      mr_ram_tile_array #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_array (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_mask({WIDTH{1'b1}}),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write
      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      // Read returns the old word when the write hits the same address
      always @(posedge clk) begin
        if (rd_en) rd_data_reg <= mem[rd_addr];
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
