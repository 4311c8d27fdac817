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

  // Stage 1: select the window and take A - base, length - LENGTH and the
  // window end's low word, each from the selected fields in one operation
  wire [3:0] window = s_key[3:0];
  wire [11:0] tag = s_key[15:4];
  wire [63:0] window_base = key_base[window*64+:64];
  wire [31:0] window_length = key_length[window*32+:32];
  wire [11:0] window_tag = key_tag[window*12+:12];
  wire [4:0] window_rights = key_rights[window*5+:5];
  wire window_grants = key_valid[window] && (window_tag == tag) &&
      ((window_rights & s_right) != 5'd0);

  reg s1_valid_reg;
  reg s1_grant_reg;
  reg [32:0] s1_offset_low_reg;
  reg [32:0] s1_room_reg;
  reg [32:0] s1_end_low_reg;
  reg s1_base_high_ones_reg;
  reg [31:0] s1_addr_high_reg;
  reg [31:0] s1_addr_high_less_reg;
  reg [31:0] s1_base_high_reg;
  reg [USER_W-1:0] s1_user_reg;

  always @(posedge clk) begin
    s1_grant_reg <= window_grants;
    s1_offset_low_reg <= {1'b0, s_addr[31:0]} - {1'b0, window_base[31:0]};
    s1_room_reg <= {1'b0, window_length} - {20'd0, s_length};
    s1_end_low_reg <= {1'b0, window_base[31:0]} + {1'b0, window_length};
    s1_base_high_ones_reg <= &window_base[63:32];
    s1_addr_high_reg <= s_addr[63:32];
    s1_addr_high_less_reg <= s_addr[63:32] - 32'd1;
    s1_base_high_reg <= window_base[63:32];
    s1_user_reg <= s_user;
  end

  // Stage 2: the access starts in the window less than 2^32 bytes above its
  // base, and its offset plus LENGTH is at most the window length. A window
  // that would end past 2^64 grants nothing.
  wire s1_same_high = (s1_addr_high_reg == s1_base_high_reg);
  wire s1_next_high = (s1_addr_high_less_reg == s1_base_high_reg) && (s1_addr_high_reg != 32'd0);
  wire s1_borrow = s1_offset_low_reg[32];
  wire s1_in_reach = s1_borrow ? s1_next_high : s1_same_high;
  wire s1_fits = !s1_room_reg[32] && (s1_offset_low_reg[31:0] <= s1_room_reg[31:0]);
  wire s1_window_wraps = s1_base_high_ones_reg && s1_end_low_reg[32] &&
      (s1_end_low_reg[31:0] != 32'd0);

  reg s2_valid_reg;
  reg s2_pass_reg;
  reg [USER_W-1:0] s2_user_reg;

  always @(posedge clk) begin
    s2_pass_reg <= s1_grant_reg && s1_in_reach && s1_fits && !s1_window_wraps;
    s2_user_reg <= s1_user_reg;
  end

  // Valid bits
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  assign m_valid = s2_valid_reg;
  assign m_pass  = s2_pass_reg;
  assign m_user  = s2_user_reg;

endmodule
