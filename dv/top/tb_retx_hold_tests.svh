// A frame that retires while its copy is built, included in tb_top

// One REQ frame of many PUTs, each with its own LADDR line. The peer executes it and its ACKs
// are held. At the first expiry the frame is built again, and the ACKs are delivered as the
// copy's first payload read is seen, so the frame retires while its copy still reads. Its
// WQEs must complete only after the copy's last payload read.
task automatic test_retx_build_hold();
  int peer = 1;
  int psn = net.open_psn;
  int records = 48;
  int length = 48;
  string label = "retx_build_hold";
  longint unsigned source_low = LOCAL_BASE;
  longint unsigned source_high = LOCAL_BASE + 64 * records;
  longint unsigned start;
  longint unsigned released = 0;
  longint unsigned first_cqe = 0;
  longint unsigned last_read = 0;
  int first_index;
  int copy_reads = 0;
  int cqes;
  int timeouts = 0;
  int ar_pct;
  wqe list[$];
  frame_rule held;
  frame copies[$];

  // Gather the PUTs in one frame
  for (int n = 0; n < NODES; n++) mem_latency[n] = 40;
  bring_up(7, 10, 4096, 400);
  fill_all(16384);
  retx_setup(1500, 15);

  // Spread the copy's payload reads over about 200 cycles, or hold only its
  // read addresses with +AR_READY_PCT, so that the memory port keeps one
  // waiting for the bus after the payload fetch has passed it on
  if ($value$plusargs("AR_READY_PCT=%d", ar_pct)) mem_ar_ready_pct[0] = ar_pct;
  else mem_ready_pct[0] = 25;

  // Post the PUTs, holding every ACK from the peer
  held = net.faults.add_rule(peer, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
  for (int i = 0; i < records; i++) list.push_back(make_put(0, peer, length, 64 * i, 64 * i));
  post_all(0, list);
  wait_sent(0, peer, psn + 1, 20000);
  start = net.cycle;
  while (held.kept.size() == 0 && net.cycle - start < 20000) hosts[0].cycles(4);
  check(held.kept.size() > 0, $sformatf("%s: the peer executed PSN %0d and sent its ACK", label,
                                        psn));
  request_copies(0, peer, psn, copies);
  check(copies.size() == 1 && copies[0].b[62] == records, $sformatf(
        "%s: PSN %0d left once with %0d records (%0d copies, %0d records)", label, psn, records,
        copies.size(), copies.size() > 0 ? copies[0].b[62] : 0));

  // Wait for the copy's first payload read, then deliver the ACKs
  first_index = retx_read_at[0].size();
  start = net.cycle;
  while (released == 0 && net.cycle - start < 6000) begin
    hosts[0].cycles(1);
    for (int i = first_index; i < retx_read_addr[0].size(); i++)
    if (retx_read_addr[0][i] >= source_low && retx_read_addr[0][i] < source_high) begin
      released = net.cycle;
      first_index = i;
      break;
    end
  end
  check(released != 0, $sformatf("%s: the copy read a PUT source after an expiry", label));
  cqes = net.cqe_written[0];
  net.faults.clear_rules();
  foreach (held.kept[i]) begin
    held.kept[i].switched = 1;
    net.rx_queue[0].push_back(held.kept[i]);
  end
  $display("[%0t] %s: copy's first payload read at cycle %0d, %0d ACK frames delivered", $time,
           label, released, held.kept.size());

  // Note the first CQE after the delivery, then let the copy finish
  start = net.cycle;
  while (net.cqe_written[0] == cqes && net.cycle - start < 20000) hosts[0].cycles(1);
  first_cqe = net.cycle;
  hosts[0].wait_done(20000, label);
  mem_ready_pct[0] = 100;
  mem_ar_ready_pct[0] = 100;
  finish_episode(label, 40000);

  // Every payload read of the copy comes before the first CQE
  for (int i = first_index; i < retx_read_addr[0].size(); i++)
  if (retx_read_addr[0][i] >= source_low && retx_read_addr[0][i] < source_high) begin
    copy_reads += retx_read_beats[0][i];
    if (retx_read_at[0][i] > last_read) last_read = retx_read_at[0][i];
  end
  $display("[%0t] %s: %0d payload lines read by the copy, the last at cycle %0d, first CQE at %0d",
           $time, label, copy_reads, last_read, first_cqe);
  check(copy_reads == records, $sformatf("%s: the copy read all %0d PUT sources (%0d)", label,
                                         records, copy_reads));
  check(first_cqe > last_read, $sformatf(
        "%s: the first CQE (cycle %0d) follows the copy's last payload read (cycle %0d)", label,
        first_cqe, last_read));
  counter_now(0, CNT_TIMEOUTS, timeouts);
  check(timeouts == 1, $sformatf("%s: one expiry (%0d)", label, timeouts));
  counter_expect[0][CNT_TIMEOUTS] = 1;
  counter_expect[peer][CNT_RX_DUP_REQ] = 1;
  check_counters(label);
endtask

// Report the longest build hold of node 0, its fullest retire queue and landing FIFO, and the
// cycles its ACK step and RX port wait and its slot walker serves the copy. The netlist has none of these signals, so the count of
// RX waits is left at -1 there and the test fails.
bit hold_land_stop;
int hold_land_rx_waits;

task automatic watch_hold_land(string label);
`ifndef MR_GATE_LEVEL
  int hold_run = 0;
  int hold_most = 0;
  int ret_most = 0;
  int land_most = 0;
  int ack_waits = 0;
  int rchk_waits = 0;
  int rx_waits = 0;
  int copy_walk = 0;
  while (!hold_land_stop) begin
    @(posedge clk);
    if (g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.u_retx.hold_valid_reg) hold_run++;
    else hold_run = 0;
    if (hold_run > hold_most) hold_most = hold_run;
    if (g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.s_ack_valid &&
        !g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.s_ack_ready)
      ack_waits++;
    if (g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.s_rchk_valid &&
        !g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.s_rchk_ready)
      rchk_waits++;
    if (g_node[0].rx_tvalid && !g_node[0].rx_tready) rx_waits++;
    if (g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_packer.u_queues.walk_active_reg &&
        g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_packer.u_queues.walk_retx_reg)
      copy_walk++;
    if (int'(g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.u_retire.ret_count) > ret_most)
      ret_most = int'(g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.u_retire.ret_count);
    if (int'(g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.u_ring.land_count) > land_most)
      land_most = int'(g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_reliability.u_ring.land_count);
  end
  $display("[%0t] %s: longest build hold %0d cycles, retire queue up to %0d, landing FIFO up to %0d",
           $time, label, hold_most, ret_most, land_most);
  $display("[%0t] %s: %0d cycles an ACK waited for reliability, %0d a RESP check, %0d the RX port",
           $time, label, ack_waits, rchk_waits, rx_waits);
  $display("[%0t] %s: the slot walker served the copy for %0d cycles", $time, label, copy_walk);
  hold_land_rx_waits = rx_waits;
`else
  hold_land_rx_waits = -1;
`endif
endtask

// GET frames whose RESPs land while a copy of another frame is built. Only the requester's
// read address handshakes are slowed, so the copy walks its slots and issues its PUT reads over
// several hundred cycles while the landings, and 48 KB of PUTs from node 2, arrive and write at
// full speed. Every request must complete, and the requester's RX port must never wait.
task automatic test_retx_hold_land();
  int peer = 1;
  int psn = net.open_psn;
  int records = 48;
  int length = 48;
  int gets;
  int ar_pct;
  int delivered = 0;
  string label = "retx_hold_land";
  longint unsigned source_low = LOCAL_BASE;
  longint unsigned source_high = LOCAL_BASE + 64 * records;
  longint unsigned start;
  longint unsigned released = 0;
  int first_index;
  wqe list[$];
  frame_rule held[$];
  if (!$value$plusargs("GETS=%d", gets)) gets = 24;
  if (!$value$plusargs("AR_READY_PCT=%d", ar_pct)) ar_pct = 5;
  check(NODES >= 4, "the test has a requester, a PUT target and two GET targets");

  for (int n = 0; n < NODES; n++) mem_latency[n] = 40;
  bring_up(7, 10, 4096, 400);
  fill_all(65536);
  retx_setup(20000, 15);
  held.push_back(net.faults.add_rule(peer, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD));
  for (int g = 2; g < 4; g++)
    held.push_back(net.faults.add_rule(g, 0, FT_RESP, SELECT_ANY, 1, -1, SELECT_HOLD));

  // Send one GET frame to each getter at a time, holding the RESPs
  for (int i = 0; i < gets; i++) begin
    wqe one[$];
    for (int g = 2; g < 4; g++)
      one.push_back(make_get(0, g, 64, 64 * i, 8192 + 2048 * (g - 2) + 64 * i));
    post_all(0, one);
    for (int g = 2; g < 4; g++) wait_sent(0, g, psn + i + 1, 5000);
  end
  $display("[%0t] %s: %0d GET frames sent to each of nodes 2 and 3", $time, label, gets);

  // Send the PUT frame whose copy is built, holding its ACKs
  for (int i = 0; i < records; i++) list.push_back(make_put(0, peer, length, 64 * i, 64 * i));
  post_all(0, list);
  wait_sent(0, peer, psn + 1, 20000);
  mem_ar_ready_pct[0] = ar_pct;

  // Wait for the copy's first payload read, then deliver every held frame
  first_index = retx_read_at[0].size();
  start = net.cycle;
  while (released == 0 && net.cycle - start < 40000) begin
    hosts[0].cycles(1);
    for (int i = first_index; i < retx_read_addr[0].size(); i++)
    if (retx_read_addr[0][i] >= source_low && retx_read_addr[0][i] < source_high) begin
      released = net.cycle;
      break;
    end
  end
  check(released != 0, $sformatf("%s: the copy read a PUT source after an expiry", label));
  net.faults.clear_rules();
  foreach (held[r])
  foreach (held[r].kept[i]) begin
    held[r].kept[i].switched = 1;
    net.rx_queue[0].push_back(held[r].kept[i]);
    delivered++;
  end
  $display("[%0t] %s: copy's first payload read at cycle %0d, %0d held frames delivered", $time,
           label, released, delivered);

  // Node 2 writes 48 KB to the requester meanwhile, at full memory write speed there
  hold_land_stop = 0;
  fork
    watch_hold_land(label);
  join_none
  begin
    wqe puts[$];
    for (int i = 0; i < 48; i++) puts.push_back(make_put(2, 0, 1024, 1024 * i, 1024 * i));
    post_all(2, puts);
  end

  // Every request completes
  hosts[0].wait_done(40000, label);
  hosts[2].wait_done(40000, label);
  hold_land_stop = 1;
  hosts[0].cycles(4);
  check(hold_land_rx_waits == 0, $sformatf(
        "%s: the RX port of node 0 never waits while its writes run at full speed (%0d cycles)",
        label, hold_land_rx_waits));
  mem_ar_ready_pct[0] = 100;
  finish_episode(label, 40000);
endtask

task automatic run_retx_hold_test(string name, output bit found);
  found = 1;
  case (name)
    "retx_build_hold": test_retx_build_hold();
    "retx_hold_land": test_retx_hold_land();
    default: found = 0;
  endcase
endtask
