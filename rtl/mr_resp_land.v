// Landing of RESP data at the requester
module mr_resp_land #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Accepted RESP frames
    input  wire              s_resp_valid,
    output wire              s_resp_ready,
    input  wire [       7:0] s_resp_src,
    input  wire [      23:0] s_resp_psn,
    input  wire [       6:0] s_resp_records,
    input  wire [      12:0] s_resp_bytes,
    input  wire              s_resp_body_valid,
    output wire              s_resp_body_ready,
    input  wire [DATA_W-1:0] s_resp_body_data,
    input  wire              s_resp_body_last,

    // WQE image read port 1
    output wire              m_img_valid,
    input  wire              m_img_ready,
    output wire [SLOT_W-1:0] m_img_slot,
    input  wire              img_rvalid,
    input  wire [     255:0] img_rdata,

    // Memory write client for GET data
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

    // Frame landed
    output wire        land_done_valid,
    output wire [ 7:0] land_done_peer,
    output wire [23:0] land_done_psn,

    // Atomic results
    output wire        result_valid,
    output wire [ 4:0] result_index,
    output wire [63:0] result_value,

    output wire land_idle,
    output wire cnt_mem_error
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer OFF_W = $clog2(BEAT_BYTES);
  localparam integer CHUNKS = BEAT_BYTES / MR_REC_HDR_BYTES;
  localparam integer CHUNK_W = $clog2(CHUNKS);
  localparam integer CPOS_W = MR_FRAME_BYTES_W - 4;
  localparam integer BEAT_IDX_W = CPOS_W - CHUNK_W;
  localparam integer NIN_W = BEAT_IDX_W + 1;
  localparam integer NOUT_W = MR_LEN_W - OFF_W + 2;
  localparam integer SEQ_W = 4;
  localparam integer FRAMES = 1 << SEQ_W;
  localparam integer OUTST_W = 8;

  // Record kinds
  localparam [1:0] K_SKIP = 2'd0;
  localparam [1:0] K_GET = 2'd1;
  localparam [1:0] K_ATOMIC = 2'd2;

  // Parser states
  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_HDR = 2'd1;
  localparam [1:0] P_DATA = 2'd2;
  localparam [1:0] P_DRAIN = 2'd3;

  // Writer states
  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_STREAM = 2'd1;
  localparam [1:0] W_ATOMIC = 2'd2;
  localparam [1:0] W_DRAIN = 2'd3;

  // Command word fields
  localparam integer C_KIND = 0;
  localparam integer C_LAST = 2;
  localparam integer C_LEN = 3;
  localparam integer C_CHUNK = C_LEN + MR_LEN_W;
  localparam integer C_NIN = C_CHUNK + CHUNK_W;
  localparam integer C_ASEQ = C_NIN + NIN_W;
  localparam integer CMD_W = C_ASEQ + 5;

  // AW queue fields
  localparam integer Q_ADDR = 0;
  localparam integer Q_LEN = 64;
  localparam integer Q_SEQ = 72;
  localparam integer Q_MARK = Q_SEQ + SEQ_W;
  localparam integer AWQ_W = Q_MARK + 1;

  integer i;

  // Frame queue, popped at land_done
  wire frame_push;
  wire frame_push_ready;
  wire frame_valid;
  wire frame_pop;
  wire [31:0] frame_data;
  wire [SEQ_W:0] frame_count;

  mr_fifo #(
      .WIDTH (32),
      .DEPTH (FRAMES),
      .ADDR_W(SEQ_W)
  ) u_frame_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(frame_push),
      .s_ready(frame_push_ready),
      .s_data({s_resp_src, s_resp_psn}),
      .m_valid(frame_valid),
      .m_ready(frame_pop),
      .m_data(frame_data),
      .count(frame_count)
  );

  // Record commands
  wire cmd_push;
  wire cmd_push_ready;
  wire [CMD_W-1:0] cmd_push_data;
  wire cmd_valid;
  wire cmd_pop;
  wire [CMD_W-1:0] cmd_data;
  wire [3:0] cmd_count;

  mr_fifo #(
      .WIDTH (CMD_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cmd_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(cmd_push),
      .s_ready(cmd_push_ready),
      .s_data(cmd_push_data),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data(cmd_data),
      .count(cmd_count)
  );

  // Record data beats, repeated where two records share a beat
  wire data_push;
  wire data_push_ready;
  wire data_valid;
  wire data_pop;
  wire [DATA_W-1:0] data_head;
  wire [3:0] data_count;

  mr_fifo #(
      .WIDTH (DATA_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_data_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(data_push),
      .s_ready(data_push_ready),
      .s_data(s_resp_body_data),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data(data_head),
      .count(data_count)
  );

  // Local addresses from the WQE image
  wire laddr_valid;
  wire laddr_pop;
  wire [63:0] laddr_head;
  wire laddr_push_ready;
  wire [3:0] laddr_count;

  mr_fifo #(
      .WIDTH (64),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_laddr_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(img_rvalid),
      .s_ready(laddr_push_ready),
      .s_data(img_rdata[MR_WQE_LADDR_LSB+:64]),
      .m_valid(laddr_valid),
      .m_ready(laddr_pop),
      .m_data(laddr_head),
      .count(laddr_count)
  );

  // Parser
  reg [1:0] parse_state;
  reg [6:0] rec_left;
  reg [CPOS_W-1:0] chunk_pos;
  reg [BEAT_IDX_W-1:0] beat_idx;
  reg [BEAT_IDX_W-1:0] data_last_beat;
  reg data_keep;
  reg data_end_stays;
  reg [1:0] img_inflight;

  // Decode the header at the chunk pointer
  wire [127:0] hdr_chunk = s_resp_body_data[chunk_pos[CHUNK_W-1:0]*128+:128];
  wire [3:0] hdr_opcode = hdr_chunk[7:4];
  wire [MR_LEN_W-1:0] hdr_len = {1'b0, hdr_chunk[3:0], hdr_chunk[15:8]} + 1'b1;
  wire [15:0] hdr_slot = {hdr_chunk[39:32], hdr_chunk[47:40]};
  wire [15:0] hdr_aseq = {hdr_chunk[55:48], hdr_chunk[63:56]};
  wire hdr_is_get = (hdr_opcode == MR_OP_GET);
  wire hdr_is_atomic = (hdr_opcode == MR_OP_FADD) || (hdr_opcode == MR_OP_CAS);
  wire [1:0] hdr_kind = hdr_is_get ? K_GET : (hdr_is_atomic ? K_ATOMIC : K_SKIP);
  wire [CPOS_W-1:0] hdr_data_chunks = hdr_is_atomic ? {{(CPOS_W - 1) {1'b0}}, 1'b1} :
      hdr_len[MR_LEN_W-1:4] + {{(CPOS_W - 1) {1'b0}}, (hdr_len[3:0] != 4'd0)};
  wire [CPOS_W-1:0] hdr_first_chunk = chunk_pos + 1'b1;
  wire [CPOS_W-1:0] hdr_last_chunk = chunk_pos + hdr_data_chunks;
  wire [CPOS_W-1:0] hdr_next_chunk = hdr_last_chunk + 1'b1;
  wire [BEAT_IDX_W-1:0] hdr_first_beat = hdr_first_chunk[CPOS_W-1:CHUNK_W];
  wire [BEAT_IDX_W-1:0] hdr_last_beat = hdr_last_chunk[CPOS_W-1:CHUNK_W];
  wire hdr_keeps_data = (hdr_kind != K_SKIP);
  wire hdr_data_here = (hdr_first_beat == beat_idx);
  wire hdr_ends_here = (hdr_last_beat == beat_idx);
  wire hdr_more = (rec_left != 7'd1);
  wire hdr_next_in_last = (hdr_next_chunk[CPOS_W-1:CHUNK_W] == hdr_last_beat) && hdr_more;

  // Room for the record in every queue it feeds
  wire img_room = ({2'b00, img_inflight} + laddr_count) < 4'd7;
  wire hdr_room = cmd_push_ready && (!hdr_keeps_data || !hdr_data_here || data_push_ready) &&
      (!hdr_is_get || img_room);
  wire hdr_go_pre = (parse_state == P_HDR) && (rec_left != 7'd0) && s_resp_body_valid && hdr_room;
  assign m_img_valid = hdr_go_pre && hdr_is_get;
  assign m_img_slot  = hdr_slot[SLOT_W-1:0];
  wire hdr_go = hdr_go_pre && (!hdr_is_get || m_img_ready);

  wire data_go = (parse_state == P_DATA) && s_resp_body_valid && (!data_keep || data_push_ready);
  wire data_at_end = (beat_idx == data_last_beat);
  wire drain_go = ((parse_state == P_DRAIN) ||
                   ((parse_state == P_HDR) && (rec_left == 7'd0))) && s_resp_body_valid;

  // Pop the input beat unless the next header sits in it
  wire body_pop = (hdr_go && !(hdr_ends_here && hdr_next_in_last)) ||
      (data_go && !(data_at_end && data_end_stays)) || drain_go;
  assign s_resp_body_ready = body_pop;

  // Frame acceptance
  assign s_resp_ready = (parse_state == P_IDLE) && frame_push_ready &&
      ((s_resp_records != 7'd0) || cmd_push_ready);
  wire frame_take = s_resp_valid && s_resp_ready;
  assign frame_push = frame_take;

  // Commands and data pushes
  wire empty_frame_cmd = frame_take && (s_resp_records == 7'd0);
  assign cmd_push = hdr_go || empty_frame_cmd;
  assign cmd_push_data[C_KIND+:2] = empty_frame_cmd ? K_SKIP : hdr_kind;
  assign cmd_push_data[C_LAST] = empty_frame_cmd || !hdr_more;
  assign cmd_push_data[C_LEN+:MR_LEN_W] = hdr_len;
  assign cmd_push_data[C_CHUNK+:CHUNK_W] = hdr_first_chunk[CHUNK_W-1:0];
  assign cmd_push_data[C_NIN+:NIN_W] = {1'b0, hdr_last_beat - hdr_first_beat} + 1'b1;
  assign cmd_push_data[C_ASEQ+:5] = hdr_aseq[4:0];
  assign data_push = (hdr_go && hdr_keeps_data && hdr_data_here) || (data_go && data_keep);

  // Parser state
  always @(posedge clk) begin
    if (rst) begin
      parse_state <= P_IDLE;
    end else begin
      case (parse_state)
        P_IDLE: begin
          if (frame_take) begin
            if (s_resp_bytes == {MR_FRAME_BYTES_W{1'b0}}) parse_state <= P_IDLE;
            else if (s_resp_records == 7'd0) parse_state <= P_DRAIN;
            else parse_state <= P_HDR;
          end
        end
        P_HDR: begin
          if (drain_go && s_resp_body_last) parse_state <= P_IDLE;
          else if (drain_go) parse_state <= P_DRAIN;
          else if (hdr_go) begin
            if (!hdr_ends_here) parse_state <= P_DATA;
            else if (!hdr_more && s_resp_body_last && body_pop) parse_state <= P_IDLE;
            else if (!hdr_more) parse_state <= P_DRAIN;
          end
        end
        P_DATA: begin
          if (data_go && data_at_end) begin
            if (rec_left != 7'd0) parse_state <= P_HDR;
            else if (s_resp_body_last) parse_state <= P_IDLE;
            else parse_state <= P_DRAIN;
          end
        end
        default: begin
          if (drain_go && s_resp_body_last) parse_state <= P_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (frame_take) begin
      rec_left  <= s_resp_records;
      chunk_pos <= {CPOS_W{1'b0}};
      beat_idx  <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (hdr_go) begin
        rec_left <= rec_left - 1'b1;
        chunk_pos <= hdr_next_chunk;
        data_last_beat <= hdr_last_beat;
        data_keep <= hdr_keeps_data;
        data_end_stays <= hdr_next_in_last;
      end
      if (body_pop) beat_idx <= beat_idx + 1'b1;
    end
  end

  // Image reads in flight
  wire img_fire = m_img_valid && m_img_ready;
  always @(posedge clk) begin
    if (rst) img_inflight <= 2'd0;
    else img_inflight <= img_inflight + {1'b0, img_fire} - {1'b0, img_rvalid};
  end

  // Record setup: prepares the next record while the current one streams
  reg prep_valid;
  reg [1:0] prep_kind;
  reg prep_last;
  reg [SEQ_W-1:0] prep_seq;
  reg [SEQ_W-1:0] seq_next;
  reg [NIN_W-1:0] prep_in_total;
  reg [NOUT_W-1:0] prep_out_total;
  reg [NOUT_W-1:0] prep_first_burst;
  reg [NOUT_W-1:0] prep_second_beats;
  reg prep_cross;
  reg prep_lookahead;
  reg [OFF_W-1:0] prep_shift;
  reg [OFF_W-1:0] prep_dst_off;
  reg [MR_LEN_W+1:0] prep_span;
  reg [CHUNK_W-1:0] prep_chunk;
  reg [4:0] prep_index;
  reg [63:0] prep_addr;
  reg [63:0] prep_next_page;

  wire [1:0] cmd_kind = cmd_data[C_KIND+:2];
  wire [MR_LEN_W-1:0] cmd_len = cmd_data[C_LEN+:MR_LEN_W];
  wire [CHUNK_W-1:0] cmd_chunk = cmd_data[C_CHUNK+:CHUNK_W];
  wire [OFF_W-1:0] cmd_src_off = {cmd_chunk, 4'd0};
  wire [OFF_W-1:0] cmd_dst_off = laddr_head[OFF_W-1:0];
  wire [MR_LEN_W+1:0] cmd_span = {2'b00, cmd_len} + {{(MR_LEN_W + 2 - OFF_W) {1'b0}}, cmd_dst_off};
  wire [NOUT_W-1:0] cmd_out_total = cmd_span[MR_LEN_W+1:OFF_W] +
      {{(NOUT_W - 1) {1'b0}}, (cmd_span[OFF_W-1:0] != {OFF_W{1'b0}})};
  wire [12:0] cmd_page_end = {1'b0, laddr_head[11:0]} + cmd_len;
  wire cmd_cross = (cmd_page_end > 13'd4096);
  wire [NOUT_W-1:0] cmd_page_beats = {{(NOUT_W - 7) {1'b0}}, 7'd64 - {1'b0, laddr_head[11:6]}};

  wire load;
  wire prep_take = cmd_valid && ((cmd_kind != K_GET) || laddr_valid) && (!prep_valid || load);
  assign cmd_pop   = prep_take;
  assign laddr_pop = prep_take && (cmd_kind == K_GET);

  always @(posedge clk) begin
    if (rst) begin
      prep_valid <= 1'b0;
      seq_next   <= {SEQ_W{1'b0}};
    end else begin
      if (prep_take) prep_valid <= 1'b1;
      else if (load) prep_valid <= 1'b0;
      if (prep_take && cmd_data[C_LAST]) seq_next <= seq_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (prep_take) begin
      prep_kind <= cmd_kind;
      prep_last <= cmd_data[C_LAST];
      prep_seq <= seq_next;
      prep_in_total <= cmd_data[C_NIN+:NIN_W];
      prep_out_total <= cmd_out_total;
      prep_first_burst <= cmd_cross ? cmd_page_beats : cmd_out_total;
      prep_second_beats <= cmd_out_total - cmd_page_beats;
      prep_cross <= cmd_cross;
      prep_lookahead <= (cmd_src_off >= cmd_dst_off);
      prep_shift <= cmd_src_off - cmd_dst_off;
      prep_dst_off <= cmd_dst_off;
      prep_span <= cmd_span;
      prep_chunk <= cmd_chunk;
      prep_index <= cmd_data[C_ASEQ+:5];
      prep_addr <= {laddr_head[63:OFF_W], {OFF_W{1'b0}}};
      prep_next_page <= {laddr_head[63:12] + 1'b1, 12'd0};
    end
  end

  // Writer
  reg [1:0] wr_state;
  reg [SEQ_W-1:0] wr_seq;
  reg [NIN_W-1:0] in_total;
  reg [NIN_W-1:0] in_done;
  reg [NOUT_W-1:0] out_total;
  reg [NOUT_W-1:0] out_done;
  reg [NOUT_W-1:0] first_burst;
  reg lookahead;
  reg [OFF_W-1:0] shift;
  reg [OFF_W-1:0] dst_off;
  reg [MR_LEN_W+1:0] span_left;
  reg [DATA_W-1:0] hold;
  reg [CHUNK_W-1:0] atomic_chunk;
  reg [4:0] atomic_index;

  // AW generation for the current record
  reg aw_second_pend;
  reg aw_mark_pend;
  reg [63:0] aw_addr;
  reg [SEQ_W-1:0] aw_seq;
  reg [NOUT_W-1:0] aw_second_beats;
  wire aw_idle = !aw_second_pend && !aw_mark_pend;

  // W output register
  reg w_valid_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg [DATA_W/8-1:0] w_strb_reg;
  reg w_last_reg;
  wire w_free = !w_valid_reg || m_wr_wready;

  // Stream step: prime the hold register or emit one output beat
  wire in_more = (in_done != in_total);
  wire stream_prime = (wr_state == W_STREAM) && lookahead && (in_done == {NIN_W{1'b0}});
  wire stream_out_due = (wr_state == W_STREAM) && !stream_prime && (out_done != out_total);
  wire stream_emit = stream_out_due && w_free && (!in_more || data_valid);
  wire stream_done = (wr_state == W_STREAM) && !stream_prime && (out_done == out_total);
  wire drain_beat = ((wr_state == W_DRAIN) || stream_done) && in_more && data_valid;
  wire atomic_take = (wr_state == W_ATOMIC) && data_valid;

  // The next record loads on the last beat of this one
  wire final_emit = stream_emit && (out_done + 1'b1 == out_total) &&
      (!in_more || (in_done + 1'b1 == in_total));
  wire awq_push_ready;
  assign load = prep_valid && ((wr_state == W_IDLE) || final_emit) && aw_idle &&
      ((prep_kind != K_GET) || awq_push_ready);

  assign data_pop = (stream_prime && data_valid) || (stream_emit && in_more) || drain_beat ||
      atomic_take;

  // Realign the window of two beats
  wire [2*DATA_W-1:0] window = {(in_more ? data_head : {DATA_W{1'b0}}), hold};
  wire [2*DATA_W-1:0] window_shifted = window >> {shift, 3'd0};
  localparam [MR_LEN_W+1:0] SPAN_BEAT = BEAT_BYTES[MR_LEN_W+1:0];
  wire [MR_LEN_W+1:0] strobe_top = (span_left > SPAN_BEAT) ? SPAN_BEAT : span_left;
  reg  [DATA_W/8-1:0] strobe;
  always @(*) begin
    for (i = 0; i < DATA_W / 8; i = i + 1) begin
      strobe[i] = ((out_done != {NOUT_W{1'b0}}) || (i >= dst_off)) && (i < strobe_top);
    end
  end
  wire beat_is_last = (out_done + 1'b1 == out_total) || (out_done + 1'b1 == first_burst);

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else if (w_free) begin
      w_valid_reg <= stream_emit;
    end
  end

  always @(posedge clk) begin
    if (stream_emit) begin
      w_data_reg <= window_shifted[DATA_W-1:0];
      w_strb_reg <= strobe;
      w_last_reg <= beat_is_last;
    end
  end

  // Writer state
  always @(posedge clk) begin
    if (rst) begin
      wr_state <= W_IDLE;
    end else if (load) begin
      if (prep_kind == K_GET) wr_state <= W_STREAM;
      else if (prep_kind == K_ATOMIC) wr_state <= W_ATOMIC;
      else wr_state <= W_IDLE;
    end else begin
      case (wr_state)
        W_STREAM: begin
          if (final_emit || (stream_done && !in_more)) wr_state <= W_IDLE;
          else if (stream_done) wr_state <= W_DRAIN;
        end
        W_DRAIN: begin
          if (!in_more) wr_state <= W_IDLE;
        end
        W_ATOMIC: begin
          if (atomic_take) wr_state <= W_IDLE;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (load) begin
      wr_seq <= prep_seq;
      in_total <= prep_in_total;
      in_done <= {NIN_W{1'b0}};
      out_total <= prep_out_total;
      out_done <= {NOUT_W{1'b0}};
      first_burst <= prep_first_burst;
      lookahead <= prep_lookahead;
      shift <= prep_shift;
      dst_off <= prep_dst_off;
      span_left <= prep_span;
      atomic_chunk <= prep_chunk;
      atomic_index <= prep_index;
    end else begin
      if (data_pop) in_done <= in_done + 1'b1;
      if (stream_emit) begin
        out_done  <= out_done + 1'b1;
        span_left <= span_left - SPAN_BEAT;
      end
    end
    if (data_pop) hold <= data_head;
  end

  // AW requests: first burst at load, second burst past a 4 KB boundary, frame mark
  wire awq_push;
  wire [AWQ_W-1:0] awq_push_data;
  wire awq_valid;
  wire awq_pop;
  wire [AWQ_W-1:0] awq_data;
  wire [3:0] awq_count;

  wire gen_first = load && (prep_kind == K_GET);
  wire gen_second = !gen_first && aw_second_pend;
  // Send the frame mark behind the last AW, but after an atomic record's result is queued
  wire gen_mark = !gen_first && !aw_second_pend && aw_mark_pend && (wr_state != W_ATOMIC);
  assign awq_push = gen_first || (awq_push_ready && (gen_second || gen_mark));
  assign awq_push_data[Q_ADDR+:64] = gen_first ? prep_addr : aw_addr;
  assign awq_push_data[Q_LEN+:8] = gen_first ? prep_first_burst[7:0] - 1'b1 :
      aw_second_beats[7:0] - 1'b1;
  assign awq_push_data[Q_SEQ+:SEQ_W] = gen_first ? prep_seq : aw_seq;
  assign awq_push_data[Q_MARK] = gen_mark;

  always @(posedge clk) begin
    if (rst) begin
      aw_second_pend <= 1'b0;
      aw_mark_pend   <= 1'b0;
    end else begin
      if (load) begin
        aw_second_pend <= (prep_kind == K_GET) && prep_cross;
        aw_mark_pend   <= prep_last;
      end else if (awq_push) begin
        if (gen_second) aw_second_pend <= 1'b0;
        else aw_mark_pend <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      aw_addr <= prep_next_page;
      aw_seq <= prep_seq;
      aw_second_beats <= prep_second_beats;
    end
  end

  mr_fifo #(
      .WIDTH (AWQ_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_aw_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(awq_push),
      .s_ready(awq_push_ready),
      .s_data(awq_push_data),
      .m_valid(awq_valid),
      .m_ready(awq_pop),
      .m_data(awq_data),
      .count(awq_count)
  );

  // AW issue and B accounting per frame
  wire awq_mark = awq_data[Q_MARK];
  wire [SEQ_W-1:0] awq_seq = awq_data[Q_SEQ+:SEQ_W];
  assign m_wr_awvalid = awq_valid && !awq_mark;
  assign m_wr_awaddr = awq_data[Q_ADDR+:64];
  assign m_wr_awlen = awq_data[Q_LEN+:8];
  assign m_wr_awid = {{(8 - SEQ_W) {1'b0}}, awq_seq};
  wire aw_fire = m_wr_awvalid && m_wr_awready;
  wire mark_fire = awq_valid && awq_mark;
  assign awq_pop = aw_fire || mark_fire;

  assign m_wr_wvalid = w_valid_reg;
  assign m_wr_wdata = w_data_reg;
  assign m_wr_wstrb = w_strb_reg;
  assign m_wr_wlast = w_last_reg;
  assign m_wr_bready = 1'b1;
  wire b_fire = m_wr_bvalid;
  wire [SEQ_W-1:0] b_seq = m_wr_bid[SEQ_W-1:0];

  reg [OUTST_W-1:0] outstanding[0:FRAMES-1];
  reg [FRAMES-1:0] closed_reg;

  // Flat copy of the counts for the bound checker
  reg [FRAMES*OUTST_W-1:0] outstanding_flat;
  always @(*) begin
    for (i = 0; i < FRAMES; i = i + 1) outstanding_flat[i*OUTST_W+:OUTST_W] = outstanding[i];
  end
  reg [SEQ_W-1:0] done_seq;

  always @(posedge clk) begin
    for (i = 0; i < FRAMES; i = i + 1) begin
      if (rst) begin
        outstanding[i] <= {OUTST_W{1'b0}};
      end else begin
        outstanding[i] <= outstanding[i] +
            {{(OUTST_W - 1) {1'b0}}, aw_fire && (awq_seq == i[SEQ_W-1:0])} -
            {{(OUTST_W - 1) {1'b0}}, b_fire && (b_seq == i[SEQ_W-1:0])};
      end
    end
  end

  // Atomic results wait for their frame
  wire res_push = atomic_take;
  wire res_push_ready;
  wire res_valid;
  wire res_pop;
  wire [SEQ_W+5+64-1:0] res_data;
  wire [6:0] res_count;
  wire [127:0] atomic_bytes = data_head[atomic_chunk*128+:128];
  reg [63:0] atomic_value;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      atomic_value[i*8+:8] = atomic_bytes[(7-i)*8+:8];
    end
  end

  mr_fifo #(
      .WIDTH (SEQ_W + 5 + 64),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_result_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(res_push),
      .s_ready(res_push_ready),
      .s_data({wr_seq, atomic_index, atomic_value}),
      .m_valid(res_valid),
      .m_ready(res_pop),
      .m_data(res_data),
      .count(res_count)
  );

  // Retire frames in order
  // Results and land_done of a frame wait for every B response of it
  wire head_written = frame_valid && closed_reg[done_seq] &&
      (outstanding[done_seq] == {OUTST_W{1'b0}});
  wire res_of_head = res_valid && (res_data[69+:SEQ_W] == done_seq);
  wire res_for_head = head_written && res_of_head;
  wire frame_landed = head_written && !res_of_head;
  assign res_pop   = res_for_head;
  assign frame_pop = frame_landed;

  always @(posedge clk) begin
    if (rst) begin
      closed_reg <= {FRAMES{1'b0}};
      done_seq   <= {SEQ_W{1'b0}};
    end else begin
      for (i = 0; i < FRAMES; i = i + 1) begin
        if (mark_fire && (awq_seq == i[SEQ_W-1:0])) closed_reg[i] <= 1'b1;
        else if (frame_landed && (done_seq == i[SEQ_W-1:0])) closed_reg[i] <= 1'b0;
      end
      if (frame_landed) done_seq <= done_seq + 1'b1;
    end
  end

  // Output pulses
  reg land_valid_reg;
  reg [31:0] land_data_reg;
  reg result_valid_reg;
  reg [68:0] result_data_reg;
  reg mem_error_reg;
  always @(posedge clk) begin
    if (rst) begin
      land_valid_reg <= 1'b0;
      result_valid_reg <= 1'b0;
      mem_error_reg <= 1'b0;
    end else begin
      land_valid_reg <= frame_landed;
      result_valid_reg <= res_for_head;
      mem_error_reg <= b_fire && (m_wr_bresp != 2'b00);
    end
  end

  always @(posedge clk) begin
    if (frame_landed) land_data_reg <= frame_data;
    if (res_for_head) result_data_reg <= res_data[68:0];
  end

  assign land_done_valid = land_valid_reg;
  assign land_done_peer = land_data_reg[31:24];
  assign land_done_psn = land_data_reg[23:0];
  assign result_valid = result_valid_reg;
  assign result_index = result_data_reg[68:64];
  assign result_value = result_data_reg[63:0];
  assign cnt_mem_error = mem_error_reg;

  // Idle
  reg idle_reg;
  always @(posedge clk) begin
    if (rst) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= (parse_state == P_IDLE) && !s_resp_valid && (wr_state == W_IDLE) && !prep_valid &&
          !cmd_valid && !data_valid && !laddr_valid && (img_inflight == 2'd0) && aw_idle &&
          !awq_valid && !w_valid_reg && !frame_valid && !res_valid;
    end
  end
  assign land_idle = idle_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{1'b0, frame_count, cmd_count, data_count, laddr_count, awq_count,
      res_count, res_push_ready, laddr_push_ready, hdr_slot[15:SLOT_W], hdr_aseq[15:5],
      img_rdata, m_wr_bid, window_shifted[2*DATA_W-1:DATA_W], hdr_chunk[127:64],
      hdr_chunk[31:16], aw_second_beats[NOUT_W-1], outstanding_flat};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
