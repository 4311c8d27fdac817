// WQE decoder and validator
module mr_wqe_decode #(
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [         12:0] cfg_mtu,
    input wire [NUM_PEERS-1:0] peer_up,

    input  wire              s_wqe_valid,
    output wire              s_wqe_ready,
    input  wire [SLOT_W-1:0] s_wqe_slot,
    input  wire [     255:0] s_wqe_header,

    output wire              m_dec_valid,
    input  wire              m_dec_ready,
    output wire [SLOT_W-1:0] m_dec_slot,
    output wire [       3:0] m_dec_opcode,
    output wire              m_dec_fence,
    output wire [       2:0] m_dec_blocks,
    output wire [       7:0] m_dec_dest,
    output wire [      12:0] m_dec_length,
    output wire [       7:0] m_dec_status,

    output wire cnt_wqe_error
);
`include "mr_defs.vh"

endmodule
