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

    output wire land_idle
);
  `include "mr_defs.vh"

  localparam integer CHUNK_W = $clog2(DATA_W / 8 / MR_REC_HDR_BYTES);
  localparam integer NIN_W = MR_FRAME_BYTES_W - 4 - CHUNK_W + 1;
  localparam integer SEQ_W = 4;
  localparam integer FRAMES = 1 << SEQ_W;
  localparam integer OUTST_W = 8;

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

  assign frame_push = s_resp_valid && s_resp_ready;

  // Parser
  wire               cmd_valid;
  wire               cmd_ready;
  wire               cmd_get;
  wire               cmd_atomic;
  wire               cmd_last;
  wire [       12:0] cmd_len;
  wire [CHUNK_W-1:0] cmd_chunk;
  wire [  NIN_W-1:0] cmd_beats;
  wire [        4:0] cmd_index;
  wire               data_valid;
  wire               data_ready;
  wire [ DATA_W-1:0] data_beat;
  wire               laddr_valid;
  wire               laddr_ready;
  wire [       63:0] laddr;
  wire               parse_idle;
  wire [        1:0] img_inflight;

  mr_land_parse #(
      .DATA_W (DATA_W),
      .SLOT_W (SLOT_W),
      .CHUNK_W(CHUNK_W),
      .NIN_W  (NIN_W)
  ) u_parse (
      .clk(clk),
      .rst(rst),
      .s_resp_valid(s_resp_valid),
      .s_resp_ready(s_resp_ready),
      .s_resp_records(s_resp_records),
      .s_resp_bytes(s_resp_bytes),
      .s_resp_body_valid(s_resp_body_valid),
      .s_resp_body_ready(s_resp_body_ready),
      .s_resp_body_data(s_resp_body_data),
      .s_resp_body_last(s_resp_body_last),
      .frame_room(frame_push_ready),
      .m_img_valid(m_img_valid),
      .m_img_ready(m_img_ready),
      .m_img_slot(m_img_slot),
      .img_rvalid(img_rvalid),
      .img_rdata(img_rdata),
      .m_cmd_valid(cmd_valid),
      .m_cmd_ready(cmd_ready),
      .m_cmd_get(cmd_get),
      .m_cmd_atomic(cmd_atomic),
      .m_cmd_last(cmd_last),
      .m_cmd_len(cmd_len),
      .m_cmd_chunk(cmd_chunk),
      .m_cmd_beats(cmd_beats),
      .m_cmd_index(cmd_index),
      .m_data_valid(data_valid),
      .m_data_ready(data_ready),
      .m_data_beat(data_beat),
      .m_laddr_valid(laddr_valid),
      .m_laddr_ready(laddr_ready),
      .m_laddr(laddr),
      .parse_idle(parse_idle),
      .img_inflight(img_inflight)
  );

  // Writer
  wire             awq_push;
  wire             awq_push_ready;
  wire [AWQ_W-1:0] awq_push_data;
  wire             res_push;
  wire [SEQ_W-1:0] res_push_seq;
  wire [      4:0] res_push_index;
  wire [     63:0] res_push_value;
  wire             write_idle;
  wire             aw_idle;

  mr_land_write #(
      .DATA_W (DATA_W),
      .SEQ_W  (SEQ_W),
      .CHUNK_W(CHUNK_W),
      .NIN_W  (NIN_W)
  ) u_write (
      .clk(clk),
      .rst(rst),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(cmd_ready),
      .s_cmd_get(cmd_get),
      .s_cmd_atomic(cmd_atomic),
      .s_cmd_last(cmd_last),
      .s_cmd_len(cmd_len),
      .s_cmd_chunk(cmd_chunk),
      .s_cmd_beats(cmd_beats),
      .s_cmd_index(cmd_index),
      .s_data_valid(data_valid),
      .s_data_ready(data_ready),
      .s_data_beat(data_beat),
      .s_laddr_valid(laddr_valid),
      .s_laddr_ready(laddr_ready),
      .s_laddr(laddr),
      .m_aw_valid(awq_push),
      .m_aw_ready(awq_push_ready),
      .m_aw_addr(awq_push_data[Q_ADDR+:64]),
      .m_aw_len(awq_push_data[Q_LEN+:8]),
      .m_aw_seq(awq_push_data[Q_SEQ+:SEQ_W]),
      .m_aw_mark(awq_push_data[Q_MARK]),
      .m_wr_wvalid(m_wr_wvalid),
      .m_wr_wready(m_wr_wready),
      .m_wr_wdata(m_wr_wdata),
      .m_wr_wstrb(m_wr_wstrb),
      .m_wr_wlast(m_wr_wlast),
      .atomic_valid(res_push),
      .atomic_seq(res_push_seq),
      .atomic_index(res_push_index),
      .atomic_value(res_push_value),
      .write_idle(write_idle),
      .aw_idle(aw_idle)
  );

  // AW queue: bursts and frame marks in W order
  wire awq_valid;
  wire awq_pop;
  wire [AWQ_W-1:0] awq_data;
  wire [3:0] awq_count;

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

  assign m_wr_bready = 1'b1;
  wire b_fire = m_wr_bvalid;
  wire [SEQ_W-1:0] b_seq = m_wr_bid[SEQ_W-1:0];

  reg [OUTST_W-1:0] outstanding_reg[0:FRAMES-1];
  reg [FRAMES-1:0] closed_reg;

  // Flat copy of the counts for the bound checker
  reg [FRAMES*OUTST_W-1:0] outstanding_flat;
  always @(*) begin
    for (i = 0; i < FRAMES; i = i + 1) outstanding_flat[i*OUTST_W+:OUTST_W] = outstanding_reg[i];
  end
  reg [SEQ_W-1:0] done_seq_reg;

  always @(posedge clk) begin
    for (i = 0; i < FRAMES; i = i + 1) begin
      if (rst) begin
        outstanding_reg[i] <= {OUTST_W{1'b0}};
      end else begin
        outstanding_reg[i] <= outstanding_reg[i] +
            {{(OUTST_W - 1) {1'b0}}, aw_fire && (awq_seq == i[SEQ_W-1:0])} -
            {{(OUTST_W - 1) {1'b0}}, b_fire && (b_seq == i[SEQ_W-1:0])};
      end
    end
  end

  // Atomic results wait for their frame
  wire res_push_ready;
  wire res_valid;
  wire res_pop;
  wire [SEQ_W+5+64-1:0] res_data;
  wire [6:0] res_count;

  mr_fifo #(
      .WIDTH (SEQ_W + 5 + 64),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_result_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(res_push),
      .s_ready(res_push_ready),
      .s_data({res_push_seq, res_push_index, res_push_value}),
      .m_valid(res_valid),
      .m_ready(res_pop),
      .m_data(res_data),
      .count(res_count)
  );

  // Retire frames in order
  // Results and land_done of a frame wait for every B response of it
  wire head_written = frame_valid && closed_reg[done_seq_reg] &&
      (outstanding_reg[done_seq_reg] == {OUTST_W{1'b0}});
  wire res_of_head = res_valid && (res_data[69+:SEQ_W] == done_seq_reg);
  wire res_for_head = head_written && res_of_head;
  wire frame_landed = head_written && !res_of_head;
  assign res_pop   = res_for_head;
  assign frame_pop = frame_landed;

  always @(posedge clk) begin
    if (rst) begin
      closed_reg   <= {FRAMES{1'b0}};
      done_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      for (i = 0; i < FRAMES; i = i + 1) begin
        if (mark_fire && (awq_seq == i[SEQ_W-1:0])) closed_reg[i] <= 1'b1;
        else if (frame_landed && (done_seq_reg == i[SEQ_W-1:0])) closed_reg[i] <= 1'b0;
      end
      if (frame_landed) done_seq_reg <= done_seq_reg + 1'b1;
    end
  end

  // Output pulses
  reg land_valid_reg;
  reg [31:0] land_data_reg;
  reg result_valid_reg;
  reg [68:0] result_data_reg;
  always @(posedge clk) begin
    if (rst) begin
      land_valid_reg   <= 1'b0;
      result_valid_reg <= 1'b0;
    end else begin
      land_valid_reg   <= frame_landed;
      result_valid_reg <= res_for_head;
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

  // Idle
  reg idle_reg;
  always @(posedge clk) begin
    if (rst) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= parse_idle && !s_resp_valid && write_idle &&
          !cmd_valid && !data_valid && !laddr_valid && (img_inflight == 2'd0) && aw_idle &&
          !awq_valid && !m_wr_wvalid && !frame_valid && !res_valid;
    end
  end
  assign land_idle = idle_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{1'b0, frame_count, awq_count, res_count, res_push_ready, m_wr_bid,
      m_wr_bresp, outstanding_flat};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
