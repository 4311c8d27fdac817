// Reliability engine of one lane
module mr_reliability #(
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_rto,
    input wire [ 3:0] cfg_retry_limit,
    input wire [ 8:0] cfg_credit_max,
    input wire [15:0] cfg_credit_period,

    input wire                 peer_open_valid,
    input wire [          7:0] peer_open_index,
    input wire                 peer_down_valid,
    input wire [          7:0] peer_down_index,
    output wire                hw_down_valid,
    output wire [          7:0] hw_down_index,

    // Frame descriptors from the packer
    input  wire              s_frm_valid,
    output wire              s_frm_ready,
    input  wire [       7:0] s_frm_peer,
    input  wire [SLOT_W-1:0] s_frm_head_slot,
    input  wire [       6:0] s_frm_count,
    input  wire [       6:0] s_frm_resp_records,
    input  wire [       1:0] s_frm_epoch,
    input  wire              s_frm_flush,
    output wire [      23:0] s_frm_psn,

    output wire [NUM_PEERS-1:0] rel_window_open,
    output wire                 credit_ret_valid,
    output wire [          7:0] credit_ret_peer,
    output wire [          6:0] credit_ret_records,

    // Acknowledgment fields of every accepted frame
    input  wire        s_ack_valid,
    output wire        s_ack_ready,
    input  wire [ 7:0] s_ack_peer,
    input  wire [23:0] s_ack_psn,
    input  wire [63:0] s_ack_sack,
    input  wire        s_ack_throttle,
    input  wire [ 7:0] s_ack_nak,
    input  wire [23:0] s_ack_nak_psn,

    // RESP check: a RESP frame answers an open descriptor
    input  wire        s_rchk_valid,
    output wire        s_rchk_ready,
    input  wire [ 7:0] s_rchk_peer,
    input  wire [23:0] s_rchk_psn,
    output wire        rchk_rvalid,
    output wire        rchk_ok,

    // RESP frame landed with every B response
    input wire        land_done_valid,
    input wire [ 7:0] land_done_peer,
    input wire [23:0] land_done_psn,

    // Slot walks
    output wire              m_walk_valid,
    input  wire              m_walk_ready,
    output wire [SLOT_W-1:0] m_walk_slot,
    output wire [       6:0] m_walk_count,
    input  wire              s_walk_valid,
    output wire              s_walk_ready,
    input  wire [SLOT_W-1:0] s_walk_slot,
    input  wire              s_walk_last,

    // Done slots to commit
    output wire              m_done_valid,
    input  wire              m_done_ready,
    output wire [SLOT_W-1:0] m_done_slot,
    output wire [       7:0] m_done_status,

    // Retired requests by fence epoch
    output wire       retired_valid,
    output wire [1:0] retired_epoch,
    output wire [6:0] retired_count,

    output wire [NUM_PEERS-1:0] peer_answered_busy,
    output wire                 rel_idle,
    output wire                 cnt_bad_ack,
    output wire                 cnt_dup_resp,
    output wire                 cnt_stray_resp,
    output wire                 cnt_retransmit,
    output wire                 cnt_timeout
);
`include "mr_defs.vh"

endmodule
