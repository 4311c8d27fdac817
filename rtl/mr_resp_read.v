// Read engine of the RESP builder
module mr_resp_read #(
    parameter integer DATA_W = 512,
    parameter integer FSLOT_W = 3,
    parameter integer POS_W = 16,
    parameter integer BUF_BEAT_W = 8
) (
    input wire clk,
    input wire rst,

    // Read commands, one a response record
    input  wire               s_cmd_valid,
    output wire               s_cmd_ready,
    input  wire               s_cmd_close,
    input  wire               s_cmd_skip,
    input  wire [FSLOT_W-1:0] s_cmd_fslot,
    input  wire [       63:0] s_cmd_raddr,
    input  wire [       12:0] s_cmd_length,
    input  wire [  POS_W-1:0] s_cmd_pos,

    // Memory read client
    output wire              m_rd_arvalid,
    input  wire              m_rd_arready,
    output wire [      63:0] m_rd_araddr,
    output wire [       7:0] m_rd_arlen,
    output wire [       7:0] m_rd_arid,
    input  wire              m_rd_rvalid,
    output wire              m_rd_rready,
    input  wire [DATA_W-1:0] m_rd_rdata,
    input  wire [       7:0] m_rd_rid,
    input  wire              m_rd_rlast,
    input  wire [       1:0] m_rd_rresp,

    // Frames whose data is all in the buffer
    input  wire                      fslot_free_valid,
    input  wire [       FSLOT_W-1:0] fslot_free_index,
    output wire [(1 << FSLOT_W)-1:0] fslot_ready,

    // Buffer writes of two consecutive beats
    output wire                  m_wr_valid,
    output wire [BUF_BEAT_W-1:0] m_wr_beat,
    output wire [  2*DATA_W-1:0] m_wr_data,
    output wire [2*DATA_W/8-1:0] m_wr_be,

    output wire read_idle
);
  `include "mr_defs.vh"

  // Geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer PAGE_SHIFT = 12;
  localparam integer BEAT_CNT_W = PAGE_SHIFT - BEAT_SHIFT + 1;
  localparam integer FSLOTS = 1 << FSLOT_W;
  localparam integer CTX_W = 5;
  localparam integer CTXS = 1 << CTX_W;
  localparam integer SOUT_W = 8;
  localparam integer ARC_W = 2 + FSLOT_W + MR_ADDR_W + MR_LEN_W + POS_W;

  integer i;
  integer c;

  // ------------------------------------------------------------------
  // Read commands and AR issue with 4 KB split
  // ------------------------------------------------------------------
  wire arc_valid;
  wire arc_pop;
  wire [ARC_W-1:0] arc_head;
  wire [3:0] arc_count;

  mr_fifo #(
      .WIDTH (ARC_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_arc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_cmd_valid),
      .s_ready(s_cmd_ready),
      .s_data({s_cmd_skip, s_cmd_close, s_cmd_fslot, s_cmd_raddr, s_cmd_length, s_cmd_pos}),
      .m_valid(arc_valid),
      .m_ready(arc_pop),
      .m_data(arc_head),
      .count(arc_count)
  );

  wire                  arc_skip = arc_head[ARC_W-1];
  wire                  arc_close = arc_head[ARC_W-2];
  wire [   FSLOT_W-1:0] arc_fslot = arc_head[ARC_W-3-:FSLOT_W];
  wire [ MR_ADDR_W-1:0] arc_addr = arc_head[POS_W+MR_LEN_W+:MR_ADDR_W];
  wire [  MR_LEN_W-1:0] arc_length = arc_head[POS_W+:MR_LEN_W];
  wire [     POS_W-1:0] arc_dpos = arc_head[POS_W-1:0];
  wire [          11:0] arc_lenm1 = arc_length[11:0] - 12'd1;
  wire [          12:0] arc_span = {7'd0, arc_addr[BEAT_SHIFT-1:0]} + {1'b0, arc_lenm1};
  wire [BEAT_CNT_W-1:0] arc_beats_m1 = arc_span[12:BEAT_SHIFT];
  wire [BEAT_CNT_W-1:0] arc_page_m1 = {1'b0, ~arc_addr[PAGE_SHIFT-1:BEAT_SHIFT]};
  wire                  arc_split = (arc_beats_m1 > arc_page_m1);

  reg                   rprep_valid_reg;
  reg                   rprep_phase_reg;
  reg                   rprep_close_reg;
  reg                   rprep_skip_reg;
  reg  [   FSLOT_W-1:0] rprep_fslot_reg;
  reg  [ MR_ADDR_W-1:0] rprep_addr_reg;
  reg                   rprep_split_reg;
  reg  [BEAT_CNT_W-1:0] rprep_len0_reg;
  reg  [BEAT_CNT_W-1:0] rprep_len1_reg;
  reg  [     POS_W-1:0] rprep_pos_reg;
  reg  [     POS_W-1:0] rprep_dpos_reg;
  reg  [     POS_W-1:0] rprep_epos_reg;

  reg                   ar_valid_reg;
  reg  [ MR_ADDR_W-1:0] ar_addr_reg;
  reg  [           7:0] ar_len_reg;
  reg  [           7:0] ar_id_reg;
  reg  [     CTX_W-1:0] next_ctx;
  reg                   ctx_free;
  reg  [      CTXS-1:0] ctx_busy_reg;

  wire                  ar_free = !ar_valid_reg || m_rd_arready;
  // Lowest free read context
  always @(*) begin
    ctx_free = 1'b0;
    next_ctx = {CTX_W{1'b0}};
    for (c = CTXS - 1; c >= 0; c = c - 1) begin
      if (!ctx_busy_reg[c]) begin
        ctx_free = 1'b1;
        next_ctx = c[CTX_W-1:0];
      end
    end
  end
  wire rprep_last = rprep_phase_reg || !rprep_split_reg;
  // An atomic record's data is already in the buffer, so it only passes its close
  wire ar_load = rprep_valid_reg && !rprep_skip_reg && ar_free && ctx_free;
  wire rprep_done = (ar_load && rprep_last) || (rprep_valid_reg && rprep_skip_reg);
  wire close_now = rprep_done && rprep_close_reg;
  assign arc_pop = arc_valid && (!rprep_valid_reg || rprep_done);

  always @(posedge clk) begin
    if (rst) begin
      rprep_valid_reg <= 1'b0;
      rprep_phase_reg <= 1'b0;
    end else begin
      if (arc_pop) begin
        rprep_valid_reg <= 1'b1;
        rprep_phase_reg <= 1'b0;
      end else if (rprep_done) begin
        rprep_valid_reg <= 1'b0;
      end else if (ar_load) begin
        rprep_phase_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (arc_pop) begin
      rprep_close_reg <= arc_close;
      rprep_skip_reg  <= arc_skip;
      rprep_fslot_reg <= arc_fslot;
      rprep_addr_reg  <= {arc_addr[MR_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      rprep_split_reg <= arc_split;
      rprep_len0_reg  <= arc_split ? arc_page_m1 : arc_beats_m1;
      rprep_len1_reg  <= arc_beats_m1 - arc_page_m1 - 1'b1;
      rprep_pos_reg   <= arc_dpos - {10'd0, arc_addr[BEAT_SHIFT-1:0]};
      rprep_dpos_reg  <= arc_dpos;
      rprep_epos_reg  <= arc_dpos + {3'b000, arc_length};
    end else if (ar_load) begin
      // Second burst starts where the first one ends
      rprep_pos_reg <= rprep_pos_reg + {{(POS_W - BEAT_CNT_W - BEAT_SHIFT) {1'b0}}, rprep_len0_reg,
                                        {BEAT_SHIFT{1'b0}}} + 16'd64;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
      end else if (m_rd_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  // Next 4 KB page, split so that no adder is wider than 32 bits
  wire [32:0] rprep_page_lo = {1'b0, rprep_addr_reg[43:12]} + 33'd1;
  wire [19:0] rprep_page_hi = rprep_addr_reg[63:44] + {19'd0, &rprep_addr_reg[43:12]};
  wire [MR_ADDR_W-1:0] rprep_next_page = {rprep_page_hi, rprep_page_lo[31:0], {PAGE_SHIFT{1'b0}}};

  always @(posedge clk) begin
    if (ar_load) begin
      ar_addr_reg <= rprep_phase_reg ? rprep_next_page : rprep_addr_reg;
      ar_len_reg  <= {{(8 - BEAT_CNT_W) {1'b0}}, rprep_phase_reg ? rprep_len1_reg : rprep_len0_reg};
      ar_id_reg   <= {{(8 - CTX_W) {1'b0}}, next_ctx};
    end
  end

  assign m_rd_arvalid = ar_valid_reg;
  assign m_rd_araddr  = ar_addr_reg;
  assign m_rd_arlen   = ar_len_reg;
  assign m_rd_arid    = ar_id_reg;

  // ------------------------------------------------------------------
  // Read contexts and per-frame outstanding bursts
  // ------------------------------------------------------------------
  reg  [     CTXS*POS_W-1:0] ctx_pos_reg;
  reg  [     CTXS*POS_W-1:0] ctx_dpos_reg;
  reg  [     CTXS*POS_W-1:0] ctx_epos_reg;
  reg  [   CTXS*FSLOT_W-1:0] ctx_fslot_reg;
  reg  [CTXS*BEAT_CNT_W-1:0] ctx_beat_reg;
  reg  [  FSLOTS*SOUT_W-1:0] fslot_out_reg;
  reg  [         FSLOTS-1:0] fslot_issued_reg;

  wire [          CTX_W-1:0] r_ctx = m_rd_rid[CTX_W-1:0];
  wire                       r_take = m_rd_rvalid && !rst;
  wire                       r_end = r_take && m_rd_rlast;
  wire [        FSLOT_W-1:0] r_fslot = ctx_fslot_reg[r_ctx*FSLOT_W+:FSLOT_W];
  wire [         FSLOTS-1:0] load_fslot_hot = {{(FSLOTS - 1) {1'b0}}, 1'b1} << rprep_fslot_reg;
  // A frame's bursts count as done once their last beat is in the buffer
  wire                       r2_end;
  wire [        FSLOT_W-1:0] r2_fslot;
  reg                        r2_valid_reg;
  reg                        r2_end_reg;
  reg  [        FSLOT_W-1:0] r2_fslot_reg;
  wire [         FSLOTS-1:0] r2_fslot_hot = {{(FSLOTS - 1) {1'b0}}, 1'b1} << r2_fslot;
  wire [           CTXS-1:0] load_ctx_hot = {{(CTXS - 1) {1'b0}}, 1'b1} << next_ctx;
  wire [           CTXS-1:0] r_ctx_hot = {{(CTXS - 1) {1'b0}}, 1'b1} << r_ctx;
  wire [         FSLOTS-1:0] free_fslot_hot = {{(FSLOTS - 1) {1'b0}}, 1'b1} << fslot_free_index;

  assign m_rd_rready = !rst;

  always @(posedge clk) begin
    if (rst) begin
      ctx_busy_reg <= {CTXS{1'b0}};
      fslot_out_reg <= {(FSLOTS * SOUT_W) {1'b0}};
      fslot_issued_reg <= {FSLOTS{1'b0}};
    end else begin
      for (i = 0; i < CTXS; i = i + 1) begin
        if (ar_load && load_ctx_hot[i]) ctx_busy_reg[i] <= 1'b1;
        else if (r_end && r_ctx_hot[i]) ctx_busy_reg[i] <= 1'b0;
      end
      for (i = 0; i < FSLOTS; i = i + 1) begin
        fslot_out_reg[i*SOUT_W+:SOUT_W] <= fslot_out_reg[i*SOUT_W+:SOUT_W] +
            {{(SOUT_W - 1) {1'b0}}, ar_load && load_fslot_hot[i]} -
            {{(SOUT_W - 1) {1'b0}}, r2_end && r2_fslot_hot[i]};
        if (close_now && load_fslot_hot[i]) fslot_issued_reg[i] <= 1'b1;
        else if (fslot_free_valid && free_fslot_hot[i]) fslot_issued_reg[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CTXS; i = i + 1) begin
      if (ar_load && load_ctx_hot[i]) begin
        ctx_pos_reg[i*POS_W+:POS_W] <= rprep_pos_reg;
        ctx_dpos_reg[i*POS_W+:POS_W] <= rprep_dpos_reg;
        ctx_epos_reg[i*POS_W+:POS_W] <= rprep_epos_reg;
        ctx_fslot_reg[i*FSLOT_W+:FSLOT_W] <= rprep_fslot_reg;
        ctx_beat_reg[i*BEAT_CNT_W+:BEAT_CNT_W] <= {BEAT_CNT_W{1'b0}};
      end else if (r_take && r_ctx_hot[i]) begin
        ctx_beat_reg[i*BEAT_CNT_W+:BEAT_CNT_W] <= ctx_beat_reg[i*BEAT_CNT_W+:BEAT_CNT_W] + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Read data placement
  // ------------------------------------------------------------------
  reg                   r1_valid_reg;
  reg                   r1_end_reg;
  reg  [   FSLOT_W-1:0] r1_fslot_reg;
  reg  [    DATA_W-1:0] r1_data_reg;
  reg  [     POS_W-1:0] r1_pos_reg;
  reg  [     POS_W-1:0] r1_dpos_reg;
  reg  [     POS_W-1:0] r1_epos_reg;

  wire [     POS_W-1:0] r_ctx_pos = ctx_pos_reg[r_ctx*POS_W+:POS_W];
  wire [BEAT_CNT_W-1:0] r_ctx_beat = ctx_beat_reg[r_ctx*BEAT_CNT_W+:BEAT_CNT_W];

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r_take;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r1_data_reg <= m_rd_rdata;
      r1_end_reg <= m_rd_rlast;
      r1_fslot_reg <= r_fslot;
      r1_pos_reg <= r_ctx_pos + {{(POS_W - BEAT_CNT_W - BEAT_SHIFT) {1'b0}}, r_ctx_beat,
                                 {BEAT_SHIFT{1'b0}}};
      r1_dpos_reg <= ctx_dpos_reg[r_ctx*POS_W+:POS_W];
      r1_epos_reg <= ctx_epos_reg[r_ctx*POS_W+:POS_W];
    end
  end

  // Rotate the beat over two buffer beats and keep the record's bytes only
  wire [  BEAT_SHIFT-1:0] r1_rot = r1_pos_reg[BEAT_SHIFT-1:0];
  wire [       POS_W-1:0] r1_base = {r1_pos_reg[POS_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
  wire [       POS_W-1:0] r1_lo = r1_dpos_reg - r1_base;
  wire [       POS_W-1:0] r1_hi = r1_epos_reg - r1_base;
  wire [    2*DATA_W-1:0] r1_pair = {{DATA_W{1'b0}}, r1_data_reg} << (r1_rot * 8);
  wire [2*BEAT_BYTES-1:0] r1_present = {{BEAT_BYTES{1'b0}}, {BEAT_BYTES{1'b1}}} << r1_rot;
  wire [             7:0] r1_lo_c = r1_lo[POS_W-1] ? 8'd0 : (r1_lo > 16'd128) ? 8'd128 : r1_lo[7:0];
  wire [             7:0] r1_hi_c = r1_hi[POS_W-1] ? 8'd0 : (r1_hi > 16'd128) ? 8'd128 : r1_hi[7:0];
  wire [2*BEAT_BYTES-1:0] below_hi = ~({(2 * BEAT_BYTES) {1'b1}} << r1_hi_c);
  wire [2*BEAT_BYTES-1:0] below_lo = ~({(2 * BEAT_BYTES) {1'b1}} << r1_lo_c);
  wire [2*BEAT_BYTES-1:0] r1_be = r1_present & below_hi & ~below_lo;

  reg  [  BUF_BEAT_W-1:0] r2_beat_reg;
  reg  [    2*DATA_W-1:0] r2_data_reg;
  reg  [2*BEAT_BYTES-1:0] r2_be_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_beat_reg <= r1_pos_reg[BEAT_SHIFT+:BUF_BEAT_W];
      r2_end_reg <= r1_end_reg;
      r2_fslot_reg <= r1_fslot_reg;
      r2_data_reg <= r1_pair;
      r2_be_reg <= r1_be;
    end
  end

  assign r2_end   = r2_valid_reg && r2_end_reg;
  assign r2_fslot = r2_fslot_reg;

  // Outputs
  genvar g;
  generate
    for (g = 0; g < FSLOTS; g = g + 1) begin : g_ready
      assign fslot_ready[g] = fslot_issued_reg[g] &&
          (fslot_out_reg[g*SOUT_W+:SOUT_W] == {SOUT_W{1'b0}});
    end
  endgenerate

  assign m_wr_valid = r2_valid_reg;
  assign m_wr_beat = r2_beat_reg;
  assign m_wr_data = r2_data_reg;
  assign m_wr_be = r2_be_reg;

  assign read_idle = (ctx_busy_reg == {CTXS{1'b0}}) && !ar_valid_reg && !rprep_valid_reg &&
      !arc_valid && !r1_valid_reg && !r2_valid_reg;

  // Fields this unit does not use, errors being counted by the memory port
  wire unused_ok = &{1'b0, arc_count, rprep_page_lo[32], arc_span[BEAT_SHIFT-1:0],
      m_rd_rid[7:CTX_W], m_rd_rresp, 1'b0};

endmodule
