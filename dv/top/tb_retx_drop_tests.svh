// Copies dropped at build time, included in tb_top

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------

// Read bursts of a node from a cycle on that cover part of [low, high)
function automatic int reads_since(int node, longint unsigned low, longint unsigned high,
                                   longint unsigned since);
  int count = 0;
  foreach (retx_read_at[node][i])
  if (retx_read_at[node][i] >= since && retx_read_addr[node][i] < high &&
      retx_read_addr[node][i] + 64 * retx_read_beats[node][i] > low)
    count++;
  return count;
endfunction

// Wait until reads_since finds a burst
task automatic wait_read(int node, longint unsigned low, longint unsigned high,
                         longint unsigned since, int limit, output longint unsigned seen);
  longint unsigned start = net.cycle;
  seen = 0;
  while (seen == 0 && net.cycle - start < limit) begin
    hosts[node].cycles(4);
    if (reads_since(node, low, high, since) > 0) seen = net.cycle;
  end
endtask

// Hand frames that a rule held to a node's RX port
function automatic void deliver_held(int node, frame frames[$]);
  foreach (frames[i]) begin
    frames[i].switched = 1;
    net.rx_queue[node].push_back(frames[i]);
  end
endfunction

task automatic wait_expiries(int node, int count, int limit, string label);
  int timeouts = 0;
  longint unsigned start = net.cycle;
  while (timeouts < count && net.cycle - start < limit) begin
    hosts[node].cycles(16);
    counter_now(node, CNT_TIMEOUTS, timeouts);
  end
  check(timeouts == count, $sformatf("%s: TIMEOUTS reached %0d (%0d)", label, count, timeouts));
  $display("[%0t] %s: TIMEOUTS %0d at cycle %0d", $time, label, timeouts, net.cycle);
endtask

task automatic wait_ring_empty(int node, int head_value, string label);
  bit [31:0] head = 0;
  longint unsigned start = net.cycle;
  hosts[node].wait_done(20000, label);
  while (head[15:0] != head_value && net.cycle - start < 20000) begin
    hosts[node].read_reg(REG_SQ_HEAD, head);
    if (head[15:0] != head_value) hosts[node].cycles(16);
  end
  check(head[15:0] == head_value, $sformatf(
        "%s: SQ_HEAD reached %0d (%0d)", label, head_value, head[15:0]));
endtask

// Check the retransmission counters of node 0 before check_counters clears them
task automatic check_retx_counts(string label, int timeout_copies, int sack_copies);
  int retx_timeout;
  int retx_sack;
  int retransmits;
  counter_now(0, CNT_RETX_TIMEOUT, retx_timeout);
  counter_now(0, CNT_RETX_SACK, retx_sack);
  counter_now(0, CNT_RETRANSMITS, retransmits);
  $display("[%0t] %s: RETX_TIMEOUT %0d, RETX_SACK %0d, RETRANSMITS %0d", $time, label,
           retx_timeout, retx_sack, retransmits);
  check(retx_timeout == timeout_copies && retx_sack == sack_copies &&
            retransmits == timeout_copies + sack_copies, $sformatf(
        "%s: RETX_TIMEOUT %0d, RETX_SACK %0d and RETRANSMITS %0d count only the copies sent (%0d, %0d, %0d)",
        label, retx_timeout, retx_sack, retransmits, timeout_copies, sack_copies,
        timeout_copies + sack_copies));
