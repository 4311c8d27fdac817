// Credit window checks
module mr_rel_credit_chk #(
    parameter int NUM_PEERS = 32,
    parameter int PEER_W = 5
) (
    input logic clk,
    input logic rst,
    input logic peer_open_valid,
    input logic [PEER_W-1:0] peer_open_index,
    input logic throttle_valid,
    input logic [PEER_W-1:0] throttle_peer,
    input logic [9*NUM_PEERS-1:0] credit_window,
    input logic [8:0] max_reg,
    input logic tick_reg,
    input logic [NUM_PEERS-1:0] quiet_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || settled <= 1);

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  // A lowered maximum holds only from the next tick
  logic [8:0] max_prev_reg;
  logic lowered_reg;
  wire lowered = lowered_reg || (max_reg < max_prev_reg);

  always @(posedge clk) begin
    max_prev_reg <= max_reg;
    lowered_reg  <= !rst && lowered && !tick_reg;
  end

  a_max_range :
  assert property (max_reg >= 9'd1 && max_reg <= 9'd256);

  // Per-peer events, decoded outside the generate loop so that each assertion samples its own
  logic [NUM_PEERS-1:0] open_hit;
  logic [NUM_PEERS-1:0] throttle_hit;
  logic [NUM_PEERS-1:0][8:0] window;
  logic [NUM_PEERS-1:0][8:0] half;
  logic [NUM_PEERS-1:0][8:0] held;

  always_comb begin
    for (int p = 0; p < NUM_PEERS; p++) begin
      open_hit[p] = peer_open_valid && (peer_open_index == p);
      throttle_hit[p] = throttle_valid && (throttle_peer == p);
      window[p] = credit_window[9*p+:9];
      half[p] = (window[p] >> 1) == 9'd0 ? 9'd1 : (window[p] >> 1);
      held[p] = (tick_reg && window[p] > max_reg) ? max_reg : window[p];
    end
  end

  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_peer
    a_window_range :
    assert property (window[p] >= 9'd1 && window[p] <= 9'd256);
    a_window_max :
    assert property (!lowered |-> window[p] <= max_reg);
    a_open_sets :
    assert property (open_hit[p] |=> window[p] == $past(max_reg));
    a_throttle_halves :
    assert property (throttle_hit[p] && !open_hit[p] && quiet_reg[p] |=> window[p] <= $past(
        half[p]
    ) && window[p] >= 9'd1);
    // Later throttles of the same period leave the window alone
    a_throttle_once :
    assert property (throttle_hit[p] && !open_hit[p] && !quiet_reg[p] |=> window[p] == $past(
        held[p]
    ));
    a_throttle_ends_quiet :
    assert property (throttle_hit[p] && !open_hit[p] && !tick_reg |=> !quiet_reg[p]);
    a_open_starts_quiet :
    assert property (open_hit[p] |=> quiet_reg[p]);
    a_grow_at_tick :
    assert property (!open_hit[p] && !throttle_hit[p] && !(tick_reg && quiet_reg[p]) |=>
        window[p] <= $past(
        window[p]
    ));
    a_grow_by_one :
    assert property (!open_hit[p] |=> window[p] <= $past(window[p]) + 9'd1);
  end

endmodule

bind mr_rel_credit mr_rel_credit_chk #(
    .NUM_PEERS(NUM_PEERS),
    .PEER_W(PEER_W)
) u_rel_credit_chk (
    .clk(clk),
    .rst(rst),
    .peer_open_valid(peer_open_valid),
    .peer_open_index(peer_open_index),
    .throttle_valid(throttle_valid),
    .throttle_peer(throttle_peer),
    .credit_window(credit_window),
    .max_reg(max_reg),
    .tick_reg(tick_reg),
    .quiet_reg(quiet_reg)
);
