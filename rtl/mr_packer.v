// Packer and TX scheduler of one lane
module mr_packer #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10,
    parameter integer RD_TAGS = 64,
    parameter integer RESP_CREDIT = 32,
    parameter integer PAYLOAD_BYTES = 16384
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [12:0] cfg_mtu,
    input wire [15:0] cfg_hold,
    input wire [15:0] cfg_drr_quantum,

    input wire [NUM_PEERS-1:0] peer_up,
    input wire                 peer_open_valid,
    input wire [          7:0] peer_open_index,
    input wire                 peer_down_valid,
    input wire [          7:0] peer_down_index,

    // Dispatch from the issue window
    input  wire              s_app_valid,
    output wire              s_app_ready,
    input  wire [SLOT_W-1:0] s_app_slot,
    input  wire [       7:0] s_app_peer,
    input  wire [       3:0] s_app_opcode,
    input  wire [      12:0] s_app_length,
    input  wire [       1:0] s_app_epoch,
    input  wire [      15:0] s_app_aseq,

    // Fence epochs
    input  wire [1:0] epoch_cur,
    input  wire       form_next_ok,
    input  wire       fence_waiting,
    output wire       formed_valid,
    output wire [1:0] formed_epoch,
    output wire [6:0] formed_count,

    // Frame descriptors to reliability
    output wire              m_frm_valid,
    input  wire              m_frm_ready,
    output wire [       7:0] m_frm_peer,
    output wire [SLOT_W-1:0] m_frm_head_slot,
    output wire [       6:0] m_frm_count,
    output wire [       6:0] m_frm_resp_records,
    output wire [       1:0] m_frm_epoch,
    output wire              m_frm_flush,
    input  wire [      23:0] m_frm_psn,

    input wire [NUM_PEERS-1:0] rel_window_open,
    input wire                 credit_ret_valid,
    input wire [          7:0] credit_ret_peer,
    input wire [          6:0] credit_ret_records,

    // Slot walks for reliability (second next-slot copy)
    input  wire              s_walk_valid,
    output wire              s_walk_ready,
    input  wire [SLOT_W-1:0] s_walk_slot,
    input  wire [       6:0] s_walk_count,
    output wire              m_walk_valid,
    input  wire              m_walk_ready,
    output wire [SLOT_W-1:0] m_walk_slot,
    output wire              m_walk_last,

    // WQE image read port 0
    output wire              m_img_valid,
    input  wire              m_img_ready,
    output wire [SLOT_W-1:0] m_img_slot,
    input  wire              img_rvalid,
    input  wire [    1023:0] img_rdata,

    // Payload read client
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

    // REQ frames to the TX arbiter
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

    output wire [NUM_PEERS-1:0] peer_tx_busy,
    output wire                 packer_idle,
    output wire                 cnt_mem_error
);
`include "mr_defs.vh"

endmodule
