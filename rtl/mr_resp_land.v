// Landing of RESP data at the requester
module mr_resp_land #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Accepted RESP frames
    input  wire              s_resp_valid,
    output wire              s_resp_ready,
    input  wire [       7:0] s_resp_src,
    input  wire [      23:0] s_resp_psn,
    input  wire [       6:0] s_resp_records,
    input  wire [      12:0] s_resp_bytes,
    input  wire              s_resp_body_valid,
    output wire              s_resp_body_ready,
    input  wire [DATA_W-1:0] s_resp_body_data,
    input  wire              s_resp_body_last,

    // WQE image read port 1
    output wire              m_img_valid,
    input  wire              m_img_ready,
    output wire [SLOT_W-1:0] m_img_slot,
    input  wire              img_rvalid,
    input  wire [     255:0] img_rdata,

    // Memory write client for GET data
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

    // Frame landed
    output wire        land_done_valid,
    output wire [ 7:0] land_done_peer,
    output wire [23:0] land_done_psn,

    // Atomic results
    output wire        result_valid,
    output wire [ 4:0] result_index,
    output wire [63:0] result_value,

    output wire land_idle,
    output wire cnt_mem_error
);
`include "mr_defs.vh"

endmodule
