// Responder: executes REQ frames of one lane
module mr_responder #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Accepted REQ frames
    input  wire              s_req_valid,
    output wire              s_req_ready,
    input  wire [       7:0] s_req_src,
    input  wire [      23:0] s_req_psn,
    input  wire [       6:0] s_req_records,
    input  wire [      12:0] s_req_bytes,
    input  wire              s_req_dup,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,
    input  wire              s_req_body_last,

    // Memory write client for PUT data
    output wire                m_wr_awvalid,
    input  wire                m_wr_awready,
    output wire [        63:0] m_wr_awaddr,
    output wire [         7:0] m_wr_awlen,
    output wire [         7:0] m_wr_awid,
    output wire                m_wr_wvalid,
    input  wire                m_wr_wready,
    output wire [  DATA_W-1:0] m_wr_wdata,
    output wire [DATA_W/8-1:0] m_wr_wstrb,
    output wire                m_wr_wlast,
    input  wire                m_wr_bvalid,
    output wire                m_wr_bready,
    input  wire [         7:0] m_wr_bid,
    input  wire [         1:0] m_wr_bresp,

    // Frame completion
    output wire        cmp_valid,
    output wire [ 7:0] cmp_src,
    output wire [23:0] cmp_psn,
    output wire        ack_req_valid,
    output wire [ 7:0] ack_req_peer,

    // Response descriptors, then the RESP job at completion
    output wire              m_desc_valid,
    input  wire              m_desc_ready,
    output wire [       7:0] m_desc_src,
    output wire              m_desc_dup,
    output wire [       3:0] m_desc_opcode,
    output wire [SLOT_W-1:0] m_desc_slot,
    output wire [      15:0] m_desc_aseq,
    output wire [      63:0] m_desc_raddr,
    output wire [      12:0] m_desc_length,
    output wire [      15:0] m_desc_rkey,
    output wire              m_job_valid,
    input  wire              m_job_ready,
    output wire [       7:0] m_job_peer,
    output wire [      23:0] m_job_psn,
    output wire [       6:0] m_job_records,
    output wire              m_job_dup,

    output wire responder_idle,
    output wire cnt_dup_no_space,
    output wire cnt_mem_error
);
`include "mr_defs.vh"

endmodule
