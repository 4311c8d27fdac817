// WQE decoder and validator
module mr_wqe_decode #(
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Only the checked header fields and the MTU above bit 3 are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         12:0] cfg_mtu,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_PEERS-1:0] peer_up,

    input  wire              s_wqe_valid,
    output wire              s_wqe_ready,
    input  wire [SLOT_W-1:0] s_wqe_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     255:0] s_wqe_header,
    /* verilator lint_on UNUSEDSIGNAL */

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

  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam [8:0] PEER_LIMIT = NUM_PEERS[8:0];
  localparam [15:0] MAX_LENGTH = 16'd4096;
  localparam [15:0] MAX_INLINE = 16'd96;
  localparam [15:0] ATOMIC_LENGTH = 16'd8;
  localparam [12:0] ATOMIC_PADDED = 13'd16;

  // Header fields
  wire [ 3:0] opcode = s_wqe_header[MR_WQE_OPCODE_LSB+:4];
  wire [ 3:0] opcode_rsvd = s_wqe_header[MR_WQE_OPRSVD_LSB+:4];
  wire [ 7:0] flags = s_wqe_header[MR_WQE_FLAGS_LSB+:8];
  wire [ 7:0] blocks = s_wqe_header[MR_WQE_BLOCKS_LSB+:8];
  wire [ 7:0] dest = s_wqe_header[MR_WQE_DEST_LSB+:8];
  wire [15:0] length = s_wqe_header[MR_WQE_LENGTH_LSB+:16];
  wire [ 2:0] raddr_low = s_wqe_header[MR_WQE_RADDR_LSB+:3];
  wire        inline_flag = flags[MR_FLAG_INLINE];

  // Opcode classes
  wire        is_nop = (opcode == MR_OP_NOP);
  wire        is_put = (opcode == MR_OP_PUT);
  wire        is_atomic = (opcode == MR_OP_FADD) || (opcode == MR_OP_CAS);
  wire        is_inline_put = is_put && inline_flag;

  // Checks 1 to 4
  wire        bad_opcode = (opcode > MR_OP_CAS) || (opcode_rsvd != 4'd0);
  wire        bad_flags = ((flags & MR_FLAG_RSVD_MASK) != 8'd0) || (inline_flag && !is_put);
  wire        blocks_in_range = (blocks >= 8'd1) && (blocks <= 8'd4);
  wire [11:0] inline_data_blocks = {1'b0, length[15:5]} + {11'd0, (length[4:0] != 5'd0)};
  wire [11:0] expected_blocks = is_inline_put ? inline_data_blocks + 12'd1 : 12'd1;
  wire        bad_block_count = ({4'd0, blocks} != expected_blocks);

  // Checks 5 and 6
  reg         bad_length;

  always @(*) begin
    if (is_atomic) bad_length = (length != ATOMIC_LENGTH);
    else if (is_inline_put) bad_length = (length == 16'd0) || (length > MAX_INLINE);
    else bad_length = (length == 16'd0) || (length > MAX_LENGTH);
  end

  wire bad_align = is_atomic && (raddr_low != 3'd0);

  // Checks 7 and 8
  wire bad_dest = ({1'b0, dest} >= PEER_LIMIT);
  wire dest_down = !peer_up[dest[PEER_W-1:0]];

  // Check 9, pad16(length) <= mtu holds exactly when length <= mtu rounded down to 16
  wire [12:0] mtu_floor = {cfg_mtu[12:4], 4'd0};
  wire over_mtu = is_atomic ? (ATOMIC_PADDED > mtu_floor) : (length > {3'd0, mtu_floor});

  // Pick the first failing check, NOPs stop after check 4
  reg [7:0] status;

  always @(*) begin
    if (bad_opcode) status = MR_ST_BAD_OPCODE;
    else if (bad_flags) status = MR_ST_BAD_FLAGS;
    else if (!blocks_in_range || bad_block_count) status = MR_ST_BAD_BLOCKS;
    else if (is_nop) status = MR_ST_OK;
    else if (bad_length) status = MR_ST_BAD_LENGTH;
    else if (bad_align) status = MR_ST_BAD_ALIGN;
    else if (bad_dest) status = MR_ST_BAD_DEST;
    else if (dest_down) status = MR_ST_DEST_NOT_UP;
    else if (over_mtu) status = MR_ST_OVER_MTU;
    else status = MR_ST_OK;
  end

  // Output stage
  reg out_valid_reg;
  reg [SLOT_W-1:0] out_slot_reg;
  reg [3:0] out_opcode_reg;
  reg out_fence_reg;
  reg [2:0] out_blocks_reg;
  reg [7:0] out_dest_reg;
  reg [12:0] out_length_reg;
  reg [7:0] out_status_reg;
  reg error_pulse_reg;

  wire in_ready = !out_valid_reg || m_dec_ready;
  wire load = s_wqe_valid && in_ready;

  assign s_wqe_ready = in_ready;

  always @(posedge clk) begin
    if (load) begin
      out_slot_reg   <= s_wqe_slot;
      out_opcode_reg <= opcode;
      out_fence_reg  <= flags[MR_FLAG_FENCE];
      out_blocks_reg <= blocks_in_range ? blocks[2:0] : 3'd1;
      out_dest_reg   <= dest;
      out_length_reg <= length[12:0];
      out_status_reg <= status;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg   <= 1'b0;
      error_pulse_reg <= 1'b0;
    end else begin
      if (in_ready) out_valid_reg <= s_wqe_valid;
      error_pulse_reg <= load && (status != MR_ST_OK);
    end
  end

  assign m_dec_valid = out_valid_reg;
  assign m_dec_slot = out_slot_reg;
  assign m_dec_opcode = out_opcode_reg;
  assign m_dec_fence = out_fence_reg;
  assign m_dec_blocks = out_blocks_reg;
  assign m_dec_dest = out_dest_reg;
  assign m_dec_length = out_length_reg;
  assign m_dec_status = out_status_reg;
  assign cnt_wqe_error = error_pulse_reg;

endmodule
