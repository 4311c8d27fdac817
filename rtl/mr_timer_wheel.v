// Retransmit timing wheel
module mr_timer_wheel #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    // Geometry, log2: cycles a first-level slot, first-level slots, second-level slots
    parameter integer STEP_W = 4,
    parameter integer LEVEL1_W = 6,
    parameter integer LEVEL2_W = 6,
    // First-level slots by which a second-level slot is moved down before its range starts.
    // Its peers reach the first level within NUM_PEERS + 4 cycles, which must not exceed
    // LEAD_SLOTS + 1 steps.
    parameter integer LEAD_SLOTS = 4,
    // Time is one bit wider than the RTO, so the sign of a difference tells past from future.
    // Only proofs narrow it, with RTOs below 2**(TIME_W-1).
    parameter integer TIME_W = 25
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_rto,

    input wire              arm_valid,
    input wire [PEER_W-1:0] arm_peer,
    input wire              disarm_valid,
    input wire [PEER_W-1:0] disarm_peer,

    // Expired deadlines
    output wire              m_exp_valid,
    input  wire              m_exp_ready,
    output wire [PEER_W-1:0] m_exp_peer,

    output wire wheel_idle
);

  localparam integer LEVEL1_SLOTS = 1 << LEVEL1_W;
  localparam integer LEVEL2_SLOTS = 1 << LEVEL2_W;
  localparam integer LEVEL1_LSB = STEP_W;
  localparam integer LEVEL2_LSB = STEP_W + LEVEL1_W;
  // Deadlines less than two first-level turns ahead go to the first level
  localparam integer NEAR_LSB = LEVEL2_LSB + 1;
  localparam integer LEAD_INDEX = LEVEL1_SLOTS - LEAD_SLOTS;

  integer                p;
  integer                s;

  // Free-running time
  reg     [  TIME_W-1:0] time_reg;

  wire                   step_edge = (time_reg[STEP_W-1:0] == {STEP_W{1'b0}});
  wire    [LEVEL1_W-1:0] time_level1 = time_reg[LEVEL1_LSB+:LEVEL1_W];
  wire    [LEVEL2_W-1:0] time_level2 = time_reg[LEVEL2_LSB+:LEVEL2_W];
  // The first-level slot whose cycles have just ended
  wire    [LEVEL1_W-1:0] level1_due_index = time_level1 - 1'b1;
  wire                   level2_move = step_edge && (time_level1 == LEAD_INDEX[LEVEL1_W-1:0]);
  wire    [LEVEL2_W-1:0] level2_move_index = time_level2 + 1'b1;

  always @(posedge clk) begin
    if (rst) time_reg <= {TIME_W{1'b0}};
    else time_reg <= time_reg + 1'b1;
  end

  // Arm and disarm cancel a pending expiry at once
  reg [NUM_PEERS-1:0] arm_onehot;
  reg [NUM_PEERS-1:0] disarm_onehot;

  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      arm_onehot[p] = arm_valid && (arm_peer == p[PEER_W-1:0]);
      disarm_onehot[p] = disarm_valid && (disarm_peer == p[PEER_W-1:0]);
    end
  end

  wire [NUM_PEERS-1:0] cancel_onehot = arm_onehot | disarm_onehot;

  // Set the deadline a cycle after the arm, from registered inputs, so that the add starts
  // at a register. The deadline is then one cycle later than the RTO.
  reg arm_stage_valid_reg;
  reg [PEER_W-1:0] arm_stage_peer_reg;
  reg [23:0] arm_stage_rto_reg;
  reg arm_stage_near_reg;
  reg [NUM_PEERS-1:0] arm_stage_onehot;

  always @(posedge clk) begin
    if (rst) arm_stage_valid_reg <= 1'b0;
    else arm_stage_valid_reg <= arm_valid;
  end

  always @(posedge clk) begin
    arm_stage_peer_reg <= arm_peer;
    arm_stage_rto_reg  <= cfg_rto;
    arm_stage_near_reg <= (cfg_rto[23:NEAR_LSB] == {(24 - NEAR_LSB) {1'b0}});
  end

  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      arm_stage_onehot[p] = arm_stage_valid_reg && (arm_stage_peer_reg == p[PEER_W-1:0]);
    end
  end

  wire [TIME_W-1:0] arm_deadline = time_reg + {1'b0, arm_stage_rto_reg[TIME_W-2:0]};
  wire [LEVEL1_W-1:0] arm_level1_index = arm_deadline[LEVEL1_LSB+:LEVEL1_W];
  wire [LEVEL2_W-1:0] arm_level2_index = arm_deadline[LEVEL2_LSB+:LEVEL2_W];

  // Check pipeline: pick, read, compare, place
  reg [NUM_PEERS-1:0] check_reg;
  wire check_grant_valid;
  wire [PEER_W-1:0] check_grant_index;
  wire [NUM_PEERS-1:0] check_grant_onehot;

  reg read_valid_reg;
  reg [PEER_W-1:0] read_peer_reg;
  reg compare_valid_reg;
  reg [PEER_W-1:0] compare_peer_reg;
  reg [TIME_W-1:0] compare_deadline_reg;
  reg place_valid_reg;
  reg [PEER_W-1:0] place_peer_reg;
  reg place_due_reg;
  reg place_near_reg;
  reg [LEVEL1_W-1:0] place_level1_index_reg;
  reg [LEVEL2_W-1:0] place_level2_index_reg;

  reg [NUM_PEERS-1:0] armed_reg;
  reg [TIME_W-1:0] deadline_reg[0:NUM_PEERS-1];
  reg [NUM_PEERS-1:0] pending_reg;

  // Both levels are kept in flops, because every cycle reads and clears one slot while
  // the arm and the place stage each set a bit in any slot
  reg [NUM_PEERS-1:0] level1_reg[0:LEVEL1_SLOTS-1];
  reg [NUM_PEERS-1:0] level2_reg[0:LEVEL2_SLOTS-1];

  mr_rr_pick #(
      .N(NUM_PEERS),
      .INDEX_W(PEER_W)
  ) u_check_pick (
      .clk(clk),
      .rst(rst),
      .req(check_reg),
      .advance(1'b1),
      .grant_valid(check_grant_valid),
      .grant_index(check_grant_index),
      .grant_onehot(check_grant_onehot)
  );

  // Stop a check whose peer changes state after its read. Peers are compared directly,
  // because a decoded vector indexed by the stage's peer is too slow from the input ports.
  function automatic changes(input [PEER_W-1:0] peer);
    changes = (arm_valid && (arm_peer == peer)) || (disarm_valid && (disarm_peer == peer)) ||
        (arm_stage_valid_reg && (arm_stage_peer_reg == peer));
  endfunction

  wire place_live = place_valid_reg && !changes(place_peer_reg);
  wire expire = place_live && place_due_reg;
  wire put_back = place_live && !place_due_reg;
  wire put_level1 = put_back && place_near_reg;
  wire put_level2 = put_back && !place_near_reg;
  wire [NUM_PEERS-1:0] place_onehot = {{(NUM_PEERS - 1) {1'b0}}, 1'b1} << place_peer_reg;
  wire [NUM_PEERS-1:0] expire_onehot = expire ? place_onehot : {NUM_PEERS{1'b0}};
  wire read_live = read_valid_reg && armed_reg[read_peer_reg] && !changes(
      read_peer_reg
  ) && !(expire && (place_peer_reg == read_peer_reg));
  wire compare_live = compare_valid_reg && !changes(
      compare_peer_reg
  ) && !(expire && (place_peer_reg == compare_peer_reg));

  // Compare the deadline with the time
  wire [TIME_W-1:0] compare_diff = time_reg - compare_deadline_reg;
  wire compare_due = !compare_diff[TIME_W-1];
  wire compare_near = &compare_diff[TIME_W-1:NEAR_LSB];

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      compare_valid_reg <= 1'b0;
      place_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= check_grant_valid;
      compare_valid_reg <= read_live;
      place_valid_reg <= compare_live;
    end
  end

  always @(posedge clk) begin
    read_peer_reg <= check_grant_index;
    compare_peer_reg <= read_peer_reg;
    compare_deadline_reg <= deadline_reg[read_peer_reg];
    place_peer_reg <= compare_peer_reg;
    place_due_reg <= compare_due;
    place_near_reg <= compare_near;
    place_level1_index_reg <= compare_deadline_reg[LEVEL1_LSB+:LEVEL1_W];
    place_level2_index_reg <= compare_deadline_reg[LEVEL2_LSB+:LEVEL2_W];
  end

  // Peer state
  always @(posedge clk) begin
    if (rst) begin
      armed_reg <= {NUM_PEERS{1'b0}};
    end else begin
      // A disarm wins over the staged arm of the cycle before
      armed_reg <= (armed_reg | arm_stage_onehot) & ~disarm_onehot & ~expire_onehot;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (arm_stage_onehot[p]) deadline_reg[p] <= arm_deadline;
    end
  end

  // Slots
  reg [NUM_PEERS-1:0] level1_next[0:LEVEL1_SLOTS-1];
  reg [NUM_PEERS-1:0] level2_next[0:LEVEL2_SLOTS-1];

  always @(*) begin
    for (s = 0; s < LEVEL1_SLOTS; s = s + 1) begin
      level1_next[s] = level1_reg[s];
      if (step_edge && (level1_due_index == s[LEVEL1_W-1:0])) level1_next[s] = {NUM_PEERS{1'b0}};
      if (arm_stage_near_reg && (arm_level1_index == s[LEVEL1_W-1:0]))
        level1_next[s] = level1_next[s] | arm_stage_onehot;
      if (put_level1 && (place_level1_index_reg == s[LEVEL1_W-1:0]))
        level1_next[s] = level1_next[s] | place_onehot;
    end
  end

  always @(*) begin
    for (s = 0; s < LEVEL2_SLOTS; s = s + 1) begin
      level2_next[s] = level2_reg[s];
      if (level2_move && (level2_move_index == s[LEVEL2_W-1:0])) level2_next[s] = {NUM_PEERS{1'b0}};
      if (!arm_stage_near_reg && (arm_level2_index == s[LEVEL2_W-1:0]))
        level2_next[s] = level2_next[s] | arm_stage_onehot;
      if (put_level2 && (place_level2_index_reg == s[LEVEL2_W-1:0]))
        level2_next[s] = level2_next[s] | place_onehot;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < LEVEL1_SLOTS; s = s + 1) begin
      if (rst) level1_reg[s] <= {NUM_PEERS{1'b0}};
      else level1_reg[s] <= level1_next[s];
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < LEVEL2_SLOTS; s = s + 1) begin
      if (rst) level2_reg[s] <= {NUM_PEERS{1'b0}};
      else level2_reg[s] <= level2_next[s];
    end
  end

  // Collect the armed peers of the slots that come round
  wire [NUM_PEERS-1:0] level1_taken = step_edge ? level1_reg[level1_due_index] : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] level2_taken = level2_move ? level2_reg[level2_move_index] :
      {NUM_PEERS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      check_reg <= {NUM_PEERS{1'b0}};
    end else begin
      check_reg <= (check_reg & ~check_grant_onehot) | ((level1_taken | level2_taken) & armed_reg);
    end
  end

  // Pending expiries, one presented a cycle
  wire                 exp_free;
  wire                 pending_grant_valid;
  wire [   PEER_W-1:0] pending_grant_index;
  wire [NUM_PEERS-1:0] pending_grant_onehot;
  reg                  exp_valid_reg;
  reg  [   PEER_W-1:0] exp_peer_reg;

  mr_rr_pick #(
      .N(NUM_PEERS),
      .INDEX_W(PEER_W)
  ) u_pending_pick (
      .clk(clk),
      .rst(rst),
      .req(pending_reg & ~cancel_onehot),
      .advance(exp_free),
      .grant_valid(pending_grant_valid),
      .grant_index(pending_grant_index),
      .grant_onehot(pending_grant_onehot)
  );

  assign exp_free = !exp_valid_reg || m_exp_ready;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {NUM_PEERS{1'b0}};
    end else begin
      pending_reg <= (pending_reg & ~cancel_onehot & ~(exp_free ? pending_grant_onehot : {NUM_PEERS{1'b0}})) |
          expire_onehot;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      exp_valid_reg <= 1'b0;
    end else if (exp_free) begin
      exp_valid_reg <= pending_grant_valid;
    end
  end

  always @(posedge clk) begin
    if (exp_free) exp_peer_reg <= pending_grant_index;
  end

  assign m_exp_valid = exp_valid_reg;
  assign m_exp_peer  = exp_peer_reg;
  assign wheel_idle  = !(|armed_reg) && !arm_stage_valid_reg && !(|pending_reg) && !exp_valid_reg;

endmodule