endtask

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// A 4 KB PUT to C in slot 0, then 600 cycles after it leaves a 4 KB PUT to A in slot 1 and
// 14 NOPs. Both peers execute their frame and their ACKs are held. PROBE is 2,000 cycles and
// RTO 30,000. The requester's TX port stops before the first probe, so C's probe copy is
// built and waits while A's probe waits for the packer. Both ACKs are then delivered, the ring
// drains and, unless reuse is 0, a 200-byte PUT to C takes slot 1 again. The port runs 600
// cycles later. A's probe must be dropped at build time.
task automatic test_retx_probe_retired(bit reuse = 1);
  int peer_a = 1;
  int peer_c = 2;
  int psn = net.open_psn;
  int probe = 2000;
  string label = reuse ? "retx_probe_retired" : "retx_probe_held";
  wqe list[$];
  wqe put_c;
  wqe put_a;
  wqe late_put;
  frame_rule held_a;
  frame_rule held_c;
  frame copies[$];
  int timeouts;
  longint unsigned start;
  longint unsigned stalled;
  longint unsigned c_built;
  longint unsigned a_low = LOCAL_BASE + 4096;
  longint unsigned a_high = LOCAL_BASE + 8192;

  check(NODES >= 3, $sformatf("%s runs with three engines", label));
  for (int n = 0; n < NODES; n++) mem_latency[n] = 20;
  bring_up(4, 10, 4096, 0);
  fill_all(16384);
  retx_setup(30000, 15);
  hosts[0].write_reg(REG_PROBE, probe);

  // Send C's PUT, then A's, holding every ACK of both
  held_a = net.faults.add_rule(peer_a, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
  held_c = net.faults.add_rule(peer_c, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
  put_c = make_put(0, peer_c, 4096, 0, 0);
  list.push_back(put_c);
  post_all(0, list);
  wait_sent(0, peer_c, psn + 1, 20000);
  hosts[0].cycles(600);
  list.delete();
  put_a = make_put(0, peer_a, 4096, 0, 4096);
  list.push_back(put_a);
  repeat (14) list.push_back(make_nop(0));
  post_all(0, list);
  check(put_c.slot == 0 && put_a.slot == 1, $sformatf(
        "%s: the PUTs to C and A are in slots %0d and %0d", label, put_c.slot, put_a.slot));
  wait_sent(0, peer_a, psn + 1, 20000);
  start = net.cycle;
  while ((held_a.kept.size() == 0 || held_c.kept.size() == 0) && net.cycle - start < 20000)
    hosts[0].cycles(4);
  check(held_a.kept.size() > 0 && held_c.kept.size() > 0, $sformatf(
        "%s: A and C executed PSN %0d and sent their ACKs", label, psn));

  // Stop the port before the first probe and wait for both probes
  mac_tx_ready_pct[0] = 0;
  stalled = net.cycle;
  counter_now(0, CNT_TIMEOUTS, timeouts);
  check(timeouts == 0, $sformatf("%s: no expiry before the port stopped (%0d)", label, timeouts));
  $display("[%0t] %s: ACKs of A and C held, TX of node 0 stopped at cycle %0d", $time, label,
           stalled);
  wait_expiries(0, 2, 3 * probe, label);
  wait_read(0, LOCAL_BASE, LOCAL_BASE + 4096, stalled, 1000, c_built);
  hosts[0].cycles(200);
  check(c_built != 0, $sformatf("%s: C's probe copy read its payload behind the stopped port",
                                label));
  check(reads_since(0, a_low, a_high, stalled) == 0, $sformatf(
        "%s: A's probe copy waits while C's copy waits for TX", label));

  // Deliver the ACKs and let the ring drain
  net.faults.clear_rules();
  deliver_held(0, held_a.kept);
  deliver_held(0, held_c.kept);
  $display("[%0t] %s: C's copy built by cycle %0d, %0d and %0d ACK frames of A and C delivered",
           $time, label, c_built, held_a.kept.size(), held_c.kept.size());
  wait_ring_empty(0, 16, label);

  // Reuse slot 1 for a PUT to C, then run the port
  late_put = make_put(0, peer_c, 200, 8192, 12288);
  if (reuse) begin
    hosts[0].post(make_nop(0));
    hosts[0].post(late_put);
    hosts[0].doorbell();
    check(late_put.slot == 1, $sformatf("%s: the late PUT to C is in slot %0d", label,
                                        late_put.slot));
  end
  $display("[%0t] %s: ring drained at cycle %0d%s", $time, label, net.cycle,
           reuse ? ", PUT to C posted in slot 1" : "");
  hosts[0].cycles(600);
  mac_tx_ready_pct[0] = 100;
  finish_episode(label, 40000);

  // C's probe copy leaves, A's is dropped
  request_copies(0, peer_c, psn, copies);
  foreach (copies[i]) check_put_copy(label, i, copies[i], put_c);
  check(copies.size() == 2, $sformatf("%s: PSN %0d to C left twice (%0d)", label, psn,
                                      copies.size()));
  request_copies(0, peer_a, psn, copies);
  foreach (copies[i]) check_put_copy(label, i, copies[i], put_a);
  check(copies.size() == 1, $sformatf("%s: PSN %0d to A left once (%0d)", label, psn,
                                      copies.size()));
  check(reads_since(0, a_low, a_high, stalled) == 0, $sformatf(
        "%s: A's buffer was not read after the port stopped (%0d bursts)", label,
        reads_since(0, a_low, a_high, stalled)));
  check(frames_with_raddr(1, 0, peer_a, late_put.raddr) == 0, $sformatf(
        "%s: no frame to A carries the late PUT", label));
  check(frames_with_raddr(1, 0, peer_c, late_put.raddr) == reuse &&
            frames_with_raddr(0, peer_c, peer_c, late_put.raddr) == reuse, $sformatf(
        "%s: the late PUT left %0d times and reached C %0d times", label,
        frames_with_raddr(1, 0, peer_c, late_put.raddr),
        frames_with_raddr(0, peer_c, peer_c, late_put.raddr)));
  check_retx_counts(label, 1, 0);
  counter_expect[0][CNT_TIMEOUTS] = 2;
  counter_expect[peer_a][CNT_RX_DUP_REQ] = 0;
  counter_expect[peer_c][CNT_RX_DUP_REQ] = 1;
  check_counters(label);
endtask

// Eight PUTs of 4 KB to A in slots 0 to 7, one frame each, and eight NOPs. The switch holds
// the frames at PSN + 2 and PSN + 4 and every ACK from A. Once A's ACK state shows PSN + 7, the
// requester's TX port stops and that ACK alone is delivered, so one fast round marks both held
// frames. The copy of PSN + 2 is built and waits, and the held frames are then delivered to A,
// whose ACK retires every frame. The ring drains and, unless reuse is 0, a 200-byte PUT to C
// takes slot 4 again. The port runs 600 cycles later. The copy of PSN + 4 must be dropped at
// build time.
task automatic test_retx_sack_retired(bit reuse = 1);
  int peer = 1;
  int peer_c = 2;
  int psn = net.open_psn;
  string label = reuse ? "retx_sack_retired" : "retx_sack_held";
  wqe list[$];
  wqe puts[8];
  wqe late_put;
  frame_rule held_first;
  frame_rule held_second;
  frame_rule held_acks;
  frame shown[$];
  frame copies[$];
  longint unsigned start;
  longint unsigned stalled;
  longint unsigned first_built;
  longint unsigned second_low = LOCAL_BASE + 4 * 4096;
  longint unsigned second_high = LOCAL_BASE + 5 * 4096;

  check(NODES >= 3, $sformatf("%s runs with three engines", label));
  for (int n = 0; n < NODES; n++) mem_latency[n] = 20;
  bring_up(4, 10, 4096, 0);
  fill_all(40960);
  retx_setup(30000, 15);

  // Post the PUTs, holding two frames and every ACK
  held_first = net.faults.add_rule(0, peer, FT_REQ, psn + 2, 1, 1, SELECT_HOLD);
  held_second = net.faults.add_rule(0, peer, FT_REQ, psn + 4, 1, 1, SELECT_HOLD);
  held_acks = net.faults.add_rule(peer, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
  for (int i = 0; i < 8; i++) begin
    puts[i] = make_put(0, peer, 4096, 4096 * i, 4096 * i);
    list.push_back(puts[i]);
  end
  repeat (8) list.push_back(make_nop(0));
  post_all(0, list);
  wait_sent(0, peer, psn + 8, 20000);

  // Wait for an ACK whose SACK bits reach PSN + 7
  start = net.cycle;
  while (shown.size() == 0 && net.cycle - start < 20000) begin
    hosts[0].cycles(4);
    foreach (held_acks.kept[i]) begin
      frame f = held_acks.kept[i];
      if (shown.size() == 0 && f.field(51, 3) == ((psn + 2) & 24'hFF_FFFF) &&
          ack_covers(f.field(51, 3), f.field64(54), psn + 7))
        shown.push_back(f);
    end
  end
  check(held_first.taken == 1 && held_second.taken == 1, $sformatf(
        "%s: the switch held PSN %0d and %0d", label, psn + 2, psn + 4));
  check(shown.size() > 0, $sformatf(
        "%s: A sent an ACK at PSN %0d with SACK bits up to PSN %0d", label, psn + 2, psn + 7));

  // Stop the port and start one fast round
  mac_tx_ready_pct[0] = 0;
  stalled = net.cycle;
  net.faults.clear_rules();
  deliver_held(0, shown);
  $display("[%0t] %s: TX of node 0 stopped at cycle %0d, ACK PSN %0d SACK %h delivered", $time,
           label, stalled, shown[0].field(51, 3), shown[0].field64(54));
  wait_read(0, LOCAL_BASE + 2 * 4096, LOCAL_BASE + 3 * 4096, stalled, 2000, first_built);
  hosts[0].cycles(200);
  check(first_built != 0, $sformatf(
        "%s: the copy of PSN %0d read its payload behind the stopped port", label, psn + 2));
  check(reads_since(0, second_low, second_high, stalled) == 0, $sformatf(
        "%s: the copy of PSN %0d waits while the copy of PSN %0d waits for TX", label, psn + 4,
        psn + 2));

  // Deliver the held frames, so that A acknowledges every frame, and let the ring drain
  deliver_held(peer, held_first.kept);
  deliver_held(peer, held_second.kept);
  $display("[%0t] %s: copy of PSN %0d built by cycle %0d, PSN %0d and %0d delivered to A", $time,
           label, psn + 2, first_built, psn + 2, psn + 4);
  wait_ring_empty(0, 16, label);

  // Reuse slot 4 for a PUT to C, then run the port
  late_put = make_put(0, peer_c, 200, 36864, 36864);
  if (reuse) begin
    repeat (4) hosts[0].post(make_nop(0));
    hosts[0].post(late_put);
    hosts[0].doorbell();
    check(late_put.slot == 4, $sformatf("%s: the late PUT to C is in slot %0d", label,
                                        late_put.slot));
  end
  $display("[%0t] %s: ring drained at cycle %0d%s", $time, label, net.cycle,
           reuse ? ", PUT to C posted in slot 4" : "");
  hosts[0].cycles(600);
  mac_tx_ready_pct[0] = 100;
  finish_episode(label, 40000);

  // The copy of PSN + 2 leaves, that of PSN + 4 is dropped
  for (int i = 0; i < 8; i++) begin
    request_copies(0, peer, psn + i, copies);
    foreach (copies[k]) check_put_copy(label, k, copies[k], puts[i]);
    check(copies.size() == (i == 2 ? 2 : 1), $sformatf(
          "%s: PSN %0d left %0d times, expected %0d", label, psn + i, copies.size(),
          i == 2 ? 2 : 1));
  end
  check(reads_since(0, second_low, second_high, stalled) == 0, $sformatf(
        "%s: the buffer of PSN %0d was not read after the port stopped (%0d bursts)", label,
        psn + 4, reads_since(0, second_low, second_high, stalled)));
  check(frames_with_raddr(1, 0, peer, late_put.raddr) == 0, $sformatf(
        "%s: no frame to A carries the late PUT", label));
  check(frames_with_raddr(1, 0, peer_c, late_put.raddr) == reuse &&
            frames_with_raddr(0, peer_c, peer_c, late_put.raddr) == reuse, $sformatf(
        "%s: the late PUT left %0d times and reached C %0d times", label,
        frames_with_raddr(1, 0, peer_c, late_put.raddr),
        frames_with_raddr(0, peer_c, peer_c, late_put.raddr)));
  check_retx_counts(label, 0, 1);
  counter_expect[0][CNT_TIMEOUTS] = 0;
  counter_expect[peer][CNT_RX_DUP_REQ] = 1;
  check_counters(label);
endtask

// One REQ frame to A with a GET of 1 KB and a PUT of 4 KB, whose RESP the switch holds. RTO is
// 1,500 cycles. The requester's TX port stops once A has answered, so the copy of the first
// timeout is built and waits, and holds the retransmission room of the payload buffer while
// the second timeout's copy waits for the packer. The B response of the GET's first landing
// line is held, so the frame stays unretired, and the RESP is delivered. The port runs 300
// cycles later. The second copy must be dropped at build time, because the frame is landing.
task automatic test_retx_answered_get();
  int peer = 1;
  int psn = net.open_psn;
  int rto = 1500;
  string label = "retx_answered_get";
  wqe list[$];
  wqe read_request;
  wqe put;
  frame_rule held;
  frame copies[$];
  int timeouts;
  int resp_copies;
  int built;
  bit [31:0] dup_resp;
  bit [31:0] stray_resp;
  longint unsigned start;
  longint unsigned stalled;
  longint unsigned source_line = LOCAL_BASE;
  longint unsigned landing_line = LOCAL_BASE + 8192;

  for (int n = 0; n < NODES; n++) mem_latency[n] = 20;
  bring_up(4, 10, 4096, 400);
  fill_all(16384);
  retx_setup(rto, 15);

  // Post the GET and the PUT as one frame, holding every RESP from A
  held = net.faults.add_rule(peer, 0, FT_RESP, SELECT_ANY, 1, -1, SELECT_HOLD);
  read_request = make_get(0, peer, 1024, 8192, 8192);
  put = make_put(0, peer, 4096, 0, 0);
  list.push_back(read_request);
  list.push_back(put);
  post_all(0, list);
  wait_sent(0, peer, psn + 1, 20000);
  request_copies(0, peer, psn, copies);
  check(copies.size() == 1 && copies[0].b[62] == 2, $sformatf(
        "%s: PSN %0d carries the GET and the PUT (%0d records)", label, psn,
        copies.size() > 0 ? copies[0].b[62] : 0));
  start = net.cycle;
  while (held.kept.size() == 0 && net.cycle - start < 20000) hosts[0].cycles(4);
  check(held.kept.size() > 0, $sformatf("%s: A answered PSN %0d", label, psn));

  // Stop the port and wait for two timeouts, the first copy built
  mac_tx_ready_pct[0] = 0;
  stalled = net.cycle;
  counter_now(0, CNT_TIMEOUTS, timeouts);
  check(timeouts == 0, $sformatf("%s: no expiry before the port stopped (%0d)", label, timeouts));
  $display("[%0t] %s: RESP held, TX of node 0 stopped at cycle %0d", $time, label, stalled);
  wait_expiries(0, 2, 3 * rto, label);
  hosts[0].cycles(100);
  built = reads_since(0, source_line, source_line + 64, stalled);
  check(built == 1, $sformatf(
        "%s: one copy read the PUT's first source line behind the stopped port (%0d)", label,
        built));

  // Keep the frame landing and deliver the RESP
  mem_hold_b_line[0][landing_line>>6] = HOLD_FOREVER;
  net.faults.clear_rules();
  deliver_held(0, held.kept);
  hosts[0].cycles(300);
  check(!read_request.done, $sformatf("%s: the GET still lands", label));
  $display("[%0t] %s: %0d RESP frames delivered, TX runs at cycle %0d", $time, label,
           held.kept.size(), net.cycle);
  mac_tx_ready_pct[0] = 100;
  hosts[0].cycles(400);
  check(!read_request.done, $sformatf("%s: the GET still lands as the port runs", label));
  mem_hold_b_line[0].delete();
  finish_episode(label, 40000);

  // The copy built before the RESP leaves, the later one is dropped
  request_copies(0, peer, psn, copies);
  foreach (copies[i])
  $display("[%0t] %s: copy %0d of PSN %0d left at cycle %0d, %0d bytes", $time, label, i, psn,
           copies[i].t_first, copies[i].b.size());
  check(copies.size() == 2, $sformatf("%s: PSN %0d left twice (%0d)", label, psn,
                                      copies.size()));
  built = reads_since(0, source_line, source_line + 64, stalled);
  check(built == 1, $sformatf("%s: no copy read the PUT's source after the RESP (%0d reads)",
                              label, built));
  check_retx_counts(label, 1, 0);
  hosts[0].read_reg(REG_COUNTERS + 4 * CNT_RX_DUP_RESP, dup_resp);
  hosts[0].read_reg(REG_COUNTERS + 4 * CNT_RX_STRAY_RESP, stray_resp);
  resp_copies = net.rx_typed[0][FT_RESP] - base_rx_typed[0][FT_RESP] - 1;
  check(dup_resp + stray_resp == resp_copies, $sformatf(
        "%s: RX_DUP_RESP %0d + RX_STRAY_RESP %0d count the %0d RESP copies", label, dup_resp,
        stray_resp, resp_copies));
  counter_expect[0][CNT_TIMEOUTS] = 2;
  counter_expect[0][CNT_RX_DUP_RESP] = -1;
  counter_expect[0][CNT_RX_STRAY_RESP] = -1;
  counter_expect[peer][CNT_RX_DUP_REQ] = 1;
  check_counters(label);
endtask

task automatic run_retx_drop_test(string name, output bit found);
  found = 1;
  case (name)
    "retx_probe_retired": test_retx_probe_retired();
    "retx_probe_held": test_retx_probe_retired(0);
    "retx_sack_retired": test_retx_sack_retired();
    "retx_sack_held": test_retx_sack_retired(0);
    "retx_answered_get": test_retx_answered_get();
    default: found = 0;
  endcase
endtask
