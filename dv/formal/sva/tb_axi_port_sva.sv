// Memory port property testbench
`timescale 1ns / 1ps

module tb_axi_port_sva;

  localparam integer DATA_W = 64;
  localparam integer NUM_RD = 4;
  localparam integer NUM_WR = 4;
  localparam integer BURSTS = 600;
  localparam integer WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [         NUM_RD-1:0] s_rd_arvalid;
  logic [         NUM_RD-1:0] s_rd_arready;
  logic [      NUM_RD*64-1:0] s_rd_araddr;
  logic [       NUM_RD*8-1:0] s_rd_arlen;
  logic [       NUM_RD*8-1:0] s_rd_arid;
  logic [         NUM_RD-1:0] s_rd_rvalid;
  logic [         NUM_RD-1:0] s_rd_rready;
  logic [         DATA_W-1:0] s_rd_rdata;
  logic [                7:0] s_rd_rid;
  logic                       s_rd_rlast;
  logic [                1:0] s_rd_rresp;
  logic [         NUM_WR-1:0] s_wr_awvalid;
  logic [         NUM_WR-1:0] s_wr_awready;
  logic [      NUM_WR*64-1:0] s_wr_awaddr;
  logic [       NUM_WR*8-1:0] s_wr_awlen;
  logic [       NUM_WR*8-1:0] s_wr_awid;
  logic [         NUM_WR-1:0] s_wr_wvalid;
  logic [         NUM_WR-1:0] s_wr_wready;
  logic [  NUM_WR*DATA_W-1:0] s_wr_wdata;
  logic [NUM_WR*DATA_W/8-1:0] s_wr_wstrb;
  logic [         NUM_WR-1:0] s_wr_wlast;
  logic [         NUM_WR-1:0] s_wr_bvalid;
  logic [         NUM_WR-1:0] s_wr_bready;
  logic [                7:0] s_wr_bid;
  logic [                1:0] s_wr_bresp;
  logic [                9:0] m_axi_awid;
  logic [               63:0] m_axi_awaddr;
  logic [                7:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic                       m_axi_awvalid;
  logic                       m_axi_awready;
  logic [         DATA_W-1:0] m_axi_wdata;
  logic [       DATA_W/8-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready;
  logic [                9:0] m_axi_bid;
  logic [                1:0] m_axi_bresp;
  logic                       m_axi_bvalid;
  logic                       m_axi_bready;
  logic [                9:0] m_axi_arid;
  logic [               63:0] m_axi_araddr;
  logic [                7:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready;
  logic [                9:0] m_axi_rid;
  logic [         DATA_W-1:0] m_axi_rdata;
  logic [                1:0] m_axi_rresp;
  logic                       m_axi_rlast;
  logic                       m_axi_rvalid;
  logic                       m_axi_rready;
  logic                       port_idle;
  logic [                1:0] cnt_mem_errors;

  mr_axi_port #(
      .DATA_W(DATA_W),
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR)
  ) dut (
      .*
  );

  int req_pct;
  int ready_pct;
  int reads_issued;
  int writes_issued;
  int r_beats;
  int b_count;
  int w_left[NUM_WR];
  int w_lens[NUM_WR][$];

  // Memory side state: open reads by ID, write bursts waiting for data or B
  typedef struct {
    logic [9:0] id;
    int beats;
  } burst_t;
  burst_t reads[$];
  burst_t writes[$];
  logic [9:0] b_waiting[$];
  int w_bursts_done;

  // Sample handshakes on the rising edge
  logic [NUM_RD-1:0] rd_took;
  logic [NUM_WR-1:0] aw_took, w_took;
  logic ar_took_m, aw_took_m, w_took_m, r_took_m, b_took_m;
  logic [9:0] ar_id_taken, aw_id_taken;
  logic [7:0] ar_len_taken, aw_len_taken;
  logic w_last_taken;

  always @(posedge clk) begin
    rd_took   <= s_rd_arvalid & s_rd_arready;
    aw_took   <= s_wr_awvalid & s_wr_awready;
    w_took    <= s_wr_wvalid & s_wr_wready;
    ar_took_m <= m_axi_arvalid && m_axi_arready;
    aw_took_m <= m_axi_awvalid && m_axi_awready;
    w_took_m  <= m_axi_wvalid && m_axi_wready;
    r_took_m  <= m_axi_rvalid && m_axi_rready;
    b_took_m  <= m_axi_bvalid && m_axi_bready;
    ar_id_taken  <= m_axi_arid;
    ar_len_taken <= m_axi_arlen;
    aw_id_taken  <= m_axi_awid;
    aw_len_taken <= m_axi_awlen;
    w_last_taken <= m_axi_wlast;
  end

  // Clients issue bursts and write their data in AW order
  task automatic clients();
    for (int c = 0; c < NUM_RD; c++) begin
      if (rd_took[c]) reads_issued++;
      if (!s_rd_arvalid[c] || rd_took[c]) begin
        s_rd_arvalid[c] = (reads_issued < BURSTS) && ($urandom_range(99) < req_pct);
        s_rd_arid[c*8+:8] = $urandom;
        s_rd_araddr[c*64+:64] = {$urandom, $urandom};
        s_rd_arlen[c*8+:8] = $urandom_range(7);
      end
      s_rd_rready[c] = ($urandom_range(99) < ready_pct);
    end
    for (int c = 0; c < NUM_WR; c++) begin
      if (aw_took[c]) begin
        writes_issued++;
        w_lens[c].push_back(s_wr_awlen[c*8+:8] + 1);
      end
      if (!s_wr_awvalid[c] || aw_took[c]) begin
        s_wr_awvalid[c] = (writes_issued < BURSTS) && ($urandom_range(99) < req_pct);
        s_wr_awid[c*8+:8] = $urandom;
        s_wr_awaddr[c*64+:64] = {$urandom, $urandom};
        s_wr_awlen[c*8+:8] = $urandom_range(7);
      end
      if (w_took[c]) begin
        w_left[c]--;
        if (w_left[c] == 0) void'(w_lens[c].pop_front());
      end
      if (w_left[c] == 0 && w_lens[c].size() > 0) w_left[c] = w_lens[c][0];
      if (!s_wr_wvalid[c] || w_took[c]) begin
        s_wr_wvalid[c] = (w_left[c] > 0) && ($urandom_range(99) < ready_pct);
        s_wr_wdata[c*DATA_W+:DATA_W] = {$urandom, $urandom};
        s_wr_wstrb[c*DATA_W/8+:DATA_W/8] = $urandom;
        s_wr_wlast[c] = (w_left[c] == 1);
      end
      s_wr_bready[c] = ($urandom_range(99) < ready_pct);
    end
  endtask

  // Memory answers reads beat by beat, interleaved across IDs, and writes in order
  task automatic memory();
    int pick;
    if (ar_took_m) reads.push_back('{ar_id_taken, ar_len_taken + 1});
    if (aw_took_m) writes.push_back('{aw_id_taken, aw_len_taken + 1});
    if (w_took_m && w_last_taken) w_bursts_done++;
    if (w_bursts_done > 0 && writes.size() > 0) begin
      b_waiting.push_back(writes[0].id);
      void'(writes.pop_front());
      w_bursts_done--;
    end
    if (r_took_m) begin
      r_beats++;
      m_axi_rvalid = 1'b0;
    end
    if (b_took_m) begin
      b_count++;
      m_axi_bvalid = 1'b0;
    end
    if (!m_axi_rvalid && reads.size() > 0 && $urandom_range(99) < ready_pct) begin
      pick = $urandom_range(reads.size() - 1);
      m_axi_rvalid = 1'b1;
      m_axi_rid = reads[pick].id;
      m_axi_rdata = {$urandom, $urandom};
      m_axi_rresp = ($urandom_range(99) < 20) ? 2'($urandom_range(1, 3)) : 2'd0;
      reads[pick].beats--;
      m_axi_rlast = (reads[pick].beats == 0);
      if (m_axi_rlast) reads.delete(pick);
    end
    if (!m_axi_bvalid && b_waiting.size() > 0 && $urandom_range(99) < ready_pct) begin
      m_axi_bvalid = 1'b1;
      m_axi_bid = b_waiting.pop_front();
      m_axi_bresp = ($urandom_range(99) < 30) ? 2'($urandom_range(1, 3)) : 2'd0;
    end
    m_axi_arready = ($urandom_range(99) < ready_pct);
    m_axi_awready = ($urandom_range(99) < ready_pct);
    m_axi_wready  = ($urandom_range(99) < ready_pct);
  endtask

  // Drive on the falling edge
  always @(negedge clk) begin
    if (!rst) begin
      clients();
      memory();
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d reads, %0d writes issued", reads_issued, writes_issued);
  end

  task automatic run(string name, int req_rate, int ready_rate, int bursts);
    req_pct   = req_rate;
    ready_pct = ready_rate;
    $display("phase %s: requests %0d%%, ready %0d%%", name, req_rate, ready_rate);
    while (reads_issued < bursts || writes_issued < bursts) @(posedge clk);
    $display("phase %s: %0d reads, %0d writes, %0d R beats, %0d B", name, reads_issued,
             writes_issued, r_beats, b_count);
  endtask

  initial begin
    s_rd_arvalid = '0;
    s_rd_rready = '0;
    s_wr_awvalid = '0;
    s_wr_wvalid = '0;
    s_wr_bready = '0;
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_bid = '0;
    m_axi_rdata = '0;
    m_axi_rlast = 1'b0;
    m_axi_rresp = '0;
    m_axi_bresp = '0;
    reads_issued = 0;
    writes_issued = 0;
    r_beats = 0;
    b_count = 0;
    w_bursts_done = 0;
    foreach (w_left[c]) w_left[c] = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Busy clients, then a slow memory
    run("busy", 80, 80, BURSTS / 2);
    run("slow", 60, 25, BURSTS);

    // Drain
    ready_pct = 100;
    while (!port_idle || reads.size() > 0 || b_waiting.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);

    $display("checks: %0d, failures: %0d", dut.u_axi_port_sva.checks,
             dut.u_axi_port_sva.failures);
    if (dut.u_axi_port_sva.failures == 0 && dut.u_axi_port_sva.checks > 0 && b_count == writes_issued)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
