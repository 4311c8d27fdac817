// FIFO wrapper test
`timescale 1ns / 1ps
module tb_fifo;
  localparam integer WIDTH = 40;
  localparam integer DEPTH = 16;
  localparam integer ADDR_W = 4;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;

  // Drive both variants with the same traffic
  reg s_valid;
  reg [WIDTH-1:0] s_data;
  reg m_ready;
  wire s_ready_flop, s_ready_ram;
  wire m_valid_flop, m_valid_ram;
  wire [WIDTH-1:0] m_data_flop, m_data_ram;
  wire [ADDR_W:0] count_flop, count_ram;

  mr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_W(ADDR_W),
      .FLOP_MAX_BITS(1 << 20)
  ) u_flop (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid && s_ready_ram),
      .s_ready(s_ready_flop),
      .s_data(s_data),
      .m_valid(m_valid_flop),
      .m_ready(m_ready && m_valid_ram),
      .m_data(m_data_flop),
      .count(count_flop)
  );

  mr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_W(ADDR_W),
      .FLOP_MAX_BITS(64)
  ) u_ram (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_ready(s_ready_ram),
      .s_data(s_data),
      .m_valid(m_valid_ram),
      .m_ready(m_ready),
      .m_data(m_data_ram),
      .count(count_ram)
  );

  // Count pops of the RAM form for the rate check
  integer ram_pops = 0;

  always @(posedge clk) begin
    if (!rst && m_valid_ram && m_ready) ram_pops <= ram_pops + 1;
  end

  // Model queue
  logic [WIDTH-1:0] model[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) $fatal(1, "watchdog expired");
    if (!rst) begin
      if (m_valid_ram && m_ready) begin
        checks = checks + 1;
        if (model.size() == 0 || model[0] !== m_data_ram) begin
          $error("pop mismatch: got %h", m_data_ram);
          errors = errors + 1;
        end
        if (!m_valid_flop || m_data_flop !== m_data_ram) begin
          $error("flop and RAM variants differ");
          errors = errors + 1;
        end
        void'(model.pop_front());
      end
      if (s_valid && s_ready_ram) model.push_back(s_data);
      if ((count_ram != 0) !== m_valid_ram) begin
        $error("RAM FIFO holds %0d words but shows valid %b", count_ram, m_valid_ram);
        errors = errors + 1;
      end
      if (count_ram !== count_flop) begin
        $error("counts differ: %0d %0d", count_ram, count_flop);
        errors = errors + 1;
      end
    end
  end

  // Random traffic in phases of different pressure
  initial begin
    integer phase;
    integer n;
    s_valid = 0;
    m_ready = 0;
    s_data  = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    for (phase = 0; phase < 6; phase = phase + 1) begin
      $display("fifo: phase %0d", phase);
      for (n = 0; n < 3000; n = n + 1) begin
        @(negedge clk);
        s_valid = ($urandom % 4) < (phase % 3) + 1;
        s_data  = {$urandom, $urandom};
        m_ready = ($urandom % 4) < ((phase + 1) % 4) + 1;
      end
    end
    // Part-fill through the RAM, then push and pop every cycle
    begin
      integer start_pops;
      $display("fifo: rate phase");
      @(negedge clk);
      s_valid = 1;
      m_ready = 0;
      repeat (DEPTH / 2) begin
        s_data = {$urandom, $urandom};
        @(negedge clk);
      end
      m_ready = 1;
      @(negedge clk);
      start_pops = ram_pops;
      for (n = 0; n < 1000; n = n + 1) begin
        s_data = {$urandom, $urandom};
        @(negedge clk);
      end
      checks = checks + 1;
      if (ram_pops - start_pops != 1000) begin
        $error("RAM FIFO gave %0d words in 1000 cycles at full rate", ram_pops - start_pops);
        errors = errors + 1;
      end
    end
    s_valid = 0;
    m_ready = 1;
    repeat (40) @(posedge clk);
    if (model.size() != 0) begin
      $error("%0d words left", model.size());
      errors = errors + 1;
    end
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end
endmodule
