// PUT write engine of the responder
module mr_put_write #(
    parameter integer DATA_W = 512,
    parameter integer TAG_W  = 5
) (
    input wire clk,
    input wire rst,

    // PUT data aligned to the record start
    input  wire              s_data_valid,
    output wire              s_data_ready,
    input  wire [DATA_W-1:0] s_data_beat,

    // Write commands: one per PUT record and one closing each frame
    input  wire             s_cmd_valid,
    output wire             s_cmd_ready,
    input  wire             s_cmd_close,
    input  wire             s_cmd_put,
    input  wire [TAG_W-1:0] s_cmd_tag,
    input  wire [     63:0] s_cmd_raddr,
    input  wire [     11:0] s_cmd_lenm1,

    // Memory write client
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

    // Writes of the oldest frame
    input  wire [TAG_W-1:0] head_tag,
    input  wire             frame_complete,
    output wire             head_written,

    output wire put_idle
);
  `include "mr_defs.vh"

  // Beat geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_BEATS_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam integer BEAT_CNT_W = PAGE_BEATS_W + 1;

  // Frame tags and write IDs
  localparam integer FRAMES = 1 << TAG_W;
  localparam integer WSEQ_W = MR_LOCAL_ID_W - TAG_W;
  localparam integer BCNT_W = 8;

  // Queue entry widths
  localparam integer AWC_W = 1 + 1 + TAG_W + MR_ADDR_W + 12;
  localparam integer WC_W = PAGE_SHIFT + 12;

  integer i;

  // ------------------------------------------------------------------
  // Queues from the walker
  // ------------------------------------------------------------------
  wire data_ready;
  wire data_valid;
  wire data_pop;
  wire [DATA_W-1:0] data_head;
  wire [2:0] data_count;

  mr_fifo #(
      .WIDTH (DATA_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_data_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_data_valid),
      .s_ready(data_ready),
      .s_data(s_data_beat),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data(data_head),
      .count(data_count)
  );

  assign s_data_ready = data_ready;

  wire awc_ready;
  wire awc_valid;
  wire awc_pop;
  wire [AWC_W-1:0] awc_head;
  wire [3:0] awc_count;

  mr_fifo #(
      .WIDTH (AWC_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_awc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_cmd_valid),
      .s_ready(awc_ready),
      .s_data({s_cmd_close, s_cmd_put, s_cmd_tag, s_cmd_raddr, s_cmd_lenm1}),
      .m_valid(awc_valid),
      .m_ready(awc_pop),
      .m_data(awc_head),
      .count(awc_count)
  );

  wire wc_ready;
  wire wc_valid;
  wire wc_pop;
  wire [WC_W-1:0] wc_head;
  wire [3:0] wc_count;

  mr_fifo #(
      .WIDTH (WC_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_wc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_cmd_valid && s_cmd_put),
      .s_ready(wc_ready),
      .s_data({s_cmd_raddr[PAGE_SHIFT-1:0], s_cmd_lenm1}),
      .m_valid(wc_valid),
      .m_ready(wc_pop),
      .m_data(wc_head),
      .count(wc_count)
  );

  // A PUT command needs room in both queues
  assign s_cmd_ready = awc_ready && (!s_cmd_put || wc_ready);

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

  wire [        TAG_W-1:0] b_tag = m_wr_bid[MR_LOCAL_ID_W-1:WSEQ_W];
  wire                     b_take = m_wr_bvalid && !rst;
  wire [       FRAMES-1:0] aw_tag_hot = {{(FRAMES - 1) {1'b0}}, 1'b1} << prep_tag_reg;
  wire [       FRAMES-1:0] b_tag_hot = {{(FRAMES - 1) {1'b0}}, 1'b1} << b_tag;
  wire [       FRAMES-1:0] head_tag_hot = {{(FRAMES - 1) {1'b0}}, 1'b1} << head_tag;
  assign m_wr_bready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      bcount_reg <= {(FRAMES * BCNT_W) {1'b0}};
      closed_reg <= {FRAMES{1'b0}};
    end else begin
      for (i = 0; i < FRAMES; i = i + 1) begin
        bcount_reg[i*BCNT_W+:BCNT_W] <= bcount_reg[i*BCNT_W+:BCNT_W] +
            {{(BCNT_W - 1) {1'b0}}, aw_load && aw_tag_hot[i]} -
            {{(BCNT_W - 1) {1'b0}}, b_take && b_tag_hot[i]};
        if (close_now && aw_tag_hot[i]) closed_reg[i] <= 1'b1;
        else if (frame_complete && head_tag_hot[i]) closed_reg[i] <= 1'b0;
      end
    end
  end

  // Every write of the head frame has its B response
  wire [BCNT_W-1:0] head_bcount = bcount_reg[head_tag*BCNT_W+:BCNT_W];
  assign head_written = closed_reg[head_tag] && (head_bcount == 0);

  assign put_idle = !aw_valid_reg && !w_valid_reg && !prep_valid_reg && !wrec_valid_reg;

  wire unused_ok = &{1'b0, data_count, awc_count, wc_count, prep_page_lo[32],
      m_wr_bid[WSEQ_W-1:0], m_wr_bresp, awc_span[BEAT_SHIFT-1:0], w_pair[DATA_W-1:0], 1'b0};

endmodule
