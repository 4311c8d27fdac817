// In-order completion commit
module mr_commit #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [63:0] cfg_cq_base,
    input wire [ 3:0] cfg_cq_size_log2,
    input wire [ 3:0] cfg_sq_size_log2,
    input wire [15:0] cq_head,
    input wire        sq_ring_reset,
    input wire        cq_ring_reset,
    input wire [15:0] cfg_irq_count,
    input wire [15:0] cfg_irq_time,

    // Every accepted WQE
    input wire              trk_valid,
    input wire [SLOT_W-1:0] trk_slot,
    input wire [       3:0] trk_opcode,
    input wire [       2:0] trk_blocks,
    input wire              trk_done,
    input wire [       7:0] trk_status,

    // Slots done by the retire walk
    input  wire              s_done_valid,
    output wire              s_done_ready,
    input  wire [SLOT_W-1:0] s_done_slot,
    input  wire [       7:0] s_done_status,

    // Atomic results by sequence mod 32
    input wire        result_valid,
    input wire [ 4:0] result_index,
    input wire [63:0] result_value,

    // Memory write client for CQEs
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

    output wire [15:0] sq_head,
    output wire [15:0] cq_tail,
    output wire        irq_event,
    output wire        atomic_commit,
    output wire        cnt_cq_full_stall,
    output wire        commit_idle
);
`include "mr_defs.vh"

endmodule
