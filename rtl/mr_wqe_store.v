// WQE image, banked by slot
module mr_wqe_store #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [3:0] cfg_sq_size_log2,

    // Write from the fetcher
    input wire                  img_wr_valid,
    input wire [    SLOT_W-1:0] img_wr_slot,
    input wire [    DATA_W-1:0] img_wr_data,
    input wire [DATA_W/256-1:0] img_wr_block_en,

    // Read port 0: four blocks from the slot (formation)
    input  wire              s_rd0_valid,
    output wire              s_rd0_ready,
    input  wire [SLOT_W-1:0] s_rd0_slot,
    output wire              rd0_rvalid,
    output wire [    1023:0] rd0_rdata,

    // Read port 1: header block only (response landing)
    input  wire              s_rd1_valid,
    output wire              s_rd1_ready,
    input  wire [SLOT_W-1:0] s_rd1_slot,
    output wire              rd1_rvalid,
    output wire [     255:0] rd1_rdata
);
`include "mr_defs.vh"

endmodule
