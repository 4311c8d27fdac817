// Reset and register port tests, included in tb_top

// Read the AXI4-Lite readys and valids and irq of one engine, low when all are quiet
function automatic bit [5:0] reset_port_outputs(int node);
  virtual mr_node_if port = vifs[node];
  return {port.awready, port.wready, port.arready, port.bvalid, port.rvalid, port.irq};
endfunction

// Present one access of the register master by hand, the caller holding its lock
function automatic void reset_port_present(int node, bit write, int addr, bit [31:0] data);
  virtual mr_node_if port = vifs[node];
  if (write) begin
    port.drive_awaddr(16'(addr));
    port.drive_wdata(data);
    port.drive_wstrb(4'hF);
    port.drive_awvalid(1);
    port.drive_wvalid(1);
  end else begin
    port.drive_araddr(16'(addr));
    port.drive_arvalid(1);
  end
endfunction

// Finish a presented access within 200 cycles, or give it up
task automatic reset_port_finish(int node, bit write, output bit done, output bit [31:0] data);
  virtual mr_node_if port = vifs[node];
  bit taken = 0;
  done = 0;
  for (int c = 0; c < 200 && !done; c++) begin
    bit accept_now, reply_now;
    @(negedge clk);
    accept_now = write ? port.awvalid && port.awready && port.wvalid && port.wready :
        port.arvalid && port.arready;
    reply_now = write ? port.bvalid && port.bready : port.rvalid && port.rready;
    data = port.rdata;
    @(posedge clk);
    if (accept_now) begin
      taken = 1;
      port.drive_awvalid(0);
      port.drive_wvalid(0);
      port.drive_arvalid(0);
      port.drive_bready(write);
      port.drive_rready(!write);
    end
    done = taken && reply_now;
  end
  hosts[node].idle_signals();
endtask

// Reset engine 0 in a cycle in which the register master presents a write, presents a read,
// waits for a B response, or sees irq. Every ready and valid of the port and irq must be low
// in that cycle and the first cycle after reset, and a presented access completes afterwards.
task automatic test_reset_ports();
  virtual mr_node_if port = vifs[0];
  string names[4] = '{"write", "read", "waiting B response", "raised irq"};
  for (int run = 0; run < 4; run++) begin
    bit write = (run == 0);
    bit done;
    bit [31:0] data;
    bit [5:0] outputs;
    bit presented;
    bit staged = 1;
    int waited = 0;
    hosts[0].configure();
    hosts[0].setup_rings(10, 10);

    // Raise irq with the CQE of a NOP
    if (run == 3) begin
      hosts[0].write_reg(REG_IRQ_ENABLE, 1);
      hosts[0].post(make_nop(0));
      hosts[0].doorbell();
      while (!port.irq && ++waited < 2000) @(negedge clk);
      staged = port.irq;
    end
    hosts[0].lock.get();

    // Leave a write's B response waiting for BREADY
    if (run == 2) begin
      @(posedge clk);
      reset_port_present(0, 1, REG_HOLD, 32'h55);
      do begin
        @(negedge clk);
        presented = port.awready;
        @(posedge clk);
      end while (!presented && ++waited < 200);
      hosts[0].idle_signals();
      do @(negedge clk); while (!port.bvalid && ++waited < 200);
      staged = port.bvalid;
    end

    // Reset in cycle n, with a write or read presented in that same cycle
    @(posedge clk);
    if (run < 2) reset_port_present(0, write, REG_HOLD, 32'h1234);
    port.drive_rst(1);
    @(negedge clk);
    outputs = reset_port_outputs(0);
    presented = (run == 0) ? port.awvalid && port.wvalid : (run == 1) ? port.arvalid :
        (run == 2) ? !port.bready : 1;
    $display("[%0t] reset_ports: node 0 reset with a %s, awready wready arready bvalid rvalid irq %b",
             $time, names[run], outputs);
    check(port.rst && presented && staged, $sformatf(
          "reset_ports: the %s is in place in the cycle reset rises", names[run]));
    check(outputs == 0, $sformatf(
          "reset_ports: port outputs %b low in the cycle reset rises with a %s", outputs,
          names[run]));
    repeat (3) @(posedge clk);
    port.drive_rst(0);
    @(negedge clk);
    outputs = reset_port_outputs(0);
    check(outputs == 0, $sformatf(
          "reset_ports: port outputs %b low in the first cycle after reset, after a %s", outputs,
          names[run]));
    net.node_reset(0);
    for (int d = 0; d < NUM_PEERS; d++) hosts[0].peer_state[d] = PEER_DISABLED;

    // Complete the held access, which must take effect after reset
    if (run < 2) begin
      reset_port_finish(0, write, done, data);
      check(done, $sformatf("reset_ports: the %s held through reset completes", names[run]));
      if (run == 1)
        check(data == 64, $sformatf("reset_ports: HOLD reads %0d after reset, expected 64", data));
    end
    hosts[0].idle_signals();
    hosts[0].lock.put();
    hosts[0].expect_reg(REG_HOLD, write ? 32'h1234 : 32'd64, 32'hFFFF, "HOLD after reset");
    hosts[0].expect_reg(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS after reset");
  end
endtask

// One-cycle resets, from power-up (RESET_CYCLES=1 on the list line) and of each engine in
// mid-traffic, with every checker on from the cycle after
task automatic test_reset_short();
  check(power_up_reset_cycles == 1, $sformatf(
        "reset_short: power-up reset of %0d cycles, expected 1", power_up_reset_cycles));
  reset_hold_cycles = 0;
  test_reset_node();
endtask

// Resize the CQ to 16, 32 and 64 CQEs, each time after 71 CQEs were written and consumed
task automatic test_cq_resize();
  bring_up();
  for (int size = 4; size <= 6; size++) begin
    wqe list[$];
    for (int i = 0; i < 71; i++) list.push_back(make_nop(0));
    post_all(0, list);
    finish_episode($sformatf("cq_resize before size %0d", size));
    hosts[0].stop_service();
    $display("[%0t] cq_resize: CQ_SIZE %0d written after %0d CQEs", $time, size,
             hosts[0].cq_count);
    hosts[0].setup_rings(10, size);
    start_services();
  end
  random_round("cq_resize traffic", 40, 10, 1024);
  check_counters("cq_resize");
endtask

// Cycles from an UP request for a DOWN peer to the first read of STATE that shows it
task automatic time_leave_down(int node, int peer, int epoch, output int cycles);
  bit [31:0] value;
  longint unsigned start = net.cycle;
  hosts[node].write_reg(REG_PEERS + 16 * peer, PEER_UP | (epoch << 8));
  do hosts[node].read_reg(REG_PEERS + 16 * peer, value);
  while ((value[1:0] != PEER_UP || value[15:8] != epoch) && net.cycle < start + 5000);
  cycles = int'(net.cycle - start);
  hosts[node].wait_peer(peer, PEER_UP, epoch);
endtask

// A DOWN peer that no engine plays asks for UP, on an idle engine and then while the ring of
// engine 0 is full of short PUTs to engines 1 and 2. Traffic to other peers must not hold the
// request back by more than one scan of the peers.
task automatic test_leave_down();
  localparam int PEER = 5;
  int cycles, idle_max = 0, busy_max = 0;
  check(NODES >= 3, "leave_down runs with at least three engines");
  if (NODES < 3) return;
  bring_up();
  fill_all();
  hosts[0].write_peer(PEER, PEER_UP, 1);

  // Time four requests on the idle engine
  for (int epoch = 2; epoch < 6; epoch++) begin
    hosts[0].write_peer(PEER, PEER_DOWN, epoch - 1);
    time_leave_down(0, PEER, epoch, cycles);
    if (cycles > idle_max) idle_max = cycles;
  end

  // Fill the ring, eight PUTs to a doorbell, then time eight requests while it drains
  for (int i = 0; i < 2400; i++) begin
    hosts[0].post(make_put(0, 1 + i % 2, 16, 16 * (i % 800), 16 * (i % 800)));
    if (i % 8 == 7) hosts[0].doorbell();
  end
  hosts[0].stop_service();
  $display("[%0t] leave_down: %0d WQEs posted, %0d CQEs read", $time, hosts[0].posted.size(),
           hosts[0].cq_count);
  for (int epoch = 6; epoch < 14; epoch++) begin
    hosts[0].write_peer(PEER, PEER_DOWN, epoch - 1);
    time_leave_down(0, PEER, epoch, cycles);
    $display("[%0t] leave_down: UP with epoch %0d seen after %0d cycles", $time, epoch, cycles);
    check(cycles <= idle_max + 32, $sformatf(
          "leave_down: UP under traffic after %0d cycles, at most %0d on the idle engine",
          cycles, idle_max));
    if (cycles > busy_max) busy_max = cycles;
  end
  $display("[%0t] leave_down: UP seen after at most %0d cycles idle, %0d under traffic", $time,
           idle_max, busy_max);
  start_services();
  finish_episode("leave_down");
  check_counters("leave_down");
endtask

task automatic run_reset_port_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_ports": test_reset_ports();
    "reset_short": test_reset_short();
    "cq_resize": test_cq_resize();
    "leave_down": test_leave_down();
    default: found = 0;
  endcase
endtask
