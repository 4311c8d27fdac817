// Simple dual-port RAM wrapper with byte enables
module mr_ram_1r1w_be #(
    parameter integer WIDTH = 512,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter integer FLOP_MAX_BITS = 4096
) (
    input wire clk,

    input wire               wr_en,
    input wire [ ADDR_W-1:0] wr_addr,
    input wire [  WIDTH-1:0] wr_data,
    input wire [WIDTH/8-1:0] wr_be,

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
      wire [WIDTH-1:0] wr_mask;
      genvar b;

      // Widen byte enables to a bit mask
      for (b = 0; b < WIDTH / 8; b = b + 1) begin : g_mask
        assign wr_mask[b*8+:8] = {8{wr_be[b]}};
      end

      mr_ram_tile_array #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_array (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_mask(wr_mask),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;
      integer b;

      // Write the enabled bytes
      always @(posedge clk) begin
        if (wr_en) begin
          for (b = 0; b < WIDTH / 8; b = b + 1) begin
            if (wr_be[b]) mem[wr_addr][b*8+:8] <= wr_data[b*8+:8];
          end
        end
      end

      // Read returns the old word when the write hits the same address
      always @(posedge clk) begin
        if (rd_en) rd_data_reg <= mem[rd_addr];
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
