// FIFO property testbench
`timescale 1ns / 1ps

module tb_fifo_sva;

  localparam integer WIDTH = 8;
  localparam integer DEPTH = 4;
  localparam integer ADDR_W = 2;
  localparam integer CYCLES = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] count;
  logic             ram_s_valid;
  logic             ram_s_ready;
  logic [WIDTH-1:0] ram_s_data;
  logic             ram_m_valid;
  logic             ram_m_ready;
  logic [WIDTH-1:0] ram_m_data;
  logic [ ADDR_W:0] ram_count;

  mr_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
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

  // The same FIFO built on its RAM, with a prefetched head
  mr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_W(ADDR_W),
      .FLOP_MAX_BITS(8)
  ) dut_ram (
      .clk(clk),
      .rst(rst),
      .s_valid(ram_s_valid),
      .s_ready(ram_s_ready),
      .s_data(ram_s_data),
      .m_valid(ram_m_valid),
      .m_ready(ram_m_ready),
      .m_data(ram_m_data),
      .count(ram_count)
  );

  int push_pct;
  int pop_pct;
  int pushes;
  int pops;
  int ram_pushes;
  int ram_pops;

  // Drive random pushes and pops
  always @(posedge clk) begin
    if (rst) begin
      s_valid <= 1'b0;
      m_ready <= 1'b0;
    end else begin
      if (s_valid && s_ready) pushes++;
      if (m_valid && m_ready) pops++;
      if (!s_valid || s_ready) begin
        s_valid <= ($urandom_range(99) < push_pct);
        s_data  <= $urandom;
      end
      m_ready <= ($urandom_range(99) < pop_pct);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ram_s_valid <= 1'b0;
      ram_m_ready <= 1'b0;
    end else begin
      if (ram_s_valid && ram_s_ready) ram_pushes++;
      if (ram_m_valid && ram_m_ready) ram_pops++;
      if (!ram_s_valid || ram_s_ready) begin
        ram_s_valid <= ($urandom_range(99) < push_pct);
        ram_s_data  <= $urandom;
      end
      ram_m_ready <= ($urandom_range(99) < pop_pct);
    end
  end

  task automatic run(string name, int push_rate, int pop_rate, int cycles);
    push_pct = push_rate;
    pop_pct  = pop_rate;
    $display("phase %s: push %0d%%, pop %0d%%", name, push_rate, pop_rate);
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d pushed, %0d popped, %0d checks", name, pushes, pops,
             dut.u_fifo_sva.checks);
    $display("phase %s, RAM form: %0d pushed, %0d popped, %0d checks", name, ram_pushes, ram_pops,
             dut_ram.u_fifo_sva.checks);
  endtask

  initial begin
    pushes = 0;
    pops = 0;
    ram_pushes = 0;
    ram_pops = 0;
    push_pct = 0;
    pop_pct = 0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // Fill, drain and mix
    run("fill", 90, 20, CYCLES / 4);
    run("drain", 20, 90, CYCLES / 4);
    run("mix", 60, 60, CYCLES / 2);

    $display("checks: %0d, failures: %0d", dut.u_fifo_sva.checks, dut.u_fifo_sva.failures);
    $display("RAM form checks: %0d, failures: %0d", dut_ram.u_fifo_sva.checks,
             dut_ram.u_fifo_sva.failures);
    if (dut.u_fifo_sva.failures == 0 && dut.u_fifo_sva.checks > 0 && pops > 0 &&
        dut_ram.u_fifo_sva.failures == 0 && dut_ram.u_fifo_sva.checks > 0 && ram_pops > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
