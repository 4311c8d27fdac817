// Top-level testbench of several engines
`timescale 1ns / 1ps

module tb_top;
  import mr_tb_pkg::*;
  import mr_host_pkg::*;

  parameter int NODES = 2;
  parameter int OPEN_PSN = 0;

  logic clk = 0;
  always #0.8695 clk = ~clk;

  virtual mr_node_if vifs[NODES];
  host hosts[NODES];
  ref_model model;
  longint unsigned max_cycles;

  bit checking = 0;
  int power_up_reset_cycles;

  always @(posedge clk) net.cycle++;

  // Count the cycles without a frame on any link or a memory access, and check the ACKs owed
  // once they reach REST_CYCLES
  logic [NODES-1:0] node_busy;
  int quiet_cycles;

  always @(posedge clk) begin
    automatic bit busy = node_busy != 0;
    for (int n = 0; n < NODES; n++) if (mem_open[n] != 0) busy = 1;
    quiet_cycles = busy ? 0 : quiet_cycles + 1;
    if (checking && quiet_cycles == REST_CYCLES)
      peer_sessions.check_rest(NODES, net.open_psn, net.cycle);
  end

  for (genvar i = 0; i < NODES; i++) begin : g_node
    mr_node_if port_if (clk);

    wire [  9:0] m_axi_awid;
    wire [ 63:0] m_axi_awaddr;
    wire [  7:0] m_axi_awlen;
    wire [  2:0] m_axi_awsize;
    wire [  1:0] m_axi_awburst;
    wire         m_axi_awvalid;
    wire         m_axi_awready;
    wire [511:0] m_axi_wdata;
    wire [ 63:0] m_axi_wstrb;
    wire         m_axi_wlast;
    wire         m_axi_wvalid;
    wire         m_axi_wready;
    wire [  9:0] m_axi_bid;
    wire [  1:0] m_axi_bresp;
    wire         m_axi_bvalid;
    wire         m_axi_bready;
    wire [  9:0] m_axi_arid;
    wire [ 63:0] m_axi_araddr;
    wire [  7:0] m_axi_arlen;
    wire [  2:0] m_axi_arsize;
    wire [  1:0] m_axi_arburst;
    wire         m_axi_arvalid;
    wire         m_axi_arready;
    wire [  9:0] m_axi_rid;
    wire [511:0] m_axi_rdata;
    wire [  1:0] m_axi_rresp;
    wire         m_axi_rlast;
    wire         m_axi_rvalid;
    wire         m_axi_rready;
    wire [511:0] tx_tdata;
    wire [ 63:0] tx_tkeep;
    wire         tx_tvalid;
    wire         tx_tready;
    wire         tx_tlast;
    wire [511:0] rx_tdata;
    wire [ 63:0] rx_tkeep;
    wire         rx_tvalid;
    wire         rx_tready;
    wire         rx_tlast;
    wire         rx_tuser;
    wire         rst = port_if.rst;

    initial vifs[i] = port_if;

    assign node_busy[i] = tx_tvalid || rx_tvalid || m_axi_awvalid || m_axi_wvalid ||
        m_axi_arvalid || m_axi_bvalid || m_axi_rvalid;

    // Open the sessions at OPEN_PSN. The netlist has no parameter and opens them at 0.
`ifdef MR_GATE_LEVEL
    mr_engine_small u_dut (
`else
    mr_engine_small #(
        .OPEN_PSN(24'(OPEN_PSN))
    ) u_dut (
`endif
        .clk(clk),
        .rst(rst),
        .s_axil_awaddr(port_if.awaddr),
        .s_axil_awvalid(port_if.awvalid),
        .s_axil_awready(port_if.awready),
        .s_axil_wdata(port_if.wdata),
        .s_axil_wstrb(port_if.wstrb),
        .s_axil_wvalid(port_if.wvalid),
        .s_axil_wready(port_if.wready),
        .s_axil_bresp(port_if.bresp),
        .s_axil_bvalid(port_if.bvalid),
        .s_axil_bready(port_if.bready),
        .s_axil_araddr(port_if.araddr),
        .s_axil_arvalid(port_if.arvalid),
        .s_axil_arready(port_if.arready),
        .s_axil_rdata(port_if.rdata),
        .s_axil_rresp(port_if.rresp),
        .s_axil_rvalid(port_if.rvalid),
        .s_axil_rready(port_if.rready),
        .m_axi_awid(m_axi_awid),
        .m_axi_awaddr(m_axi_awaddr),
        .m_axi_awlen(m_axi_awlen),
        .m_axi_awsize(m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata(m_axi_wdata),
        .m_axi_wstrb(m_axi_wstrb),
        .m_axi_wlast(m_axi_wlast),
        .m_axi_wvalid(m_axi_wvalid),
        .m_axi_wready(m_axi_wready),
        .m_axi_bid(m_axi_bid),
        .m_axi_bresp(m_axi_bresp),
        .m_axi_bvalid(m_axi_bvalid),
        .m_axi_bready(m_axi_bready),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid(m_axi_rid),
        .m_axi_rdata(m_axi_rdata),
        .m_axi_rresp(m_axi_rresp),
        .m_axi_rlast(m_axi_rlast),
        .m_axi_rvalid(m_axi_rvalid),
        .m_axi_rready(m_axi_rready),
        .m_axis_tx_tdata(tx_tdata),
        .m_axis_tx_tkeep(tx_tkeep),
        .m_axis_tx_tvalid(tx_tvalid),
        .m_axis_tx_tready(tx_tready),
        .m_axis_tx_tlast(tx_tlast),
        .s_axis_rx_tdata(rx_tdata),
        .s_axis_rx_tkeep(rx_tkeep),
        .s_axis_rx_tvalid(rx_tvalid),
        .s_axis_rx_tready(rx_tready),
        .s_axis_rx_tlast(rx_tlast),
        .s_axis_rx_tuser(rx_tuser),
        .irq(port_if.irq)
    );

    tb_axi_mem #(
        .NODE(i)
    ) u_mem (
        .clk(clk),
        .rst(rst),
        .awid(m_axi_awid),
        .awaddr(m_axi_awaddr),
        .awlen(m_axi_awlen),
        .awsize(m_axi_awsize),
        .awburst(m_axi_awburst),
        .awvalid(m_axi_awvalid),
        .awready(m_axi_awready),
        .wdata(m_axi_wdata),
        .wstrb(m_axi_wstrb),
        .wlast(m_axi_wlast),
        .wvalid(m_axi_wvalid),
        .wready(m_axi_wready),
        .bid(m_axi_bid),
        .bresp(m_axi_bresp),
        .bvalid(m_axi_bvalid),
        .bready(m_axi_bready),
        .arid(m_axi_arid),
        .araddr(m_axi_araddr),
        .arlen(m_axi_arlen),
        .arsize(m_axi_arsize),
        .arburst(m_axi_arburst),
        .arvalid(m_axi_arvalid),
        .arready(m_axi_arready),
        .rid(m_axi_rid),
        .rdata(m_axi_rdata),
        .rresp(m_axi_rresp),
        .rlast(m_axi_rlast),
        .rvalid(m_axi_rvalid),
        .rready(m_axi_rready)
    );

    tb_mac #(
        .NODE(i)
    ) u_mac (
        .clk(clk),
        .rst(rst),
        .tx_tdata(tx_tdata),
        .tx_tkeep(tx_tkeep),
        .tx_tvalid(tx_tvalid),
        .tx_tready(tx_tready),
        .tx_tlast(tx_tlast),
        .rx_tdata(rx_tdata),
        .rx_tkeep(rx_tkeep),
        .rx_tvalid(rx_tvalid),
        .rx_tready(rx_tready),
        .rx_tlast(rx_tlast),
        .rx_tuser(rx_tuser)
    );

    // Port rules of this engine, checked in a module of their own so that every engine keeps
    // its own sampled history. Verilator shares the history of an assertion placed directly in
    // this generate loop between the engines.
    tb_node_chk #(
        .NODE(i)
    ) u_node_chk (
        .clk(clk),
        .rst(rst),
        .checking(checking),
        .axil_awready(port_if.awready),
        .axil_wready(port_if.wready),
        .axil_bresp(port_if.bresp),
        .axil_bvalid(port_if.bvalid),
        .axil_bready(port_if.bready),
        .axil_arready(port_if.arready),
        .axil_rdata(port_if.rdata),
        .axil_rresp(port_if.rresp),
        .axil_rvalid(port_if.rvalid),
        .axil_rready(port_if.rready),
        .axil_irq(port_if.irq),
        .m_axi_awid(m_axi_awid),
        .m_axi_awaddr(m_axi_awaddr),
        .m_axi_awlen(m_axi_awlen),
        .m_axi_awsize(m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata(m_axi_wdata),
        .m_axi_wstrb(m_axi_wstrb),
        .m_axi_wlast(m_axi_wlast),
        .m_axi_wvalid(m_axi_wvalid),
        .m_axi_wready(m_axi_wready),
        .m_axi_bready(m_axi_bready),
        .m_axi_arid(m_axi_arid),
        .m_axi_araddr(m_axi_araddr),
        .m_axi_arlen(m_axi_arlen),
        .m_axi_arsize(m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rready(m_axi_rready),
        .tx_tdata(tx_tdata),
        .tx_tkeep(tx_tkeep),
        .tx_tvalid(tx_tvalid),
        .tx_tready(tx_tready),
        .tx_tlast(tx_tlast),
        .rx_tready(rx_tready),
        .axil_awaddr(port_if.awaddr),
        .axil_awvalid(port_if.awvalid),
        .axil_wdata(port_if.wdata),
        .axil_wvalid(port_if.wvalid),
        .axil_araddr(port_if.araddr),
        .axil_arvalid(port_if.arvalid),
        .rx_tdata(rx_tdata),
        .rx_tvalid(rx_tvalid),
        .rx_tlast(rx_tlast),
        .rx_tuser(rx_tuser)
    );
  end

  `include "tb_tests.svh"
  `include "tb_mem_error_check.svh"

  task automatic report_state();
    for (int n = 0; n < NODES; n++) begin
      int values[NUM_COUNTERS];
      bit [31:0] status;
      $display(
          "node %0d: %0d WQEs posted, %0d CQEs, %0d REQ %0d RESP %0d ACK sent, %0d frames delivered",
          n, hosts[n].posted.size(), hosts[n].cq_count, net.tx_frames[n][FT_REQ],
          net.tx_frames[n][FT_RESP], net.tx_frames[n][FT_ACK], net.rx_delivered[n]);
      for (int i = hosts[n].cq_count; i < hosts[n].posted.size() && i < hosts[n].cq_count + 3; i++)
      $display("  waiting: %s", hosts[n].posted[i].describe());
      hosts[n].read_counters(values);
      hosts[n].read_reg(REG_STATUS, status);
      $display("  counters %p, STATUS %h", values, status);
      $display("  memory: %0d reads, %0d writes, %0d open", mem_reads[n], mem_writes[n],
               mem_open[n]);
    end
  endtask

  // Check that a run with nothing lost sent no REQ twice and counted no retransmission
  task automatic check_lossless();
    if (!net.lossless()) begin
      $display("[%0t] REQ frames sent again are allowed from cycle %0d: %s", $time,
               net.first_fault_cycle, net.first_fault);
      return;
    end
    for (int n = 0; n < NODES; n++) begin
      bit [31:0] value;
      hosts[n].read_reg(REG_COUNTERS + 4 * CNT_RETRANSMITS, value);
      check(value == 0, $sformatf("node %0d RETRANSMITS is %0d with nothing lost", n, value));
    end
    $display("[%0t] nothing lost: %0d REQ frames sent twice in one session", $time,
             net.lossless_resends);
  endtask

  // Watchdog
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 600000;
    wait (net.cycle >= max_cycles);
    report_state();
    $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
  end

  initial begin
    string test;
    string capture_dir;
    if (!$value$plusargs("TEST=%s", test)) test = "put_get";
    if (!$value$plusargs("CAPTURE_DIR=%s", capture_dir)) begin
      capture_dir = "build/test";
      void'($system({"mkdir -p ", capture_dir}));
    end
    net.nodes = NODES;
    net.open_psn = OPEN_PSN & 24'hFF_FFFF;
`ifdef MR_GATE_LEVEL
    if (OPEN_PSN != 0) $fatal(1, "the netlist opens every session at PSN 0, not %0d", OPEN_PSN);
`endif
    net.test_name = test;
    net.verbose = $test$plusargs("VERBOSE");
    for (int n = 0; n < NODES; n++) begin
      memories[n] = new(n);
      net.node_mem[n] = memories[n];
      mem_latency[n] = 115;
      mem_ready_pct[n] = 100;
      mem_ar_ready_pct[n] = 100;
      mem_valid_pct[n] = 100;
      mac_tx_ready_pct[n] = 100;
      mac_rx_valid_pct[n] = 100;
      if (!$value$plusargs("MEM_ERROR_PCT=%d", mem_error_pct[n])) mem_error_pct[n] = 0;
    end
    model = new(memories, NODES);
    $assertoff;
    #0;
    for (int n = 0; n < NODES; n++) begin
      hosts[n] = new(n, vifs[n], memories[n], model);
      hosts[n].idle_signals();
      drive_reset(n, 1);
    end
    net.open_captures(capture_dir);

    // Hold the power-up reset 8 cycles, or RESET_CYCLES, with the port checks on from the
    // fourth cycle or the last. The checkers start after the first reset edge, because
    // before it they would sample the unknown state of power-up.
    if (!$value$plusargs("RESET_CYCLES=%d", power_up_reset_cycles)) power_up_reset_cycles = 8;
    for (int c = 0; c < power_up_reset_cycles; c++) begin
      @(posedge clk);
      if (c == 2 || c == power_up_reset_cycles - 1) checking = 1;
      if (c == power_up_reset_cycles - 1) for (int n = 0; n < NODES; n++) drive_reset(n, 0);
      if (c == 0) begin
        @(negedge clk);
        $asserton;
      end
    end
    repeat (2) @(posedge clk);

    $display("[%0t] test %s with %0d engines, sessions open at PSN %0d", $time, test, NODES,
             net.open_psn);
    run_test(test);

    for (int n = 0; n < NODES; n++) if (hosts[n].cq_running) hosts[n].stop_service();
    check_lossless();

    // Bring the bench to rest, so that the ACK check sees the final state
    begin
      automatic longint unsigned deadline = net.cycle + 20 * REST_CYCLES;
      while (quiet_cycles < REST_CYCLES && net.cycle < deadline) @(posedge clk);
      check(quiet_cycles >= REST_CYCLES, $sformatf(
            "bench at rest at the end of the test (quiet for %0d cycles)", quiet_cycles));
    end
    check_mem_errors_at_end();
    for (int n = 0; n < NODES; n++)
      check(peer_sessions.reset_access_open[n] == 0, $sformatf(
            "node %0d register access held across reset completed", n));
    net.close_captures();
    if ($test$plusargs("CAPTURE_CHECK")) check_captures(capture_dir, test);
    if (net.open_psn != 0)
      $display("[%0t] %0d sessions crossed the PSN wrap", $time, net.wrap_crossings);
    $display("[%0t] %0d AXI reads checked against the buffers of completed WQEs, %0d into one",
             $time, net.reads_checked, net.owned_reads);
    check(net.owned_reads == 0, $sformatf(
          "no read of a ring block or LADDR buffer after its CQE (%0d)", net.owned_reads));
    $display("[%0t] %0d REQ copies compared with their first sending, %0d sent after a CQE",
             $time, net.copies_compared, net.late_copies);
    $display("[%0t] %0d checks, %0d failed, %0d fence violations", $time, checks_run, errors_seen,
             net.fence_violations);
    $display("[%0t] ACK state of %0d frames checked against delivered PSNs, %0d with SACK bits",
             $time, sessions.frames_checked, sessions.sack_frames_checked);
    $display(
        "[%0t] %0d rest checks of the ACKs owed over %0d pairs and %0d REQ frames taken, %0d failed; %0d late REQ frames; %0d register accesses held across reset",
        $time, peer_sessions.rest_checks, peer_sessions.pairs_checked, peer_sessions.frames_taken,
        peer_sessions.rest_failures, peer_sessions.late_requests, peer_sessions.reset_accesses);
    if (errors_seen == 0 && checks_run > 0) $display("TEST PASSED");
    else $error("test %s failed", test);
    $finish;
  end
endmodule
