// RAM tile mapping testbench
module tb_ram_tiles;

  localparam int CONFIGS = 17;

  logic clk = 0;
  logic [CONFIGS-1:0] done;
  int unsigned errors[CONFIGS];
  int unsigned checks[CONFIGS];

  always #1 clk = ~clk;

  // Shapes of the engine's arrays, plus odd depths
  tb_ram_pair #(
      .WIDTH (8),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_w8 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );
  tb_ram_pair #(
      .WIDTH (10),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_w10 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );
  tb_ram_pair #(
      .WIDTH (27),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_w27 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );
  tb_ram_pair #(
      .WIDTH (53),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_w53 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );
  tb_ram_pair #(
      .WIDTH (123),
      .DEPTH (1024),
      .ADDR_W(10)
  ) u_w123 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );
  tb_ram_pair #(
      .WIDTH (139),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_w139 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );
  tb_ram_pair #(
      .WIDTH (33),
      .DEPTH (8192),
      .ADDR_W(13)
  ) u_w33 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );
  tb_ram_pair #(
      .WIDTH (256),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_w256 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );
  tb_ram_pair #(
      .WIDTH (512),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_w512 (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );
  tb_ram_pair #(
      .WIDTH (20),
      .DEPTH (300),
      .ADDR_W(9)
  ) u_w20 (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9]),
      .checks(checks[9])
  );
  tb_ram_pair #(
      .WIDTH  (512),
      .DEPTH  (128),
      .ADDR_W (7),
      .BYTE_EN(1)
  ) u_be512 (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10]),
      .checks(checks[10])
  );
  tb_ram_pair #(
      .WIDTH  (16),
      .DEPTH  (512),
      .ADDR_W (9),
      .BYTE_EN(1)
  ) u_be16 (
      .clk(clk),
      .done(done[11]),
      .errors(errors[11]),
      .checks(checks[11])
  );
  tb_ram_pair #(
      .WIDTH  (80),
      .DEPTH  (32),
      .ADDR_W (5),
      .BYTE_EN(1)
  ) u_be80 (
      .clk(clk),
      .done(done[12]),
      .errors(errors[12]),
      .checks(checks[12])
  );

  // Input registers on the wide arrays, and on a folded odd shape
  tb_ram_pair #(
      .WIDTH (512),
      .DEPTH (256),
      .ADDR_W(8),
      .IN_REG(1)
  ) u_w512_in_reg (
      .clk(clk),
      .done(done[13]),
      .errors(errors[13]),
      .checks(checks[13])
  );
  tb_ram_pair #(
      .WIDTH  (512),
      .DEPTH  (128),
      .ADDR_W (7),
      .BYTE_EN(1),
      .IN_REG (1)
  ) u_be512_in_reg (
      .clk(clk),
      .done(done[14]),
      .errors(errors[14]),
      .checks(checks[14])
  );
  tb_ram_pair #(
      .WIDTH (256),
      .DEPTH (128),
      .ADDR_W(7),
      .IN_REG(1)
  ) u_w256_in_reg (
      .clk(clk),
      .done(done[15]),
      .errors(errors[15]),
      .checks(checks[15])
  );
  tb_ram_pair #(
      .WIDTH (20),
      .DEPTH (300),
      .ADDR_W(9),
      .IN_REG(1)
  ) u_w20_in_reg (
      .clk(clk),
      .done(done[16]),
      .errors(errors[16]),
      .checks(checks[16])
  );

  initial begin
    int unsigned total_errors;
    bit idle;

    $display("ram_tiles: %0d shapes started", CONFIGS);
    wait (&done);
    total_errors = 0;
    idle = 0;
    for (int i = 0; i < CONFIGS; i++) begin
      $display("ram_tiles: shape %0d: %0d reads checked, %0d errors", i, checks[i], errors[i]);
      total_errors += errors[i];
      if (checks[i] == 0) idle = 1;
    end

    if (total_errors == 0 && !idle) begin
      $display("TEST PASSED");
    end else begin
      $error("ram_tiles: %0d errors, idle shape %0d", total_errors, idle);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
