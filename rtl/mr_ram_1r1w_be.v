// Simple dual-port RAM wrapper with byte enables
module mr_ram_1r1w_be #(
    parameter integer WIDTH = 512,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter integer FLOP_MAX_BITS = 4096,
    parameter integer IN_REG = 0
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
          .ADDR_W(ADDR_W),
          .IN_REG(IN_REG)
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
      wire mem_wr_en;
      wire [ADDR_W-1:0] mem_wr_addr;
      wire [WIDTH-1:0] mem_wr_data;
      wire [WIDTH/8-1:0] mem_wr_be;
      wire mem_rd_en;
      wire [ADDR_W-1:0] mem_rd_addr;
      integer b;

      if (IN_REG != 0) begin : g_in_reg
        reg wr_en_reg;
        reg [ADDR_W-1:0] wr_addr_reg;
        reg [WIDTH-1:0] wr_data_reg;
        reg [WIDTH/8-1:0] wr_be_reg;
        reg rd_en_reg;
        reg [ADDR_W-1:0] rd_addr_reg;

        // Register both ports, as the tiles do. The enables follow the
        // user's reset one cycle late and the array holds no reset state, so
        // they take no reset.
        always @(posedge clk) begin
          wr_en_reg   <= wr_en;
          wr_addr_reg <= wr_addr;
          wr_data_reg <= wr_data;
          wr_be_reg   <= wr_be;
          rd_en_reg   <= rd_en;
          rd_addr_reg <= rd_addr;
        end

        assign mem_wr_en   = wr_en_reg;
        assign mem_wr_addr = wr_addr_reg;
        assign mem_wr_data = wr_data_reg;
        assign mem_wr_be   = wr_be_reg;
        assign mem_rd_en   = rd_en_reg;
        assign mem_rd_addr = rd_addr_reg;
      end else begin : g_in_wire
        assign mem_wr_en   = wr_en;
        assign mem_wr_addr = wr_addr;
        assign mem_wr_data = wr_data;
        assign mem_wr_be   = wr_be;
        assign mem_rd_en   = rd_en;
        assign mem_rd_addr = rd_addr;
      end

      // Write the enabled bytes
      always @(posedge clk) begin
        if (mem_wr_en) begin
          for (b = 0; b < WIDTH / 8; b = b + 1) begin
            if (mem_wr_be[b]) mem[mem_wr_addr][b*8+:8] <= mem_wr_data[b*8+:8];
          end
        end
      end

      // Read returns the old word when the write hits the same address
      always @(posedge clk) begin
        if (mem_rd_en) rd_data_reg <= mem[mem_rd_addr];
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
