// Commit unit proof harness
module mr_commit_fv (
    input wire        clk,
    input wire        rst,
    input wire        host_pop,
    input wire        trk_valid,
    input wire [ 3:0] trk_opcode,
    input wire [ 2:0] trk_blocks,
    input wire        trk_done,
    input wire [ 7:0] trk_status,
    input wire        s_done_valid,
    input wire [ 3:0] s_done_slot,
    input wire [ 7:0] s_done_status,
    input wire        result_valid,
    input wire [ 4:0] result_index,
    input wire [63:0] result_value,
    input wire        m_wr_awready,
    input wire        m_wr_wready,
    input wire        m_wr_bvalid,
    input wire        pick
);

  localparam integer DATA_W = 256;
  localparam integer SLOT_W = 4;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam [3:0] CQ_LOG2 = 4'd4;
  localparam [15:0] CQ_SIZE = 16'd16;

  reg  [SLOT_W-1:0] trk_slot;
  reg  [      15:0] cq_head;

  wire              s_done_ready;
  wire              m_wr_awvalid;
  wire [      63:0] m_wr_awaddr;
  wire [       7:0] m_wr_awlen;
  wire [       7:0] m_wr_awid;
  wire              m_wr_wvalid;
  wire [DATA_W-1:0] m_wr_wdata;
  wire [      31:0] m_wr_wstrb;
  wire              m_wr_wlast;
  wire              m_wr_bready;
  wire [      15:0] sq_head;
  wire [      15:0] cq_tail;
  wire              irq_event;
  wire              atomic_commit;
  wire              cnt_cq_full_stall;
  wire              commit_idle;

  mr_commit #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_enable(1'b1),
      .cfg_cq_base(64'h0000_0000_0001_0000),
      .cfg_cq_size_log2(CQ_LOG2),
      .cfg_sq_size_log2(SLOT_W[3:0]),
      .cq_head(cq_head),
      .sq_ring_reset(1'b0),
      .cq_ring_reset(1'b0),
      .cfg_irq_count(16'd0),
      .cfg_irq_time(16'd0),
      .trk_valid(trk_valid),
      .trk_slot(trk_slot),
      .trk_opcode(trk_opcode),
      .trk_blocks(trk_blocks),
      .trk_done(trk_done),
      .trk_status(trk_status),
      .s_done_valid(s_done_valid),
      .s_done_ready(s_done_ready),
      .s_done_slot(s_done_slot),
      .s_done_status(s_done_status),
      .result_valid(result_valid),
      .result_index(result_index),
      .result_value(result_value),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr(m_wr_awaddr),
      .m_wr_awlen(m_wr_awlen),
      .m_wr_awid(m_wr_awid),
      .m_wr_wvalid(m_wr_wvalid),
      .m_wr_wready(m_wr_wready),
      .m_wr_wdata(m_wr_wdata),
      .m_wr_wstrb(m_wr_wstrb),
      .m_wr_wlast(m_wr_wlast),
      .m_wr_bvalid(m_wr_bvalid),
      .m_wr_bready(m_wr_bready),
      .m_wr_bid(8'd0),
      .m_wr_bresp(2'd0),
      .sq_head(sq_head),
      .cq_tail(cq_tail),
      .irq_event(irq_event),
      .atomic_commit(atomic_commit),
      .cnt_cq_full_stall(cnt_cq_full_stall),
      .commit_idle(commit_idle)
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Place WQEs back to back in the ring, within its size past SQ_HEAD
  reg [15:0] sq_tail;
  reg [15:0] registered;

  always @(posedge clk) begin
    if (rst) begin
      sq_tail    <= 16'd0;
      registered <= 16'd0;
    end else if (trk_valid) begin
      sq_tail    <= sq_tail + trk_blocks;
      registered <= registered + 1'b1;
    end
  end

  always @(*) trk_slot = sq_tail[SLOT_W-1:0];

  always @(*) begin
    if (!init && !rst && trk_valid) begin
      assume (trk_blocks >= 3'd1 && trk_blocks <= 3'd4);
      assume (sq_tail + trk_blocks - sq_head <= SLOTS);
    end
  end

  // Mark dispatched slots, each done once
  reg [SLOTS-1:0] waiting;

  always @(posedge clk) begin
    if (rst) begin
      waiting <= {SLOTS{1'b0}};
    end else begin
      if (s_done_valid) waiting[s_done_slot] <= 1'b0;
      if (trk_valid && !trk_done) waiting[trk_slot] <= 1'b1;
    end
  end

  always @(*) if (!init && !rst && s_done_valid) assume (waiting[s_done_slot]);

  // Consume written CQEs from the host side
  always @(posedge clk) begin
    if (rst) cq_head <= 16'd0;
    else if (host_pop && cq_head != cq_tail) cq_head <= cq_head + 1'b1;
  end

  // Answer B only for beats whose AW and W have both gone
  reg [7:0] aw_count, w_count, b_count;
  wire aw_take = m_wr_awvalid && m_wr_awready;
  wire w_take = m_wr_wvalid && m_wr_wready;
  wire b_take = m_wr_bvalid && m_wr_bready;

  always @(posedge clk) begin
    if (rst) begin
      aw_count <= 8'd0;
      w_count  <= 8'd0;
      b_count  <= 8'd0;
    end else begin
      aw_count <= aw_count + aw_take;
      w_count  <= w_count + w_take;
      b_count  <= b_count + b_take;
    end
  end

  always @(*) begin
    if (!init && !rst && m_wr_bvalid) assume (aw_count != b_count && w_count != b_count);
  end

  // Count CQEs in each written beat, lane 0 first
  wire lane0 = w_take && m_wr_wstrb[0];
  wire lane1 = w_take && m_wr_wstrb[16];
  wire [SLOT_W-1:0] lane0_slot = m_wr_wdata[64+:SLOT_W];
  wire [SLOT_W-1:0] lane1_slot = m_wr_wdata[128+64+:SLOT_W];
  reg [15:0] written;

  always @(posedge clk) begin
    if (rst) written <= 16'd0;
    else written <= written + lane0 + lane1;
  end

  // Follow one chosen WQE from registration to its CQE and B
  reg              marked;
  reg              mark_written;
  reg              mark_acked;
  reg [      15:0] mark_index;
  reg [      15:0] mark_start;
  reg [       2:0] mark_blocks;
  reg [SLOT_W-1:0] mark_slot;

  wire [15:0] cqe_next = written + lane0 + lane1;
  wire [15:0] tail_past = cq_tail - mark_index;
  wire mark_cqe_now = marked && !mark_written && (cqe_next - mark_index >= 16'd1) &&
      (cqe_next - mark_index <= 16'd2);
  wire mark_b_now = marked && !mark_acked && (tail_past >= 16'd1) && (tail_past <= 16'd2);

  always @(posedge clk) begin
    if (rst) begin
      marked       <= 1'b0;
      mark_written <= 1'b0;
      mark_acked   <= 1'b0;
    end else begin
      if (trk_valid && pick && !marked) begin
        marked      <= 1'b1;
        mark_index  <= registered;
        mark_start  <= sq_tail;
        mark_blocks <= trk_blocks;
        mark_slot   <= trk_slot;
      end
      if (mark_cqe_now) mark_written <= 1'b1;
      if (mark_b_now) mark_acked <= 1'b1;
    end
  end

  // Check CQE order and count, CQ space and SQ_HEAD
  always @(posedge clk) begin
    if (!init && !rst) begin
      assert (registered - written <= SLOTS);
      assert (written - cq_tail <= CQ_SIZE);
      assert (cq_tail - cq_head <= CQ_SIZE);
      assert (dut.cq_alloc_reg - cq_head <= CQ_SIZE);
      if (w_take) assert (m_wr_wstrb == {{16{m_wr_wstrb[16]}}, {16{m_wr_wstrb[0]}}});
      if (w_take) assert (lane0 || lane1);

      if (marked && !mark_written) begin
        assert (mark_index - written <= SLOTS);
        if (lane0 && written == mark_index) assert (lane0_slot == mark_slot);
        if (lane1 && written + lane0 == mark_index) assert (lane1_slot == mark_slot);
      end
      if (marked && !mark_acked && !mark_b_now) begin
        assert (mark_index - cq_tail <= SLOTS);
        if (cq_tail == mark_index) assert (sq_head == mark_start);
      end
      if (mark_b_now && tail_past == 16'd1) assert (sq_head == mark_start + mark_blocks);
    end
  end

endmodule
