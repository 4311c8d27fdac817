// TX scheduler checks
module mr_tx_sched_chk #(
    parameter int NUM_PEERS = 32,
    parameter int PEER_W = 5,
    parameter int DEF_W = 20
) (
    input logic clk,
    input logic rst,
    input logic [15:0] cfg_drr_quantum,
    input logic [NUM_PEERS-1:0] nonempty,
    input logic peer_open_valid,
    input logic [PEER_W-1:0] peer_open_index,
    input logic abort_valid,
    input logic abort_room,
    input logic [PEER_W-1:0] abort_peer,
    input logic signed [DEF_W-1:0] deficit_reg[NUM_PEERS],
    input logic [NUM_PEERS-1:0] blocked_reg
);

  // Largest deficit since reset: the larger of 64 bytes and every quantum set since, 0 as 1
  int deficit_most;
  always @(posedge clk) begin
    if (rst) deficit_most <= (cfg_drr_quantum > 64) ? int'(cfg_drr_quantum) : 64;
    else if (int'(cfg_drr_quantum) > deficit_most) deficit_most <= int'(cfg_drr_quantum);
  end

  // Note each abort other than for buffer room, with the deficit of its peer
  logic blocked_seen;
  logic [PEER_W-1:0] blocked_peer;
  logic signed [DEF_W-1:0] blocked_deficit;
  always @(posedge clk) begin
    blocked_seen <= !rst && abort_valid && !abort_room && nonempty[abort_peer] &&
        !(peer_open_valid && peer_open_index == abort_peer);
    blocked_peer <= abort_peer;
    blocked_deficit <= deficit_reg[abort_peer];
  end

  // Every deficit stays between -5,119 bytes and the largest quantum or 64 bytes
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_range
    a_deficit_range :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        int'(deficit_reg[p]) >= -5119 && int'(deficit_reg[p]) <= deficit_most)
    else $error("sched: peer %0d deficit %0d outside -5119 to %0d", p, $sampled(deficit_reg[p]),
                $sampled(deficit_most));
  end

  // A destination that formation cannot serve yet keeps its deficit
  a_blocked_keeps :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      blocked_seen |-> deficit_reg[blocked_peer] == blocked_deficit)
  else $error("sched: peer %0d blocked with deficit %0d, now %0d", $sampled(blocked_peer),
              $sampled(blocked_deficit), $sampled(deficit_reg[blocked_peer]));

  // A blocked destination stays in credit, because rounds leave it out
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_blocked_credit
    a_blocked_credit :
    assert property (@(posedge clk) disable iff (rst) blocked_reg[p] |-> deficit_reg[p] > 0)
    else $error("sched: peer %0d blocked with deficit %0d", p, $sampled(deficit_reg[p]));
  end

endmodule

bind mr_tx_sched mr_tx_sched_chk #(
    .NUM_PEERS(NUM_PEERS),
    .PEER_W(PEER_W),
    .DEF_W(DEF_W)
) u_tx_sched_chk (
    .clk(clk),
    .rst(rst),
    .cfg_drr_quantum(cfg_drr_quantum),
    .nonempty(nonempty),
    .peer_open_valid(peer_open_valid),
    .peer_open_index(peer_open_index),
    .abort_valid(abort_valid),
    .abort_room(abort_room),
    .abort_peer(abort_peer),
    .deficit_reg(deficit_reg),
    .blocked_reg(blocked_reg)
);
