// TX arbiter and frame header builder of one lane
module mr_tx_arb #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32
) (
    input wire clk,
    input wire rst,

    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,

    input  wire [8*NUM_PEERS-1:0] peer_epoch,
    output wire [            7:0] peer_addr_index,
    input  wire [           47:0] peer_addr_mac,
    input  wire [           31:0] peer_addr_ip,

    // ACK requests from the responder
    input wire       ack_req_valid,
    input wire [7:0] ack_req_peer,

    // Acknowledgment state of the receive window
    output wire [ 7:0] ack_rd_peer,
    input  wire [23:0] ack_rd_psn,
    input  wire [63:0] ack_rd_sack,
    input  wire        throttle,

    // RESP frames
    input  wire              s_resp_valid,
    output wire              s_resp_ready,
    input  wire [       7:0] s_resp_peer,
    input  wire [      23:0] s_resp_psn,
    input  wire [       6:0] s_resp_records,
    input  wire [      12:0] s_resp_bytes,
    input  wire              s_resp_body_valid,
    output wire              s_resp_body_ready,
    input  wire [DATA_W-1:0] s_resp_body_data,
    input  wire              s_resp_body_last,

    // REQ frames
    input  wire              s_req_valid,
    output wire              s_req_ready,
    input  wire [       7:0] s_req_peer,
    input  wire [      23:0] s_req_psn,
    input  wire [       6:0] s_req_records,
    input  wire [      12:0] s_req_bytes,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,
    input  wire              s_req_body_last,

    // MAC stream
    output wire [  DATA_W-1:0] m_axis_tx_tdata,
    output wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire                m_axis_tx_tvalid,
    input  wire                m_axis_tx_tready,
    output wire                m_axis_tx_tlast,

    output wire tx_idle,
    output wire cnt_tx_req,
    output wire cnt_tx_resp,
    output wire cnt_tx_ack
);
`include "mr_defs.vh"

endmodule
