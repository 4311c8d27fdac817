// FIFO properties
module mr_fifo_sva #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 16,
    parameter integer ADDR_W = 4
) (
    input logic              clk,
    input logic              rst,
    input logic              s_valid,
    input logic              s_ready,
    input logic [WIDTH-1:0]  s_data,
    input logic              m_valid,
    input logic              m_ready,
    input logic [WIDTH-1:0]  m_data,
    input logic [ADDR_W:0]   count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;

  logic push, pop;
  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Model the contents
  logic [WIDTH-1:0] expected[$];
  int held;
  logic [WIDTH-1:0] front;

  always_ff @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (pop && expected.size() > 0) void'(expected.pop_front());
      if (push) expected.push_back(s_data);
    end
  end

  assign held  = expected.size();
  assign front = (held > 0) ? expected[0] : '0;

  // Occupancy
  a_held_limit :
  assert property (held <= DEPTH) checks++;
  else begin
    failures++;
    $error("fifo: %0d entries held", held);
  end

  a_count :
  assert property (count == held) checks++;
  else begin
    failures++;
    $error("fifo: count %0d, model %0d", count, held);
  end

  a_no_overflow :
  assert property (s_ready == (held != DEPTH)) checks++;
  else begin
    failures++;
    $error("fifo: s_ready %0b with %0d held", s_ready, held);
  end

  a_no_underflow :
  assert property (m_valid == (held != 0)) checks++;
  else begin
    failures++;
    $error("fifo: m_valid %0b with %0d held", m_valid, held);
  end

  // Order and data
  a_order :
  assert property (pop |-> m_data == front) checks++;
  else begin
    failures++;
    $error("fifo: popped %h, expected %h", m_data, front);
  end

endmodule

bind mr_fifo mr_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_sva (
    .*
);
