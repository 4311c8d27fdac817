// Submission ring fetcher
module mr_sq_fetch #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [63:0] cfg_sq_base,
    input wire [ 3:0] cfg_sq_size_log2,
    input wire [15:0] sq_tail,
    input wire [15:0] sq_head,
    input wire        sq_ring_reset,

    // Memory read client
    output wire              m_rd_arvalid,
    input  wire              m_rd_arready,
    output wire [      63:0] m_rd_araddr,
    output wire [       7:0] m_rd_arlen,
    output wire [       7:0] m_rd_arid,
    input  wire              m_rd_rvalid,
    output wire              m_rd_rready,
    input  wire [DATA_W-1:0] m_rd_rdata,
    input  wire [       7:0] m_rd_rid,
    input  wire              m_rd_rlast,
    input  wire [       1:0] m_rd_rresp,

    // WQE image write
    output wire                  img_wr_valid,
    output wire [    SLOT_W-1:0] img_wr_slot,
    output wire [    DATA_W-1:0] img_wr_data,
    output wire [DATA_W/256-1:0] img_wr_block_en,

    // Headers to the decoder
    output wire              m_wqe_valid,
    input  wire              m_wqe_ready,
    output wire [SLOT_W-1:0] m_wqe_slot,
    output wire [     255:0] m_wqe_header,

    output wire fetch_idle
);
`include "mr_defs.vh"

endmodule
