// GET data writer of the landing unit
module mr_land_write #(
    parameter integer DATA_W  = 512,
    parameter integer SEQ_W   = 4,
    parameter integer CHUNK_W = 2,
    parameter integer NIN_W   = 8
) (
    input wire clk,
    input wire rst,

    // Record commands
    input  wire               s_cmd_valid,
    output wire               s_cmd_ready,
    input  wire               s_cmd_get,
    input  wire               s_cmd_atomic,
    input  wire               s_cmd_last,
    input  wire [       12:0] s_cmd_len,
    input  wire [CHUNK_W-1:0] s_cmd_chunk,
    input  wire [  NIN_W-1:0] s_cmd_beats,
    input  wire [        4:0] s_cmd_index,

    // Record data beats
    input  wire              s_data_valid,
    output wire              s_data_ready,
    input  wire [DATA_W-1:0] s_data_beat,

    // Local addresses of GET records
    input  wire        s_laddr_valid,
    output wire        s_laddr_ready,
    input  wire [63:0] s_laddr,

    // Write bursts and frame marks, in W order
    output wire             m_aw_valid,
    input  wire             m_aw_ready,
    output wire [     63:0] m_aw_addr,
    output wire [      7:0] m_aw_len,
    output wire [SEQ_W-1:0] m_aw_seq,
    output wire             m_aw_mark,

    // Memory write data
    output wire                m_wr_wvalid,
    input  wire                m_wr_wready,
    output wire [  DATA_W-1:0] m_wr_wdata,
    output wire [DATA_W/8-1:0] m_wr_wstrb,
    output wire                m_wr_wlast,

    // Atomic results
    output wire             atomic_valid,
    output wire [SEQ_W-1:0] atomic_seq,
    output wire [      4:0] atomic_index,
    output wire [     63:0] atomic_value,

    output wire write_idle,
    output wire aw_idle
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer OFF_W = $clog2(BEAT_BYTES);
  localparam integer NOUT_W = MR_LEN_W - OFF_W + 2;

  // Writer states
  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_STREAM = 2'd1;
  localparam [1:0] W_ATOMIC = 2'd2;
  localparam [1:0] W_DRAIN = 2'd3;

  integer i;

  // Record setup: prepares the next record while the current one streams
  reg prep_valid_reg;
  reg prep_get_reg;
  reg prep_atomic_reg;
  reg prep_last_reg;
  reg [SEQ_W-1:0] prep_seq_reg;
  reg [SEQ_W-1:0] seq_next_reg;
  reg [NIN_W-1:0] prep_in_total_reg;
  reg [NOUT_W-1:0] prep_out_total_reg;
  reg [NOUT_W-1:0] prep_first_burst_reg;
  reg [NOUT_W-1:0] prep_second_beats_reg;
  reg prep_cross_reg;
  reg prep_lookahead_reg;
  reg [OFF_W-1:0] prep_shift_reg;
  reg [OFF_W-1:0] prep_dst_off_reg;
  reg [MR_LEN_W+1:0] prep_span_reg;
  reg [CHUNK_W-1:0] prep_chunk_reg;
  reg [4:0] prep_index_reg;
  reg [63:0] prep_addr_reg;
  reg [63:0] prep_next_page_reg;

  wire [OFF_W-1:0] cmd_src_off = {s_cmd_chunk, 4'd0};
  wire [OFF_W-1:0] cmd_dst_off = s_laddr[OFF_W-1:0];
  wire [MR_LEN_W+1:0] cmd_span = {2'b00, s_cmd_len} +
      {{(MR_LEN_W + 2 - OFF_W) {1'b0}}, cmd_dst_off};
  wire [NOUT_W-1:0] cmd_out_total = cmd_span[MR_LEN_W+1:OFF_W] +
      {{(NOUT_W - 1) {1'b0}}, (cmd_span[OFF_W-1:0] != {OFF_W{1'b0}})};
  wire [12:0] cmd_page_end = {1'b0, s_laddr[11:0]} + s_cmd_len;
  wire cmd_cross = (cmd_page_end > 13'd4096);
  wire [NOUT_W-1:0] cmd_page_beats = {{(NOUT_W - 7) {1'b0}}, 7'd64 - {1'b0, s_laddr[11:6]}};

  wire load;
  wire prep_take = s_cmd_valid && (!s_cmd_get || s_laddr_valid) && (!prep_valid_reg || load);
  assign s_cmd_ready   = prep_take;
  assign s_laddr_ready = prep_take && s_cmd_get;

  always @(posedge clk) begin
    if (rst) begin
      prep_valid_reg <= 1'b0;
      seq_next_reg   <= {SEQ_W{1'b0}};
    end else begin
      if (prep_take) prep_valid_reg <= 1'b1;
      else if (load) prep_valid_reg <= 1'b0;
      if (prep_take && s_cmd_last) seq_next_reg <= seq_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (prep_take) begin
      prep_get_reg <= s_cmd_get;
      prep_atomic_reg <= s_cmd_atomic;
      prep_last_reg <= s_cmd_last;
      prep_seq_reg <= seq_next_reg;
      prep_in_total_reg <= s_cmd_beats;
      prep_out_total_reg <= cmd_out_total;
      prep_first_burst_reg <= cmd_cross ? cmd_page_beats : cmd_out_total;
      prep_second_beats_reg <= cmd_out_total - cmd_page_beats;
      prep_cross_reg <= cmd_cross;
      prep_lookahead_reg <= (cmd_src_off >= cmd_dst_off);
      prep_shift_reg <= cmd_src_off - cmd_dst_off;
      prep_dst_off_reg <= cmd_dst_off;
      prep_span_reg <= cmd_span;
      prep_chunk_reg <= s_cmd_chunk;
      prep_index_reg <= s_cmd_index;
      prep_addr_reg <= {s_laddr[63:OFF_W], {OFF_W{1'b0}}};
      prep_next_page_reg <= {s_laddr[63:12] + 1'b1, 12'd0};
    end
  end

  // Writer
  reg [1:0] wr_state_reg;
  reg [SEQ_W-1:0] wr_seq_reg;
  reg [NIN_W-1:0] in_total_reg;
  reg [NIN_W-1:0] in_done_reg;
  reg [NOUT_W-1:0] out_total_reg;
  reg [NOUT_W-1:0] out_done_reg;
  reg [NOUT_W-1:0] first_burst_reg;
  reg lookahead_reg;
  reg [OFF_W-1:0] shift_reg;
  reg [OFF_W-1:0] dst_off_reg;
  reg [MR_LEN_W+1:0] span_left_reg;
  reg [DATA_W-1:0] hold_reg;
  reg [CHUNK_W-1:0] atomic_chunk_reg;
  reg [4:0] atomic_index_reg;

  // AW generation for the current record
  reg aw_second_pend_reg;
  reg aw_mark_pend_reg;
  reg [63:0] aw_addr_reg;
  reg [SEQ_W-1:0] aw_seq_reg;
  reg [NOUT_W-1:0] aw_second_beats_reg;
  assign aw_idle = !aw_second_pend_reg && !aw_mark_pend_reg;

  // W output register
  reg w_valid_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg [DATA_W/8-1:0] w_strb_reg;
  reg w_last_reg;
  wire w_free = !w_valid_reg || m_wr_wready;

  // Stream step: prime the hold register or emit one output beat
  wire in_more = (in_done_reg != in_total_reg);
  wire stream_prime = (wr_state_reg == W_STREAM) && lookahead_reg && (in_done_reg == {NIN_W{1'b0}});
  wire                stream_out_due = (wr_state_reg == W_STREAM) && !stream_prime &&
      (out_done_reg != out_total_reg);
  wire stream_emit = stream_out_due && w_free && (!in_more || s_data_valid);
  wire stream_done = (wr_state_reg == W_STREAM) && !stream_prime && (out_done_reg == out_total_reg);
  wire drain_beat = ((wr_state_reg == W_DRAIN) || stream_done) && in_more && s_data_valid;
  wire atomic_take = (wr_state_reg == W_ATOMIC) && s_data_valid;

  // The next record loads on the last beat of this one
  wire final_emit = stream_emit && (out_done_reg + 1'b1 == out_total_reg) &&
      (!in_more || (in_done_reg + 1'b1 == in_total_reg));
  assign load = prep_valid_reg && ((wr_state_reg == W_IDLE) || final_emit) && aw_idle &&
      (!prep_get_reg || m_aw_ready);

  wire data_pop = (stream_prime && s_data_valid) || (stream_emit && in_more) || drain_beat ||
      atomic_take;
  assign s_data_ready = data_pop;

  // Realign the window of two beats
  wire [2*DATA_W-1:0] window = {(in_more ? s_data_beat : {DATA_W{1'b0}}), hold_reg};
  wire [2*DATA_W-1:0] window_shifted = window >> {shift_reg, 3'd0};
  localparam [MR_LEN_W+1:0] SPAN_BEAT = BEAT_BYTES[MR_LEN_W+1:0];
  wire [MR_LEN_W+1:0] strobe_top = (span_left_reg > SPAN_BEAT) ? SPAN_BEAT : span_left_reg;
  reg  [DATA_W/8-1:0] strobe;
  always @(*) begin
    for (i = 0; i < DATA_W / 8; i = i + 1) begin
      strobe[i] = ((out_done_reg != {NOUT_W{1'b0}}) || (i >= dst_off_reg)) && (i < strobe_top);
    end
  end
  wire                beat_is_last = (out_done_reg + 1'b1 == out_total_reg) ||
      (out_done_reg + 1'b1 == first_burst_reg);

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

  assign m_wr_wvalid = w_valid_reg;
  assign m_wr_wdata  = w_data_reg;
  assign m_wr_wstrb  = w_strb_reg;
  assign m_wr_wlast  = w_last_reg;

  // Writer state
  always @(posedge clk) begin
    if (rst) begin
      wr_state_reg <= W_IDLE;
    end else if (load) begin
      if (prep_get_reg) wr_state_reg <= W_STREAM;
      else if (prep_atomic_reg) wr_state_reg <= W_ATOMIC;
      else wr_state_reg <= W_IDLE;
    end else begin
      case (wr_state_reg)
        W_STREAM: begin
          if (final_emit || (stream_done && !in_more)) wr_state_reg <= W_IDLE;
          else if (stream_done) wr_state_reg <= W_DRAIN;
        end
        W_DRAIN: begin
          if (!in_more) wr_state_reg <= W_IDLE;
        end
        W_ATOMIC: begin
          if (atomic_take) wr_state_reg <= W_IDLE;
        end
        default: ;
      endcase
    end
  end

  // Beat counts of the current record
  always @(posedge clk) begin
    if (rst) begin
      in_total_reg  <= {NIN_W{1'b0}};
      in_done_reg   <= {NIN_W{1'b0}};
      out_total_reg <= {NOUT_W{1'b0}};
      out_done_reg  <= {NOUT_W{1'b0}};
    end else if (load) begin
      in_total_reg  <= prep_in_total_reg;
      in_done_reg   <= {NIN_W{1'b0}};
      out_total_reg <= prep_out_total_reg;
      out_done_reg  <= {NOUT_W{1'b0}};
    end else begin
      if (data_pop) in_done_reg <= in_done_reg + 1'b1;
      if (stream_emit) out_done_reg <= out_done_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      wr_seq_reg <= prep_seq_reg;
      first_burst_reg <= prep_first_burst_reg;
      lookahead_reg <= prep_lookahead_reg;
      shift_reg <= prep_shift_reg;
      dst_off_reg <= prep_dst_off_reg;
      span_left_reg <= prep_span_reg;
      atomic_chunk_reg <= prep_chunk_reg;
      atomic_index_reg <= prep_index_reg;
    end else if (stream_emit) begin
      span_left_reg <= span_left_reg - SPAN_BEAT;
    end
    if (data_pop) hold_reg <= s_data_beat;
  end

  // AW requests: first burst at load, second burst past a 4 KB boundary, frame mark
  wire gen_first = load && prep_get_reg;
  wire gen_second = !gen_first && aw_second_pend_reg;
  // Send the frame mark behind the last AW, but after an atomic record's result is queued
  wire                gen_mark = !gen_first && !aw_second_pend_reg && aw_mark_pend_reg &&
      (wr_state_reg != W_ATOMIC);
  assign m_aw_valid = gen_first || (m_aw_ready && (gen_second || gen_mark));
  assign m_aw_addr = gen_first ? prep_addr_reg : aw_addr_reg;
  assign m_aw_len = gen_first ? prep_first_burst_reg[7:0] - 1'b1 : aw_second_beats_reg[7:0] - 1'b1;
  assign m_aw_seq = gen_first ? prep_seq_reg : aw_seq_reg;
  assign m_aw_mark = gen_mark;

  always @(posedge clk) begin
    if (rst) begin
      aw_second_pend_reg <= 1'b0;
      aw_mark_pend_reg   <= 1'b0;
    end else begin
      if (load) begin
        aw_second_pend_reg <= prep_get_reg && prep_cross_reg;
        aw_mark_pend_reg   <= prep_last_reg;
      end else if (m_aw_valid) begin
        if (gen_second) aw_second_pend_reg <= 1'b0;
        else aw_mark_pend_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      aw_addr_reg <= prep_next_page_reg;
      aw_seq_reg <= prep_seq_reg;
      aw_second_beats_reg <= prep_second_beats_reg;
    end
  end

  // Atomic result from the record's data chunk
  wire [127:0] atomic_bytes = s_data_beat[atomic_chunk_reg*128+:128];
  reg  [ 63:0] atomic_bytes_swapped;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      atomic_bytes_swapped[i*8+:8] = atomic_bytes[(7-i)*8+:8];
    end
  end

  assign atomic_valid = atomic_take;
  assign atomic_seq   = wr_seq_reg;
  assign atomic_index = atomic_index_reg;
  assign atomic_value = atomic_bytes_swapped;

  assign write_idle   = (wr_state_reg == W_IDLE) && !prep_valid_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{1'b0, window_shifted[2*DATA_W-1:DATA_W], aw_second_beats_reg[NOUT_W-1],
      atomic_bytes[127:64]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
