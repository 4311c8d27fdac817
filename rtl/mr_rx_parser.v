// Store-and-forward RX parser of one lane
module mr_rx_parser #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer NUM_PORTS = 1,
    parameter integer LANE = 0,
    parameter integer RX_BUF_BYTES = 16384
) (
    input wire clk,
    input wire rst,

    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,
    input wire [15:0] cfg_rx_throttle,

    input wire [  NUM_PEERS-1:0] peer_up,
    input wire [8*NUM_PEERS-1:0] peer_epoch,

    // Key table
    input wire [   16-1:0] key_valid,
    input wire [16*12-1:0] key_tag,
    input wire [ 16*5-1:0] key_rights,
    input wire [16*64-1:0] key_base,
    input wire [16*32-1:0] key_length,

    // MAC stream
    input  wire [  DATA_W-1:0] s_axis_rx_tdata,
    input  wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input  wire                s_axis_rx_tvalid,
    output wire                s_axis_rx_tready,
    input  wire                s_axis_rx_tlast,
    input  wire                s_axis_rx_tuser,

    // REQ window classification
    output wire        m_cls_valid,
    input  wire        m_cls_ready,
    output wire [ 7:0] m_cls_src,
    output wire [23:0] m_cls_psn,
    output wire        m_cls_key_fail,
    output wire [ 6:0] m_cls_key_index,
    input  wire        cls_rvalid,
    input  wire [ 1:0] cls_result,

    // RESP check against the descriptor ring
    output wire        m_rchk_valid,
    input  wire        m_rchk_ready,
    output wire [ 7:0] m_rchk_peer,
    output wire [23:0] m_rchk_psn,
    input  wire        rchk_rvalid,
    input  wire        rchk_ok,

    // Acknowledgment fields of every accepted frame
    output wire        m_ack_valid,
    input  wire        m_ack_ready,
    output wire [ 7:0] m_ack_peer,
    output wire [23:0] m_ack_psn,
    output wire [63:0] m_ack_sack,
    output wire        m_ack_throttle,
    output wire [ 7:0] m_ack_nak,
    output wire [23:0] m_ack_nak_psn,

    // Accepted REQ frames to the responder
    output wire              m_req_valid,
    input  wire              m_req_ready,
    output wire [       7:0] m_req_src,
    output wire [      23:0] m_req_psn,
    output wire [       6:0] m_req_records,
    output wire [      12:0] m_req_bytes,
    output wire              m_req_dup,
    output wire              m_req_body_valid,
    input  wire              m_req_body_ready,
    output wire [DATA_W-1:0] m_req_body_data,
    output wire              m_req_body_last,

    // Accepted RESP frames to the landing unit
    output wire              m_resp_valid,
    input  wire              m_resp_ready,
    output wire [       7:0] m_resp_src,
    output wire [      23:0] m_resp_psn,
    output wire [       6:0] m_resp_records,
    output wire [      12:0] m_resp_bytes,
    output wire              m_resp_body_valid,
    input  wire              m_resp_body_ready,
    output wire [DATA_W-1:0] m_resp_body_data,
    output wire              m_resp_body_last,

    output wire        throttle,
    output wire        rx_idle,
    output wire [31:0] cnt_inc,
    output wire        cnt_rx_req,
    output wire        cnt_rx_resp,
    output wire        cnt_rx_ack,
    output wire        cnt_rx_throttle,
    output wire [12:0] cnt_rx_bytes,

    output wire [NUM_PEERS-1:0] src_busy
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer ROWS = RX_BUF_BYTES / BEAT_BYTES;
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer PTR_W = ROW_W + 1;
  localparam integer MAX_ROWS = (MR_MAX_FRAME_BYTES - MR_HDR_BYTES) / BEAT_BYTES;
  localparam integer BEAT_W = 7;

  // Leave room for beats and frames already past the ready check
  localparam integer ROW_MARGIN = 8;
  localparam integer CF_ADDR_W = 5;
  localparam integer CF_DEPTH = 1 << CF_ADDR_W;
  localparam integer CF_MARGIN = 8;

  localparam [BEAT_W-1:0] MAX_ROWS_B = MAX_ROWS[BEAT_W-1:0];
  localparam integer ROW_LIMIT = ROWS - ROW_MARGIN;
  localparam [PTR_W-1:0] ROW_LIMIT_B = ROW_LIMIT[PTR_W-1:0];
  localparam integer CF_LIMIT = CF_DEPTH - CF_MARGIN;
  localparam [CF_ADDR_W:0] CF_LIMIT_B = CF_LIMIT[CF_ADDR_W:0];

  // Count input beats
  reg tready_reg;
  reg [BEAT_W-1:0] beat_idx_reg;
  reg [6:0] last_bytes;
  integer b;

  wire in_fire = s_axis_rx_tvalid && tready_reg;
  wire in_hdr = in_fire && (beat_idx_reg == {BEAT_W{1'b0}});
  wire in_body = in_fire && (beat_idx_reg != {BEAT_W{1'b0}}) && (beat_idx_reg <= MAX_ROWS_B);
  wire in_last = in_fire && s_axis_rx_tlast;

  always @* begin
    last_bytes = 7'd0;
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin
      if (s_axis_rx_tkeep[b]) last_bytes = b[6:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_idx_reg <= {BEAT_W{1'b0}};
    end else if (in_fire) begin
      if (s_axis_rx_tlast) beat_idx_reg <= {BEAT_W{1'b0}};
      else if (beat_idx_reg != {BEAT_W{1'b1}}) beat_idx_reg <= beat_idx_reg + 1'b1;
    end
  end

  // Delay body writes by four cycles, so that the drop decision of a frame
  // lands before the first row of the next frame is written
  reg              d1_valid_reg;
  reg              d1_first_reg;
  reg              d1_last_reg;
  reg [       6:0] d1_bytes_reg;
  reg [DATA_W-1:0] d1_data_reg;
  reg              d2_valid_reg;
  reg [DATA_W-1:0] d2_data_reg;
  reg              d3_valid_reg;
  reg [DATA_W-1:0] d3_data_reg;
  reg              d4_valid_reg;
  reg [DATA_W-1:0] d4_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      d3_valid_reg <= 1'b0;
      d4_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= in_body;
      d2_valid_reg <= d1_valid_reg;
      d3_valid_reg <= d2_valid_reg;
      d4_valid_reg <= d3_valid_reg;
    end
    d1_first_reg <= (beat_idx_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1});
    d1_last_reg  <= s_axis_rx_tlast;
    d1_bytes_reg <= last_bytes;
    d1_data_reg  <= s_axis_rx_tdata;
    d2_data_reg  <= d1_data_reg;
    d3_data_reg  <= d2_data_reg;
    d4_data_reg  <= d3_data_reg;
  end

  // Walk the records
  wire [3:0] frame_type;
  wire [8:0] walk_count;
  wire       walk_bad;
  wire       walk_key_fail;
  wire [6:0] walk_key_index;

  mr_rx_walk #(
      .DATA_W(DATA_W)
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .s_valid(d1_valid_reg),
      .s_first(d1_first_reg),
      .s_last(d1_last_reg),
      .s_data(d1_data_reg),
      .s_last_bytes(d1_bytes_reg),
      .frame_type(frame_type),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .rec_count(walk_count),
      .rec_bad(walk_bad),
      .key_fail(walk_key_fail),
      .key_index(walk_key_index)
  );

  // Check the header, lengths and records
  localparam integer CF_W = 2 + 8 + 24 + 24 + 64 + 1 + 7 + 13 + 8 + BEAT_W;

  wire              verdict_valid;
  wire              verdict_commit;
  wire [      31:0] verdict_cnt;
  wire [  CF_W-1:0] verdict_desc;
  wire [BEAT_W-1:0] verdict_rows;
  wire [      12:0] verdict_len;
  wire [       1:0] verdict_type;
  wire              verdict_throttle;
  wire              check_idle;

  mr_rx_check #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .NUM_PORTS(NUM_PORTS),
      .LANE(LANE),
      .BEAT_W(BEAT_W),
      .DESC_W(CF_W)
  ) u_check (
      .clk(clk),
      .rst(rst),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
      .peer_up(peer_up),
      .peer_epoch(peer_epoch),
      .s_hdr_valid(in_hdr),
      .s_hdr_data(s_axis_rx_tdata),
      .s_last_valid(in_last),
      .s_last_fcs(s_axis_rx_tuser),
      .s_last_beat(beat_idx_reg),
      .s_last_bytes(last_bytes),
      .frame_type(frame_type),
      .walk_count(walk_count),
      .walk_bad(walk_bad),
      .verdict_valid(verdict_valid),
      .verdict_commit(verdict_commit),
      .verdict_cnt(verdict_cnt),
      .verdict_desc(verdict_desc),
      .verdict_rows(verdict_rows),
      .verdict_len(verdict_len),
      .verdict_type(verdict_type),
      .verdict_throttle(verdict_throttle),
      .idle(check_idle)
  );

  wire frame_commit = verdict_valid && verdict_commit;
  wire frame_drop = verdict_valid && !verdict_commit;

  // Attach the key result to the committed frame. The key checks of a last
  // beat settle exactly when its verdict is valid, and hold until the next
  // frame's first body beat is checked. A frame without a body keeps the
  // result of an earlier frame, so its flag is cleared.
  localparam integer KEY_W = 1 + 7;
  localparam integer DF_W = KEY_W + CF_W;

  wire             frame_has_body = (verdict_rows != {BEAT_W{1'b0}});
  wire [ DF_W-1:0] commit_desc = {walk_key_fail && frame_has_body, walk_key_index, verdict_desc};

  // Move the buffer pointers
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] commit_ptr_reg;
  wire [PTR_W-1:0] rd_ptr;
  wire [PTR_W-1:0] used_rows = wr_ptr_reg - rd_ptr;
  wire             buf_rd_en;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      commit_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (d4_valid_reg) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      else if (frame_drop) wr_ptr_reg <= commit_ptr_reg;
      if (frame_commit)
        commit_ptr_reg <= commit_ptr_reg + {{(PTR_W - BEAT_W) {1'b0}}, verdict_rows};
    end
  end

  wire [DATA_W-1:0] buf_rd_data;

  mr_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W),
      .IN_REG(1)
  ) u_buf (
      .clk(clk),
      .wr_en(d4_valid_reg),
      .wr_addr(wr_ptr_reg[ROW_W-1:0]),
      .wr_data(d4_data_reg),
      .rd_en(buf_rd_en),
      .rd_addr(rd_ptr[ROW_W-1:0]),
      .rd_data(buf_rd_data)
  );

  // Deliver committed frames
  wire [CF_ADDR_W:0] commit_count;
  wire [       31:0] deliver_cnt;
  wire               deliver_idle;

  mr_rx_deliver #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .PTR_W(PTR_W),
      .BEAT_W(BEAT_W),
      .CF_ADDR_W(CF_ADDR_W),
      .CF_W(DF_W)
  ) u_deliver (
      .clk(clk),
      .rst(rst),
      .peer_up(peer_up),
      .peer_epoch(peer_epoch),
      .drop_hold(verdict_valid),
      .s_commit_valid(frame_commit),
      .s_commit_desc(commit_desc),
      .commit_count(commit_count),
      .buf_rd_en(buf_rd_en),
      .rd_ptr(rd_ptr),
      .buf_rd_data(buf_rd_data),
      .m_cls_valid(m_cls_valid),
      .m_cls_ready(m_cls_ready),
      .m_cls_src(m_cls_src),
      .m_cls_psn(m_cls_psn),
      .m_cls_key_fail(m_cls_key_fail),
      .m_cls_key_index(m_cls_key_index),
      .cls_rvalid(cls_rvalid),
      .cls_result(cls_result),
      .m_rchk_valid(m_rchk_valid),
      .m_rchk_ready(m_rchk_ready),
      .m_rchk_peer(m_rchk_peer),
      .m_rchk_psn(m_rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .m_ack_valid(m_ack_valid),
      .m_ack_ready(m_ack_ready),
      .m_ack_peer(m_ack_peer),
      .m_ack_psn(m_ack_psn),
      .m_ack_sack(m_ack_sack),
      .m_ack_throttle(m_ack_throttle),
      .m_ack_nak(m_ack_nak),
      .m_ack_nak_psn(m_ack_nak_psn),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_src(m_req_src),
      .m_req_psn(m_req_psn),
      .m_req_records(m_req_records),
      .m_req_bytes(m_req_bytes),
      .m_req_dup(m_req_dup),
      .m_req_body_valid(m_req_body_valid),
      .m_req_body_ready(m_req_body_ready),
      .m_req_body_data(m_req_body_data),
      .m_req_body_last(m_req_body_last),
      .m_resp_valid(m_resp_valid),
      .m_resp_ready(m_resp_ready),
      .m_resp_src(m_resp_src),
      .m_resp_psn(m_resp_psn),
      .m_resp_records(m_resp_records),
      .m_resp_bytes(m_resp_bytes),
      .m_resp_body_valid(m_resp_body_valid),
      .m_resp_body_ready(m_resp_body_ready),
      .m_resp_body_data(m_resp_body_data),
      .m_resp_body_last(m_resp_body_last),
      .cnt_inc(deliver_cnt),
      .idle(deliver_idle),
      .src_busy(src_busy)
  );

  // Hold the MAC while the buffer is full
  always @(posedge clk) begin
    if (rst) begin
      tready_reg <= 1'b0;
    end else begin
      tready_reg <= (used_rows <= ROW_LIMIT_B) && (commit_count <= CF_LIMIT_B);
    end
  end

  // Gate with reset so that no beat is taken in the cycle reset rises
  assign s_axis_rx_tready = tready_reg && !rst;

  // Merge counter events
  reg [31:0] cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_reg <= 32'd0;
    end else begin
      cnt_reg <= (verdict_valid ? verdict_cnt : 32'd0) | deliver_cnt;
    end
  end

  assign cnt_inc = cnt_reg;

  // Count accepted frames by type, their bytes and THROTTLE
  reg cnt_rx_req_reg;
  reg cnt_rx_resp_reg;
  reg cnt_rx_ack_reg;
  reg cnt_rx_throttle_reg;
  reg [12:0] cnt_rx_bytes_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_rx_req_reg <= 1'b0;
      cnt_rx_resp_reg <= 1'b0;
      cnt_rx_ack_reg <= 1'b0;
      cnt_rx_throttle_reg <= 1'b0;
      cnt_rx_bytes_reg <= 13'd0;
    end else begin
      cnt_rx_req_reg <= frame_commit && (verdict_type == MR_FT_REQ[1:0]);
      cnt_rx_resp_reg <= frame_commit && (verdict_type == MR_FT_RESP[1:0]);
      cnt_rx_ack_reg <= frame_commit && (verdict_type == MR_FT_ACK[1:0]);
      cnt_rx_throttle_reg <= frame_commit && verdict_throttle;
      cnt_rx_bytes_reg <= frame_commit ? verdict_len : 13'd0;
    end
  end

  assign cnt_rx_req = cnt_rx_req_reg;
  assign cnt_rx_resp = cnt_rx_resp_reg;
  assign cnt_rx_ack = cnt_rx_ack_reg;
  assign cnt_rx_throttle = cnt_rx_throttle_reg;
  assign cnt_rx_bytes = cnt_rx_bytes_reg;

  // Compare the committed bytes alone, so that a frame still arriving or
  // dropped never sets THROTTLE
  reg throttle_reg;
  wire [PTR_W-1:0] committed_rows = commit_ptr_reg - rd_ptr;
  wire [31:0] committed_bytes = {{(32 - PTR_W - 6) {1'b0}}, committed_rows, 6'd0};

  always @(posedge clk) begin
    if (rst) begin
      throttle_reg <= 1'b0;
    end else begin
      throttle_reg <= (committed_bytes > {16'd0, cfg_rx_throttle});
    end
  end

  assign throttle = throttle_reg;

  assign rx_idle = (beat_idx_reg == {BEAT_W{1'b0}}) && !d1_valid_reg && !d2_valid_reg &&
      !d3_valid_reg && !d4_valid_reg && check_idle && deliver_idle;

endmodule
