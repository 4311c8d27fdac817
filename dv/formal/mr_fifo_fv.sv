// FIFO proof harness
module mr_fifo_fv #(
    // Set to a few bits to build the FIFO in its RAM form
    parameter integer FLOP_MAX_BITS = 4096
) (
    input wire       clk,
    input wire       rst,
    input wire       s_valid,
    input wire [3:0] s_data,
    input wire       m_ready,
    input wire       pick
);

  localparam integer WIDTH = 4;
  localparam integer DEPTH = 4;
  localparam integer ADDR_W = 2;

  wire             s_ready;
  wire             m_valid;
  wire [WIDTH-1:0] m_data;
  wire [ADDR_W:0]  count;

  mr_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Count entries independently
  reg [ADDR_W+1:0] held;
  always @(posedge clk) begin
    if (rst) held <= 0;
    else held <= held + push - pop;
  end

  // Track two symbols, the second pushed after the first
  reg             a_in, a_out, b_in, b_out;
  reg [WIDTH-1:0] a_data, b_data;
  reg [ADDR_W:0]  a_ahead, b_ahead;

  wire [ADDR_W+1:0] held_after_pop = held - pop;
  wire take_a = push && pick && !a_in;
  wire take_b = push && pick && a_in && !take_a && !b_in;
  wire pop_a = pop && a_in && !a_out && (a_ahead == 0);
  wire pop_b = pop && b_in && !b_out && (b_ahead == 0);

  always @(posedge clk) begin
    if (rst) begin
      a_in  <= 1'b0;
      a_out <= 1'b0;
      b_in  <= 1'b0;
      b_out <= 1'b0;
    end else begin
      if (take_a) begin
        a_in    <= 1'b1;
        a_data  <= s_data;
        a_ahead <= held_after_pop[ADDR_W:0];
      end else if (pop && a_in && !a_out) begin
        if (a_ahead == 0) a_out <= 1'b1;
        else a_ahead <= a_ahead - 1'b1;
      end

      if (take_b) begin
        b_in    <= 1'b1;
        b_data  <= s_data;
        b_ahead <= held_after_pop[ADDR_W:0];
      end else if (pop && b_in && !b_out) begin
        if (b_ahead == 0) b_out <= 1'b1;
        else b_ahead <= b_ahead - 1'b1;
      end
    end
  end

  // Check occupancy, order and data
  always @(posedge clk) begin
    if (!init && !rst) begin
      assert (held <= DEPTH);
      assert (count == held[ADDR_W:0]);
      assert (s_ready == (held != DEPTH));
      assert (m_valid == (held != 0));
      if (pop_a) assert (m_data == a_data);
      if (pop_b) assert (m_data == b_data);
      if (b_in && !b_out) assert (a_out || (a_ahead < b_ahead));
      if (b_out) assert (a_out);
    end
  end

endmodule
