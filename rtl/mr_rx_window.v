// Per-source receive window
module mr_rx_window #(
    parameter integer NUM_PEERS = 32
) (
    input wire clk,
    input wire rst,

    input wire       peer_open_valid,
    input wire [7:0] peer_open_index,

    // Classification of a committed REQ frame
    input  wire        s_cls_valid,
    output wire        s_cls_ready,
    input  wire [ 7:0] s_cls_src,
    input  wire [23:0] s_cls_psn,
    output wire        cls_rvalid,
    output wire [ 1:0] cls_result,

    // Frame completion from the responder
    input wire        cmp_valid,
    input wire [ 7:0] cmp_src,
    input wire [23:0] cmp_psn,

    // Acknowledgment state for the TX header
    input  wire [ 7:0] ack_rd_peer,
    output wire [23:0] ack_rd_psn,
    output wire [63:0] ack_rd_sack,

    output wire [NUM_PEERS-1:0] src_busy
);
`include "mr_defs.vh"

localparam [1:0] MR_CLS_ACCEPT = 2'd0;
localparam [1:0] MR_CLS_EXECUTING = 2'd1;
localparam [1:0] MR_CLS_DUPLICATE = 2'd2;
localparam [1:0] MR_CLS_OUT_OF_WINDOW = 2'd3;

endmodule
