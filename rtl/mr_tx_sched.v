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
    input wire [PEER_W-1:0] abort_peer
);

  localparam integer DEF_W = 20;

  reg signed [DEF_W-1:0] deficit_reg[0:NUM_PEERS-1];
  reg [PEER_W-1:0] cur_reg;
  reg pick_valid_reg;
  reg [PEER_W-1:0] pick_peer_reg;
  reg pick_flush_reg;
  reg pick_visit_reg;

  wire [NUM_PEERS-1:0] eligible = nonempty & peer_up & rel_window_open & ~form_hold &
                                  (full | expired | {NUM_PEERS{fence_waiting}});
  wire [NUM_PEERS-1:0] flushable = nonempty & ~peer_up;

  // Find the lowest flushable peer
  reg [PEER_W-1:0] flush_peer;
  integer i;
  always @* begin
    flush_peer = {PEER_W{1'b0}};
    for (i = NUM_PEERS - 1; i >= 0; i = i - 1) begin
      if (flushable[i]) flush_peer = i[PEER_W-1:0];
    end
  end

  // Find the next eligible peer after the current one, the current one last
  reg [PEER_W-1:0] next_peer;
  reg [PEER_W-1:0] step;
  always @* begin
    next_peer = cur_reg;
    for (i = NUM_PEERS; i >= 1; i = i - 1) begin
      step = cur_reg + i[PEER_W-1:0];
      if (eligible[step]) next_peer = step;
    end
  end

  wire cur_keeps = eligible[cur_reg] && (deficit_reg[cur_reg] > 0);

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
    end else if (cur_keeps) begin
      pick_valid_reg <= 1'b1;
      pick_flush_reg <= 1'b0;
      pick_visit_reg <= 1'b0;
      pick_peer_reg  <= cur_reg;
    end else begin
      pick_valid_reg <= |eligible;
      pick_flush_reg <= 1'b0;
      pick_visit_reg <= 1'b1;
      pick_peer_reg  <= next_peer;
    end
  end

  assign pick_valid = pick_valid_reg;
  assign pick_peer  = pick_peer_reg;
  assign pick_flush = pick_flush_reg;

  // Deficit counters
  wire signed [DEF_W-1:0] quantum = {{(DEF_W - 16) {1'b0}}, cfg_drr_quantum};
  integer p;
  always @(posedge clk) begin
    if (rst) begin
      cur_reg <= {PEER_W{1'b0}};
    end else if (pick_take && pick_visit_reg) begin
      cur_reg <= pick_peer_reg;
    end

    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst || (peer_open_valid && peer_open_index == p[PEER_W-1:0])) begin
        deficit_reg[p] <= {DEF_W{1'b0}};
      end else if (abort_valid && abort_peer == p[PEER_W-1:0]) begin
        deficit_reg[p] <= {DEF_W{1'b0}};
      end else if (close_valid && close_peer == p[PEER_W-1:0]) begin
        deficit_reg[p] <= deficit_reg[p] - $signed({{(DEF_W - 13) {1'b0}}, close_bytes});
      end else if (pick_take && pick_visit_reg && pick_peer_reg == p[PEER_W-1:0]) begin
        // Keep no credit from an earlier visit beyond one quantum
        if (deficit_reg[p] > 0) deficit_reg[p] <= quantum;
        else deficit_reg[p] <= deficit_reg[p] + quantum;
      end else if (!nonempty[p]) begin
        deficit_reg[p] <= {DEF_W{1'b0}};
      end
    end
  end

endmodule
