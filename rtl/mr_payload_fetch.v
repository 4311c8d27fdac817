// PUT payload reads and realignment into the payload buffer
module mr_payload_fetch #(
    parameter integer DATA_W  = 512,
    parameter integer RD_TAGS = 64,
    parameter integer UNIT_W  = 10,
    parameter integer ROW_W   = 8,
    parameter integer FRAME_W = 5,
    parameter integer REQ_W   = 97
) (
    input wire clk,
    input wire rst,

    input  wire             s_req_valid,
    output wire             s_req_ready,
    input  wire [REQ_W-1:0] s_req_data,

    output wire        m_rd_arvalid,
    input  wire        m_rd_arready,
    output wire [63:0] m_rd_araddr,
    output wire [ 7:0] m_rd_arlen,
    output wire [ 7:0] m_rd_arid,

    input  wire              m_rd_rvalid,
    output wire              m_rd_rready,
    input  wire [DATA_W-1:0] m_rd_rdata,
    input  wire [       7:0] m_rd_rid,
    input  wire              m_rd_rlast,
    // Errors are counted by the memory port
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       1:0] m_rd_rresp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frame table events
    output wire               issued_valid,
    output wire [FRAME_W-1:0] issued_frame,
    output wire               inc_valid,
    output wire [FRAME_W-1:0] inc_frame,
    output wire               dec_valid,
    output wire [FRAME_W-1:0] dec_frame,

    // Payload buffer write port, one row per bank
    output wire [            1:0] wr_en,
    output wire [2*(ROW_W-1)-1:0] wr_row,
    output wire [   2*DATA_W-1:0] wr_data,
    output wire [ 2*DATA_W/8-1:0] wr_be,
    output wire                   wr_spare,

    output wire busy
);

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_LG = $clog2(BEAT_BYTES);
  localparam integer BUF_AW = UNIT_W + 4;
  localparam integer BANK_AW = ROW_W - 1;
  localparam integer TAG_W = $clog2(RD_TAGS);
  localparam integer DESC_W = FRAME_W + BUF_AW + BEAT_LG + 13 + 4;
  localparam integer REQ_ADDR_W = 2;
  localparam integer PAGE = 4096;

  // Request FIFO
  wire                req_valid;
  wire [   REQ_W-1:0] req_data;
  wire                req_pop;
  wire [REQ_ADDR_W:0] req_count;

  // Skip the FIFO when it is empty and the split stage is free
  wire                req_fifo_ready;
  wire                req_direct;
  assign s_req_ready = req_direct || req_fifo_ready;

  mr_fifo #(
      .WIDTH (REQ_W),
      .DEPTH (1 << REQ_ADDR_W),
      .ADDR_W(REQ_ADDR_W)
  ) u_req_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_req_valid && !req_direct),
      .s_ready(req_fifo_ready),
      .s_data(s_req_data),
      .m_valid(req_valid),
      .m_ready(req_pop),
      .m_data(req_data),
      .count(req_count)
  );

  wire               n_marker;
  wire [FRAME_W-1:0] n_frame;
  wire [       63:0] n_laddr;
  wire [       12:0] n_len;
  wire [ UNIT_W-1:0] n_unit;
  wire [        3:0] n_pad;
  assign {n_marker, n_frame, n_laddr, n_len, n_unit, n_pad} = req_valid ? req_data : s_req_data;

  // Tag pool, filled once after reset
  wire             tag_valid;
  wire [TAG_W-1:0] tag_head;
  wire             tag_take;
  reg              tag_free_valid;
  reg  [TAG_W-1:0] tag_free;
  reg  [  TAG_W:0] init_reg;
  wire             tag_s_ready;
  wire [  TAG_W:0] tag_count;
  wire             init_push = !init_reg[TAG_W] && !tag_free_valid;

  mr_fifo #(
      .WIDTH (TAG_W),
      .DEPTH (RD_TAGS),
      .ADDR_W(TAG_W)
  ) u_tag_pool (
      .clk(clk),
      .rst(rst),
      .s_valid(tag_free_valid || init_push),
      .s_ready(tag_s_ready),
      .s_data(tag_free_valid ? tag_free : init_reg[TAG_W-1:0]),
      .m_valid(tag_valid),
      .m_ready(tag_take),
      .m_data(tag_head),
      .count(tag_count)
  );

  always @(posedge clk) begin
    if (rst) init_reg <= {(TAG_W + 1) {1'b0}};
    else if (init_push) init_reg <= init_reg + 1'b1;
  end

  // Split stage: at most one 4 KB crossing per request
  reg                q_valid_reg;
  reg                q_marker_reg;
  reg  [FRAME_W-1:0] q_frame_reg;
  reg  [       63:0] q_laddr_reg;
  reg  [       12:0] q_len_reg;
  reg  [ BUF_AW-1:0] q_dst_reg;
  reg  [        3:0] q_pad_reg;
  reg  [       12:0] q_room_reg;

  // The read address is driven from the split stage, which holds until the
  // handshake, and the tag at the pool head is taken at the handshake
  wire               q_split = (q_len_reg > q_room_reg);
  wire [       12:0] q_n = q_split ? q_room_reg : q_len_reg;
  wire               q_burst = q_valid_reg && !q_marker_reg && tag_valid && m_rd_arready;
  wire               q_marker_go = q_valid_reg && q_marker_reg;
  wire               q_done = q_marker_go || (q_burst && !q_split);
  wire               q_load = !q_valid_reg || q_done;
  assign req_pop = req_valid && q_load;
  assign req_direct = !req_valid && s_req_valid && q_load;
  assign tag_take = q_burst;

  always @(posedge clk) begin
    if (rst) begin
      q_valid_reg <= 1'b0;
    end else if (req_pop || req_direct) begin
      q_valid_reg <= 1'b1;
    end else if (q_done) begin
      q_valid_reg <= 1'b0;
    end

    if (req_pop || req_direct) begin
      q_marker_reg <= n_marker;
      q_frame_reg <= n_frame;
      q_laddr_reg <= n_laddr;
      q_len_reg <= n_len;
      q_dst_reg <= {n_unit, 4'd0};
      q_pad_reg <= n_pad;
      q_room_reg <= PAGE[12:0] - {1'b0, n_laddr[11:0]};
    end else if (q_burst && q_split) begin
      q_laddr_reg <= {q_laddr_reg[63:12] + 52'd1, 12'd0};
      q_len_reg   <= q_len_reg - q_room_reg;
      q_dst_reg   <= q_dst_reg + {{(BUF_AW - 13) {1'b0}}, q_room_reg};
      q_room_reg  <= PAGE[12:0];
    end
  end

  // Read address
  wire [12:0] q_last_byte = {7'd0, q_laddr_reg[BEAT_LG-1:0]} + q_n - 13'd1;
  assign m_rd_arvalid = q_valid_reg && !q_marker_reg && tag_valid;
  assign m_rd_araddr = {q_laddr_reg[63:BEAT_LG], {BEAT_LG{1'b0}}};
  assign m_rd_arlen = {{(BEAT_LG - 5) {1'b0}}, q_last_byte[12:BEAT_LG]};
  assign m_rd_arid = {{(8 - TAG_W) {1'b0}}, tag_head};

  assign issued_valid = q_marker_go;
  assign issued_frame = q_frame_reg;
  assign inc_valid = q_burst;
  assign inc_frame = q_frame_reg;

  // Burst descriptors by tag
  wire [DESC_W-1:0] desc_rd;
  mr_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (RD_TAGS),
      .ADDR_W(TAG_W)
  ) u_tag_desc (
      .clk(clk),
      .wr_en(q_burst),
      .wr_addr(tag_head),
      .wr_data({q_frame_reg, q_dst_reg, q_laddr_reg[BEAT_LG-1:0], q_n, q_split ? 4'd0 : q_pad_reg}),
      .rd_en(m_rd_rvalid),
      .rd_addr(m_rd_rid[TAG_W-1:0]),
      .rd_data(desc_rd)
  );

  // Beat index per tag
  reg     [BEAT_LG-1:0] beat_reg   [0:RD_TAGS-1];
  reg                   r1_valid;
  reg     [ DATA_W-1:0] r1_data;
  reg     [  TAG_W-1:0] r1_tag;
  reg                   r1_last;
  reg     [BEAT_LG-1:0] r1_beat;
  reg                   rready_reg;
  integer               t;

  always @(posedge clk) begin
    for (t = 0; t < RD_TAGS; t = t + 1) begin
      if (rst) beat_reg[t] <= {BEAT_LG{1'b0}};
      else if (m_rd_rvalid && m_rd_rid[TAG_W-1:0] == t[TAG_W-1:0])
        beat_reg[t] <= m_rd_rlast ? {BEAT_LG{1'b0}} : beat_reg[t] + 1'b1;
    end
    if (rst) begin
      r1_valid   <= 1'b0;
      rready_reg <= 1'b0;
    end else begin
      r1_valid   <= m_rd_rvalid && rready_reg;
      rready_reg <= 1'b1;
    end
    r1_data <= m_rd_rdata;
    r1_tag  <= m_rd_rid[TAG_W-1:0];
    r1_last <= m_rd_rlast;
    r1_beat <= beat_reg[m_rd_rid[TAG_W-1:0]];
  end

  assign m_rd_rready = rready_reg;

  // Place the beat in buffer space
  wire [FRAME_W-1:0] s_frame;
  wire [ BUF_AW-1:0] s_dst;
  wire [BEAT_LG-1:0] s_col;
  wire [       12:0] s_n;
  wire [        3:0] s_pad;
  assign {s_frame, s_dst, s_col, s_n, s_pad} = desc_rd;

  wire [BUF_AW-1:0] s_base = s_dst - {{(BUF_AW - BEAT_LG) {1'b0}}, s_col} +
                             {{(BUF_AW - BEAT_LG - BEAT_LG) {1'b0}}, r1_beat, {BEAT_LG{1'b0}}};
  wire [BEAT_LG-1:0] s_shift = s_base[BEAT_LG-1:0];
  wire [12:0] s_end = {7'd0, s_col} + s_n - 13'd1;
  wire [BEAT_LG:0] s_jlo = (r1_beat == {BEAT_LG{1'b0}}) ? {1'b0, s_col} : {(BEAT_LG + 1) {1'b0}};
  wire [BEAT_LG:0] s_jhi = r1_last ? ({1'b0, s_end[BEAT_LG-1:0]} + 1'b1) : BEAT_BYTES[BEAT_LG:0];
  wire [BEAT_LG+1:0] s_lo = {2'd0, s_shift} + {1'b0, s_jlo};
  wire [BEAT_LG+1:0] s_dhi = {2'd0, s_shift} + {1'b0, s_jhi};
  wire [BEAT_LG+1:0] s_phi = s_dhi + (r1_last ? {{(BEAT_LG - 2) {1'b0}}, s_pad} : {(BEAT_LG + 2) {1'b0}});

  reg r2_valid;
  reg [DATA_W-1:0] r2_data;
  reg [BEAT_LG-1:0] r2_shift;
  reg [ROW_W-1:0] r2_row;
  reg [BEAT_LG+1:0] r2_lo;
  reg [BEAT_LG+1:0] r2_dhi;
  reg [BEAT_LG+1:0] r2_phi;
  reg [FRAME_W-1:0] r2_frame;
  reg r2_last;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid <= 1'b0;
      tag_free_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
      tag_free_valid <= r1_valid && r1_last;
    end
    tag_free <= r1_tag;
    r2_data <= r1_data;
    r2_shift <= s_shift;
    r2_row <= s_base[BUF_AW-1:BEAT_LG];
    r2_lo <= s_lo;
    r2_dhi <= s_dhi;
    r2_phi <= s_phi;
    r2_frame <= s_frame;
    r2_last <= r1_last;
  end

  // Rotate and mask over two rows
  wire [2*DATA_W-1:0] r2_twice = {r2_data, r2_data} << {r2_shift, 3'd0};
  wire [DATA_W-1:0] r2_rot = r2_twice[2*DATA_W-1-:DATA_W];
  reg [2*DATA_W-1:0] span_data;
  reg [2*BEAT_BYTES-1:0] span_be;
  integer c;
  always @(*) begin
    for (c = 0; c < 2 * BEAT_BYTES; c = c + 1) begin
      span_be[c] = (c >= r2_lo) && (c < r2_phi);
      span_data[8*c+:8] = (c < r2_dhi) ? r2_rot[8*(c%BEAT_BYTES)+:8] : 8'd0;
    end
  end

  reg [1:0] r3_en;
  reg [BANK_AW-1:0] r3_row[0:1];
  reg [DATA_W-1:0] r3_data[0:1];
  reg [BEAT_BYTES-1:0] r3_be[0:1];
  reg r3_last;
  reg r3_spare;
  wire [ROW_W-1:0] r2_row_hi = r2_row + 1'b1;
  wire [BEAT_BYTES-1:0] be_lo = span_be[0+:BEAT_BYTES];
  wire [BEAT_BYTES-1:0] be_hi = span_be[BEAT_BYTES+:BEAT_BYTES];

  always @(posedge clk) begin
    if (rst) begin
      r3_en   <= 2'b00;
      r3_last <= 1'b0;
    end else begin
      r3_en[r2_row[0]] <= r2_valid && (|be_lo);
      r3_en[!r2_row[0]] <= r2_valid && (|be_hi);
      r3_last <= r2_valid && r2_last;
    end
    r3_spare <= r2_frame[FRAME_W-1];
    r3_row[r2_row[0]] <= r2_row[ROW_W-1:1];
    r3_data[r2_row[0]] <= span_data[0+:DATA_W];
    r3_be[r2_row[0]] <= be_lo;
    r3_row[!r2_row[0]] <= r2_row_hi[ROW_W-1:1];
    r3_data[!r2_row[0]] <= span_data[DATA_W+:DATA_W];
    r3_be[!r2_row[0]] <= be_hi;
  end

  assign wr_en = r3_en;
  assign wr_row = {r3_row[1], r3_row[0]};
  assign wr_data = {r3_data[1], r3_data[0]};
  assign wr_be = {r3_be[1], r3_be[0]};
  assign wr_spare = r3_spare;
  // Count the last beat done in the cycle before its write. The frame stream
  // reads the buffer two cycles after the write at the earliest.
  assign dec_valid = r2_valid && r2_last;
  assign dec_frame = r2_frame;

  // Bursts in flight
  reg [TAG_W:0] outstanding_reg;
  always @(posedge clk) begin
    if (rst) outstanding_reg <= {(TAG_W + 1) {1'b0}};
    else
      outstanding_reg <= outstanding_reg + {{TAG_W{1'b0}}, q_burst} -
                            {{TAG_W{1'b0}}, tag_free_valid};
  end

  assign busy = req_valid || q_valid_reg || r1_valid || r2_valid || r3_last ||
                (outstanding_reg != {(TAG_W + 1) {1'b0}});

  // Status kept for the bound checks
  wire unused_ok = &{
    1'b0,
    m_rd_rid[7:TAG_W],
    req_count,
    tag_s_ready,
    tag_count,
    q_last_byte[BEAT_LG-1:0],
    s_end[12:BEAT_LG],
    r2_twice[DATA_W-1:0],
    r2_row_hi[0]
  };

endmodule
