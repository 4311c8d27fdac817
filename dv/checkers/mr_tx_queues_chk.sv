// Packer queue checks
module mr_tx_queues_chk #(
    parameter int SLOT_W = 10,
    parameter int SLOT_COPIES = 10
) (
    input logic clk,
    input logic rst,
    input logic app_valid,
    input logic [SLOT_W-1:0] a_slot,
    input logic [SLOT_COPIES*SLOT_W-1:0] slot_copies
);

  // Every copy of the head slot equals the append FIFO head while it is valid
  for (genvar c = 0; c < SLOT_COPIES; c++) begin : g_copy
    a_slot_copy :
    assert property (@(posedge clk) disable iff (rst)
        app_valid |-> slot_copies[c*SLOT_W+:SLOT_W] == a_slot);
  end

endmodule

bind mr_tx_queues mr_tx_queues_chk #(
    .SLOT_W(SLOT_W),
    .SLOT_COPIES(SLOT_COPIES)
) u_tx_queues_chk (
    .clk(clk),
    .rst(rst),
    .app_valid(app_valid),
    .a_slot(a_slot),
    .slot_copies(slot_copies)
);
