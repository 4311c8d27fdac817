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

    // Key table
    input wire [   16-1:0] key_valid,
    input wire [16*12-1:0] key_tag,
    input wire [ 16*5-1:0] key_rights,
    input wire [16*64-1:0] key_base,
    input wire [16*32-1:0] key_length,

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
    output wire              m_dec_held,

    // A WQE that passed the peer check entered, a cycle late
    output wire       peer_hold_valid,
    output wire [7:0] peer_hold_index,

    output wire       cnt_wqe_error,
    output wire [8:0] cnt_wqe_bad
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
  wire [63:0] raddr = s_wqe_header[MR_WQE_RADDR_LSB+:64];
  wire [63:0] laddr = s_wqe_header[MR_WQE_LADDR_LSB+:64];
  wire [15:0] lkey = s_wqe_header[MR_WQE_LKEY_LSB+:16];
  wire        inline_flag = flags[MR_FLAG_INLINE];

  // Opcode classes
  wire        is_nop = (opcode == MR_OP_NOP);
  wire        is_put = (opcode == MR_OP_PUT);
  wire        is_get = (opcode == MR_OP_GET);
  wire        is_atomic = (opcode == MR_OP_FADD) || (opcode == MR_OP_CAS);
  wire        is_inline_put = is_put && inline_flag;

  // Checks 1 to 4
  wire        bad_opcode = (opcode > MR_OP_CAS) || (opcode_rsvd != 4'd0);
  wire        bad_flags = ((flags & MR_FLAG_RSVD_MASK) != 8'd0) || (inline_flag && !is_put);
  wire        blocks_in_range = (blocks >= 8'd1) && (blocks <= 8'd4);
  wire [11:0] inline_data_blocks = {1'b0, length[15:5]} + {11'd0, (length[4:0] != 5'd0)};
  wire [11:0] expected_blocks = is_inline_put ? inline_data_blocks + 12'd1 : 12'd1;
  wire        bad_block_count = ({4'd0, blocks} != expected_blocks);

  // Checks 5 and 6, the wrap of RADDR + LENGTH finishes a cycle later
  reg         bad_length;

  always @(*) begin
    if (is_atomic) bad_length = (length != ATOMIC_LENGTH);
    else if (is_inline_put) bad_length = (length == 16'd0) || (length > MAX_INLINE);
    else bad_length = (length == 16'd0) || (length > MAX_LENGTH);
  end

  wire bad_align = is_atomic && (raddr[2:0] != 3'd0);
  wire [32:0] raddr_end_low = {1'b0, raddr[31:0]} + {17'd0, length};
  wire raddr_high_ones = &raddr[63:32];

  // Checks 7 and 8
  wire bad_dest = ({1'b0, dest} >= PEER_LIMIT);
  wire dest_down = !peer_up[dest[PEER_W-1:0]];

  // Check 9, pad16(length) <= mtu holds exactly when length <= mtu rounded down to 16
  wire [12:0] mtu_floor = {cfg_mtu[12:4], 4'd0};
  wire over_mtu = is_atomic ? (ATOMIC_PADDED > mtu_floor) : (length > {3'd0, mtu_floor});

  // Pick the first failing check of 1 to 9, NOPs stop after check 4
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

  // The wrap counts only after checks 1 to 4 and the length pass
  wire blocks_ok = blocks_in_range && !bad_block_count;
  wire wrap_applies = !bad_opcode && !bad_flags && blocks_ok && !is_nop && !bad_length;

  // Check 10 applies to PUTs from memory and GETs that pass every other check
  wire needs_key = (is_put && !inline_flag) || is_get;
  wire [4:0] key_right = is_put ? (5'd1 << MR_ACC_LOCAL_READ) : (5'd1 << MR_ACC_LOCAL_WRITE);

  // Decoded fields travel through the key check
  localparam integer FIELDS_W = SLOT_W + 4 + 1 + 3 + 8 + 13 + 1;
  localparam integer DELAY = MR_KEY_CHECK_LATENCY - 1;
  localparam integer DEPTH = 4;
  localparam integer DEPTH_W = 2;
  localparam [DEPTH_W:0] CREDITS = DEPTH[DEPTH_W:0];

  reg [DEPTH_W:0] in_flight_reg;
  wire in_ready = (in_flight_reg != CREDITS);
  wire load = s_wqe_valid && in_ready;
  wire [2:0] blocks_kept = blocks_in_range ? blocks[2:0] : 3'd1;
  // A request that passed checks 1 to 8 holds its peer busy until it reaches the lane queue
  wire peer_held = !is_nop && ((status == MR_ST_OK) || (status == MR_ST_OVER_MTU));
  wire [FIELDS_W-1:0] fields = {
    s_wqe_slot, opcode, flags[MR_FLAG_FENCE], blocks_kept, dest, length[12:0], peer_held
  };

  assign s_wqe_ready = in_ready;

  wire                check_valid;
  wire                check_pass;
  wire [FIELDS_W-1:0] check_fields;

  mr_key_check #(
      .USER_W(FIELDS_W)
  ) u_key_check (
      .clk(clk),
      .rst(rst),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .s_valid(load),
      .s_key(lkey),
      .s_addr(laddr),
      .s_length(length[12:0]),
      .s_right(key_right),
      .s_user(fields),
      .m_valid(check_valid),
      .m_pass(check_pass),
      .m_user(check_fields)
  );

  // Finish check 5 beside the key check's first stage
  reg [7:0] early_status_reg;
  reg wrap_applies_reg;
  reg needs_key_reg;
  reg [32:0] raddr_end_low_reg;
  reg raddr_high_ones_reg;

  always @(posedge clk) begin
    early_status_reg <= status;
    wrap_applies_reg <= wrap_applies;
    needs_key_reg <= needs_key;
    raddr_end_low_reg <= raddr_end_low;
    raddr_high_ones_reg <= raddr_high_ones;
  end

  wire raddr_wraps = raddr_high_ones_reg && raddr_end_low_reg[32] &&
      (raddr_end_low_reg[31:0] != 32'd0);
  wire [7:0] unkeyed_status = (wrap_applies_reg && raddr_wraps) ? MR_ST_BAD_LENGTH :
      early_status_reg;
  wire key_applies = needs_key_reg && (unkeyed_status == MR_ST_OK);

  // Delay the status to meet the key check's result
  integer i;
  reg [8:0] side_delay_reg[0:DELAY-1];

  always @(posedge clk) begin
    side_delay_reg[0] <= {unkeyed_status, key_applies};
    for (i = 1; i < DELAY; i = i + 1) side_delay_reg[i] <= side_delay_reg[i-1];
  end

  wire [7:0] side_status = side_delay_reg[DELAY-1][8:1];
  wire side_key_applies = side_delay_reg[DELAY-1][0];
  wire [7:0] final_status = (side_key_applies && !check_pass) ? MR_ST_BAD_LKEY : side_status;

  // Results pass straight to the output while the FIFO is empty, and wait in
  // it otherwise. Every accepted WQE has a place in it.
  localparam integer RESULT_W = FIELDS_W + 8;

  wire [RESULT_W-1:0] result_data = {check_fields, final_status};
  wire [RESULT_W-1:0] held_data;
  wire                held_valid;
  wire                out_valid = held_valid || check_valid;
  wire                out_fire = out_valid && m_dec_ready;
  wire                hold = check_valid && (held_valid || !m_dec_ready);
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                result_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  mr_fifo #(
      .WIDTH (RESULT_W),
      .DEPTH (DEPTH),
      .ADDR_W(DEPTH_W)
  ) u_results (
      .clk(clk),
      .rst(rst),
      .s_valid(hold),
      .s_ready(result_ready),
      .s_data(result_data),
      .m_valid(held_valid),
      .m_ready(m_dec_ready),
      .m_data(held_data),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (rst) in_flight_reg <= {(DEPTH_W + 1) {1'b0}};
    else if (load && !out_fire) in_flight_reg <= in_flight_reg + 1'b1;
    else if (out_fire && !load) in_flight_reg <= in_flight_reg - 1'b1;
  end

  // Report each held WQE as it enters
  reg       peer_hold_valid_reg;
  reg [7:0] peer_hold_index_reg;

  always @(posedge clk) begin
    if (rst) peer_hold_valid_reg <= 1'b0;
    else peer_hold_valid_reg <= load && peer_held;
    peer_hold_index_reg <= dest;
  end

  // Error pulses by status
  reg       error_pulse_reg;
  reg [8:0] bad_pulse_reg;

  always @(posedge clk) begin
    if (rst) begin
      error_pulse_reg <= 1'b0;
      bad_pulse_reg   <= 9'd0;
    end else begin
      error_pulse_reg <= check_valid && (final_status != MR_ST_OK);
      bad_pulse_reg   <= 9'd0;
      if (check_valid && (final_status >= MR_ST_BAD_OPCODE) && (final_status <= MR_ST_BAD_LKEY))
        bad_pulse_reg[final_status[3:0]-4'd1] <= 1'b1;
    end
  end

  assign m_dec_valid = out_valid;
  assign {m_dec_slot, m_dec_opcode, m_dec_fence, m_dec_blocks, m_dec_dest, m_dec_length,
          m_dec_held, m_dec_status} = held_valid ? held_data : result_data;
  assign peer_hold_valid = peer_hold_valid_reg;
  assign peer_hold_index = peer_hold_index_reg;
  assign cnt_wqe_error = error_pulse_reg;
  assign cnt_wqe_bad = bad_pulse_reg;

endmodule
