// Commit unit property testbench
`timescale 1ns / 1ps

module tb_commit_sva;

  localparam integer DATA_W = 512;
  localparam integer SLOT_W = 5;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer WQES = 6000;
  localparam integer WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                cfg_enable;
  logic [        63:0] cfg_cq_base;
  logic [         3:0] cfg_cq_size_log2;
  logic [         3:0] cfg_sq_size_log2;
  logic [        15:0] cq_head;
  logic                sq_ring_reset;
  logic                cq_ring_reset;
  logic [        15:0] cfg_irq_count;
  logic [        15:0] cfg_irq_time;
  logic                trk_valid;
  logic [  SLOT_W-1:0] trk_slot;
  logic [         3:0] trk_opcode;
  logic [         2:0] trk_blocks;
  logic                trk_done;
  logic [         7:0] trk_status;
  logic                s_done_valid;
  logic                s_done_ready;
  logic [  SLOT_W-1:0] s_done_slot;
  logic [         7:0] s_done_status;
  logic                result_valid;
  logic [         4:0] result_index;
  logic [        63:0] result_value;
  logic                m_wr_awvalid;
  logic                m_wr_awready;
  logic [        63:0] m_wr_awaddr;
  logic [         7:0] m_wr_awlen;
  logic [         7:0] m_wr_awid;
  logic                m_wr_wvalid;
  logic                m_wr_wready;
  logic [  DATA_W-1:0] m_wr_wdata;
  logic [DATA_W/8-1:0] m_wr_wstrb;
  logic                m_wr_wlast;
  logic                m_wr_bvalid;
  logic                m_wr_bready;
  logic [         7:0] m_wr_bid;
  logic [         1:0] m_wr_bresp;
  logic [        15:0] sq_head;
  logic [        15:0] cq_tail;
  logic                irq_event;
  logic                atomic_commit;
  logic                cnt_cq_full_stall;
  logic                commit_idle;

  mr_commit #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .*
  );

  int trk_pct;
  int done_pct;
  int host_pct;
  int ready_pct;
  int generated;
  int aw_count;
  int w_count;
  int b_count;
  int full_stalls;
  logic [15:0] sq_tail;
  logic [SLOT_W-1:0] waiting[$];

  // Register WQEs back to back while the ring has room
  task automatic register();
    logic [2:0] blocks;
    int kind;
    trk_valid = 1'b0;
    blocks = 3'($urandom_range(1, 4));
    if (generated < WQES && 16'(sq_tail + blocks - sq_head) <= SLOTS &&
        $urandom_range(99) < trk_pct) begin
      kind = $urandom_range(99);
      trk_valid  = 1'b1;
      trk_slot   = sq_tail[SLOT_W-1:0];
      trk_blocks = blocks;
      trk_done   = (kind < 25);
      trk_opcode = (kind < 10) ? 4'd0 : 4'($urandom_range(1, 4));
      trk_status = (kind >= 10 && kind < 25) ? 8'h04 : 8'h00;
      if (!trk_done) waiting.push_back(trk_slot);
      sq_tail = sq_tail + blocks;
      generated++;
    end
  endtask

  // Finish dispatched slots out of order
  task automatic finish();
    int pick;
    s_done_valid = 1'b0;
    if (waiting.size() > 0 && $urandom_range(99) < done_pct) begin
      pick = $urandom_range(waiting.size() - 1);
      s_done_valid  = 1'b1;
      s_done_slot   = waiting[pick];
      s_done_status = ($urandom_range(9) == 0) ? 8'h10 : 8'h00;
      waiting.delete(pick);
    end
    result_valid = ($urandom_range(3) == 0);
    result_index = $urandom;
    result_value = {$urandom, $urandom};
  endtask

  // Act as the host and the memory
  task automatic respond();
    if (cq_head != cq_tail && $urandom_range(99) < host_pct) cq_head = cq_head + 1'b1;
    m_wr_awready = ($urandom_range(99) < ready_pct);
    m_wr_wready  = ($urandom_range(99) < ready_pct);
    if (!m_wr_bvalid) m_wr_bvalid = (b_count < aw_count) && (b_count < w_count) &&
        ($urandom_range(99) < ready_pct);
  endtask

  always @(posedge clk) begin
    if (!rst) begin
      if (m_wr_awvalid && m_wr_awready) aw_count++;
      if (m_wr_wvalid && m_wr_wready) w_count++;
      if (m_wr_bvalid && m_wr_bready) begin
        b_count++;
        m_wr_bvalid <= 1'b0;
      end
      if (cnt_cq_full_stall) full_stalls++;
    end
  end

  // Drive on the falling edge
  always @(negedge clk) begin
    if (!rst) begin
      register();
      finish();
      respond();
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d of %0d WQEs registered, CQ tail %0d", generated, WQES, cq_tail);
  end

  task automatic run(string name, int trk_rate, int done_rate, int host_rate, int ready_rate,
                     int count);
    trk_pct   = trk_rate;
    done_pct  = done_rate;
    host_pct  = host_rate;
    ready_pct = ready_rate;
    $display("phase %s: %0d WQEs", name, count);
    while (generated < count) @(posedge clk);
    $display("phase %s: %0d registered, CQ tail %0d, SQ head %0d, %0d full stalls", name,
             generated, cq_tail, sq_head, full_stalls);
  endtask

  initial begin
    cfg_enable = 1'b1;
    cfg_cq_base = 64'h0000_0001_0000_0000;
    cfg_cq_size_log2 = 4'd4;
    cfg_sq_size_log2 = 4'(SLOT_W);
    cq_head = 16'd0;
    sq_ring_reset = 1'b0;
    cq_ring_reset = 1'b0;
    cfg_irq_count = 16'd4;
    cfg_irq_time = 16'd20;
    trk_valid = 1'b0;
    s_done_valid = 1'b0;
    result_valid = 1'b0;
    m_wr_awready = 1'b0;
    m_wr_wready = 1'b0;
    m_wr_bvalid = 1'b0;
    m_wr_bid = 8'd0;
    m_wr_bresp = 2'd0;
    sq_tail = 16'd0;
    generated = 0;
    aw_count = 0;
    w_count = 0;
    b_count = 0;
    full_stalls = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Steady traffic, a slow host with a full CQ, then a slow memory
    run("steady", 70, 60, 90, 80, WQES / 3);
    run("slow host", 80, 70, 5, 80, 2 * WQES / 3);
    run("slow memory", 80, 70, 90, 15, WQES);

    // Drain
    host_pct = 100;
    while (!(commit_idle && waiting.size() == 0 && cq_head == cq_tail)) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("drain: CQ tail %0d, SQ head %0d, SQ tail %0d", cq_tail, sq_head, sq_tail);

    $display("checks: %0d, failures: %0d", dut.u_commit_sva.checks, dut.u_commit_sva.failures);
    if (dut.u_commit_sva.failures == 0 && dut.u_commit_sva.checks > 0 && cq_tail == 16'(WQES) &&
        sq_head == sq_tail && full_stalls > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
