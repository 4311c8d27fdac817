// RESP frame builder of one lane
module mr_resp_build #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10,
    parameter integer RESP_CREDIT = 32
) (
    input wire clk,
    input wire rst,

    input wire       peer_open_valid,
    input wire [7:0] peer_open_index,

    // Response descriptors and jobs from the responder
    input  wire              s_desc_valid,
    output wire              s_desc_ready,
    input  wire [       7:0] s_desc_src,
    input  wire              s_desc_dup,
    input  wire [       3:0] s_desc_opcode,
    input  wire [SLOT_W-1:0] s_desc_slot,
    input  wire [      15:0] s_desc_aseq,
    input  wire [      63:0] s_desc_raddr,
    input  wire [      12:0] s_desc_length,
    input  wire [      15:0] s_desc_rkey,
    input  wire              s_job_valid,
    output wire              s_job_ready,
    input  wire [       7:0] s_job_peer,
    input  wire [      23:0] s_job_psn,
    input  wire [       6:0] s_job_records,
    input  wire              s_job_dup,

    // Memory read client for GET data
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

    // RESP frames to the TX arbiter
    output wire              m_frame_valid,
    input  wire              m_frame_ready,
    output wire [       7:0] m_frame_peer,
    output wire [      23:0] m_frame_psn,
    output wire [       6:0] m_frame_records,
    output wire [      12:0] m_frame_bytes,
    output wire              m_body_valid,
    input  wire              m_body_ready,
    output wire [DATA_W-1:0] m_body_data,
    output wire              m_body_last,

    output wire [NUM_PEERS-1:0] peer_resp_busy,
    output wire                 resp_idle,
    output wire                 cnt_mem_error
);
`include "mr_defs.vh"

endmodule
