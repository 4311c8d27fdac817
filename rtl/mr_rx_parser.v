// Store-and-forward RX parser of one lane
module mr_rx_parser #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer NUM_PORTS = 1,
    parameter integer LANE = 0,
    parameter integer RX_BUF_BYTES = 16384
) (
    input wire clk,
    input wire rst,

    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,
    input wire [15:0] cfg_rx_throttle,

    input wire [  NUM_PEERS-1:0] peer_up,
    input wire [8*NUM_PEERS-1:0] peer_epoch,

    // MAC stream
    input  wire [  DATA_W-1:0] s_axis_rx_tdata,
    input  wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input  wire                s_axis_rx_tvalid,
    output wire                s_axis_rx_tready,
    input  wire                s_axis_rx_tlast,
    input  wire                s_axis_rx_tuser,

    // REQ window classification
    output wire        m_cls_valid,
    input  wire        m_cls_ready,
    output wire [ 7:0] m_cls_src,
    output wire [23:0] m_cls_psn,
    input  wire        cls_rvalid,
    input  wire [ 1:0] cls_result,

    // RESP check against the descriptor ring
    output wire        m_rchk_valid,
    input  wire        m_rchk_ready,
    output wire [ 7:0] m_rchk_peer,
    output wire [23:0] m_rchk_psn,
    input  wire        rchk_rvalid,
    input  wire        rchk_ok,

    // Acknowledgment fields of every accepted frame
    output wire        m_ack_valid,
    input  wire        m_ack_ready,
    output wire [ 7:0] m_ack_peer,
    output wire [23:0] m_ack_psn,
    output wire [63:0] m_ack_sack,
    output wire        m_ack_throttle,
    output wire [ 7:0] m_ack_nak,
    output wire [23:0] m_ack_nak_psn,

    // Accepted REQ frames to the responder
    output wire              m_req_valid,
    input  wire              m_req_ready,
    output wire [       7:0] m_req_src,
    output wire [      23:0] m_req_psn,
    output wire [       6:0] m_req_records,
    output wire [      12:0] m_req_bytes,
    output wire              m_req_dup,
    output wire              m_req_body_valid,
    input  wire              m_req_body_ready,
    output wire [DATA_W-1:0] m_req_body_data,
    output wire              m_req_body_last,

    // Accepted RESP frames to the landing unit
    output wire              m_resp_valid,
    input  wire              m_resp_ready,
    output wire [       7:0] m_resp_src,
    output wire [      23:0] m_resp_psn,
    output wire [       6:0] m_resp_records,
    output wire [      12:0] m_resp_bytes,
    output wire              m_resp_body_valid,
    input  wire              m_resp_body_ready,
    output wire [DATA_W-1:0] m_resp_body_data,
    output wire              m_resp_body_last,

    output wire        throttle,
    output wire        rx_idle,
    output wire [31:0] cnt_inc
);
`include "mr_defs.vh"

endmodule
