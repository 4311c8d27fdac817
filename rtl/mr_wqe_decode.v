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

  // Stage 1: individual checks
  reg s1_valid_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [3:0] s1_opcode_reg;
  reg s1_fence_reg;
  reg [2:0] s1_blocks_reg;
  reg [7:0] s1_dest_reg;
  reg [12:0] s1_length_reg;
  reg s1_nop_reg;
  reg [8:0] s1_fail_reg;

  // Stage 2: status
  reg s2_valid_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [3:0] s2_opcode_reg;
  reg s2_fence_reg;
  reg [2:0] s2_blocks_reg;
  reg [7:0] s2_dest_reg;
  reg [12:0] s2_length_reg;
  reg [7:0] s2_status_reg;
  reg error_pulse_reg;

  wire s2_load = s1_valid_reg && (!s2_valid_reg || m_dec_ready);
  wire s1_ready = !s1_valid_reg || !s2_valid_reg || m_dec_ready;
  wire s1_load = s_wqe_valid && s1_ready;

  assign s_wqe_ready = s1_ready;

  always @(posedge clk) begin
    if (s1_load) begin
      s1_slot_reg <= s_wqe_slot;
      s1_opcode_reg <= opcode;
      s1_fence_reg <= flags[MR_FLAG_FENCE];
      s1_blocks_reg <= blocks_in_range ? blocks[2:0] : 3'd1;
      s1_dest_reg <= dest;
      s1_length_reg <= length[12:0];
      s1_nop_reg <= is_nop;
      s1_fail_reg <= {
        over_mtu,
        dest_down,
        bad_dest,
        bad_align,
        bad_length,
        bad_block_count,
        !blocks_in_range,
        bad_flags,
        bad_opcode
      };
    end
  end

  // Pick the first failing check, NOPs stop after check 4
  reg [7:0] status;

  always @(*) begin
    if (s1_fail_reg[0]) status = MR_ST_BAD_OPCODE;
    else if (s1_fail_reg[1]) status = MR_ST_BAD_FLAGS;
    else if (s1_fail_reg[2] || s1_fail_reg[3]) status = MR_ST_BAD_BLOCKS;
    else if (s1_nop_reg) status = MR_ST_OK;
    else if (s1_fail_reg[4]) status = MR_ST_BAD_LENGTH;
    else if (s1_fail_reg[5]) status = MR_ST_BAD_ALIGN;
    else if (s1_fail_reg[6]) status = MR_ST_BAD_DEST;
    else if (s1_fail_reg[7]) status = MR_ST_DEST_NOT_UP;
    else if (s1_fail_reg[8]) status = MR_ST_OVER_MTU;
    else status = MR_ST_OK;
  end

  always @(posedge clk) begin
    if (s2_load) begin
      s2_slot_reg   <= s1_slot_reg;
      s2_opcode_reg <= s1_opcode_reg;
      s2_fence_reg  <= s1_fence_reg;
      s2_blocks_reg <= s1_blocks_reg;
      s2_dest_reg   <= s1_dest_reg;
      s2_length_reg <= s1_length_reg;
      s2_status_reg <= status;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      error_pulse_reg <= 1'b0;
    end else begin
      if (s1_ready) s1_valid_reg <= s_wqe_valid;
      if (!s2_valid_reg || m_dec_ready) s2_valid_reg <= s1_valid_reg;
      error_pulse_reg <= s2_load && (status != MR_ST_OK);
    end
  end

  assign m_dec_valid = s2_valid_reg;
  assign m_dec_slot = s2_slot_reg;
  assign m_dec_opcode = s2_opcode_reg;
  assign m_dec_fence = s2_fence_reg;
  assign m_dec_blocks = s2_blocks_reg;
  assign m_dec_dest = s2_dest_reg;
  assign m_dec_length = s2_length_reg;
  assign m_dec_status = s2_status_reg;
  assign cnt_wqe_error = error_pulse_reg;

endmodule
