// Simple dual-port RAM wrapper
module mr_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer ADDR_W = 8,
    parameter integer FLOP_MAX_BITS = 4096,
    parameter integer IN_REG = 0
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
          .ADDR_W(ADDR_W),
          .IN_REG(IN_REG)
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
      wire mem_wr_en;
      wire [ADDR_W-1:0] mem_wr_addr;
      wire [WIDTH-1:0] mem_wr_data;
      wire mem_rd_en;
      wire [ADDR_W-1:0] mem_rd_addr;

      if (IN_REG != 0) begin : g_in_reg
        reg wr_en_reg;
        reg [ADDR_W-1:0] wr_addr_reg;
        reg [WIDTH-1:0] wr_data_reg;
        reg rd_en_reg;
        reg [ADDR_W-1:0] rd_addr_reg;

        // Register both ports, as the tiles do. The enables follow the
        // user's reset one cycle late and the array holds no reset state, so
        // they take no reset.
        always @(posedge clk) begin
          wr_en_reg   <= wr_en;
          wr_addr_reg <= wr_addr;
          wr_data_reg <= wr_data;
          rd_en_reg   <= rd_en;
          rd_addr_reg <= rd_addr;
        end

        assign mem_wr_en   = wr_en_reg;
        assign mem_wr_addr = wr_addr_reg;
        assign mem_wr_data = wr_data_reg;
        assign mem_rd_en   = rd_en_reg;
        assign mem_rd_addr = rd_addr_reg;
      end else begin : g_in_wire
        assign mem_wr_en   = wr_en;
        assign mem_wr_addr = wr_addr;
        assign mem_wr_data = wr_data;
        assign mem_rd_en   = rd_en;
        assign mem_rd_addr = rd_addr;
      end

      // Write
      always @(posedge clk) begin
        if (mem_wr_en) mem[mem_wr_addr] <= mem_wr_data;
      end

      // Read returns the old word when the write hits the same address
      always @(posedge clk) begin
        if (mem_rd_en) rd_data_reg <= mem[mem_rd_addr];
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
