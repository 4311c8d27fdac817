// Timing wheel proof harness
module mr_timer_wheel_fv #(
    // Second-level slots, log2. At 1 the second level turns every 16 cycles, so that RTOs
    // beyond its span expire within the depth.
    parameter integer LEVEL2_W = 2
) (
    input wire       clk,
    input wire       rst,
    input wire [5:0] rto_in,
    input wire       arm_valid,
    input wire       arm_peer,
    input wire       disarm_valid,
    input wire       disarm_peer,
    input wire       m_exp_ready
);

  localparam integer NUM_PEERS = 2;
  localparam integer PEER_W = 1;
  // Slots of two cycles and four first-level slots
  localparam integer STEP_W = 1;
  localparam integer LEVEL1_W = 2;
  localparam integer LEAD_SLOTS = 3;
  // Time and deadlines of 8 bits, enough for RTOs below 128
  localparam integer TIME_W = 8;
  localparam integer LATE_MAX = 8 << STEP_W;
  localparam integer RTO_MAX = 40;
  localparam integer COUNT_W = 8;

  wire              m_exp_valid;
  wire [PEER_W-1:0] m_exp_peer;
  wire              wheel_idle;

  mr_timer_wheel #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .STEP_W(STEP_W),
      .LEVEL1_W(LEVEL1_W),
      .LEVEL2_W(LEVEL2_W),
      .LEAD_SLOTS(LEAD_SLOTS),
      .TIME_W(TIME_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_rto({18'd0, rto_in}),
      .arm_valid(arm_valid),
      .arm_peer(arm_peer),
      .disarm_valid(disarm_valid),
      .disarm_peer(disarm_peer),
      .m_exp_valid(m_exp_valid),
      .m_exp_ready(m_exp_ready),
      .m_exp_peer(m_exp_peer),
      .wheel_idle(wheel_idle)
  );

  // Start from reset, with RTOs up to past the second level's turn
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) begin
    if (init) assume (rst);
    assume (rto_in <= RTO_MAX);
  end

  // First cycle of each presented expiry
  reg               held;
  reg  [PEER_W-1:0] held_peer;
  wire              exp_new = m_exp_valid && !held;

  always @(posedge clk) begin
    held <= !rst && m_exp_valid && !m_exp_ready;
    held_peer <= m_exp_peer;
  end

  // Deadlines as the ports set them
  reg     [NUM_PEERS-1:0] live;
  reg     [  COUNT_W-1:0] age    [0:NUM_PEERS-1];
  reg     [  COUNT_W-1:0] rto    [0:NUM_PEERS-1];
  reg     [  COUNT_W-1:0] stalled[0:NUM_PEERS-1];
  integer                 p;

  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst) begin
        live[p] <= 1'b0;
        age[p] <= 0;
        rto[p] <= 0;
        stalled[p] <= 0;
      end else if (arm_valid && arm_peer == p) begin
        live[p] <= 1'b1;
        age[p] <= 1;
        rto[p] <= rto_in;
        stalled[p] <= !m_exp_ready;
      end else begin
        if ((disarm_valid && disarm_peer == p) || (exp_new && m_exp_peer == p)) live[p] <= 1'b0;
        age[p] <= age[p] + 1'b1;
        stalled[p] <= stalled[p] + !m_exp_ready;
      end
    end
  end

  always @(*) begin
    if (!rst) begin
      // A presented expiry holds until taken
      if (held) assert (m_exp_valid && m_exp_peer == held_peer);
      for (p = 0; p < NUM_PEERS; p = p + 1) begin
        // Presented only while armed, and never before the deadline
        if (exp_new && m_exp_peer == p) assert (live[p] && age[p] >= rto[p]);
        // Presented within eight steps of the deadline, stalled cycles left out
        if (live[p]) assert (age[p] <= rto[p] + LATE_MAX + stalled[p]);
      end
      if (wheel_idle) assert (live == 0 && !m_exp_valid);
    end
  end

endmodule
