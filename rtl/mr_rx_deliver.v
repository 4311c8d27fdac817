// RX delivery of committed frames
module mr_rx_deliver #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer PTR_W = 9,
    parameter integer BEAT_W = 7,
    parameter integer CF_ADDR_W = 5,
    parameter integer CF_W = 159 + BEAT_W
) (
    input wire clk,
    input wire rst,

    input wire [  NUM_PEERS-1:0] peer_up,
    input wire [8*NUM_PEERS-1:0] peer_epoch,
    input wire                   drop_hold,

    // Committed frames from the checks
    input  wire               s_commit_valid,
    input  wire [   CF_W-1:0] s_commit_desc,
    output wire [CF_ADDR_W:0] commit_count,

    // Frame buffer read port
    output wire              buf_rd_en,
    output wire [ PTR_W-1:0] rd_ptr,
    input  wire [DATA_W-1:0] buf_rd_data,

    output wire        m_cls_valid,
    input  wire        m_cls_ready,
    output wire [ 7:0] m_cls_src,
    output wire [23:0] m_cls_psn,
    output wire        m_cls_key_fail,
    output wire [ 6:0] m_cls_key_index,
    input  wire        cls_rvalid,
    input  wire [ 1:0] cls_result,

    output wire        m_rchk_valid,
    input  wire        m_rchk_ready,
    output wire [ 7:0] m_rchk_peer,
    output wire [23:0] m_rchk_psn,
    input  wire        rchk_rvalid,
    input  wire        rchk_ok,

    output wire        m_ack_valid,
    input  wire        m_ack_ready,
    output wire [ 7:0] m_ack_peer,
    output wire [23:0] m_ack_psn,
    output wire [63:0] m_ack_sack,
    output wire        m_ack_throttle,
    output wire [ 7:0] m_ack_nak,
    output wire [23:0] m_ack_nak_psn,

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

    output wire [31:0] cnt_inc,
    output wire        idle,

    output wire [NUM_PEERS-1:0] src_busy
);
  `include "mr_defs.vh"

  localparam [1:0] MR_CLS_ACCEPT = 2'd0;
  localparam [1:0] MR_CLS_EXECUTING = 2'd1;
  localparam [1:0] MR_CLS_DUPLICATE = 2'd2;
  localparam [1:0] MR_CLS_OUT_OF_WINDOW = 2'd3;

  localparam [1:0] TYPE_REQ = 2'd1;
  localparam [1:0] TYPE_RESP = 2'd2;
  localparam [1:0] TYPE_ACK = 2'd3;

  localparam integer CF_DEPTH = 1 << CF_ADDR_W;
  localparam integer PF_ADDR_W = 5;
  localparam integer PF_DEPTH = 1 << PF_ADDR_W;
  localparam integer RES_ADDR_W = 3;
  localparam integer RES_DEPTH = 1 << RES_ADDR_W;
  localparam integer BF_ADDR_W = 2;
  localparam integer BF_DEPTH = 1 << BF_ADDR_W;
  localparam [RES_ADDR_W:0] RES_DEPTH_B = RES_DEPTH[RES_ADDR_W:0];
  localparam [BF_ADDR_W:0] BF_DEPTH_B = BF_DEPTH[BF_ADDR_W:0];

  reg  [PTR_W-1:0] rd_ptr_reg;
  wire [PTR_W-1:0] skip_rows;
  wire             skip_en;

  // Advance the read pointer by a row or a skipped frame
  always @(posedge clk) begin
    if (rst) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else if (buf_rd_en) begin
      rd_ptr_reg <= rd_ptr_reg + 1'b1;
    end else if (skip_en) begin
      rd_ptr_reg <= rd_ptr_reg + skip_rows;
    end
  end

  assign rd_ptr = rd_ptr_reg;

  // Queue committed frames
  wire               cf_ready;
  wire               cf_valid;
  wire               cf_pop;
  wire [   CF_W-1:0] cf_data;
  wire [CF_ADDR_W:0] cf_count;

  mr_fifo #(
      .WIDTH (CF_W),
      .DEPTH (CF_DEPTH),
      .ADDR_W(CF_ADDR_W)
  ) u_commit_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_commit_valid),
      .s_ready(cf_ready),
      .s_data(s_commit_desc),
      .m_valid(cf_valid),
      .m_ready(cf_pop),
      .m_data(cf_data),
      .count(cf_count)
  );

  // Send ACK fields and the window or descriptor check
  localparam integer HF = CF_W - 8;

  wire                cf_key_fail = cf_data[CF_W-1];
  wire [         6:0] cf_key_index = cf_data[CF_W-2-:7];
  wire [         1:0] cf_type = cf_data[HF-1-:2];
  wire [         7:0] cf_src = cf_data[HF-3-:8];
  wire [        23:0] cf_psn = cf_data[HF-11-:24];
  wire [        23:0] cf_ack_psn = cf_data[HF-35-:24];
  wire [        63:0] cf_sack = cf_data[HF-59-:64];
  wire                cf_throttle = cf_data[HF-123];
  wire [         6:0] cf_records = cf_data[HF-124-:7];
  wire [        12:0] cf_bytes = cf_data[HF-131-:13];
  wire [         7:0] cf_epoch = cf_data[BEAT_W+:8];
  wire [  BEAT_W-1:0] cf_rows = cf_data[BEAT_W-1:0];

  reg                 ack_done_reg;
  reg                 chk_done_reg;
  reg  [RES_ADDR_W:0] cls_out_reg;
  reg  [RES_ADDR_W:0] rchk_out_reg;

  wire                pf_ready;
  wire                cls_pop;
  wire                rchk_pop;

  // Check the source again before each step, as it may have gone DOWN and
  // UP while the frame waited. A stale frame skips the steps not yet offered
  // and is dropped unless its window or RESP check was asked. An offered
  // step stays offered until taken, so that no valid falls before its ready.
  localparam integer SRC_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;

  reg ack_wait_reg;
  reg chk_wait_reg;

  wire [SRC_W-1:0] cf_src_idx = cf_src[SRC_W-1:0];
  wire cf_peer_up = peer_up[cf_src_idx];
  wire cf_epoch_ok = (cf_epoch == peer_epoch[cf_src_idx*8+:8]);
  wire cf_stale = !cf_peer_up || !cf_epoch_ok;
  wire ack_skip = cf_stale && !ack_wait_reg;
  wire chk_skip = cf_stale && !chk_wait_reg && !chk_done_reg;
  wire cf_drop = (cf_type == TYPE_ACK) ? (ack_skip && !ack_done_reg) : chk_skip;

  assign m_ack_valid = cf_valid && !ack_skip && !ack_done_reg;
  assign m_cls_valid = cf_valid && !chk_skip && (cf_type == TYPE_REQ) && !chk_done_reg &&
      (cls_out_reg != RES_DEPTH_B);
  assign m_rchk_valid = cf_valid && !chk_skip && (cf_type == TYPE_RESP) && !chk_done_reg &&
      (rchk_out_reg != RES_DEPTH_B);

  wire ack_fire = m_ack_valid && m_ack_ready;
  wire cls_fire = m_cls_valid && m_cls_ready;
  wire rchk_fire = m_rchk_valid && m_rchk_ready;
  wire ack_ok = ack_done_reg || ack_fire || ack_skip;
  wire chk_ok = (cf_type == TYPE_ACK) || chk_done_reg || cls_fire || rchk_fire || chk_skip;

  // Hold a dropped frame while the checks give a verdict, so that the
  // counters see at most one frame outcome a cycle
  assign cf_pop = cf_valid && ack_ok && chk_ok && pf_ready && !(cf_drop && drop_hold);

  always @(posedge clk) begin
    if (rst || cf_pop) begin
      ack_wait_reg <= 1'b0;
      chk_wait_reg <= 1'b0;
    end else begin
      ack_wait_reg <= m_ack_valid && !m_ack_ready;
      chk_wait_reg <= (m_cls_valid && !m_cls_ready) || (m_rchk_valid && !m_rchk_ready);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ack_done_reg <= 1'b0;
      chk_done_reg <= 1'b0;
      cls_out_reg  <= {(RES_ADDR_W + 1) {1'b0}};
      rchk_out_reg <= {(RES_ADDR_W + 1) {1'b0}};
    end else begin
      if (cf_pop) begin
        ack_done_reg <= 1'b0;
        chk_done_reg <= 1'b0;
      end else begin
        if (ack_fire) ack_done_reg <= 1'b1;
        if (cls_fire || rchk_fire) chk_done_reg <= 1'b1;
      end
      if (cls_fire && !cls_pop) cls_out_reg <= cls_out_reg + 1'b1;
      else if (!cls_fire && cls_pop) cls_out_reg <= cls_out_reg - 1'b1;
      if (rchk_fire && !rchk_pop) rchk_out_reg <= rchk_out_reg + 1'b1;
      else if (!rchk_fire && rchk_pop) rchk_out_reg <= rchk_out_reg - 1'b1;
    end
  end

  assign m_ack_peer = cf_src;
  assign m_ack_psn = cf_ack_psn;
  assign m_ack_sack = cf_sack;
  assign m_ack_throttle = cf_throttle;
  assign m_ack_nak = MR_NAK_NONE;
  assign m_ack_nak_psn = 24'd0;
  assign m_cls_src = cf_src;
  assign m_cls_psn = cf_psn;
  assign m_cls_key_fail = cf_key_fail;
  assign m_cls_key_index = cf_key_index;
  assign m_rchk_peer = cf_src;
  assign m_rchk_psn = cf_psn;

  // Queue results in request order
  wire                cls_res_valid;
  wire [         1:0] cls_res;
  wire                rchk_res_valid;
  wire                rchk_res;
  wire                cls_res_ready;
  wire                rchk_res_ready;
  wire [RES_ADDR_W:0] cls_res_count;
  wire [RES_ADDR_W:0] rchk_res_count;

  mr_fifo #(
      .WIDTH (2),
      .DEPTH (RES_DEPTH),
      .ADDR_W(RES_ADDR_W)
  ) u_cls_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(cls_rvalid),
      .s_ready(cls_res_ready),
      .s_data(cls_result),
      .m_valid(cls_res_valid),
      .m_ready(cls_pop),
      .m_data(cls_res),
      .count(cls_res_count)
  );

  mr_fifo #(
      .WIDTH (1),
      .DEPTH (RES_DEPTH),
      .ADDR_W(RES_ADDR_W)
  ) u_rchk_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(rchk_rvalid),
      .s_ready(rchk_res_ready),
      .s_data(rchk_ok),
      .m_valid(rchk_res_valid),
      .m_ready(rchk_pop),
      .m_data(rchk_res),
      .count(rchk_res_count)
  );

  // Queue frames waiting for their result, a stale frame as an ACK to skip
  localparam integer PF_W = 1 + 2 + 8 + 24 + 7 + 13 + BEAT_W;

  wire [        1:0] pf_push_type = cf_drop ? TYPE_ACK : cf_type;

  wire               pf_valid;
  wire               pf_pop;
  wire [   PF_W-1:0] pf_data;
  wire [PF_ADDR_W:0] pf_count;

  mr_fifo #(
      .WIDTH (PF_W),
      .DEPTH (PF_DEPTH),
      .ADDR_W(PF_ADDR_W)
  ) u_pend_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(cf_pop),
      .s_ready(pf_ready),
      .s_data({cf_key_fail, pf_push_type, cf_src, cf_psn, cf_records, cf_bytes, cf_rows}),
      .m_valid(pf_valid),
      .m_ready(pf_pop),
      .m_data(pf_data),
      .count(pf_count)
  );

  wire pf_key_fail = pf_data[PF_W-1];
  wire [1:0] pf_type = pf_data[PF_W-2-:2];
  wire [7:0] pf_src = pf_data[PF_W-4-:8];
  wire [23:0] pf_psn = pf_data[PF_W-12-:24];
  wire [6:0] pf_records = pf_data[PF_W-36-:7];
  wire [12:0] pf_bytes = pf_data[PF_W-43-:13];
  wire [BEAT_W-1:0] pf_rows = pf_data[BEAT_W-1:0];

  // Keep or skip the oldest frame
  reg out_valid_reg;
  reg out_resp_reg;
  reg [7:0] out_src_reg;
  reg [23:0] out_psn_reg;
  reg [6:0] out_records_reg;
  reg [12:0] out_bytes_reg;
  reg out_dup_reg;
  reg [BEAT_W-1:0] rows_left_reg;
  reg rows_resp_reg;
  reg out_body_reg;
  reg [3:0] bodies_owed_reg;

  wire pf_is_req = (pf_type == TYPE_REQ);
  wire pf_is_resp = (pf_type == TYPE_RESP);
  wire pf_result_ready = pf_is_req ? cls_res_valid : pf_is_resp ? rchk_res_valid : 1'b1;
  wire pf_refused = pf_is_req && (cls_res == MR_CLS_ACCEPT) && pf_key_fail;
  wire pf_keep = pf_is_req ? (((cls_res == MR_CLS_ACCEPT) && !pf_key_fail) ||
      (cls_res == MR_CLS_DUPLICATE)) : pf_is_resp ? rchk_res : 1'b0;

  wire out_fire = out_valid_reg && (out_resp_reg ? m_resp_ready : m_req_ready);
  wire reader_idle = (rows_left_reg == {BEAT_W{1'b0}});
  wire take = pf_valid && pf_result_ready && reader_idle && (!pf_keep || !out_valid_reg || out_fire);

  assign pf_pop = take;
  assign cls_pop = take && pf_is_req;
  assign rchk_pop = take && pf_is_resp;
  assign skip_en = take && !pf_keep;
  assign skip_rows = {{(PTR_W - BEAT_W) {1'b0}}, pf_rows};

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      rows_left_reg <= {BEAT_W{1'b0}};
    end else begin
      if (take && pf_keep) out_valid_reg <= 1'b1;
      else if (out_fire) out_valid_reg <= 1'b0;
      if (take && pf_keep) rows_left_reg <= pf_rows;
      else if (buf_rd_en) rows_left_reg <= rows_left_reg - 1'b1;
    end
    if (take && pf_keep) begin
      out_resp_reg <= pf_is_resp;
      out_src_reg <= pf_src;
      out_psn_reg <= pf_psn;
      out_records_reg <= pf_records;
      out_bytes_reg <= pf_bytes;
      out_dup_reg <= pf_is_req && (cls_res == MR_CLS_DUPLICATE);
      out_body_reg <= (pf_rows != {BEAT_W{1'b0}});
      rows_resp_reg <= pf_is_resp;
    end
  end

  assign m_req_valid = out_valid_reg && !out_resp_reg;
  assign m_resp_valid = out_valid_reg && out_resp_reg;
  assign m_req_src = out_src_reg;
  assign m_req_psn = out_psn_reg;
  assign m_req_records = out_records_reg;
  assign m_req_bytes = out_bytes_reg;
  assign m_req_dup = out_dup_reg;
  assign m_resp_src = out_src_reg;
  assign m_resp_psn = out_psn_reg;
  assign m_resp_records = out_records_reg;
  assign m_resp_bytes = out_bytes_reg;

  // Read body rows into a small FIFO. The buffer registers its inputs, so a
  // row arrives two cycles after its read.
  localparam integer BF_W = DATA_W + 2;

  reg rd_issued_reg;
  reg rd_issued_last_reg;
  reg rd_issued_resp_reg;
  reg rd_pending_reg;
  reg rd_last_reg;
  reg rd_resp_reg;
  wire [BF_ADDR_W:0] bf_count;
  wire bf_ready;
  wire bf_valid;
  wire [BF_W-1:0] bf_data;
  wire bf_pop;

  wire [BF_ADDR_W:0] rd_inflight = {{BF_ADDR_W{1'b0}}, rd_issued_reg} +
      {{BF_ADDR_W{1'b0}}, rd_pending_reg};
  assign buf_rd_en = !reader_idle && ((rd_inflight + bf_count) < BF_DEPTH_B);

  always @(posedge clk) begin
    if (rst) begin
      rd_issued_reg  <= 1'b0;
      rd_pending_reg <= 1'b0;
    end else begin
      rd_issued_reg  <= buf_rd_en;
      rd_pending_reg <= rd_issued_reg;
    end
    rd_issued_last_reg <= (rows_left_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1});
    rd_issued_resp_reg <= rows_resp_reg;
    rd_last_reg <= rd_issued_last_reg;
    rd_resp_reg <= rd_issued_resp_reg;
  end

  mr_fifo #(
      .WIDTH (BF_W),
      .DEPTH (BF_DEPTH),
      .ADDR_W(BF_ADDR_W)
  ) u_body_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(rd_pending_reg),
      .s_ready(bf_ready),
      .s_data({rd_resp_reg, rd_last_reg, buf_rd_data}),
      .m_valid(bf_valid),
      .m_ready(bf_pop),
      .m_data(bf_data),
      .count(bf_count)
  );

  wire bf_resp = bf_data[BF_W-1];
  wire bf_last = bf_data[BF_W-2];

  // Release a body only after its descriptor has been taken
  wire body_open = (bodies_owed_reg != 4'd0);
  wire body_done = bf_valid && body_open && bf_pop && bf_last;
  wire desc_body = out_fire && out_body_reg;

  always @(posedge clk) begin
    if (rst) begin
      bodies_owed_reg <= 4'd0;
    end else if (desc_body && !body_done) begin
      bodies_owed_reg <= bodies_owed_reg + 1'b1;
    end else if (!desc_body && body_done) begin
      bodies_owed_reg <= bodies_owed_reg - 1'b1;
    end
  end

  assign m_req_body_valid = bf_valid && body_open && !bf_resp;
  assign m_resp_body_valid = bf_valid && body_open && bf_resp;
  assign m_req_body_data = bf_data[DATA_W-1:0];
  assign m_resp_body_data = bf_data[DATA_W-1:0];
  assign m_req_body_last = bf_last;
  assign m_resp_body_last = bf_last;
  assign bf_pop = body_open && (bf_resp ? m_resp_body_ready : m_req_body_ready);

  // Count window results
  reg [31:0] cls_cnt;

  always @* begin
    cls_cnt = 32'd0;
    if (cls_rvalid) begin
      case (cls_result)
        MR_CLS_EXECUTING: cls_cnt[MR_CNT_RX_EXECUTING] = 1'b1;
        MR_CLS_DUPLICATE: cls_cnt[MR_CNT_RX_DUP_REQ] = 1'b1;
        MR_CLS_OUT_OF_WINDOW: cls_cnt[MR_CNT_RX_OUT_OF_WINDOW] = 1'b1;
        default: cls_cnt = 32'd0;
      endcase
    end
    cls_cnt[MR_CNT_RX_KEY_FAIL] = take && pf_refused;
  end


  // Count stale frames
  reg [31:0] stale_cnt;

  always @* begin
    stale_cnt = 32'd0;
    if (cf_pop && cf_drop) begin
      if (!cf_peer_up) stale_cnt[MR_CNT_RX_PEER_DOWN] = 1'b1;
      else stale_cnt[MR_CNT_RX_BAD_EPOCH] = 1'b1;
    end
  end

  assign cnt_inc = cls_cnt | stale_cnt;
  assign commit_count = cf_count;
  assign idle = !cf_valid && !pf_valid && !out_valid_reg && reader_idle && !rd_issued_reg &&
      !rd_pending_reg && !bf_valid;

  // Count each source's REQ frames from the window check until they leave the result queue
  localparam [NUM_PEERS-1:0] PEER_ONE = {{(NUM_PEERS - 1) {1'b0}}, 1'b1};
  localparam integer HELD_W = RES_ADDR_W + 1;

  wire [SRC_W-1:0] pf_src_idx = pf_src[SRC_W-1:0];
  wire [NUM_PEERS-1:0] classify_hot = cls_fire ? PEER_ONE << cf_src_idx : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] leave_hot = cls_pop ? PEER_ONE << pf_src_idx : {NUM_PEERS{1'b0}};
  reg [NUM_PEERS*HELD_W-1:0] held_count_reg;
  integer n;

  always @(posedge clk) begin
    if (rst) begin
      held_count_reg <= {(NUM_PEERS * HELD_W) {1'b0}};
    end else begin
      for (n = 0; n < NUM_PEERS; n = n + 1) begin
        held_count_reg[n*HELD_W+:HELD_W] <= held_count_reg[n*HELD_W+:HELD_W] +
            {{(HELD_W - 1) {1'b0}}, classify_hot[n]} - {{(HELD_W - 1) {1'b0}}, leave_hot[n]};
      end
    end
  end

  // Keep a source busy while its REQ frames are counted and while a step of its head frame waits
  // for its ready. A duplicate holds no window entry, and an offered step is taken even after its
  // source changed, so without this bit the peer could reopen under either. A REQ leaves the count
  // as it is offered to the responder, whose registered bit rises as this one falls.
  wire step_wait = (m_ack_valid && !m_ack_ready) || (m_cls_valid && !m_cls_ready) ||
      (m_rchk_valid && !m_rchk_ready);
  wire [NUM_PEERS-1:0] wait_hot = step_wait ? PEER_ONE << cf_src_idx : {NUM_PEERS{1'b0}};
  reg [NUM_PEERS-1:0] src_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      src_busy_reg <= {NUM_PEERS{1'b0}};
    end else begin
      for (n = 0; n < NUM_PEERS; n = n + 1) begin
        src_busy_reg[n] <= (held_count_reg[n*HELD_W+:HELD_W] != {HELD_W{1'b0}}) ||
            classify_hot[n] || wait_hot[n];
      end
    end
  end

  assign src_busy = src_busy_reg;

  // Mark FIFO status unused
  wire unused_bits = ^{cf_src[7:SRC_W], pf_src[7:SRC_W], cls_res_ready, rchk_res_ready,
      cls_res_count, rchk_res_count, pf_count, bf_ready, cf_ready};

endmodule
