// Commit checks
module mr_commit_chk #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input logic                clk,
    input logic                rst,
    input logic [         3:0] cfg_cq_size_log2,
    input logic [         3:0] cfg_sq_size_log2,
    input logic [        15:0] cq_head,
    input logic                sq_ring_reset,
    input logic                cq_ring_reset,
    input logic                trk_valid,
    input logic [  SLOT_W-1:0] trk_slot,
    input logic [         2:0] trk_blocks,
    input logic                trk_done,
    input logic                s_done_valid,
    input logic                s_done_ready,
    input logic [  SLOT_W-1:0] s_done_slot,
    input logic                retire,
    input logic [  SLOT_W-1:0] head_slot,
    input logic                head_trk_done,
    input logic [        15:0] cq_alloc,
    input logic [        15:0] cq_tail,
    input logic [    SLOT_W:0] order_wr,
    input logic [    SLOT_W:0] order_rd,
    input logic                order_pending,
    input logic                head_fifo_ready,
    input logic                beat_close,
    input logic                beat_fifo_ready,
    input logic                acc_valid,
    input logic                s_valid,
    input logic                m_wr_awvalid,
    input logic                m_wr_awready,
    input logic [        63:0] m_wr_awaddr,
    input logic [         7:0] m_wr_awlen,
    input logic                m_wr_wvalid,
    input logic                m_wr_wready,
    input logic [  DATA_W-1:0] m_wr_wdata,
    input logic [DATA_W/8-1:0] m_wr_wstrb,
    input logic                m_wr_wlast,
    input logic                m_wr_bvalid,
    input logic                resp_valid
);

  localparam integer SLOTS = 1 << SLOT_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Shadow of registered and done slots
  logic [15:0] expect_ptr;
  logic [SLOTS-1:0] registered;
  logic [SLOTS-1:0] done;
  logic [SLOT_W-1:0] expect_slot;
  logic [16:0] cq_size;

  assign expect_slot = SLOT_W'(expect_ptr & ((16'd1 << cfg_sq_size_log2) - 16'd1));
  assign cq_size = 17'd1 << cfg_cq_size_log2;

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_ptr <= '0;
      registered <= '0;
      done <= '0;
    end else begin
      if (sq_ring_reset) expect_ptr <= '0;
      else if (trk_valid) expect_ptr <= expect_ptr + 16'(trk_blocks);
      if (trk_valid) begin
        registered[trk_slot] <= 1'b1;
        done[trk_slot] <= trk_done;
      end
      if (s_done_valid && s_done_ready) done[s_done_slot] <= 1'b1;
      if (retire) begin
        registered[head_slot] <= 1'b0;
        done[head_slot] <= 1'b0;
      end
    end
  end

  // Tracking order and done marks
  a_trk_contiguous :
  assert property (trk_valid |-> trk_slot == expect_slot)
  else $error("commit: trk slot %0d, expected %0d", trk_slot, expect_slot);

  a_trk_free_slot :
  assert property (trk_valid |-> !registered[trk_slot])
  else $error("commit: slot %0d registered twice", trk_slot);

  a_done_registered :
  assert property (s_done_valid && s_done_ready |-> registered[s_done_slot] && !done[s_done_slot])
  else $error("commit: done for slot %0d that is unregistered or already done", s_done_slot);

  a_retire_done :
  assert property (retire |-> registered[head_slot] && (done[head_slot] || head_trk_done ||
                                                      (s_done_valid && s_done_ready &&
                                                       s_done_slot == head_slot)))
  else $error("commit: slot %0d retired before it was done", head_slot);

  // Queues and rings never overflow
  a_order_bound :
  assert property ((order_wr - order_rd) <= (SLOT_W + 1)'(SLOTS))
  else $error("commit: order ring overflow");

  a_head_room :
  assert property (order_pending |-> head_fifo_ready)
  else $error("commit: head queue overflow");

  a_beat_room :
  assert property (beat_close |-> beat_fifo_ready)
  else $error("commit: beat queue overflow");

  a_merge_follows :
  assert property (acc_valid |-> s_valid)
  else $error("commit: open beat without a following CQE");

  // A CQ_SIZE write clears CQ_HEAD a cycle before the allocation count
  a_cq_not_overfilled :
  assert property (!cq_ring_reset |-> {1'b0, 16'(cq_alloc - cq_head)} <= cq_size)
  else $error("commit: completion ring overfilled (alloc %0d, head %0d)", cq_alloc, cq_head);

  a_cq_in_flight :
  assert property ({1'b0, 16'(cq_alloc - cq_tail)} <= cq_size)
  else $error("commit: CQ tail passed the allocated CQEs");

  a_b_expected :
  assert property (m_wr_bvalid |-> resp_valid)
  else $error("commit: B response with no write outstanding");

  // AXI write channel
  a_aw_hold :
  assert property (m_wr_awvalid && !m_wr_awready |=> m_wr_awvalid && $stable(m_wr_awaddr))
  else $error("commit: AW changed while stalled");

  a_w_hold :
  assert property (m_wr_wvalid && !m_wr_wready |=> m_wr_wvalid && $stable(
      {m_wr_wdata, m_wr_wstrb, m_wr_wlast}
  ))
  else $error("commit: W changed while stalled");

  a_aw_single :
  assert property (m_wr_awvalid |-> m_wr_awlen == 8'd0 && m_wr_awaddr[$clog2(DATA_W/8)-1:0] == '0)
  else $error("commit: AW is not one aligned beat");

  a_w_last :
  assert property (m_wr_wvalid |-> m_wr_wlast && m_wr_wstrb != '0)
  else $error("commit: W beat without last or strobes");

  a_no_reset_in_flight :
  assert property (cq_ring_reset |-> cq_alloc == cq_tail)
  else $error("commit: CQ reset with CQEs in flight");

endmodule

bind mr_commit mr_commit_chk #(
    .DATA_W(DATA_W),
    .SLOT_W(SLOT_W)
) u_commit_chk (
    .clk(clk),
    .rst(rst),
    .cfg_cq_size_log2(cfg_cq_size_log2),
    .cfg_sq_size_log2(cfg_sq_size_log2),
    .cq_head(cq_head),
    .sq_ring_reset(sq_ring_reset),
    .cq_ring_reset(cq_ring_reset),
    .trk_valid(trk_valid),
    .trk_slot(trk_slot),
    .trk_blocks(trk_blocks),
    .trk_done(trk_done),
    .s_done_valid(s_done_valid),
    .s_done_ready(s_done_ready),
    .s_done_slot(s_done_slot),
    .retire(retire),
    .head_slot(head_slot),
    .head_trk_done(head_trk_done),
    .cq_alloc(cq_alloc_reg),
    .cq_tail(cq_tail_reg),
    .order_wr(order_wr_reg),
    .order_rd(order_rd_reg),
    .order_pending(order_pending_reg),
    .head_fifo_ready(head_fifo_ready),
    .beat_close(beat_close),
    .beat_fifo_ready(beat_fifo_ready),
    .acc_valid(acc_valid_reg),
    .s_valid(s_valid_reg),
    .m_wr_awvalid(m_wr_awvalid),
    .m_wr_awready(m_wr_awready),
    .m_wr_awaddr(m_wr_awaddr),
    .m_wr_awlen(m_wr_awlen),
    .m_wr_wvalid(m_wr_wvalid),
    .m_wr_wready(m_wr_wready),
    .m_wr_wdata(m_wr_wdata),
    .m_wr_wstrb(m_wr_wstrb),
    .m_wr_wlast(m_wr_wlast),
    .m_wr_bvalid(m_wr_bvalid),
    .resp_valid(resp_valid)
);
