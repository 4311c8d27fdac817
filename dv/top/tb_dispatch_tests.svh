// MTU change and deficit round robin tests

// A request that passed check 9 waits behind a full credit window while MTU is lowered below it
task automatic test_mtu_lowered();
  int opcodes[3] = '{OP_PUT, OP_GET, OP_PUT};
  int lengths[3] = '{4096, 1100, 2000};
  int mtus[3] = '{1024, 16, 1000};
  credit_bring_up(1, 0, 4096, 0, 4000);
  fill_all();
  review_start();
  foreach (mtus[round]) begin
    string label = $sformatf("mtu_lowered %s of %0d bytes, MTU %0d",
                             opcodes[round] == OP_PUT ? "PUT" : "GET", lengths[round], mtus[round]);
    frame_rule held, lost;
    wqe list[$];
    int first = review_tx[0].size();
    int sent = 0;

    // Fill the window with one short PUT and hold its ACK
    held = net.faults.add_rule(1, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
    post_all(0, '{make_put(0, 1, 64, 12000, 12000)});
    while (held.kept.size() == 0) hosts[0].cycles(16);

    // Post the long request and lower MTU while it waits
    if (opcodes[round] == OP_PUT) list.push_back(make_put(0, 1, lengths[round], 0, 0));
    else list.push_back(make_get(0, 1, lengths[round], 6000, 6000));
    list.push_back(make_put(0, 1, 16, 13000, 13000));
    post_all(0, list);
    hosts[0].cycles(1500);
    hosts[0].set_mtu(mtus[round]);
    hosts[0].cycles(100);
    $display("[%0t] %s: MTU written, first ACK released", $time, label);
    foreach (held.kept[i]) net.rx_queue[0].push_back(held.kept[i]);
    net.faults.clear_rules();

    // Lose the long request's first frame, so that it is also rebuilt under the new MTU
    lost = net.faults.add_rule(0, 1, FT_REQ);
    finish_episode(label, 20000);
    net.faults.clear_rules();

    // Find the long request at the head of one frame
    for (int i = first; i < review_tx[0].size(); i++) begin
      frame f = review_tx[0][i];
      if (is_request(f, 1) && f.field64(72) == list[0].raddr) begin
        sent++;
        $display("[%0t] %s: sent in a frame of %0d bytes with %0d records", $time, label,
                 f.b.size(), f.b[62]);
      end
    end
    check(lost.taken == 1 && sent == 2, $sformatf(
          "%s: long request sent twice (%0d), first copy lost (%0d)", label, sent, lost.taken));
    hosts[0].set_mtu(4096);
  end
  counter_expect[0][CNT_TIMEOUTS] = $size(mtus);
  check_counters("mtu_lowered");
endtask

// Check node 0's REQ frames from index first up to index last (the end of the log when last is
// negative) against deficit round robin while every destination is backlogged: from the first
// frame of the last destination to start, while each still has a full frame of records to send
// (totals and fulls give the records of each destination and of its full frame). Bytes are frame
// lengths less the 64 header bytes. Any run of frames inside that window is an interval in which
// the destinations stay ready, so the share bound is checked on every such run, not only on the
// runs from the start of the window. Turns are checked only where every request fills a frame,
// because only then are the queues known to stay ready.
function automatic void drr_check(string label, int first, int quantum, int dests[], int totals[],
                                 int fulls[], bit check_turns, int last = -1);
  int q = (quantum == 0) ? 1 : quantum;
  int body_max = MAX_FRAME - 64;
  int share_limit = 2 * MAX_FRAME + 2 * q;
  int turn_most = ((q > 64) ? q : 64) + 2 * body_max;
  int turn_least = q - body_max;
  int stop = (last < 0 || last > review_tx[0].size()) ? review_tx[0].size() : last;
  longint served[] = new[dests.size()];
  int records[] = new[dests.size()];
  longint lead_most[][] = new[dests.size()];
  longint lead_least[][] = new[dests.size()];
  int started = 0;
  int turn_dest = -1;
  longint turn_bytes = 0;
  longint turn_peak = 0;
  longint turn_short = -1;
  longint spread_peak = 0;
  int spread_first = 0, spread_second = 0;
  int frames = 0;
  int turns = 0;
  string order = "";

  foreach (dests[j]) begin
    lead_most[j]  = new[dests.size()];
    lead_least[j] = new[dests.size()];
  end
  for (int i = first; i < stop; i++) begin
    frame f = review_tx[0][i];
    int k = -1;
    foreach (dests[j]) if (is_request(f, dests[j])) k = j;
    if (k < 0) continue;
    if (records[k] == 0) started++;
    records[k] += f.b[62];
    if (started < dests.size()) continue;

    // Close the turn of the previous destination
    if (k != turn_dest) begin
      if (turn_dest >= 0 && (turn_short < 0 || turn_bytes < turn_short)) turn_short = turn_bytes;
      turn_dest  = k;
      turn_bytes = 0;
      turns++;
    end
    frames++;
    turn_bytes += f.b.size() - 64;
    served[k] += f.b.size() - 64;
    order = {order, string'(8'("A" + k))};
    if (turn_bytes > turn_peak) turn_peak = turn_bytes;

    // Track each pair's lead, whose range is the largest difference over any run of frames
    foreach (served[a])
    foreach (served[b])
    if (a != b) begin
      longint lead = served[a] - served[b];
      if (lead > lead_most[a][b]) lead_most[a][b] = lead;
      if (lead < lead_least[a][b]) lead_least[a][b] = lead;
      if (lead_most[a][b] - lead_least[a][b] > spread_peak) begin
        spread_peak   = lead_most[a][b] - lead_least[a][b];
        spread_first  = dests[a];
        spread_second = dests[b];
      end
    end
    if (totals[k] - records[k] < fulls[k]) break;
  end
  $display("[%0t] %s: %0d frames in %0d turns while backlogged, order %s", $time, label, frames,
           turns, order);
  foreach (served[j])
    $display("[%0t] %s: destination %0d received %0d bytes", $time, label, dests[j], served[j]);
  check(frames >= 2 * dests.size(), $sformatf("%s: %0d frames while backlogged", label, frames));
  if (check_turns) begin
    check(turn_peak <= turn_most, $sformatf(
          "%s: longest turn %0d bytes, at most %0d", label, turn_peak, turn_most));
    check(turn_short < 0 || turn_short >= turn_least, $sformatf(
          "%s: shortest complete turn %0d bytes, at least %0d", label, turn_short, turn_least));
  end
  $display("[%0t] %s: shares of destinations %0d and %0d apart by up to %0d bytes over a run of frames, limit %0d",
           $time, label, spread_first, spread_second, spread_peak, share_limit);
  check(spread_peak < share_limit, $sformatf(
        "%s: byte shares of destinations %0d and %0d apart by up to %0d over a run of frames, less than %0d",
        label, spread_first, spread_second, spread_peak, share_limit));
endfunction

// Equal 4 KB PUTs to three destinations, posted one destination after the other
task automatic drr_equal_round(int quantum, int count);
  string label = $sformatf("drr_share equal frames, DRR_QUANTUM %0d", quantum);
  int dests[] = '{1, 2, 3};
  int totals[] = '{count, count, count};
  int first = review_tx[0].size();
  wqe list[$];
  hosts[0].write_reg(REG_DRR_QUANTUM, quantum);
  foreach (dests[j])
  for (int i = 0; i < count; i++)
  list.push_back(make_put(0, dests[j], 4096, 4096 * (i % 3), 4096 * (i % 3)));
  $display("[%0t] %s: %0d PUTs of 4096 bytes to each of 3 destinations", $time, label, count);
  post_all(0, list);
  finish_episode(label);
  drr_check(label, first, quantum, dests, totals, '{1, 1, 1}, 1);
endtask

// Equal 4 KB PUTs to three destinations in fence epochs, a FENCE on the first PUT of each. The
// frames of an epoch are formed while the epoch before it drains, so they wait formed behind the
// fence. Each epoch is checked on its own, because no frame of an epoch leaves before every frame
// of the epochs before it.
task automatic drr_fenced_round(int quantum, int count, int epochs);
  string label = $sformatf("drr_share fenced epochs, DRR_QUANTUM %0d", quantum);
  int dests[] = '{1, 2, 3};
  int totals[] = '{count, count, count};
  int first = review_tx[0].size();
  int starts[] = new[epochs + 1];
  int records[] = new[dests.size()];
  int latest = 0;
  bit in_order = 1;
  wqe list[$];
  hosts[0].write_reg(REG_DRR_QUANTUM, quantum);
  for (int e = 0; e < epochs; e++)
  foreach (dests[j])
  for (int i = 0; i < count; i++)
  list.push_back(make_put(0, dests[j], 4096, 4096 * (i % 3), 4096 * (i % 3), 0, j == 0 && i == 0));
  $display("[%0t] %s: %0d epochs of %0d PUTs of 4096 bytes to each of 3 destinations", $time,
           label, epochs, count);
  post_all(0, list);
  finish_episode(label);

  // Split the frames at the first frame of each epoch
  foreach (starts[e]) starts[e] = review_tx[0].size();
  starts[0] = first;
  for (int i = first; i < review_tx[0].size(); i++) begin
    frame f = review_tx[0][i];
    int k = -1;
    int epoch;
    foreach (dests[j]) if (is_request(f, dests[j])) k = j;
    if (k < 0) continue;
    epoch = records[k] / count;
    records[k] += f.b[62];
    if (epoch < latest) in_order = 0;
    if (epoch > latest && epoch < epochs) begin
      latest = epoch;
      starts[epoch] = i;
    end
  end
  check(in_order, $sformatf("%s: the frames leave epoch by epoch", label));
  for (int e = 0; e < epochs; e++)
  drr_check($sformatf("%s, epoch %0d", label, e), starts[e], quantum, dests, totals, '{1, 1, 1},
            0, starts[e+1]);
endtask

// One 4 KB PUT to A for every 64 PUTs of 16 bytes to B. B's first two frames are queued ahead of
// A's PUTs, so that B stays backlogged from the start.
task automatic drr_mixed_round(int quantum, int groups, string setting);
  string label = $sformatf("drr_share mixed frames, DRR_QUANTUM %0d, %s", quantum, setting);
  int dests[] = '{1, 2};
  int totals[] = '{groups, 64 * groups};
  int first = review_tx[0].size();
  wqe list[$];
  hosts[0].write_reg(REG_DRR_QUANTUM, quantum);
  for (int i = 0; i < 64 * groups; i++) begin
    if (i == 128)
      for (int g = 0; g < groups; g++)
      list.push_back(make_put(0, 1, 4096, 4096 * (g % 3), 4096 * (g % 3)));
    list.push_back(make_put(0, 2, 16, 16 * (i % 64), 12288 + 16 * (i % 64)));
  end
  $display("[%0t] %s: %0d groups of one 4096-byte PUT to node 1 and 64 of 16 bytes to node 2",
           $time, label, groups);
  post_all(0, list);
  finish_episode(label);
  drr_check(label, first, quantum, dests, totals, '{1, 64}, 0);
endtask

// Service order and byte shares of backlogged destinations under deficit round robin
task automatic test_drr_share();
  int equal_quanta[3] = '{0, 4096, 16384};
  int fenced_quanta[2] = '{0, 4096};
  int mixed_quanta[3] = '{4096, 2048, 256};
  check(NODES >= 4, "drr_share runs with at least four engines");
  if (NODES < 4) return;
  bring_up(10, 10, 4096, 2000);
  fill_all();
  review_start();
  foreach (equal_quanta[i]) drr_equal_round(equal_quanta[i], 12);
  foreach (fenced_quanta[i]) drr_fenced_round(fenced_quanta[i], 12, 3);

  // Mix frame sizes while payload reads hold frames in formation
  hosts[0].write_reg(REG_HOLD, 64);
  drr_mixed_round(2048, 14, "memory latency 115, TX paced");

  // Mix frame sizes with fast memory and TX unpaced
  for (int n = 0; n < NODES; n++) begin
    mem_latency[n] = 4;
    mem_jitter[n]  = 4;
  end
  mac_tx_unpaced[0] = 1;
  foreach (mixed_quanta[i])
  drr_mixed_round(mixed_quanta[i], 14, "memory latency 4 to 8, TX unpaced");
  mac_tx_unpaced[0] = 0;
  check_counters("drr_share");
endtask

// A destination blocked for response credit while another stays backlogged. Node 0 posts 48
// GETs of 64 bytes to node 1 among 300 PUTs of 256 bytes to node 2, with node 1's RESPs held,
// so node 1 uses up its credit of 32 records and stays blocked with requests queued. The RESPs
// are delivered while node 2 is still backlogged. The credit they return must let node 1 form
// again without a frame of its own to unblock it, and every request must complete.
task automatic test_drr_blocked_credit();
  int quantum;
  int gets = 48;
  string label = "drr_blocked_credit";
  wqe list[$];
  frame_rule held;
  longint unsigned start;
  int blocked_cycles = 0;
  if (!$value$plusargs("QUANTUM=%d", quantum)) quantum = 0;
  bring_up(10, 10, 4096, 64);
  fill_all(131072);
  hosts[0].write_reg(REG_DRR_QUANTUM, quantum);
  held = net.faults.add_rule(1, 0, FT_RESP, SELECT_ANY, 1, -1, SELECT_HOLD);
  for (int i = 0; i < 300; i++) begin
    if (i % 6 == 0 && list.size() / 7 < gets)
      list.push_back(make_get(0, 1, 64, 64 * (i / 6), 65536 + 64 * (i / 6)));
    list.push_back(make_put(0, 2, 256, 256 * i, 256 * i));
  end
  post_all(0, list);

  // Wait for node 1's credit to run out, with its queue blocked
  start = net.cycle;
  while (net.cycle - start < 3000) begin
    hosts[0].cycles(1);
`ifndef MR_GATE_LEVEL
    if (g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_packer.u_sched.blocked_reg[1]) blocked_cycles++;
`endif
  end
  check(blocked_cycles > 0, $sformatf("%s: node 1 blocked for %0d cycles before the release",
                                      label, blocked_cycles));
  $display("[%0t] %s: %0d RESP frames of node 1 held, node 1 blocked for %0d cycles", $time,
           label, held.kept.size(), blocked_cycles);
`ifndef MR_GATE_LEVEL
  check(g_node[0].u_dut.u_engine.g_lane[0].u_lane.u_packer.nonempty[2], $sformatf(
        "%s: node 2 still has requests queued at the release", label));
`else
  check(0, $sformatf("%s: the netlist has no queue state to check", label));
`endif
  net.faults.clear_rules();
  foreach (held.kept[i]) begin
    held.kept[i].switched = 1;
    net.rx_queue[0].push_back(held.kept[i]);
  end
  hosts[0].wait_done(200000, label);
  finish_episode(label, 200000);
endtask

task automatic run_dispatch_test(string name, output bit found);
  found = 1;
  case (name)
    "mtu_lowered": test_mtu_lowered();
    "drr_share": test_drr_share();
    "drr_blocked_credit": test_drr_blocked_credit();
    default: found = 0;
  endcase
endtask
