// Synchronous FIFO
module mr_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16,
    parameter integer ADDR_W = 4
) (
    input wire clk,
    input wire rst,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [ADDR_W:0] count
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W:0] wr_ptr_reg;
  reg [ADDR_W:0] rd_ptr_reg;
  reg [ADDR_W:0] count_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[ADDR_W:0]);
  assign m_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
  assign m_data  = mem[rd_ptr_reg[ADDR_W-1:0]];
  assign count   = count_reg;

  // Storage
  always @(posedge clk) begin
    if (push) mem[wr_ptr_reg[ADDR_W-1:0]] <= s_data;
  end

  // Pointers and count
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

endmodule
