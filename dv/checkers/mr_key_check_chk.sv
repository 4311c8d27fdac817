// Key check checks
module mr_key_check_chk #(
    parameter int USER_W  = 1,
    parameter int LATENCY = 4
) (
    input logic clk,
    input logic rst,
    input logic [15:0] key_valid,
    input logic [16*12-1:0] key_tag,
    input logic [16*5-1:0] key_rights,
    input logic [16*64-1:0] key_base,
    input logic [16*32-1:0] key_length,
    input logic s_valid,
    input logic [15:0] s_key,
    input logic [63:0] s_addr,
    input logic [12:0] s_length,
    input logic [4:0] s_right,
    input logic [USER_W-1:0] s_user,
    input logic m_valid,
    input logic m_pass,
    input logic [USER_W-1:0] m_user
);

  // Cycles since reset, so that the pipeline has filled before comparing
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < LATENCY + 1 ? settled + 1 : settled);

  // Expected verdict from the table as it stands when the access enters
  logic [3:0] window;
  logic [64:0] access_end;
  logic [64:0] window_end;
  logic expected;

  always_comb begin
    window = s_key[3:0];
    access_end = {1'b0, s_addr} + 65'(s_length);
    window_end = {1'b0, key_base[64*window+:64]} + 65'(key_length[32*window+:32]);
    expected = key_valid[window] && key_tag[12*window+:12] == s_key[15:4] &&
        (key_rights[5*window+:5] & s_right) != 0 && s_addr >= key_base[64*window+:64] &&
        access_end <= window_end && window_end <= 65'h1_0000_0000_0000_0000;
  end

  // Fixed latency, one result per access
  a_latency :
  assert property (@(posedge clk) disable iff (rst || settled <= LATENCY) m_valid == $past(
      s_valid, LATENCY
  ));

  // User bits and verdict travel with the access
  a_user :
  assert property (@(posedge clk) disable iff (rst || settled <= LATENCY)
    m_valid |-> m_user == $past(
      s_user, LATENCY
  ));
  a_pass :
  assert property (@(posedge clk) disable iff (rst || settled <= LATENCY)
    m_valid |-> m_pass == $past(
      expected, LATENCY
  ));

  // Quiet in reset and the cycle after
  a_reset :
  assert property (@(posedge clk) $past(rst) |-> !m_valid);

endmodule

bind mr_key_check mr_key_check_chk #(
    .USER_W (USER_W),
    .LATENCY(LATENCY)
) u_key_check_chk (
    .clk(clk),
    .rst(rst),
    .key_valid(key_valid),
    .key_tag(key_tag),
    .key_rights(key_rights),
    .key_base(key_base),
    .key_length(key_length),
    .s_valid(s_valid),
    .s_key(s_key),
    .s_addr(s_addr),
    .s_length(s_length),
    .s_right(s_right),
    .s_user(s_user),
    .m_valid(m_valid),
    .m_pass(m_pass),
    .m_user(m_user)
);
