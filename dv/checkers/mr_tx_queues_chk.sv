// Packer queue checks
module mr_tx_queues_chk #(
    parameter int SLOT_W = 10,
    parameter int SLOT_COPIES = 10,
    parameter int CNT_W = 11,
    parameter int NUM_PEERS = 32
) (
    input logic clk,
    input logic rst,
    input logic app_valid,
    input logic [SLOT_W-1:0] a_slot,
    input logic [SLOT_COPIES*SLOT_W-1:0] slot_copies,
    input logic s_app_valid,
    input logic s_app_ready,
    input logic [CNT_W-1:0] open_wait_reg,
    input logic [CNT_W-1:0] limit,
    input logic flip,
    input logic scan_open_reg,
    input logic [2:0] app_count,
    input logic [NUM_PEERS-1:0] open_reg,
    input logic [CNT_W-1:0] count_reg[NUM_PEERS]
);

  logic [CNT_W-1:0] open_wait_sum;

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  always_comb begin
    open_wait_sum = CNT_W'(app_count);
    for (int p = 0; p < NUM_PEERS; p++) if (open_reg[p]) open_wait_sum += count_reg[p];
  end

  // The bound counts the append FIFO and the queues of open destinations
  a_open_wait :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) open_wait_reg == open_wait_sum)
  else $error("queues: %0d open slots counted, %0d queued", $sampled(open_wait_reg),
              $sampled(open_wait_sum));

  // Only a destination that opens takes the count past the bound
  a_dispatch_bound :
  assert property (@(posedge clk) disable iff (rst || settled <= 1)
      open_wait_reg >= limit && !(flip && scan_open_reg) |=> open_wait_reg <= $past(open_wait_reg))
  else $error("queues: %0d slots wait for open destinations", $sampled(open_wait_reg));

  a_app_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      s_app_valid && s_app_ready |-> open_wait_reg < limit);

  // Every copy of the head slot equals the append FIFO head while it is valid
  for (genvar c = 0; c < SLOT_COPIES; c++) begin : g_copy
    a_slot_copy :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        app_valid |-> slot_copies[c*SLOT_W+:SLOT_W] == a_slot);
  end

endmodule

bind mr_tx_queues mr_tx_queues_chk #(
    .SLOT_W(SLOT_W),
    .SLOT_COPIES(SLOT_COPIES),
    .CNT_W(CNT_W),
    .NUM_PEERS(NUM_PEERS)
) u_tx_queues_chk (
    .clk(clk),
    .rst(rst),
    .app_valid(app_valid),
    .a_slot(a_slot),
    .slot_copies(slot_copies),
    .s_app_valid(s_app_valid),
    .s_app_ready(s_app_ready),
    .open_wait_reg(open_wait_reg),
    .limit(QUEUE_LIMIT[CNT_W-1:0]),
    .flip(flip),
    .scan_open_reg(scan_open_reg),
    .app_count(app_count),
    .open_reg(open_reg),
    .count_reg(count_reg)
);
