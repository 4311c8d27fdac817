// Submission ring fetcher
module mr_sq_fetch #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [63:0] cfg_sq_base,
    input wire [ 3:0] cfg_sq_size_log2,
    input wire [15:0] sq_tail,
    input wire [15:0] sq_head,
    input wire        sq_ring_reset,

    // Memory read client
    output wire              m_rd_arvalid,
    input  wire              m_rd_arready,
    output wire [      63:0] m_rd_araddr,
    output wire [       7:0] m_rd_arlen,
    output wire [       7:0] m_rd_arid,
    input  wire              m_rd_rvalid,
    output wire              m_rd_rready,
    input  wire [DATA_W-1:0] m_rd_rdata,
    // Read data returns in order on ID 0, and errors are counted by the memory port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       7:0] m_rd_rid,
    input  wire              m_rd_rlast,
    input  wire [       1:0] m_rd_rresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // WQE image write
    output wire                  img_wr_valid,
    output wire [    SLOT_W-1:0] img_wr_slot,
    output wire [    DATA_W-1:0] img_wr_data,
    output wire [DATA_W/256-1:0] img_wr_block_en,

    // Headers to the decoder
    output wire              m_wqe_valid,
    input  wire              m_wqe_ready,
    output wire [SLOT_W-1:0] m_wqe_slot,
    output wire [     255:0] m_wqe_header,

    output wire fetch_idle
);
  `include "mr_defs.vh"

  localparam integer BPB = DATA_W / MR_BLOCK_W;
  localparam integer LANE_W = $clog2(BPB);
  localparam integer BEAT_BYTES_LOG2 = $clog2(DATA_W / 8);
  localparam integer PAGE_BEATS_LOG2 = 12 - BEAT_BYTES_LOG2;
  localparam integer BEAT_W = SLOT_W - LANE_W;
  localparam integer OFFSET_W = BEAT_W + BEAT_BYTES_LOG2;

  // Bursts of at most 16 beats, at most 64 beats in flight
  localparam integer MAX_BURST = 16;
  localparam integer INFLIGHT_LOG2 = 6;
  localparam integer INFLIGHT = 1 << INFLIGHT_LOG2;
  localparam integer CAP_W = $clog2(MAX_BURST * BPB) + 1;
  localparam integer RES_W = INFLIGHT_LOG2 + 1;
  localparam integer BURST_W = $clog2(MAX_BURST) + 1;
  localparam [SLOT_W-LANE_W:0] MAX_BURST_B = MAX_BURST[SLOT_W-LANE_W:0];
  localparam [RES_W:0] INFLIGHT_B = INFLIGHT[RES_W:0];
  localparam [CAP_W-1:0] LANE_ROUND = BPB[CAP_W-1:0] - 1'b1;

  // Issue states
  localparam [1:0] ST_SCAN = 2'd0;
  localparam [1:0] ST_SIZE = 2'd1;
  localparam [1:0] ST_CHECK = 2'd2;
  localparam [1:0] ST_ISSUE = 2'd3;

  // Burst descriptor with generation, start and end counts and last beat index
  localparam integer DESC_W = 2 + 16 + 16 + BURST_W;

  // Header entry with end count, slot and header block
  localparam integer HDR_W = 16 + SLOT_W + MR_BLOCK_W;

  integer j;

  wire [15:0] ring_size = 16'd1 << cfg_sq_size_log2;
  wire [SLOT_W-1:0] ring_mask = ring_size[SLOT_W-1:0] - 1'b1;

  // Fetch pointer and issue state
  reg [15:0] fetch_ptr_reg;
  reg [15:0] room_end_reg;
  reg [1:0] state_reg;
  reg [1:0] gen_reg;
  reg [RES_W-1:0] reserved_reg;

  // Scan stage
  reg [LANE_W-1:0] scan_lane_reg;
  reg [BEAT_W-1:0] scan_beat_reg;
  reg [BURST_W-1:0] scan_cap_beats_reg;
  reg [15:0] scan_avail_tail_reg;
  reg [15:0] scan_avail_room_reg;

  // Size stage
  reg [LANE_W-1:0] size_lane_reg;
  reg [CAP_W-1:0] size_count_reg;
  reg [32:0] size_addr_lo_reg;

  // Issue registers
  reg [63:0] ar_addr_reg;
  reg [BURST_W-1:0] ar_last_beat_reg;
  reg [15:0] ar_end_reg;
  reg [1:0] ar_gen_reg;

  wire [SLOT_W-1:0] ring_pos = fetch_ptr_reg[SLOT_W-1:0] & ring_mask;
  wire [LANE_W-1:0] pos_lane = ring_pos[LANE_W-1:0];
  wire [BEAT_W-1:0] pos_beat = ring_pos[SLOT_W-1:LANE_W];

  // Beats to the next 4 KB boundary or ring end, whichever comes first
  wire [3:0] ring_beats_log2 = cfg_sq_size_log2 - LANE_W[3:0];
  wire [3:0] seg_log2 = (ring_beats_log2 < PAGE_BEATS_LOG2[3:0]) ? ring_beats_log2 :
      PAGE_BEATS_LOG2[3:0];
  wire [BEAT_W:0] seg_beats = {{BEAT_W{1'b0}}, 1'b1} << seg_log2;
  wire [BEAT_W:0] seg_offset = {1'b0, pos_beat} & (seg_beats - 1'b1);
  wire [BEAT_W:0] beats_to_boundary = seg_beats - seg_offset;
  wire [BURST_W-1:0] cap_beats = (beats_to_boundary < MAX_BURST_B) ?
      beats_to_boundary[BURST_W-1:0] : MAX_BURST[BURST_W-1:0];

  // Block count of the burst, limited by tail, ring space and boundary
  wire [CAP_W-1:0] cap_count = {{(CAP_W - BURST_W) {1'b0}}, scan_cap_beats_reg} << LANE_W;
  wire [CAP_W-1:0] cap_blocks = cap_count - {{(CAP_W - LANE_W) {1'b0}}, scan_lane_reg};
  wire [15:0] avail_min = (scan_avail_tail_reg < scan_avail_room_reg) ? scan_avail_tail_reg :
      scan_avail_room_reg;
  wire [CAP_W-1:0] burst_blocks = (avail_min < {{(16 - CAP_W) {1'b0}}, cap_blocks}) ?
      avail_min[CAP_W-1:0] : cap_blocks;
  wire [OFFSET_W-1:0] beat_offset = {scan_beat_reg, {BEAT_BYTES_LOG2{1'b0}}};

  // Beats of the burst and space for them
  // The low bits of the span are the lane within the last beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CAP_W-1:0] span = size_count_reg + {{(CAP_W - LANE_W) {1'b0}}, size_lane_reg} + LANE_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BURST_W-1:0] burst_beats = span[LANE_W+:BURST_W];
  wire [RES_W-1:0] lane_max_count;
  wire [RES_W:0] space_needed = {1'b0, reserved_reg} + {1'b0, lane_max_count} +
      {{(RES_W + 1 - BURST_W) {1'b0}}, burst_beats};
  wire space_ok = (space_needed <= INFLIGHT_B);
  wire desc_ready;

  wire ar_fire = (state_reg == ST_ISSUE) && m_rd_arready;
  wire ar_current = (ar_gen_reg == gen_reg);
  wire issue_go = (state_reg == ST_CHECK) && cfg_enable && space_ok && desc_ready && !sq_ring_reset;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_SCAN;
      fetch_ptr_reg <= 16'd0;
      room_end_reg <= 16'd0;
      gen_reg <= 2'd0;
    end else begin
      room_end_reg <= sq_ring_reset ? ring_size : sq_head + ring_size;
      if (sq_ring_reset) gen_reg <= gen_reg + 2'd1;

      // Restart from zero on a ring reset, let an accepted AR finish
      if (sq_ring_reset) fetch_ptr_reg <= 16'd0;
      else if (ar_fire && ar_current) fetch_ptr_reg <= ar_end_reg;

      case (state_reg)
        ST_SCAN: begin
          if (cfg_enable && !sq_ring_reset && (sq_tail != fetch_ptr_reg)) state_reg <= ST_SIZE;
        end
        ST_SIZE: begin
          if (sq_ring_reset) state_reg <= ST_SCAN;
          else state_reg <= ST_CHECK;
        end
        ST_CHECK: begin
          if (!cfg_enable || sq_ring_reset || (size_count_reg == {CAP_W{1'b0}}))
            state_reg <= ST_SCAN;
          else if (issue_go) state_reg <= ST_ISSUE;
        end
        default: begin
          if (m_rd_arready) state_reg <= ST_SCAN;
        end
      endcase
    end
  end

  // Pipeline registers of the issue path
  always @(posedge clk) begin
    if (state_reg == ST_SCAN) begin
      scan_lane_reg <= pos_lane;
      scan_beat_reg <= pos_beat;
      scan_cap_beats_reg <= cap_beats;
      scan_avail_tail_reg <= sq_tail - fetch_ptr_reg;
      scan_avail_room_reg <= room_end_reg - fetch_ptr_reg;
    end
    if (state_reg == ST_SIZE) begin
      size_lane_reg <= scan_lane_reg;
      size_count_reg <= burst_blocks;
      size_addr_lo_reg <= {1'b0, cfg_sq_base[31:0]} + {{(33 - OFFSET_W) {1'b0}}, beat_offset};
    end
    if (issue_go) begin
      ar_addr_reg <= {cfg_sq_base[63:32] + {31'd0, size_addr_lo_reg[32]}, size_addr_lo_reg[31:0]};
      ar_last_beat_reg <= burst_beats - 1'b1;
      ar_end_reg <= fetch_ptr_reg + {{(16 - CAP_W) {1'b0}}, size_count_reg};
      ar_gen_reg <= gen_reg;
    end
  end

  assign m_rd_arvalid = (state_reg == ST_ISSUE);
  assign m_rd_araddr = ar_addr_reg;
  assign m_rd_arlen = {{(8 - BURST_W) {1'b0}}, ar_last_beat_reg};
  assign m_rd_arid = 8'd0;

  // Bursts in flight
  wire                   desc_valid;
  // Occupancy is bounded by the space check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INFLIGHT_LOG2:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     DESC_W-1:0] desc_data;
  wire                   desc_pop;

  mr_fifo #(
      .WIDTH (DESC_W),
      .DEPTH (INFLIGHT),
      .ADDR_W(INFLIGHT_LOG2)
  ) u_desc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(ar_fire),
      .s_ready(desc_ready),
      .s_data({ar_gen_reg, fetch_ptr_reg, ar_end_reg, ar_last_beat_reg}),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data(desc_data),
      .count(desc_count)
  );

  wire [BURST_W-1:0] desc_last_beat = desc_data[0+:BURST_W];
  wire [15:0] desc_end = desc_data[BURST_W+:16];
  wire [15:0] desc_start = desc_data[BURST_W+16+:16];
  wire [1:0] desc_gen = desc_data[BURST_W+32+:2];

  // Read data, always accepted once out of reset
  reg rready_reg;
  reg [BURST_W-1:0] beat_index_reg;

  always @(posedge clk) begin
    if (rst) rready_reg <= 1'b0;
    else rready_reg <= 1'b1;
  end

  assign m_rd_rready = rready_reg;

  wire beat_fire = m_rd_rvalid && rready_reg;
  wire beat_first = (beat_index_reg == {BURST_W{1'b0}});
  wire beat_last = (beat_index_reg == desc_last_beat);
  wire beat_keep = beat_fire && desc_valid && (desc_gen == gen_reg) && !sq_ring_reset;
  wire [15:0] beat_base = {
    desc_start[15:LANE_W] + {{(16 - LANE_W - BURST_W) {1'b0}}, beat_index_reg}, {LANE_W{1'b0}}
  };
  wire [LANE_W-1:0] lane_first = beat_first ? desc_start[LANE_W-1:0] : {LANE_W{1'b0}};
  wire [LANE_W-1:0] end_lane = desc_end[LANE_W-1:0] - 1'b1;
  wire [LANE_W-1:0] lane_last = beat_last ? end_lane : {LANE_W{1'b1}};
  wire [15:0] beat_end = beat_last ? desc_end : beat_base + BPB[15:0];
  reg [BPB-1:0] beat_en;

  always @(*) begin
    for (j = 0; j < BPB; j = j + 1) begin
      beat_en[j] = (j[LANE_W-1:0] >= lane_first) && (j[LANE_W-1:0] <= lane_last);
    end
  end

  assign desc_pop = beat_fire && beat_last;

  always @(posedge clk) begin
    if (rst || sq_ring_reset) beat_index_reg <= {BURST_W{1'b0}};
    else if (beat_fire) beat_index_reg <= beat_last ? {BURST_W{1'b0}} : beat_index_reg + 1'b1;
  end

  // Image write stage
  reg              wr_valid_reg;
  reg              wr_release_reg;
  reg [      15:0] wr_base_reg;
  reg [      15:0] wr_end_reg;
  reg [   BPB-1:0] wr_en_reg;
  reg [DATA_W-1:0] wr_data_reg;

  always @(posedge clk) begin
    if (beat_fire) begin
      wr_base_reg <= beat_base;
      wr_end_reg  <= beat_end;
      wr_en_reg   <= beat_en;
      wr_data_reg <= m_rd_rdata;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg   <= 1'b0;
      wr_release_reg <= 1'b0;
    end else begin
      wr_valid_reg   <= beat_keep;
      wr_release_reg <= beat_fire;
    end
  end

  wire [SLOT_W-1:0] wr_slot = wr_base_reg[SLOT_W-1:0] & ring_mask;

  assign img_wr_valid = wr_valid_reg && !sq_ring_reset;
  assign img_wr_slot = wr_slot;
  assign img_wr_data = wr_data_reg;
  assign img_wr_block_en = wr_en_reg;

  // Walk headers, skipping the blocks of the WQE before
  reg [1:0] skip_reg;
  reg [1:0] skip;
  reg [BPB-1:0] hdr_found;
  reg [2:0] hdr_blocks[0:BPB-1];
  reg [7:0] blocks_field;

  always @(*) begin
    skip = skip_reg;
    for (j = 0; j < BPB; j = j + 1) begin
      blocks_field = wr_data_reg[j*MR_BLOCK_W+MR_WQE_BLOCKS_LSB+:8];
      hdr_blocks[j] = ((blocks_field >= 8'd1) && (blocks_field <= 8'd4)) ? blocks_field[2:0] : 3'd1;
      hdr_found[j] = 1'b0;
      if (wr_en_reg[j]) begin
        if (skip == 2'd0) begin
          hdr_found[j] = 1'b1;
          skip = hdr_blocks[j][1:0] - 2'd1;
        end else begin
          skip = skip - 2'd1;
        end
      end
    end
  end

  reg [15:0] written_reg;

  always @(posedge clk) begin
    if (rst || sq_ring_reset) begin
      skip_reg <= 2'd0;
      written_reg <= 16'd0;
    end else if (wr_valid_reg) begin
      skip_reg <= skip;
      written_reg <= wr_end_reg;
    end
  end

  // Header queues, one per block lane, each with room for a header of every beat in flight
  wire [BPB-1:0] lane_valid;
  // Space is reserved before the AR, so a header queue is never full when pushed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BPB-1:0] lane_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BPB-1:0] lane_pop;
  wire [HDR_W-1:0] lane_data[0:BPB-1];
  wire [RES_W-1:0] lane_count[0:BPB-1];
  reg [LANE_W-1:0] next_lane_reg;
  wire fifo_rst = rst || sq_ring_reset;

  genvar g;
  generate
    for (g = 0; g < BPB; g = g + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE = g;
      wire [15:0] hdr_end = wr_base_reg + {13'd0, hdr_blocks[g]} + {{(16 - LANE_W) {1'b0}}, LANE};
      wire [SLOT_W-1:0] hdr_slot = {wr_slot[SLOT_W-1:LANE_W], LANE};

      mr_fifo #(
          .WIDTH (HDR_W),
          .DEPTH (INFLIGHT),
          .ADDR_W(INFLIGHT_LOG2)
      ) u_hdr_fifo (
          .clk(clk),
          .rst(fifo_rst),
          .s_valid(wr_valid_reg && hdr_found[g]),
          .s_ready(lane_ready[g]),
          .s_data({hdr_end, hdr_slot, wr_data_reg[g*MR_BLOCK_W+:MR_BLOCK_W]}),
          .m_valid(lane_valid[g]),
          .m_ready(lane_pop[g]),
          .m_data(lane_data[g]),
          .count(lane_count[g])
      );
    end
  endgenerate

  // Largest lane occupancy, for the space check
  reg [RES_W-1:0] lane_max;

  always @(*) begin
    lane_max = lane_count[0];
    for (j = 1; j < BPB; j = j + 1) begin
      if (lane_count[j] > lane_max) lane_max = lane_count[j];
    end
  end

  assign lane_max_count = lane_max;

  // Reserve per committed burst, release per returned beat
  wire [RES_W-1:0] reserve_add = issue_go ? {{(RES_W - BURST_W) {1'b0}}, burst_beats} : {RES_W{1'b0}};

  always @(posedge clk) begin
    if (rst) reserved_reg <= {RES_W{1'b0}};
    else reserved_reg <= reserved_reg + reserve_add - {{(RES_W - 1) {1'b0}}, wr_release_reg};
  end

  // Output register, loaded once every block of the WQE is in the image
  reg               out_valid_reg;
  reg  [SLOT_W-1:0] out_slot_reg;
  reg  [     255:0] out_header_reg;

  wire [ HDR_W-1:0] head_data = lane_data[next_lane_reg];
  wire [      15:0] head_end = head_data[SLOT_W+MR_BLOCK_W+:16];
  // Only the sign of the margin is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      15:0] head_margin = written_reg - head_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              head_written = !head_margin[15];
  wire              head_ready = lane_valid[next_lane_reg] && head_written;
  wire              out_load = head_ready && (!out_valid_reg || m_wqe_ready) && !sq_ring_reset;

  // Offer the queue head directly while the register is empty. A head that
  // is not taken at once moves into the register, so that a ring reset never
  // withdraws an offered header.
  wire              head_direct = head_ready && !out_valid_reg && !sq_ring_reset;

  generate
    for (g = 0; g < BPB; g = g + 1) begin : g_pop
      localparam [LANE_W-1:0] LANE = g;
      assign lane_pop[g] = out_load && (next_lane_reg == LANE);
    end
  endgenerate

  always @(posedge clk) begin
    if (out_load) begin
      out_slot_reg   <= head_data[MR_BLOCK_W+:SLOT_W];
      out_header_reg <= head_data[0+:MR_BLOCK_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      next_lane_reg <= {LANE_W{1'b0}};
    end else begin
      if (out_load && !(head_direct && m_wqe_ready)) out_valid_reg <= 1'b1;
      else if (m_wqe_ready) out_valid_reg <= 1'b0;
      if (sq_ring_reset) next_lane_reg <= {LANE_W{1'b0}};
      else if (out_load) next_lane_reg <= head_end[LANE_W-1:0];
    end
  end

  assign m_wqe_valid = out_valid_reg || head_direct;
  assign m_wqe_slot = out_valid_reg ? out_slot_reg : head_data[MR_BLOCK_W+:SLOT_W];
  assign m_wqe_header = out_valid_reg ? out_header_reg : head_data[0+:MR_BLOCK_W];

  assign fetch_idle = !(cfg_enable && (sq_tail != fetch_ptr_reg)) && (state_reg != ST_ISSUE) &&
      (reserved_reg == {RES_W{1'b0}}) && !(|lane_valid) && !out_valid_reg && !wr_valid_reg;

endmodule
