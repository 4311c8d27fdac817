// Credit window of each peer
module mr_rel_credit #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5
) (
    input wire clk,
    input wire rst,

    input wire [ 8:0] cfg_credit_max,
    input wire [15:0] cfg_credit_period,

    input wire              peer_open_valid,
    input wire [PEER_W-1:0] peer_open_index,
    input wire              throttle_valid,
    input wire [PEER_W-1:0] throttle_peer,

    output wire [9*NUM_PEERS-1:0] credit_window
);

  localparam integer WINDOW_W = 9;
  localparam [WINDOW_W-1:0] WINDOW_MIN = 9'd1;
  localparam [WINDOW_W-1:0] WINDOW_MAX = 9'd256;

  integer p;

  // Clamp the maximum to 1..256
  reg [WINDOW_W-1:0] max_reg;

  always @(posedge clk) begin
    if (rst) begin
      max_reg <= WINDOW_MIN;
    end else if (cfg_credit_max == {WINDOW_W{1'b0}}) begin
      max_reg <= WINDOW_MIN;
    end else if (cfg_credit_max > WINDOW_MAX) begin
      max_reg <= WINDOW_MAX;
    end else begin
      max_reg <= cfg_credit_max;
    end
  end

  // Regrowth tick every period, none while the period is 0
  reg  [15:0] period_count_reg;
  reg         tick_reg;
  wire        period_on = (cfg_credit_period != 16'd0);
  wire        tick_due = period_on && (period_count_reg >= cfg_credit_period);

  always @(posedge clk) begin
    if (rst) begin
      period_count_reg <= 16'd1;
      tick_reg <= 1'b0;
    end else begin
      period_count_reg <= (tick_due || !period_on) ? 16'd1 : period_count_reg + 1'b1;
      tick_reg <= tick_due;
    end
  end

  // Update the windows
  reg [WINDOW_W-1:0] window_reg[0:NUM_PEERS-1];
  reg [WINDOW_W-1:0] window_next[0:NUM_PEERS-1];
  reg [WINDOW_W-1:0] window_half[0:NUM_PEERS-1];
  reg [NUM_PEERS-1:0] quiet_reg;
  reg [NUM_PEERS-1:0] open_onehot;
  reg [NUM_PEERS-1:0] throttle_onehot;

  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      open_onehot[p] = peer_open_valid && (peer_open_index == p[PEER_W-1:0]);
      throttle_onehot[p] = throttle_valid && (throttle_peer == p[PEER_W-1:0]);
      window_half[p] = window_reg[p] >> 1;
      if (window_half[p] == {WINDOW_W{1'b0}}) window_half[p] = WINDOW_MIN;
      window_next[p] = window_reg[p];
      if (open_onehot[p]) begin
        window_next[p] = max_reg;
      end else if (throttle_onehot[p]) begin
        if (quiet_reg[p]) window_next[p] = window_half[p];
      end else if (tick_reg && quiet_reg[p] && (window_reg[p] < max_reg)) begin
        window_next[p] = window_reg[p] + 1'b1;
      end
      if (tick_reg && (window_next[p] > max_reg)) window_next[p] = max_reg;
    end
  end

  // Hold 1 until the peer opens
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst) window_reg[p] <= WINDOW_MIN;
      else window_reg[p] <= window_next[p];
    end
  end

  // Only the first throttle of a period halves, and it stops its peer's growth at the next
  // tick. One in a tick cycle counts in the period that the tick ends, and an open starts a
  // new period for its peer.
  always @(posedge clk) begin
    if (rst || tick_reg) begin
      quiet_reg <= {NUM_PEERS{1'b1}};
    end else begin
      quiet_reg <= quiet_reg & ~throttle_onehot;
      if (peer_open_valid) quiet_reg[peer_open_index] <= 1'b1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_PEERS; g = g + 1) begin : g_window
      assign credit_window[WINDOW_W*g+:WINDOW_W] = window_reg[g];
    end
  endgenerate

endmodule
