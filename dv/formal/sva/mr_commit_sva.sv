// Commit unit properties
module mr_commit_sva #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input logic                clk,
    input logic                rst,
    input logic [         3:0] cfg_cq_size_log2,
    input logic [        15:0] cq_head,
    input logic                trk_valid,
    input logic [  SLOT_W-1:0] trk_slot,
    input logic [         2:0] trk_blocks,
    input logic                m_wr_wvalid,
    input logic                m_wr_wready,
    input logic [  DATA_W-1:0] m_wr_wdata,
    input logic [DATA_W/8-1:0] m_wr_wstrb,
    input logic                m_wr_bvalid,
    input logic                m_wr_bready,
    input logic [        15:0] sq_head,
    input logic [        15:0] cq_tail,
    input logic [        15:0] cq_alloc_reg
);

  localparam integer LANES = DATA_W / 128;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;

  logic w_take;
  assign w_take = m_wr_wvalid && m_wr_wready;

  // Lanes carrying a CQE in this beat, and their order in it
  logic [LANES-1:0] lane_on;
  int lane_rank[LANES];
  int lane_total;

  always_comb begin
    lane_total = 0;
    for (int k = 0; k < LANES; k++) begin
      lane_on[k] = m_wr_wstrb[k*16];
      lane_rank[k] = lane_total;
      lane_total += int'(lane_on[k]);
    end
  end

  // Model registered WQEs and their ring positions
  logic [SLOT_W-1:0] pending[$];
  logic [15:0] start_of[int];
  int registered;
  int written;
  int acked_before;
  int acked;
  logic [15:0] cq_tail_seen;
  logic [15:0] cq_size;
  assign cq_size = 16'd1 << cfg_cq_size_log2;
  assign acked = acked_before + int'(16'(cq_tail - cq_tail_seen));

  initial start_of[0] = 16'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending.delete();
      start_of.delete();
      start_of[0] = 16'd0;
      registered <= 0;
      written <= 0;
      acked_before <= 0;
      cq_tail_seen <= 16'd0;
    end else begin
      for (int k = 0; k < lane_total && w_take; k++) void'(pending.pop_front());
      if (trk_valid) begin
        pending.push_back(trk_slot);
        start_of[registered+1] = start_of[registered] + trk_blocks;
        registered <= registered + 1;
      end
      if (w_take) written <= written + lane_total;
      acked_before <= acked;
      cq_tail_seen <= cq_tail;
    end
  end

  // CQEs in ring order, each written once
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_cqe_order :
    assert property (w_take && lane_on[k] |->
                     lane_rank[k] < pending.size() &&
                     m_wr_wdata[k*128+64+:SLOT_W] == pending[lane_rank[k]])
      checks++;
    else begin
      failures++;
      $error("commit: lane %0d wrote slot %0d out of ring order", k, m_wr_wdata[k*128+64+:SLOT_W]);
    end

    a_lane_strobes :
    assert property (w_take |-> m_wr_wstrb[k*16+:16] == {16{lane_on[k]}})
      checks++;
    else begin
      failures++;
      $error("commit: lane %0d strobes %h", k, m_wr_wstrb[k*16+:16]);
    end
  end

  a_cqe_count :
  assert property (written <= registered && acked <= written)
    checks++;
  else begin
    failures++;
    $error("commit: %0d registered, %0d written, %0d acknowledged", registered, written, acked);
  end

  // Completion ring space
  a_cq_space :
  assert property (16'(cq_tail - cq_head) <= cq_size && 16'(cq_alloc_reg - cq_head) <= cq_size)
    checks++;
  else begin
    failures++;
    $error("commit: CQ tail %0d, allocated %0d, head %0d", cq_tail, cq_alloc_reg, cq_head);
  end

  // SQ_HEAD moves by the blocks of the acknowledged WQEs
  a_sq_head :
  assert property (sq_head == start_of[acked])
    checks++;
  else begin
    failures++;
    $error("commit: SQ_HEAD %0d after %0d CQEs, expected %0d", sq_head, acked, start_of[acked]);
  end

endmodule

bind mr_commit mr_commit_sva #(
    .DATA_W(DATA_W),
    .SLOT_W(SLOT_W)
) u_commit_sva (
    .*
);
