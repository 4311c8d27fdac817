// Issue window: tracking, fence epochs, dispatch
module mr_issue_window #(
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Decoded WQEs
    input  wire              s_dec_valid,
    output wire              s_dec_ready,
    input  wire [SLOT_W-1:0] s_dec_slot,
    input  wire [       3:0] s_dec_opcode,
    input  wire              s_dec_fence,
    input  wire [       2:0] s_dec_blocks,
    input  wire [       7:0] s_dec_dest,
    input  wire [      12:0] s_dec_length,
    input  wire [       7:0] s_dec_status,

    // Every accepted WQE, to commit
    output wire              trk_valid,
    output wire [SLOT_W-1:0] trk_slot,
    output wire [       3:0] trk_opcode,
    output wire [       2:0] trk_blocks,
    output wire              trk_done,
    output wire [       7:0] trk_status,

    // Dispatch to the lane queues
    output wire              m_app_valid,
    input  wire              m_app_ready,
    output wire [SLOT_W-1:0] m_app_slot,
    output wire [       7:0] m_app_peer,
    output wire [       3:0] m_app_opcode,
    output wire [      12:0] m_app_length,
    output wire [       1:0] m_app_epoch,
    output wire [      15:0] m_app_aseq,

    // Fence epochs
    output wire [1:0] epoch_cur,
    output wire       form_next_ok,
    output wire       fence_waiting,
    input  wire       formed_valid,
    input  wire [1:0] formed_epoch,
    input  wire [6:0] formed_count,
    input  wire       retired_valid,
    input  wire [1:0] retired_epoch,
    input  wire [6:0] retired_count,

    // Atomic sequence gate
    input wire atomic_commit,

    output wire window_idle
);
`include "mr_defs.vh"

endmodule
