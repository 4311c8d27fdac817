// Tiled RAM against the flop RAM
module tb_ram_pair #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 1024,
    parameter int ADDR_W  = 10,
    parameter bit BYTE_EN = 0,
    parameter int CYCLES  = 4000,
    parameter int IN_REG  = 0
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int BE_W = (WIDTH + 7) / 8;
  localparam int FLOPS_ONLY = 1 << 30;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [  BE_W-1:0] wr_be;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] ref_rd_data;
  logic [ WIDTH-1:0] dut_rd_data;
  logic [ WIDTH-1:0] opt_rd_data;
  logic              ref_wr_en;
  logic [ADDR_W-1:0] ref_wr_addr;
  logic [ WIDTH-1:0] ref_wr_data;
  logic [  BE_W-1:0] ref_wr_be;
  logic              ref_rd_en;
  logic [ADDR_W-1:0] ref_rd_addr;
  logic              read_done;
  logic              filled;

  // The reference is the plain flop RAM. With input registers under test it
  // sees every request one cycle late, which is the latency the option adds.
  generate
    if (IN_REG != 0) begin : g_ref_late
      always @(posedge clk) begin
        ref_wr_en   <= wr_en;
        ref_wr_addr <= wr_addr;
        ref_wr_data <= wr_data;
        ref_wr_be   <= wr_be;
        ref_rd_en   <= rd_en;
        ref_rd_addr <= rd_addr;
      end
    end else begin : g_ref_now
      assign ref_wr_en   = wr_en;
      assign ref_wr_addr = wr_addr;
      assign ref_wr_data = wr_data;
      assign ref_wr_be   = wr_be;
      assign ref_rd_en   = rd_en;
      assign ref_rd_addr = rd_addr;
    end
  endgenerate

  // Same wrapper three times: plain flops, flops with the option, and tiles
  generate
    if (BYTE_EN) begin : g_be
      mr_ram_1r1w_be #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_W(ADDR_W),
          .FLOP_MAX_BITS(FLOPS_ONLY)
      ) u_ref (
          .clk(clk),
          .wr_en(ref_wr_en),
          .wr_addr(ref_wr_addr),
          .wr_data(ref_wr_data),
          .wr_be(ref_wr_be),
          .rd_en(ref_rd_en),
          .rd_addr(ref_rd_addr),
          .rd_data(ref_rd_data)
      );

      mr_ram_1r1w_be #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_W(ADDR_W),
          .FLOP_MAX_BITS(FLOPS_ONLY),
          .IN_REG(IN_REG)
      ) u_opt (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_be(wr_be),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(opt_rd_data)
      );

      mr_ram_1r1w_be #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .IN_REG(IN_REG)
      ) u_dut (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_be(wr_be),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(dut_rd_data)
      );
    end else begin : g_plain
      mr_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_W(ADDR_W),
          .FLOP_MAX_BITS(FLOPS_ONLY)
      ) u_ref (
          .clk(clk),
          .wr_en(ref_wr_en),
          .wr_addr(ref_wr_addr),
          .wr_data(ref_wr_data),
          .rd_en(ref_rd_en),
          .rd_addr(ref_rd_addr),
          .rd_data(ref_rd_data)
      );

      mr_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_W(ADDR_W),
          .FLOP_MAX_BITS(FLOPS_ONLY),
          .IN_REG(IN_REG)
      ) u_opt (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(opt_rd_data)
      );

      mr_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .IN_REG(IN_REG)
      ) u_dut (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(dut_rd_data)
      );
    end
  endgenerate

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Drive after the falling edge
  initial begin
    done = 0;
    filled = 0;
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wr_be = '1;

    // Fill every word with all bytes enabled
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en   = 1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      wr_be   = '1;
      rd_en   = ($urandom_range(1) == 1);
      rd_addr = random_addr();
    end
    @(negedge clk);
    wr_en = 0;
    rd_en = 0;
    @(negedge clk);
    filled = 1;

    // Random traffic with frequent same-address collisions
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      wr_en   = ($urandom_range(9) < 7);
      rd_en   = ($urandom_range(9) < 7);
      wr_addr = random_addr();
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : random_addr();
      if ($urandom_range(7) == 0) rd_addr = wr_addr ^ ADDR_W'(1);
      if (rd_addr >= DEPTH) rd_addr = wr_addr;
      wr_data = random_word();
      for (int b = 0; b < BE_W; b++) wr_be[b] = $urandom_range(1);
      if ($urandom_range(3) == 0) wr_be = '1;
    end
    @(negedge clk);
    wr_en = 0;
    rd_en = 0;
    repeat (3) @(negedge clk);
    done = 1;
  end

  // Compare read data once the registered read has landed
  initial begin
    errors = 0;
    checks = 0;
    read_done = 0;
    forever begin
      @(posedge clk);
      read_done = ref_rd_en;
      @(negedge clk);
      if (read_done) begin
        checks++;
        if (opt_rd_data !== ref_rd_data) begin
          errors++;
          if (errors <= 5)
            $display(
                "ram_tiles: %0dx%0d be=%0d in_reg=%0d flop option mismatch at %0t: %h flops %h",
                WIDTH,
                DEPTH,
                BYTE_EN,
                IN_REG,
                $time,
                opt_rd_data,
                ref_rd_data
            );
        end else if (dut_rd_data !== ref_rd_data) begin
          errors++;
          if (errors <= 5)
            $display(
                "ram_tiles: %0dx%0d be=%0d mismatch at %0t: tiles %h flops %h",
                WIDTH,
                DEPTH,
                BYTE_EN,
                $time,
                dut_rd_data,
                ref_rd_data
            );
        end else if (filled && $isunknown(ref_rd_data)) begin
          errors++;
          if (errors <= 5)
            $display(
                "ram_tiles: %0dx%0d be=%0d unknown read data at %0t", WIDTH, DEPTH, BYTE_EN, $time
            );
        end
      end
    end
  end

endmodule
