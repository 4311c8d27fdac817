// RX record walk
module mr_rx_walk #(
    parameter integer DATA_W = 512
) (
    input wire clk,
    input wire rst,

    // Body beats of one frame
    input wire              s_valid,
    input wire              s_first,
    input wire              s_last,
    input wire [DATA_W-1:0] s_data,
    input wire [       6:0] s_last_bytes,
    input wire [       3:0] frame_type,

    // Key table
    input wire [   16-1:0] key_valid,
    input wire [16*12-1:0] key_tag,
    input wire [ 16*5-1:0] key_rights,
    input wire [16*64-1:0] key_base,
    input wire [16*32-1:0] key_length,

    // Walk result
    output wire [8:0] rec_count,
    output wire       rec_bad,
    output wire       key_fail,
    output wire [6:0] key_index
);
  `include "mr_defs.vh"

  localparam integer GRANULES = DATA_W / 128;
  localparam integer POS_W = 9;
  localparam integer CNT_W = 9;
  localparam [POS_W-1:0] TWO = 2;
  localparam [POS_W-1:0] GRANULES_B = GRANULES[POS_W-1:0];
  localparam [11:0] ATOMIC_LENGTH_M1 = 12'd7;
  localparam integer KEY_W = MR_KEY_W;
  localparam integer RIGHTS_W = 5;
  localparam integer LENGTH_W = 13;
  localparam integer INDEX_W = MR_REC_CNT_W;
  localparam integer LATENCY = MR_KEY_CHECK_LATENCY;

  // Size every granule as if it held a record header
  reg     [   GRANULES*POS_W-1:0] next_pos;
  reg     [         GRANULES-1:0] op_bad;
  reg     [         GRANULES-1:0] present;
  reg     [GRANULES*RIGHTS_W-1:0] right;
  reg     [         GRANULES-1:0] misaligned;
  reg     [GRANULES*LENGTH_W-1:0] access_length;
  reg     [            POS_W-1:0] size;
  reg     [                  3:0] opcode;
  reg     [                  7:0] pad_units;
  reg                             atomic_bad;
  integer                         g;

  always @* begin
    size = {POS_W{1'b0}};
    opcode = 4'd0;
    pad_units = 8'd0;
    atomic_bad = 1'b0;
    for (g = 0; g < GRANULES; g = g + 1) begin
      opcode = s_data[128*g+4+:4];
      pad_units = {s_data[128*g+:4], s_data[128*g+12+:4]};
      atomic_bad = ({s_data[128*g+:4], s_data[128*g+8+:8]} != ATOMIC_LENGTH_M1);
      op_bad[g] = 1'b1;
      size = {{(POS_W - 1) {1'b0}}, 1'b1};
      right[g*RIGHTS_W+:RIGHTS_W] = {RIGHTS_W{1'b0}};
      misaligned[g] = 1'b0;
      access_length[g*LENGTH_W+:LENGTH_W] = {1'b0, s_data[128*g+:4], s_data[128*g+8+:8]} + 1'b1;
      if (frame_type == MR_FT_REQ) begin
        case (opcode)
          MR_OP_PUT: begin
            op_bad[g] = 1'b0;
            size = {1'b0, pad_units} + TWO;
            right[g*RIGHTS_W+MR_ACC_REMOTE_WRITE] = 1'b1;
          end
          MR_OP_GET: begin
            op_bad[g] = 1'b0;
            right[g*RIGHTS_W+MR_ACC_REMOTE_READ] = 1'b1;
          end
          MR_OP_FADD, MR_OP_CAS: begin
            op_bad[g] = atomic_bad;
            size = TWO;
            right[g*RIGHTS_W+MR_ACC_REMOTE_ATOMIC] = 1'b1;
            misaligned[g] = (s_data[128*g+120+:3] != 3'd0);
            access_length[g*LENGTH_W+:LENGTH_W] = 13'd8;
          end
          default: op_bad[g] = 1'b1;
        endcase
      end else if (frame_type == MR_FT_RESP) begin
        case (opcode)
          MR_OP_GET: begin
            op_bad[g] = 1'b0;
            size = {1'b0, pad_units} + TWO;
          end
          MR_OP_FADD, MR_OP_CAS: begin
            op_bad[g] = atomic_bad;
            size = TWO;
          end
          default: op_bad[g] = 1'b1;
        endcase
      end
      next_pos[g*POS_W+:POS_W] = size + g[POS_W-1:0];
      present[g] = !s_last || ({g[2:0], 4'd0} < s_last_bytes);
    end
  end

  reg                         w_valid_reg;
  reg                         w_first_reg;
  reg                         w_last_reg;
  reg                         w_partial_reg;
  reg [                  2:0] w_granules_reg;
  reg [   GRANULES*POS_W-1:0] w_next_pos_reg;
  reg [         GRANULES-1:0] w_op_bad_reg;
  reg [         GRANULES-1:0] w_present_reg;
  reg                         w_req_reg;
  reg [   GRANULES*KEY_W-1:0] w_key_reg;
  reg [      GRANULES*64-1:0] w_addr_reg;
  reg [GRANULES*LENGTH_W-1:0] w_length_reg;
  reg [GRANULES*RIGHTS_W-1:0] w_right_reg;
  reg [         GRANULES-1:0] w_misaligned_reg;

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= s_valid;
    end
    w_first_reg      <= s_first;
    w_last_reg       <= s_last;
    w_partial_reg    <= s_last && (s_last_bytes[3:0] != 4'd0);
    w_granules_reg   <= s_last ? s_last_bytes[6:4] : GRANULES[2:0];
    w_next_pos_reg   <= next_pos;
    w_op_bad_reg     <= op_bad;
    w_present_reg    <= present;
    w_req_reg        <= (frame_type == MR_FT_REQ);
    w_length_reg     <= access_length;
    w_right_reg      <= right;
    w_misaligned_reg <= misaligned;
    for (g = 0; g < GRANULES; g = g + 1) begin
      w_key_reg[g*KEY_W+:KEY_W] <= {s_data[128*g+16+:8], s_data[128*g+24+:8]};
      w_addr_reg[g*64+:64] <= {
        s_data[128*g+64+:8],
        s_data[128*g+72+:8],
        s_data[128*g+80+:8],
        s_data[128*g+88+:8],
        s_data[128*g+96+:8],
        s_data[128*g+104+:8],
        s_data[128*g+112+:8],
        s_data[128*g+120+:8]
      };
    end
  end

  // Follow the header chain through the beat
  reg     [           POS_W-1:0] walk_pos_reg;
  reg     [           CNT_W-1:0] walk_count_reg;
  reg                            walk_bad_reg;

  reg     [           POS_W-1:0] pos;
  reg     [           CNT_W-1:0] found;
  reg                            bad;
  reg     [                 1:0] slot;
  reg     [        GRANULES-1:0] header;
  reg     [GRANULES*INDEX_W-1:0] header_index;
  integer                        k;

  always @* begin
    pos = w_first_reg ? {POS_W{1'b0}} : walk_pos_reg;
    found = w_first_reg ? {CNT_W{1'b0}} : walk_count_reg;
    bad = w_first_reg ? 1'b0 : walk_bad_reg;
    slot = 2'd0;
    header = {GRANULES{1'b0}};
    header_index = {(GRANULES * INDEX_W) {1'b0}};
    for (k = 0; k < GRANULES; k = k + 1) begin
      slot = pos[1:0];
      if ((pos < GRANULES_B) && w_present_reg[slot]) begin
        header[slot] = 1'b1;
        header_index[slot*INDEX_W+:INDEX_W] = found[INDEX_W-1:0];
        found = found + 1'b1;
        bad = bad | w_op_bad_reg[slot];
        pos = w_next_pos_reg[slot*POS_W+:POS_W];
      end
    end
    if (w_last_reg && (w_partial_reg || pos != {{(POS_W - 3) {1'b0}}, w_granules_reg})) begin
      bad = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_pos_reg   <= {POS_W{1'b0}};
      walk_count_reg <= {CNT_W{1'b0}};
      walk_bad_reg   <= 1'b0;
    end else if (w_valid_reg) begin
      walk_pos_reg   <= pos - GRANULES_B;
      walk_count_reg <= found;
      walk_bad_reg   <= bad;
    end
  end

  // Check the remote key of every granule, as if it held a record header
  wire [GRANULES-1:0] key_done;
  wire [GRANULES-1:0] key_pass;
  wire [GRANULES-1:0] key_misaligned;

  genvar c;
  generate
    for (c = 0; c < GRANULES; c = c + 1) begin : g_key
      mr_key_check #(
          .USER_W(1)
      ) u_key_check (
          .clk(clk),
          .rst(rst),
          .key_valid(key_valid),
          .key_tag(key_tag),
          .key_rights(key_rights),
          .key_base(key_base),
          .key_length(key_length),
          .s_valid(w_valid_reg),
          .s_key(w_key_reg[c*KEY_W+:KEY_W]),
          .s_addr(w_addr_reg[c*64+:64]),
          .s_length(w_length_reg[c*LENGTH_W+:LENGTH_W]),
          .s_right(w_right_reg[c*RIGHTS_W+:RIGHTS_W]),
          .s_user(w_misaligned_reg[c]),
          .m_valid(key_done[c]),
          .m_pass(key_pass[c]),
          .m_user(key_misaligned[c])
      );
    end
  endgenerate

  // Delay the header marks of each beat to meet its key results
  localparam integer MARK_W = 2 + GRANULES + GRANULES * INDEX_W;

  reg     [MARK_W-1:0] mark_reg[0:LATENCY-1];
  integer              d;

  always @(posedge clk) begin
    mark_reg[0] <= {w_first_reg, w_req_reg, header, header_index};
    for (d = 1; d < LATENCY; d = d + 1) mark_reg[d] <= mark_reg[d-1];
  end

  wire    [          MARK_W-1:0] mark = mark_reg[LATENCY-1];
  wire                           mark_first = mark[MARK_W-1];
  wire                           mark_req = mark[MARK_W-2];
  wire    [        GRANULES-1:0] mark_header = mark[GRANULES*INDEX_W+:GRANULES];
  wire    [GRANULES*INDEX_W-1:0] mark_index = mark[GRANULES*INDEX_W-1:0];

  // Keep the first failing record of the frame
  reg     [        GRANULES-1:0] record_fail;
  reg                            beat_fail;
  reg     [         INDEX_W-1:0] beat_index;
  integer                        f;

  always @* begin
    record_fail = mark_header & (~key_pass | key_misaligned) & {GRANULES{mark_req}};
    beat_fail   = |record_fail;
    beat_index  = {INDEX_W{1'b0}};
    for (f = GRANULES - 1; f >= 0; f = f - 1) begin
      if (record_fail[f]) beat_index = mark_index[f*INDEX_W+:INDEX_W];
    end
  end

  reg               key_fail_reg;
  reg [INDEX_W-1:0] key_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      key_fail_reg  <= 1'b0;
      key_index_reg <= {INDEX_W{1'b0}};
    end else if (key_done[0]) begin
      if (mark_first || !key_fail_reg) begin
        key_fail_reg  <= beat_fail;
        key_index_reg <= beat_index;
      end
    end
  end

  assign rec_count = walk_count_reg;
  assign rec_bad   = walk_bad_reg;
  assign key_fail  = key_fail_reg;
  assign key_index = key_index_reg;

  // Mark the valid bits of the other checks unused
  wire unused_done = ^key_done;

endmodule
