// Key window check
module mr_key_check #(
    parameter integer USER_W = 1
) (
    input wire clk,
    input wire rst,

    // Key table
    input wire [   16-1:0] key_valid,
    input wire [16*12-1:0] key_tag,
    input wire [ 16*5-1:0] key_rights,
    input wire [16*64-1:0] key_base,
    input wire [16*32-1:0] key_length,

    input wire              s_valid,
    input wire [      15:0] s_key,
    input wire [      63:0] s_addr,
    input wire [      12:0] s_length,
    input wire [       4:0] s_right,
    input wire [USER_W-1:0] s_user,

    output wire              m_valid,
    output wire              m_pass,
    output wire [USER_W-1:0] m_user
);
  `include "mr_defs.vh"

  // Read by the bound checker, and by parents through MR_KEY_CHECK_LATENCY
  /* verilator lint_off UNUSEDPARAM */
  localparam integer LATENCY = MR_KEY_CHECK_LATENCY;
  /* verilator lint_on UNUSEDPARAM */

  // Stage 1: select the window, sum the low address word
  wire [3:0] window = s_key[3:0];
  wire [11:0] tag = s_key[15:4];
  wire [63:0] window_base = key_base[window*64+:64];
  wire [31:0] window_length = key_length[window*32+:32];
  wire [11:0] window_tag = key_tag[window*12+:12];
  wire [4:0] window_rights = key_rights[window*5+:5];
  wire             window_grants = key_valid[window] && (window_tag == tag) &&
      ((window_rights & s_right) != 5'd0);

  reg s1_valid_reg;
  reg s1_grant_reg;
  reg [63:0] s1_addr_reg;
  reg [32:0] s1_end_low_reg;
  reg [63:0] s1_base_reg;
  reg [31:0] s1_length_reg;
  reg [USER_W-1:0] s1_user_reg;

  always @(posedge clk) begin
    s1_grant_reg <= window_grants;
    s1_addr_reg <= s_addr;
    s1_end_low_reg <= {1'b0, s_addr[31:0]} + {20'd0, s_length};
    s1_base_reg <= window_base;
    s1_length_reg <= window_length;
    s1_user_reg <= s_user;
  end

  // Stage 2: carry into the high address word, window end low word, start bound
  wire              s1_high_gt = (s1_addr_reg[63:32] > s1_base_reg[63:32]);
  wire              s1_high_eq = (s1_addr_reg[63:32] == s1_base_reg[63:32]);
  wire              s1_low_ge = (s1_addr_reg[31:0] >= s1_base_reg[31:0]);

  reg               s2_valid_reg;
  reg               s2_grant_reg;
  reg  [      32:0] s2_end_high_reg;
  reg  [      31:0] s2_end_low_reg;
  reg  [      32:0] s2_limit_low_reg;
  reg  [      31:0] s2_base_high_reg;
  reg               s2_above_base_reg;
  reg  [USER_W-1:0] s2_user_reg;

  always @(posedge clk) begin
    s2_grant_reg <= s1_grant_reg;
    s2_end_high_reg <= {1'b0, s1_addr_reg[63:32]} + {32'd0, s1_end_low_reg[32]};
    s2_end_low_reg <= s1_end_low_reg[31:0];
    s2_limit_low_reg <= {1'b0, s1_base_reg[31:0]} + {1'b0, s1_length_reg};
    s2_base_high_reg <= s1_base_reg[63:32];
    s2_above_base_reg <= s1_high_gt || (s1_high_eq && s1_low_ge);
    s2_user_reg <= s1_user_reg;
  end

  // Stage 3: carry into the window end high word, compare the low end words
  reg              s3_valid_reg;
  reg              s3_ok_reg;
  reg [      32:0] s3_end_high_reg;
  reg [      32:0] s3_limit_high_reg;
  reg              s3_low_within_reg;
  reg              s3_limit_low_zero_reg;
  reg [USER_W-1:0] s3_user_reg;

  always @(posedge clk) begin
    s3_ok_reg <= s2_grant_reg && s2_above_base_reg;
    s3_end_high_reg <= s2_end_high_reg;
    s3_limit_high_reg <= {1'b0, s2_base_high_reg} + {32'd0, s2_limit_low_reg[32]};
    s3_low_within_reg <= (s2_end_low_reg <= s2_limit_low_reg[31:0]);
    s3_limit_low_zero_reg <= (s2_limit_low_reg[31:0] == 32'd0);
    s3_user_reg <= s2_user_reg;
  end

  // Stage 4: compare the high end words. A window that ends past 2^64 grants
  // nothing, and an access inside a window that ends at most there cannot wrap.
  wire             s3_window_fits = !s3_limit_high_reg[32] ||
      ((s3_limit_high_reg[31:0] == 32'd0) && s3_limit_low_zero_reg);
  wire s3_high_below = (s3_end_high_reg < s3_limit_high_reg);
  wire s3_high_equal = (s3_end_high_reg == s3_limit_high_reg);

  reg s4_valid_reg;
  reg s4_pass_reg;
  reg [USER_W-1:0] s4_user_reg;

  always @(posedge clk) begin
    s4_pass_reg <= s3_ok_reg && s3_window_fits &&
        (s3_high_below || (s3_high_equal && s3_low_within_reg));
    s4_user_reg <= s3_user_reg;
  end

  // Valid bits
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  assign m_valid = s4_valid_reg;
  assign m_pass  = s4_pass_reg;
  assign m_user  = s4_user_reg;

endmodule
