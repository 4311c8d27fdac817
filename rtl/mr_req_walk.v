// REQ record walker
module mr_req_walk #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10,
    parameter integer TAG_W  = 5
) (
    input wire clk,
    input wire rst,

    // Accepted REQ frames
    input  wire              s_req_valid,
    output wire              s_req_ready,
    input  wire [       7:0] s_req_src,
    input  wire [      23:0] s_req_psn,
    input  wire [       6:0] s_req_records,
    input  wire              s_req_dup,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,
    input  wire              s_req_body_last,

    // PUT data aligned to the record start
    output wire              m_data_valid,
    input  wire              m_data_ready,
    output wire [DATA_W-1:0] m_data_beat,

    // Write commands: one per PUT record and one closing each frame
    output wire             m_cmd_valid,
    input  wire             m_cmd_ready,
    output wire             m_cmd_close,
    output wire             m_cmd_put,
    output wire [TAG_W-1:0] m_cmd_tag,
    output wire [     63:0] m_cmd_raddr,
    output wire [     11:0] m_cmd_lenm1,

    // Response descriptors
    output wire              m_desc_valid,
    input  wire              m_desc_ready,
    output wire [       7:0] m_desc_src,
    output wire              m_desc_dup,
    output wire [       3:0] m_desc_opcode,
    output wire [SLOT_W-1:0] m_desc_slot,
    output wire [      15:0] m_desc_aseq,
    output wire [      63:0] m_desc_raddr,
    output wire [      12:0] m_desc_length,
    output wire [      15:0] m_desc_rkey,

    // Walked frames, in acceptance order
    output wire             m_frm_valid,
    input  wire             m_frm_ready,
    output wire [TAG_W-1:0] m_frm_tag,
    output wire [      7:0] m_frm_src,
    output wire [     23:0] m_frm_psn,
    output wire             m_frm_dup,
    output wire [      6:0] m_frm_gets,

    input  wire frame_complete,
    output wire walk_idle
);
  `include "mr_defs.vh"

  // Beat geometry
  localparam integer CHUNK_BITS = 128;
  localparam integer CHUNKS = DATA_W / CHUNK_BITS;
  localparam integer CHUNK_SEL_W = $clog2(CHUNKS);
  localparam integer POS_W = CHUNK_SEL_W + 2;
  localparam integer FRAMES = 1 << TAG_W;

  // Walker states
  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_HDR = 2'd1;
  localparam [1:0] WALK_DATA = 2'd2;
  localparam [1:0] WALK_CLOSE = 2'd3;

  localparam [CHUNK_SEL_W:0] CHUNKS_V = CHUNKS[CHUNK_SEL_W:0];
  localparam [POS_W-1:0] CHUNKS_POS = CHUNKS[POS_W-1:0];
  localparam [POS_W-1:0] CHUNKS2_POS = CHUNKS_POS << 1;
  localparam [TAG_W:0] FRAMES_V = FRAMES[TAG_W:0];

  integer              b;

  // ------------------------------------------------------------------
  // Body window of up to three beats
  // ------------------------------------------------------------------
  reg     [DATA_W-1:0] win0_reg;
  reg     [DATA_W-1:0] win1_reg;
  reg     [DATA_W-1:0] win2_reg;
  reg     [       2:0] win_last_reg;
  reg     [       1:0] win_count_reg;
  wire    [       1:0] win_pops;

  wire                 body_push = s_req_body_valid && s_req_body_ready;
  // Inputs stay closed while in reset
  assign s_req_body_ready = !rst && (win_count_reg != 2'd3);

  reg [DATA_W-1:0] shift0;
  reg [DATA_W-1:0] shift1;
  reg [DATA_W-1:0] shift2;
  reg [       2:0] shift_last;
  reg [       1:0] shift_count;

  always @(*) begin
    shift0 = win0_reg;
    shift1 = win1_reg;
    shift2 = win2_reg;
    shift_last = win_last_reg;
    if (win_pops == 2'd1) begin
      shift0 = win1_reg;
      shift1 = win2_reg;
      shift_last = {1'b0, win_last_reg[2:1]};
    end else if (win_pops == 2'd2) begin
      shift0 = win2_reg;
      shift_last = {2'b00, win_last_reg[2]};
    end
    shift_count = win_count_reg - win_pops;
  end

  always @(posedge clk) begin
    win0_reg <= shift0;
    win1_reg <= shift1;
    win2_reg <= shift2;
    if (body_push) begin
      case (shift_count)
        2'd0: win0_reg <= s_req_body_data;
        2'd1: win1_reg <= s_req_body_data;
        default: win2_reg <= s_req_body_data;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      win_last_reg  <= 3'b000;
      win_count_reg <= 2'd0;
    end else begin
      win_last_reg  <= shift_last;
      win_count_reg <= shift_count + {1'b0, body_push};
      if (body_push) win_last_reg[shift_count] <= s_req_body_last;
    end
  end

  wire                   win0_valid = (win_count_reg != 2'd0);
  wire                   win1_valid = win_count_reg[1];

  // ------------------------------------------------------------------
  // Record walker
  // ------------------------------------------------------------------
  reg  [            1:0] walk_state_reg;
  reg  [CHUNK_SEL_W-1:0] chunk_reg;
  reg  [            8:0] left_reg;
  reg                    write_reg;
  reg  [            6:0] records_reg;
  reg  [            7:0] src_reg;
  reg  [           23:0] psn_reg;
  reg                    dup_reg;
  reg  [      TAG_W-1:0] tag_reg;
  reg  [      TAG_W-1:0] next_tag_reg;
  reg  [            6:0] gets_reg;
  reg  [        TAG_W:0] frames_out_reg;

  // Header fields of the chunk under the pointer
  wire [     DATA_W-1:0] hdr_shifted = win0_reg >> (chunk_reg * CHUNK_BITS);
  wire [ CHUNK_BITS-1:0] hdr = hdr_shifted[CHUNK_BITS-1:0];
  wire [            3:0] hdr_opcode = hdr[7:4];
  wire [           11:0] hdr_lenm1 = {hdr[3:0], hdr[15:8]};
  wire [           15:0] hdr_rkey = {hdr[23:16], hdr[31:24]};
  wire [           15:0] hdr_slot = {hdr[39:32], hdr[47:40]};
  wire [           15:0] hdr_aseq = {hdr[55:48], hdr[63:56]};
  reg  [  MR_ADDR_W-1:0] hdr_raddr;

  always @(*) begin
    for (b = 0; b < 8; b = b + 1) hdr_raddr[(7-b)*8+:8] = hdr[(8+b)*8+:8];
  end

  wire       in_hdr = (walk_state_reg == WALK_HDR);
  wire       in_data = (walk_state_reg == WALK_DATA);
  wire       hdr_put = (hdr_opcode == MR_OP_PUT);
  wire       hdr_get = (hdr_opcode == MR_OP_GET);
  wire       hdr_atomic = (hdr_opcode == MR_OP_FADD) || (hdr_opcode == MR_OP_CAS);

  // Data chunks still to pass for this record
  reg  [8:0] avail_chunks;
  always @(*) begin
    if (in_hdr) begin
      if (hdr_put) avail_chunks = {1'b0, hdr_lenm1[11:4]} + 9'd1;
      else if (hdr_atomic) avail_chunks = 9'd1;
      else avail_chunks = 9'd0;
    end else begin
      avail_chunks = left_reg;
    end
  end

  wire rec_done = (avail_chunks <= {{(9 - POS_W) {1'b0}}, CHUNKS_POS});
  wire [CHUNK_SEL_W:0] take = rec_done ? avail_chunks[CHUNK_SEL_W:0] : CHUNKS_V;
  wire [POS_W-1:0] start_pos = {2'b00, chunk_reg} + {{(POS_W - 1) {1'b0}}, in_hdr};
  wire [POS_W-1:0] end_pos = start_pos + {1'b0, take};
  wire need_win1 = (end_pos > CHUNKS_POS);
  wire [6:0] records_after = in_hdr ? records_reg - 7'd1 : records_reg;
  wire                   frame_done = in_hdr || in_data ? rec_done && (records_after == 7'd0) :
      (walk_state_reg == WALK_CLOSE);

  // Pushes of this step
  wire write_rec = in_hdr ? hdr_put && !dup_reg : write_reg;
  wire data_push_want = (in_hdr || in_data) && write_rec && (take != 0);
  wire put_push_want = in_hdr && hdr_put && !dup_reg;
  wire cmd_push_want = put_push_want || frame_done;
  wire desc_push_want = in_hdr && hdr_get;

  wire beats_ok = (walk_state_reg == WALK_CLOSE) || (win0_valid && (!need_win1 || win1_valid));
  wire                   step = (walk_state_reg != WALK_IDLE) && beats_ok &&
      (!data_push_want || m_data_ready) && (!cmd_push_want || m_cmd_ready) &&
      (!desc_push_want || m_desc_ready) && (!frame_done || m_frm_ready);

  wire data_push = step && data_push_want;
  wire cmd_push = step && cmd_push_want;
  wire desc_push = step && desc_push_want;
  wire frm_push = step && frame_done;

  // Beats retired by this step
  reg [1:0] pops;
  always @(*) begin
    pops = 2'd0;
    if (step && walk_state_reg != WALK_CLOSE) begin
      if (frame_done) pops = win_last_reg[0] ? 2'd1 : 2'd2;
      else if (end_pos == CHUNKS2_POS) pops = 2'd2;
      else if (end_pos >= CHUNKS_POS) pops = 2'd1;
    end
  end
  assign win_pops = pops;

  // Data aligned to the record start
  wire [2*DATA_W-1:0] pair = {win1_reg, win0_reg};
  wire [2*DATA_W-1:0] pair_shifted = pair >> (start_pos * CHUNK_BITS);

  wire                frame_start = s_req_valid && s_req_ready;
  assign s_req_ready = !rst && (walk_state_reg == WALK_IDLE) && (frames_out_reg != FRAMES_V);

  always @(posedge clk) begin
    if (rst) begin
      walk_state_reg <= WALK_IDLE;
      chunk_reg <= {CHUNK_SEL_W{1'b0}};
      left_reg <= 9'd0;
      write_reg <= 1'b0;
      records_reg <= 7'd0;
      gets_reg <= 7'd0;
      next_tag_reg <= {TAG_W{1'b0}};
    end else begin
      if (frame_start) begin
        walk_state_reg <= (s_req_records == 7'd0) ? WALK_CLOSE : WALK_HDR;
        records_reg <= s_req_records;
        gets_reg <= 7'd0;
        chunk_reg <= {CHUNK_SEL_W{1'b0}};
        next_tag_reg <= next_tag_reg + 1'b1;
      end else if (step) begin
        chunk_reg   <= end_pos[CHUNK_SEL_W-1:0];
        records_reg <= records_after;
        if (desc_push) gets_reg <= gets_reg + 7'd1;
        if (in_hdr) write_reg <= hdr_put && !dup_reg;
        left_reg <= avail_chunks - {{(8 - CHUNK_SEL_W) {1'b0}}, take};
        if (frame_done) begin
          walk_state_reg <= WALK_IDLE;
          chunk_reg <= {CHUNK_SEL_W{1'b0}};
        end else if (rec_done) begin
          walk_state_reg <= WALK_HDR;
        end else begin
          walk_state_reg <= WALK_DATA;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      src_reg <= s_req_src;
      psn_reg <= s_req_psn;
      dup_reg <= s_req_dup;
      tag_reg <= next_tag_reg;
    end
  end

  // Frames accepted and not completed
  always @(posedge clk) begin
    if (rst) begin
      frames_out_reg <= {(TAG_W + 1) {1'b0}};
    end else if (frame_start && !frame_complete) begin
      frames_out_reg <= frames_out_reg + 1'b1;
    end else if (frame_complete && !frame_start) begin
      frames_out_reg <= frames_out_reg - 1'b1;
    end
  end

  // Outputs
  assign m_data_valid = data_push;
  assign m_data_beat = pair_shifted[DATA_W-1:0];

  assign m_cmd_valid = cmd_push;
  assign m_cmd_close = frame_done;
  assign m_cmd_put = put_push_want;
  assign m_cmd_tag = tag_reg;
  assign m_cmd_raddr = hdr_raddr;
  assign m_cmd_lenm1 = hdr_lenm1;

  assign m_desc_valid = desc_push;
  assign m_desc_src = src_reg;
  assign m_desc_dup = dup_reg;
  assign m_desc_opcode = hdr_opcode;
  assign m_desc_slot = hdr_slot[SLOT_W-1:0];
  assign m_desc_aseq = hdr_aseq;
  assign m_desc_raddr = hdr_raddr;
  assign m_desc_length = {1'b0, hdr_lenm1} + 13'd1;
  assign m_desc_rkey = hdr_rkey;

  assign m_frm_valid = frm_push;
  assign m_frm_tag = tag_reg;
  assign m_frm_src = src_reg;
  assign m_frm_psn = psn_reg;
  assign m_frm_dup = dup_reg;
  assign m_frm_gets = gets_reg + {6'd0, desc_push};

  assign walk_idle = (walk_state_reg == WALK_IDLE) && (win_count_reg == 2'd0) &&
      (frames_out_reg == 0);

  wire unused_ok = &{1'b0, hdr_slot, hdr_shifted[DATA_W-1:CHUNK_BITS],
      pair_shifted[2*DATA_W-1:DATA_W], 1'b0};

endmodule
