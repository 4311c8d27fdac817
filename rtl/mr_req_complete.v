// In-order completion of REQ frames
module mr_req_complete #(
    parameter integer TAG_W  = 5,
    parameter integer DCNT_W = 13
) (
    input wire clk,
    input wire rst,

    // Walked frames, in acceptance order
    input  wire              s_frm_valid,
    output wire              s_frm_ready,
    input  wire [ TAG_W-1:0] s_frm_tag,
    input  wire [       7:0] s_frm_src,
    input  wire [      23:0] s_frm_psn,
    input  wire              s_frm_dup,
    input  wire [       6:0] s_frm_gets,
    input  wire [DCNT_W-1:0] s_frm_mark,

    // State of the oldest frame
    output wire [ TAG_W-1:0] head_tag,
    input  wire              head_written,
    output wire [DCNT_W-1:0] head_mark,
    input  wire              descs_out,
    output wire              frame_complete,

    // Frame completion
    output wire        cmp_valid,
    output wire [ 7:0] cmp_src,
    output wire [23:0] cmp_psn,
    output wire        ack_req_valid,
    output wire [ 7:0] ack_req_peer,

    // RESP jobs
    output wire        m_job_valid,
    input  wire        m_job_ready,
    output wire [ 7:0] m_job_peer,
    output wire [23:0] m_job_psn,
    output wire [ 6:0] m_job_records,
    output wire        m_job_dup
);
  `include "mr_defs.vh"

  localparam integer FRAMES = 1 << TAG_W;
  localparam integer FRM_W = TAG_W + 8 + MR_PSN_W + 1 + MR_REC_CNT_W + DCNT_W;
  localparam integer JOB_W = 8 + MR_PSN_W + MR_REC_CNT_W + 1;

  // Frames waiting to complete
  wire             frm_valid;
  wire [FRM_W-1:0] frm_head;
  wire [  TAG_W:0] frm_count;

  mr_fifo #(
      .WIDTH (FRM_W),
      .DEPTH (FRAMES),
      .ADDR_W(TAG_W)
  ) u_frame_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_frm_valid),
      .s_ready(s_frm_ready),
      .s_data({s_frm_tag, s_frm_src, s_frm_psn, s_frm_dup, s_frm_gets, s_frm_mark}),
      .m_valid(frm_valid),
      .m_ready(frame_complete),
      .m_data(frm_head),
      .count(frm_count)
  );

  // Fields of the head frame
  wire [ 7:0] head_src = frm_head[FRM_W-1-TAG_W-:8];
  wire [23:0] head_psn = frm_head[FRM_W-1-TAG_W-8-:MR_PSN_W];
  wire        head_dup = frm_head[DCNT_W+MR_REC_CNT_W];
  wire [ 6:0] head_gets = frm_head[DCNT_W+:MR_REC_CNT_W];
  wire        job_in_ready;
  wire        head_resp = (head_gets != 7'd0);

  assign head_tag = frm_head[FRM_W-1-:TAG_W];
  assign head_mark = frm_head[DCNT_W-1:0];

  assign frame_complete = frm_valid && head_written && (!head_resp || (descs_out && job_in_ready));

  reg        cmp_valid_reg;
  reg [ 7:0] cmp_src_reg;
  reg [23:0] cmp_psn_reg;
  reg        ack_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmp_valid_reg <= 1'b0;
      ack_valid_reg <= 1'b0;
    end else begin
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

  wire unused_ok = &{1'b0, frm_count, job_count, 1'b0};

endmodule
