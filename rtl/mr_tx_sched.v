// TX scheduler: peer eligibility and deficit round robin
module mr_tx_sched #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5
) (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_drr_quantum,

    input wire [NUM_PEERS-1:0] nonempty,
    input wire [NUM_PEERS-1:0] full,
    input wire [NUM_PEERS-1:0] expired,
    input wire [NUM_PEERS-1:0] peer_up,
    input wire [NUM_PEERS-1:0] rel_window_open,
    input wire [NUM_PEERS-1:0] form_hold,
    input wire                 fence_waiting,

    input wire              peer_open_valid,
    input wire [PEER_W-1:0] peer_open_index,

    output wire              pick_valid,
    output wire [PEER_W-1:0] pick_peer,
    output wire              pick_flush,
    input  wire              pick_take,

    // Frame results of the picked peer
    input wire              close_valid,
    input wire [PEER_W-1:0] close_peer,
    input wire [      12:0] close_bytes,
    input wire              abort_valid,
    input wire              abort_room,
    input wire [PEER_W-1:0] abort_peer
);

  localparam integer DEF_W = 20;

  // Double the round's addition after a round that leaves no ready peer in credit, up to
  // this many bytes, so a small quantum does not idle the packer for thousands of cycles
  localparam integer ROUND_CAP = 64;

  reg signed [DEF_W-1:0] deficit_reg[0:NUM_PEERS-1];
  reg [PEER_W-1:0] cur_reg;
  reg turn_reg;
  reg [NUM_PEERS-1:0] blocked_reg;
  reg [DEF_W-1:0] round_add_reg;
  reg pick_valid_reg;
  reg [PEER_W-1:0] pick_peer_reg;
  reg pick_flush_reg;
  reg pick_visit_reg;

  wire [NUM_PEERS-1:0] ready = nonempty & peer_up & rel_window_open &
                               (full | expired | {NUM_PEERS{fence_waiting}});
  wire [NUM_PEERS-1:0] eligible = ready & ~form_hold;
  wire [NUM_PEERS-1:0] flushable = nonempty & ~peer_up;

  reg [NUM_PEERS-1:0] credit;
  integer i;
  always @* begin
    for (i = 0; i < NUM_PEERS; i = i + 1) credit[i] = (deficit_reg[i] > 0);
  end

  // Find the lowest flushable peer
  reg [PEER_W-1:0] flush_peer;
  always @* begin
    flush_peer = {PEER_W{1'b0}};
    for (i = NUM_PEERS - 1; i >= 0; i = i - 1) begin
      if (flushable[i]) flush_peer = i[PEER_W-1:0];
    end
  end

  // Find the next eligible peer in credit after the current one, the current one last
  wire [NUM_PEERS-1:0] startable = eligible & credit;
  reg [PEER_W-1:0] next_peer;
  reg [PEER_W-1:0] step;
  always @* begin
    next_peer = cur_reg;
    for (i = NUM_PEERS; i >= 1; i = i - 1) begin
      step = cur_reg + i[PEER_W-1:0];
      if (startable[step]) next_peer = step;
    end
  end

  // The current peer keeps its turn while it is ready and in credit, and waits out its own
  // frame in formation or before the push. An abort for anything but buffer room ends the
  // turn. A new round starts only when no ready peer has credit left, leaving out blocked
  // peers.
  wire cur_turn = turn_reg && ready[cur_reg] && credit[cur_reg];
  wire [NUM_PEERS-1:0] round_ready = ready & ~blocked_reg;
  wire round = !(|flushable) && !cur_turn && !(|(round_ready & credit)) && (|round_ready);

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
      pick_flush_reg <= 1'b0;
      pick_visit_reg <= 1'b0;
      pick_peer_reg  <= {PEER_W{1'b0}};
    end else if (|flushable) begin
      pick_valid_reg <= 1'b1;
      pick_flush_reg <= 1'b1;
      pick_visit_reg <= 1'b0;
      pick_peer_reg  <= flush_peer;
    end else if (cur_turn) begin
      pick_valid_reg <= eligible[cur_reg];
      pick_flush_reg <= 1'b0;
      pick_visit_reg <= 1'b0;
      pick_peer_reg  <= cur_reg;
    end else begin
      pick_valid_reg <= |startable;
      pick_flush_reg <= 1'b0;
      pick_visit_reg <= 1'b1;
      pick_peer_reg  <= next_peer;
    end
  end

  assign pick_valid = pick_valid_reg;
  assign pick_peer  = pick_peer_reg;
  assign pick_flush = pick_flush_reg;

  // Turn and round state
  wire [DEF_W-1:0] quantum = (cfg_drr_quantum == 16'd0) ? {{(DEF_W - 1) {1'b0}}, 1'b1} :
                                                          {{(DEF_W - 16) {1'b0}}, cfg_drr_quantum};
  wire [DEF_W-1:0] round_twice = {round_add_reg[DEF_W-2:0], 1'b0};
  wire round_grow = round_add_reg < ROUND_CAP[DEF_W-1:0];
  wire round_full = round_twice >= ROUND_CAP[DEF_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      cur_reg <= {PEER_W{1'b0}};
      turn_reg <= 1'b0;
      round_add_reg <= {{(DEF_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (pick_take && pick_visit_reg) begin
        cur_reg  <= pick_peer_reg;
        turn_reg <= 1'b1;
      end else if (!cur_turn || (abort_valid && !abort_room && abort_peer == cur_reg)) begin
        turn_reg <= 1'b0;
      end

      if (!round) round_add_reg <= quantum;
      else if (round_grow) round_add_reg <= round_full ? ROUND_CAP[DEF_W-1:0] : round_twice;
    end
  end

  // Deficit counters
  integer p;
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst || (peer_open_valid && peer_open_index == p[PEER_W-1:0])) begin
        deficit_reg[p] <= {DEF_W{1'b0}};
      end else if (close_valid && close_peer == p[PEER_W-1:0]) begin
        deficit_reg[p] <= deficit_reg[p] - $signed({{(DEF_W - 13) {1'b0}}, close_bytes});
      end else if (round && round_ready[p]) begin
        deficit_reg[p] <= deficit_reg[p] + $signed(round_add_reg);
      end else if (!nonempty[p]) begin
        // An idle peer holds one quantum, so it is picked as soon as it is ready
        deficit_reg[p] <= $signed(quantum);
      end

      // Block a peer at an abort for anything but buffer room (a request of a later epoch
      // first, or no response credit). It keeps its deficit and is still picked in its order,
      // but it stays out of rounds until it forms a frame, because its credit would otherwise
      // hold off a round that the peers it waits for may need.
      if (rst || (peer_open_valid && peer_open_index == p[PEER_W-1:0]) || !nonempty[p] ||
          (close_valid && close_peer == p[PEER_W-1:0])) begin
        blocked_reg[p] <= 1'b0;
      end else if (abort_valid && abort_peer == p[PEER_W-1:0]) begin
        blocked_reg[p] <= !abort_room;
      end
    end
  end

endmodule
