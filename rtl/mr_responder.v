// Responder of one lane
module mr_responder #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Accepted REQ frames
    input  wire              s_req_valid,
    output wire              s_req_ready,
    input  wire [       7:0] s_req_src,
    input  wire [      23:0] s_req_psn,
    input  wire [       6:0] s_req_records,
    input  wire [      12:0] s_req_bytes,
    input  wire              s_req_dup,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,
    input  wire              s_req_body_last,

    // Memory write client for PUT data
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

    // Frame completion
    output wire        cmp_valid,
    output wire [ 7:0] cmp_src,
    output wire [23:0] cmp_psn,
    output wire        ack_req_valid,
    output wire [ 7:0] ack_req_peer,

    // Response descriptors, then the RESP job at completion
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
    output wire              m_job_valid,
    input  wire              m_job_ready,
    output wire [       7:0] m_job_peer,
    output wire [      23:0] m_job_psn,
    output wire [       6:0] m_job_records,
    output wire              m_job_dup,

    output wire responder_idle,
    output wire cnt_dup_no_space,
    output wire cnt_mem_error
);
  `include "mr_defs.vh"

  // Beat geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer CHUNK_BITS = 128;
  localparam integer CHUNKS = DATA_W / CHUNK_BITS;
  localparam integer CHUNK_SEL_W = $clog2(CHUNKS);
  localparam integer POS_W = CHUNK_SEL_W + 2;
  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_BEATS_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam integer BEAT_CNT_W = PAGE_BEATS_W + 1;

  // Frames in flight, their tags and write IDs
  localparam integer TAG_W = 5;
  localparam integer FRAMES = 1 << TAG_W;
  localparam integer WSEQ_W = MR_LOCAL_ID_W - TAG_W;
  localparam integer BCNT_W = 8;
  localparam integer DCNT_W = 13;

  // Walker states
  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_HDR = 2'd1;
  localparam [1:0] WALK_DATA = 2'd2;
  localparam [1:0] WALK_CLOSE = 2'd3;

  // Queue entry widths
  localparam integer AWC_W = 1 + 1 + TAG_W + MR_ADDR_W + 12;
  localparam integer WC_W = PAGE_SHIFT + 12;
  localparam integer DESC_W = 8 + 1 + 4 + SLOT_W + MR_ASEQ_W + MR_ADDR_W + MR_LEN_W + MR_KEY_W;
  localparam integer FRM_W = TAG_W + 8 + MR_PSN_W + 1 + MR_REC_CNT_W + DCNT_W;
  localparam integer JOB_W = 8 + MR_PSN_W + MR_REC_CNT_W + 1;

  localparam [CHUNK_SEL_W:0] CHUNKS_V = CHUNKS[CHUNK_SEL_W:0];
  localparam [POS_W-1:0] CHUNKS_POS = CHUNKS[POS_W-1:0];
  localparam [POS_W-1:0] CHUNKS2_POS = CHUNKS_POS << 1;
  localparam [TAG_W:0] FRAMES_V = FRAMES[TAG_W:0];

  integer              b;
  integer              i;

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
  reg  [     DCNT_W-1:0] desc_push_cnt_reg;

  wire                   awc_ready;
  wire                   wc_ready;
  wire                   data_ready;
  wire                   desc_in_ready;
  wire                   frm_in_ready;
  wire                   frame_complete;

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
  wire awc_push_want = put_push_want || frame_done;
  wire desc_push_want = in_hdr && hdr_get;

  wire beats_ok = (walk_state_reg == WALK_CLOSE) || (win0_valid && (!need_win1 || win1_valid));
  wire                   step = (walk_state_reg != WALK_IDLE) && beats_ok &&
      (!data_push_want || data_ready) && (!awc_push_want || awc_ready) &&
      (!put_push_want || wc_ready) && (!desc_push_want || desc_in_ready) &&
      (!frame_done || frm_in_ready);

  wire data_push = step && data_push_want;
  wire awc_push = step && awc_push_want;
  wire wc_push = step && put_push_want;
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
  wire [  DATA_W-1:0] data_beat = pair_shifted[DATA_W-1:0];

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
      desc_push_cnt_reg <= {DCNT_W{1'b0}};
    end else begin
      if (desc_push) desc_push_cnt_reg <= desc_push_cnt_reg + 1'b1;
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

  // ------------------------------------------------------------------
  // Queues between walker, writer and completion
  // ------------------------------------------------------------------
  wire              data_valid;
  wire              data_pop;
  wire [DATA_W-1:0] data_head;
  wire [       2:0] data_count;

  mr_fifo #(
      .WIDTH (DATA_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_data_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(data_push),
      .s_ready(data_ready),
      .s_data(data_beat),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data(data_head),
      .count(data_count)
  );

  wire             awc_valid;
  wire             awc_pop;
  wire [AWC_W-1:0] awc_head;
  wire [      3:0] awc_count;

  mr_fifo #(
      .WIDTH (AWC_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_awc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(awc_push),
      .s_ready(awc_ready),
      .s_data({frame_done, put_push_want, tag_reg, hdr_raddr, hdr_lenm1}),
      .m_valid(awc_valid),
      .m_ready(awc_pop),
      .m_data(awc_head),
      .count(awc_count)
  );

  wire            wc_valid;
  wire            wc_pop;
  wire [WC_W-1:0] wc_head;
  wire [     3:0] wc_count;

  mr_fifo #(
      .WIDTH (WC_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_wc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(wc_push),
      .s_ready(wc_ready),
      .s_data({hdr_raddr[PAGE_SHIFT-1:0], hdr_lenm1}),
      .m_valid(wc_valid),
      .m_ready(wc_pop),
      .m_data(wc_head),
      .count(wc_count)
  );

  wire              desc_out_valid;
  wire [DESC_W-1:0] desc_head;
  wire [       4:0] desc_count;
  wire              desc_pop = desc_out_valid && m_desc_ready;

  mr_fifo #(
      .WIDTH (DESC_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_desc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(desc_push),
      .s_ready(desc_in_ready),
      .s_data({
        src_reg,
        dup_reg,
        hdr_opcode,
        hdr_slot[SLOT_W-1:0],
        hdr_aseq,
        hdr_raddr,
        {1'b0, hdr_lenm1} + 13'd1,
        hdr_rkey
      }),
      .m_valid(desc_out_valid),
      .m_ready(m_desc_ready),
      .m_data(desc_head),
      .count(desc_count)
  );

  assign {m_desc_src, m_desc_dup, m_desc_opcode, m_desc_slot, m_desc_aseq, m_desc_raddr,
          m_desc_length, m_desc_rkey} = desc_head;
  assign m_desc_valid = desc_out_valid;

  wire [       6:0] gets_total = gets_reg + {6'd0, desc_push};
  wire [DCNT_W-1:0] desc_mark = desc_push_cnt_reg + {{(DCNT_W - 1) {1'b0}}, desc_push};

  wire              frm_valid;
  wire [ FRM_W-1:0] frm_head;
  wire [   TAG_W:0] frm_count;

  mr_fifo #(
      .WIDTH (FRM_W),
      .DEPTH (FRAMES),
      .ADDR_W(TAG_W)
  ) u_frame_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(frm_push),
      .s_ready(frm_in_ready),
      .s_data({tag_reg, src_reg, psn_reg, dup_reg, gets_total, desc_mark}),
      .m_valid(frm_valid),
      .m_ready(frame_complete),
      .m_data(frm_head),
      .count(frm_count)
  );

  // ------------------------------------------------------------------
  // Write address issue with 4 KB split
  // ------------------------------------------------------------------
  reg                   prep_valid_reg;
  reg                   prep_close_reg;
  reg                   prep_put_reg;
  reg  [     TAG_W-1:0] prep_tag_reg;
  reg  [ MR_ADDR_W-1:0] prep_addr_reg;
  reg                   prep_split_reg;
  reg  [BEAT_CNT_W-1:0] prep_len0_reg;
  reg  [BEAT_CNT_W-1:0] prep_len1_reg;
  reg                   prep_phase_reg;

  reg                   aw_valid_reg;
  reg  [ MR_ADDR_W-1:0] aw_addr_reg;
  reg  [           7:0] aw_len_reg;
  reg  [           7:0] aw_id_reg;
  reg  [    WSEQ_W-1:0] wseq_reg;

  wire [     TAG_W-1:0] awc_tag = awc_head[12+MR_ADDR_W+:TAG_W];
  wire [ MR_ADDR_W-1:0] awc_addr = awc_head[12+:MR_ADDR_W];
  wire [          11:0] awc_lenm1 = awc_head[11:0];

  // Beat counts of the PUT
  wire [          12:0] awc_span = {7'd0, awc_addr[BEAT_SHIFT-1:0]} + {1'b0, awc_lenm1};
  wire [BEAT_CNT_W-1:0] awc_beats_m1 = awc_span[12:BEAT_SHIFT];
  wire [BEAT_CNT_W-1:0] awc_page_m1 = {1'b0, ~awc_addr[PAGE_SHIFT-1:BEAT_SHIFT]};
  wire                  awc_split = (awc_beats_m1 > awc_page_m1);

  wire                  aw_free = !aw_valid_reg || m_wr_awready;
  wire                  prep_last = prep_put_reg ? (prep_phase_reg || !prep_split_reg) : 1'b1;
  wire                  aw_load = prep_valid_reg && prep_put_reg && aw_free;
  wire                  prep_done = prep_valid_reg && (prep_put_reg ? aw_free && prep_last : 1'b1);
  wire                  close_now = prep_done && prep_close_reg;
  assign awc_pop = awc_valid && (!prep_valid_reg || prep_done);

  always @(posedge clk) begin
    if (rst) begin
      prep_valid_reg <= 1'b0;
      prep_phase_reg <= 1'b0;
    end else begin
      if (awc_pop) begin
        prep_valid_reg <= 1'b1;
        prep_phase_reg <= 1'b0;
      end else if (prep_done) begin
        prep_valid_reg <= 1'b0;
      end else if (aw_load) begin
        prep_phase_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (awc_pop) begin
      prep_close_reg <= awc_head[AWC_W-1];
      prep_put_reg   <= awc_head[AWC_W-2];
      prep_tag_reg   <= awc_tag;
      prep_addr_reg  <= {awc_addr[MR_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      prep_split_reg <= awc_split;
      prep_len0_reg  <= awc_split ? awc_page_m1 : awc_beats_m1;
      prep_len1_reg  <= awc_beats_m1 - awc_page_m1 - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
      wseq_reg <= {WSEQ_W{1'b0}};
    end else begin
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
        wseq_reg <= wseq_reg + 1'b1;
      end else if (m_wr_awready) begin
        aw_valid_reg <= 1'b0;
      end
    end
  end

  // Next 4 KB page, split so that no adder is wider than 32 bits
  wire [32:0] prep_page_lo = {1'b0, prep_addr_reg[43:12]} + 33'd1;
  wire [19:0] prep_page_hi = prep_addr_reg[63:44] + {19'd0, &prep_addr_reg[43:12]};
  wire [MR_ADDR_W-1:0] prep_next_page = {prep_page_hi, prep_page_lo[31:0], {PAGE_SHIFT{1'b0}}};

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_reg <= prep_phase_reg ? prep_next_page : prep_addr_reg;
      aw_len_reg  <= {{(8 - BEAT_CNT_W) {1'b0}}, prep_phase_reg ? prep_len1_reg : prep_len0_reg};
      aw_id_reg   <= {prep_tag_reg, wseq_reg};
    end
  end

  assign m_wr_awvalid = aw_valid_reg;
  assign m_wr_awaddr  = aw_addr_reg;
  assign m_wr_awlen   = aw_len_reg;
  assign m_wr_awid    = aw_id_reg;

  // ------------------------------------------------------------------
  // Write data realignment
  // ------------------------------------------------------------------
  reg wrec_valid_reg;
  reg [BEAT_SHIFT-1:0] wrec_rot_reg;
  reg [BEAT_CNT_W-1:0] wrec_beats_m1_reg;
  reg [BEAT_CNT_W-1:0] wrec_data_m1_reg;
  reg [BEAT_CNT_W-1:0] wrec_split_m1_reg;
  reg [BEAT_SHIFT-1:0] wrec_end_reg;
  reg [BEAT_CNT_W-1:0] wbeat_reg;
  reg [DATA_W-1:0] prev_reg;

  reg w_valid_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg [DATA_W/8-1:0] w_strb_reg;
  reg w_last_reg;

  wire [PAGE_SHIFT-1:0] wc_addr = wc_head[12+:PAGE_SHIFT];
  wire [11:0] wc_lenm1 = wc_head[11:0];
  wire [12:0] wc_span = {7'd0, wc_addr[BEAT_SHIFT-1:0]} + {1'b0, wc_lenm1};
  wire [BEAT_CNT_W-1:0] wc_beats_m1 = wc_span[12:BEAT_SHIFT];
  wire [BEAT_CNT_W-1:0] wc_page_m1 = {1'b0, ~wc_addr[PAGE_SHIFT-1:BEAT_SHIFT]};

  // W waits for its AW so that the memory port sees AW first
  reg [3:0] aw_ahead_reg;
  wire w_free = !w_valid_reg || m_wr_wready;
  wire wbeat_needs_data = (wbeat_reg <= wrec_data_m1_reg);
  wire                  w_step = wrec_valid_reg && w_free && (aw_ahead_reg != 4'd0) &&
      (!wbeat_needs_data || data_valid);
  wire                  w_burst_end = w_step &&
      ((wbeat_reg == wrec_split_m1_reg) || (wbeat_reg == wrec_beats_m1_reg));
  wire aw_accepted = m_wr_awvalid && m_wr_awready;

  always @(posedge clk) begin
    if (rst) begin
      aw_ahead_reg <= 4'd0;
    end else if (aw_accepted && !w_burst_end) begin
      aw_ahead_reg <= aw_ahead_reg + 4'd1;
    end else if (w_burst_end && !aw_accepted) begin
      aw_ahead_reg <= aw_ahead_reg - 4'd1;
    end
  end
  wire wrec_end = w_step && (wbeat_reg == wrec_beats_m1_reg);
  assign data_pop = w_step && wbeat_needs_data;
  assign wc_pop   = wc_valid && (!wrec_valid_reg || wrec_end);

  wire [DATA_W-1:0] w_cur = wbeat_needs_data ? data_head : {DATA_W{1'b0}};
  wire [DATA_W-1:0] w_prev = (wbeat_reg == 0) ? {DATA_W{1'b0}} : prev_reg;
  wire [2*DATA_W-1:0] w_pair = {w_cur, w_prev} << (wrec_rot_reg * 8);
  wire [DATA_W/8-1:0] strb_first = {(DATA_W / 8) {1'b1}} << wrec_rot_reg;
  wire [DATA_W/8-1:0] strb_last = {(DATA_W / 8) {1'b1}} >> (~wrec_end_reg);
  wire [          DATA_W/8-1:0] w_strb = ((wbeat_reg == 0) ? strb_first : {(DATA_W / 8) {1'b1}}) &
      ((wbeat_reg == wrec_beats_m1_reg) ? strb_last : {(DATA_W / 8) {1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      wrec_valid_reg <= 1'b0;
      wbeat_reg <= {BEAT_CNT_W{1'b0}};
    end else begin
      if (wc_pop) begin
        wrec_valid_reg <= 1'b1;
        wbeat_reg <= {BEAT_CNT_W{1'b0}};
      end else if (wrec_end) begin
        wrec_valid_reg <= 1'b0;
      end else if (w_step) begin
        wbeat_reg <= wbeat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wc_pop) begin
      wrec_rot_reg <= wc_addr[BEAT_SHIFT-1:0];
      wrec_beats_m1_reg <= wc_beats_m1;
      wrec_data_m1_reg <= {{(BEAT_CNT_W - 12 + BEAT_SHIFT) {1'b0}}, wc_lenm1[11:BEAT_SHIFT]};
      wrec_split_m1_reg <= (wc_beats_m1 > wc_page_m1) ? wc_page_m1 : wc_beats_m1;
      wrec_end_reg <= wc_span[BEAT_SHIFT-1:0];
    end
    if (w_step) prev_reg <= w_cur;
  end

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else if (w_step) begin
      w_valid_reg <= 1'b1;
    end else if (m_wr_wready) begin
      w_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_step) begin
      w_data_reg <= w_pair[2*DATA_W-1:DATA_W];
      w_strb_reg <= w_strb;
      w_last_reg <= w_burst_end;
    end
  end

  assign m_wr_wvalid = w_valid_reg;
  assign m_wr_wdata  = w_data_reg;
  assign m_wr_wstrb  = w_strb_reg;
  assign m_wr_wlast  = w_last_reg;

  // ------------------------------------------------------------------
  // Write responses per frame tag
  // ------------------------------------------------------------------
  reg  [FRAMES*BCNT_W-1:0] bcount_reg;
  reg  [       FRAMES-1:0] closed_reg;
  reg                      mem_error_reg;

  wire [        TAG_W-1:0] b_tag = m_wr_bid[MR_LOCAL_ID_W-1:WSEQ_W];
  wire [        TAG_W-1:0] head_tag = frm_head[FRM_W-1-:TAG_W];
  wire                     b_take = m_wr_bvalid && !rst;
  wire [       FRAMES-1:0] aw_tag_hot = {{(FRAMES - 1) {1'b0}}, 1'b1} << prep_tag_reg;
  wire [       FRAMES-1:0] b_tag_hot = {{(FRAMES - 1) {1'b0}}, 1'b1} << b_tag;
  wire [       FRAMES-1:0] head_tag_hot = {{(FRAMES - 1) {1'b0}}, 1'b1} << head_tag;
  assign m_wr_bready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      bcount_reg <= {(FRAMES * BCNT_W) {1'b0}};
      closed_reg <= {FRAMES{1'b0}};
      mem_error_reg <= 1'b0;
    end else begin
      for (i = 0; i < FRAMES; i = i + 1) begin
        bcount_reg[i*BCNT_W+:BCNT_W] <= bcount_reg[i*BCNT_W+:BCNT_W] +
            {{(BCNT_W - 1) {1'b0}}, aw_load && aw_tag_hot[i]} -
            {{(BCNT_W - 1) {1'b0}}, b_take && b_tag_hot[i]};
        if (close_now && aw_tag_hot[i]) closed_reg[i] <= 1'b1;
        else if (frame_complete && head_tag_hot[i]) closed_reg[i] <= 1'b0;
      end
      mem_error_reg <= b_take && (m_wr_bresp != 2'b00);
    end
  end

  assign cnt_mem_error = mem_error_reg;
  assign cnt_dup_no_space = 1'b0;

  // ------------------------------------------------------------------
  // In-order completion
  // ------------------------------------------------------------------
  wire [       7:0] head_src = frm_head[FRM_W-1-TAG_W-:8];
  wire [      23:0] head_psn = frm_head[FRM_W-1-TAG_W-8-:MR_PSN_W];
  wire              head_dup = frm_head[DCNT_W+MR_REC_CNT_W];
  wire [       6:0] head_gets = frm_head[DCNT_W+:MR_REC_CNT_W];
  wire [DCNT_W-1:0] head_mark = frm_head[DCNT_W-1:0];

  reg  [DCNT_W-1:0] desc_pop_cnt_reg;
  wire [DCNT_W-1:0] desc_behind = desc_pop_cnt_reg - head_mark;
  wire              descs_out = !desc_behind[DCNT_W-1];
  wire [BCNT_W-1:0] head_bcount = bcount_reg[head_tag*BCNT_W+:BCNT_W];
  wire              job_in_ready;
  wire              head_resp = (head_gets != 7'd0);

  assign frame_complete = frm_valid && closed_reg[head_tag] && (head_bcount == 0) &&
      (!head_resp || (descs_out && job_in_ready));

  reg        cmp_valid_reg;
  reg [ 7:0] cmp_src_reg;
  reg [23:0] cmp_psn_reg;
  reg        ack_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      desc_pop_cnt_reg <= {DCNT_W{1'b0}};
      cmp_valid_reg <= 1'b0;
      ack_valid_reg <= 1'b0;
    end else begin
      if (desc_pop) desc_pop_cnt_reg <= desc_pop_cnt_reg + 1'b1;
      // A duplicate was completed before, so it must not touch the window,
      // where its PSN may already stand for a frame one wrap later
      cmp_valid_reg <= frame_complete && !head_dup;
      ack_valid_reg <= frame_complete && !head_resp;
    end
  end

  always @(posedge clk) begin
    if (frame_complete) begin
      cmp_src_reg <= head_src;
      cmp_psn_reg <= head_psn;
    end
  end

  assign cmp_valid = cmp_valid_reg;
  assign cmp_src = cmp_src_reg;
  assign cmp_psn = cmp_psn_reg;
  assign ack_req_valid = ack_valid_reg;
  assign ack_req_peer = cmp_src_reg;

  // Jobs wait in a queue until the builder takes them
  wire [JOB_W-1:0] job_head;
  wire [      2:0] job_count;

  mr_fifo #(
      .WIDTH (JOB_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_job_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(frame_complete && head_resp),
      .s_ready(job_in_ready),
      .s_data({head_src, head_psn, head_gets, head_dup}),
      .m_valid(m_job_valid),
      .m_ready(m_job_ready),
      .m_data(job_head),
      .count(job_count)
  );

  assign {m_job_peer, m_job_psn, m_job_records, m_job_dup} = job_head;

  // Status fields that this release leaves unused
  wire unused_ok = &{1'b0, s_req_bytes, hdr_slot, data_count, awc_count, wc_count, desc_count,
      frm_count, job_count, prep_page_lo[32], m_wr_bid[WSEQ_W-1:0], NUM_PEERS[0],
      hdr_shifted[DATA_W-1:CHUNK_BITS], pair_shifted[2*DATA_W-1:DATA_W], awc_span[BEAT_SHIFT-1:0],
      w_pair[DATA_W-1:0], 1'b0};

  assign responder_idle = (walk_state_reg == WALK_IDLE) && (win_count_reg == 2'd0) &&
      (frames_out_reg == 0) && !desc_out_valid && !m_job_valid && !cmp_valid_reg &&
      !aw_valid_reg && !w_valid_reg && !prep_valid_reg && !wrec_valid_reg;

endmodule
