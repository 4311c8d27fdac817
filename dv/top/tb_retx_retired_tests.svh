// Retransmissions whose frame retires first, included in tb_top

localparam int RETIRED_SOURCE = FAULT_WINDOW;
localparam int RETIRED_SOURCE_BYTES = 1 << 20;

int retired_source_next[NODES];

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------

// Check that a REQ frame carries exactly one PUT record with the WQE's header fields and the
// bytes of its source buffer
function automatic void check_put_copy(string label, int index, frame f, wqe w);
  int bad = 0;
  int offset = 80;
  bit shape = f.b.size() == 80 + round16(w.length) && f.b[62] == 1 && (f.b[64] >> 4) == OP_PUT &&
      (f.field(64, 2) & 12'hFFF) + 1 == w.length && f.field64(72) == w.raddr;
  if (shape)
    for (int i = 0; i < w.length; i++)
    if (f.b[offset+i] != memories[w.node].read_byte(w.laddr + i)) bad++;
  $display("[%0t] %s: copy %0d of PSN %0d left at cycle %0d, %0d bytes, %0d records, RADDR %h",
           $time, label, index, f.field(48, 3), f.t_first, f.b.size(), f.b[62], f.field64(72));
  check(shape && bad == 0, $sformatf(
        "%s: copy %0d of PSN %0d carries only the PUT of %0d bytes to %h and its payload (%0d bytes, %0d records, RADDR %h, %0d payload bytes wrong)",
        label, index, f.field(48, 3), w.length, w.raddr, f.b.size(), f.b[62], f.field64(72), bad));
endfunction

// REQ frames to dst at a node's TX or RX stream that carry a record at RADDR
function automatic int frames_with_raddr(bit transmit, int node, int dst,
                                         longint unsigned raddr);
  int count = 0;
  if (transmit) begin
    foreach (review_tx[node][i])
    if (is_request(review_tx[node][i], dst) && frame_touches(review_tx[node][i], raddr, raddr + 1))
      count++;
  end else begin
    foreach (review_rx[node][i])
    if (is_request(review_rx[node][i], dst) && frame_touches(review_rx[node][i], raddr, raddr + 1))
      count++;
  end
  return count;
endfunction

// A request with its own remote PUT range, landing range or source buffer, so that every
// ring block and buffer belongs to one WQE at a time
function automatic wqe retired_request(int node, int dest, int put_pct);
  wqe w;
  int length;
  int pick = $urandom_range(99);
  bit is_put = $urandom_range(99) < put_pct;
  if (pick < 40) length = 1 + $urandom_range(63);
  else if (pick < 80) length = 65 + $urandom_range(191);
  else if (pick < 92) length = 257 + $urandom_range(767);
  else length = 4096;
  if (is_put && put_next[node] + 64 + length > FAULT_WINDOW) is_put = 0;
  if (!is_put && land_next[node] + 64 + length > FAULT_WINDOW) return null;
  if (is_put) begin
    if (retired_source_next[node] + length > RETIRED_SOURCE_BYTES) retired_source_next[node] = 0;
    w = make_put(node, dest, length, put_next[node] + $urandom_range(40),
                 RETIRED_SOURCE + retired_source_next[node], length <= 96 && $urandom_range(3) == 0);
    put_next[node] = int'(w.raddr - target_base(node)) + length;
    retired_source_next[node] += (length + 63) / 64 * 64;
  end else begin
    w = make_get(node, dest, length, $urandom_range(FAULT_WINDOW - length),
                 land_next[node] + $urandom_range(40));
    land_next[node] = int'(w.laddr - LOCAL_BASE) + length;
  end
  return w;
endfunction

// Post batches of 1 to 15 requests to the peer, one doorbell a batch, until the round's
// ranges run out. Each batch waits until the frames before it have left, so that no frame
// holds two batches.
task automatic post_retired_batches(int node, int batches, int put_pct, int gap_min,
                                    int gap_max);
  int dest = (node + 1) % NODES;
  for (int b = 0; b < batches; b++) begin
    int count = 1 + $urandom_range(14);
    int sent = net.tx_records[node];
    int posted = 0;
    longint unsigned start;
    for (int i = 0; i < count; i++) begin
      wqe w = retired_request(node, dest, put_pct);
      if (w == null) return;
      hosts[node].post(w);
      track(w);
      if (w.sends()) posted++;
    end
    hosts[node].doorbell();
    start = net.cycle;
    while (net.tx_records[node] - sent < posted && net.cycle - start < 5000) hosts[node].cycles(4);
    hosts[node].cycles($urandom_range(gap_max, gap_min));
  end
endtask

// Pause both TX ports at random times until the round ends. One port runs again after 2,000
// to longest cycles, so that the other engine's frames time out twice and are then answered,
// and the other port 200 to 1,500 cycles later.
bit retired_pauses_on;
int retired_pauses;

task automatic pause_tx_randomly(int ready, int longest);
  while (retired_pauses_on && longest >= 2000) begin
    int first = $urandom_range(1);
    hosts[0].cycles($urandom_range(8000, 3000));
    if (!retired_pauses_on) break;
    mac_tx_ready_pct[0] = 0;
    mac_tx_ready_pct[1] = 0;
    retired_pauses++;
    hosts[0].cycles($urandom_range(longest, 2000));
    mac_tx_ready_pct[first] = ready;
    hosts[0].cycles($urandom_range(1500, 200));
    mac_tx_ready_pct[1-first] = ready;
  end
endtask

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// A 4 KB PUT to A in slot 0 and 15 NOPs fill a ring of 16 blocks. A executes the frame and holds
// its ACK while the TX port of the requester is stalled, until TIMEOUTS has counted three
// expiries. Once the ring is empty, a 200-byte PUT to B takes slot 0 again, unless reuse is 0,
// and the port runs 600 cycles later. Every copy of the frame to A must still be the 4 KB PUT.
task automatic test_retx_retired_slot(bit reuse = 1);
  int peer_a = 1;
  int peer_b = 2;
  int psn = net.open_psn;
  string label = reuse ? "retx_retired_slot" : "retx_retired_held";
  wqe list[$];
  wqe first_put;
  wqe second_put;
  frame_rule held;
  frame copies[$];
  int timeouts = 0;
  int a_copies = 0;
  bit [31:0] head = 0;
  longint unsigned start;

  check(NODES >= 3, "retx_retired_slot runs with three engines");
  for (int n = 0; n < NODES; n++) mem_latency[n] = 20;
  bring_up(4, 10, 4096, 0);
  fill_all(16384);
  retx_setup(1500, 15);

  // Post the PUT and the NOPs, holding every ACK from A
  held = net.faults.add_rule(peer_a, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
  first_put = make_put(0, peer_a, 4096, 0, 0);
  list.push_back(first_put);
  repeat (15) list.push_back(make_nop(0));
  post_all(0, list);
  check(first_put.slot == 0, $sformatf("%s: the PUT to A is in slot %0d", label, first_put.slot));
  wait_sent(0, peer_a, psn + 1, 20000);
  start = net.cycle;
  while (held.kept.size() == 0 && net.cycle - start < 20000) hosts[0].cycles(4);
  check(held.kept.size() > 0, $sformatf("%s: A executed PSN %0d and sent its ACK", label, psn));

  // Stall the requester's TX port and wait for three expiries
  mac_tx_ready_pct[0] = 0;
  $display("[%0t] %s: PSN %0d reached A at cycle %0d, ACK held, TX of node 0 stalled", $time,
           label, psn, net.cycle);
  start = net.cycle;
  while (timeouts < 3 && net.cycle - start < 20000) begin
    hosts[0].cycles(16);
    counter_now(0, CNT_TIMEOUTS, timeouts);
  end
  check(timeouts == 3, $sformatf("%s: TIMEOUTS reached 3 (%0d)", label, timeouts));

  // Release A's ACK and let the ring drain
  $display("[%0t] %s: TIMEOUTS %0d at cycle %0d, %0d ACK frames of A released", $time, label,
           timeouts, net.cycle, held.kept.size());
  net.faults.clear_rules();
  foreach (held.kept[i]) begin
    held.kept[i].switched = 1;
    net.rx_queue[0].push_back(held.kept[i]);
  end
  hosts[0].wait_done(20000, label);
  start = net.cycle;
  while (head[15:0] != 16 && net.cycle - start < 20000) begin
    hosts[0].read_reg(REG_SQ_HEAD, head);
    if (head[15:0] != 16) hosts[0].cycles(16);
  end
  check(head[15:0] == 16, $sformatf("%s: SQ_HEAD reached 16 (%0d)", label, head[15:0]));

  // Reuse slot 0 for a PUT to B, then run the port
  second_put = make_put(0, peer_b, 200, 8192, 8192);
  if (reuse) begin
    hosts[0].post(second_put);
    hosts[0].doorbell();
    check(second_put.slot == 0, $sformatf(
          "%s: the PUT to B is in slot %0d", label, second_put.slot));
  end
  $display("[%0t] %s: ring drained at cycle %0d%s", $time, label, net.cycle,
           reuse ? ", PUT to B posted in slot 0" : "");
  hosts[0].cycles(600);
  mac_tx_ready_pct[0] = 100;
  finish_episode(label, 40000);

  // Every frame to A at the PSN carries the 4 KB PUT, and B's PUT reaches B once
  request_copies(0, peer_a, psn, copies);
  foreach (copies[i]) check_put_copy(label, i, copies[i], first_put);
  foreach (review_rx[peer_a][i])
  if (review_rx[peer_a][i].b.size() >= 64 && review_rx[peer_a][i].b[44] == 0 &&
      is_request(review_rx[peer_a][i], peer_a) && review_rx[peer_a][i].field(48, 3) == psn)
    a_copies++;
  $display("[%0t] %s: PSN %0d left %0d times, %0d copies reached A", $time, label, psn,
           copies.size(), a_copies);
  check(frames_with_raddr(1, 0, peer_a, second_put.raddr) == 0, $sformatf(
        "%s: no frame to A carries the PUT to B", label));
  check(frames_with_raddr(1, 0, peer_b, second_put.raddr) == reuse &&
            frames_with_raddr(0, peer_b, peer_b, second_put.raddr) == reuse, $sformatf(
        "%s: the PUT to B left %0d times and reached B %0d times", label,
        frames_with_raddr(1, 0, peer_b, second_put.raddr),
        frames_with_raddr(0, peer_b, peer_b, second_put.raddr)));
  counter_expect[0][CNT_TIMEOUTS] = 3;
  counter_expect[peer_a][CNT_RX_DUP_REQ] = a_copies - 1;
  check_counters(label);
endtask

// PUTs and GETs both ways in batches of up to 15 requests, each batch one frame, with 1% of
// the frames lost each way. A 64-block ring reuses its slots every few batches.
task automatic test_retx_retired_loss();
  int rounds;
  int batches;
  int rto;
  int hold;
  int jitter;
  int tx_ready;
  int pause;
  int most_records = 0;
  int full_get_frames = 0;
  string name = "retx_retired_loss";
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 1;
  if (!$value$plusargs("BATCHES=%d", batches)) batches = 80;
  if (!$value$plusargs("RTO=%d", rto)) rto = 1500;
  if (!$value$plusargs("HOLD=%d", hold)) hold = 30;
  if (!$value$plusargs("JITTER=%d", jitter)) jitter = 300;
  if (!$value$plusargs("TX_READY=%d", tx_ready)) tx_ready = 100;
  if (!$value$plusargs("PAUSE=%d", pause)) pause = 4500;
  bring_up(6, 10, 4096, hold);
  fill_all(FAULT_WINDOW);
  clear_fault_counts();
  fault_monitor_on = 1;
  for (int n = 0; n < NODES; n++) begin
    hosts[n].write_reg(REG_RTO, rto);
    hosts[n].write_reg(REG_RETRY_LIMIT, 15);
    mem_jitter[n] = jitter;
    mac_tx_ready_pct[n] = tx_ready;
    for (int d = 0; d < NODES; d++) net.reanswers[n][d] = 1;
  end
  review_start();
  clear_all_counters();
  net.faults.set_pair(0, 1, 10, 0, 0, 0);
  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("%s round %0d", name, r);
    $display("[%0t] %s: %0d batches from each node", $time, label, batches);
    start_round();
    retired_pauses_on = 1;
    fork
      pause_tx_randomly(tx_ready, pause);
    join_none
    fork
      post_retired_batches(0, batches, 50, 0, 150);
      post_retired_batches(1, batches, 50, 0, 150);
    join
    retired_pauses_on = 0;
    finish_episode(label, 200000);
    check_round(label);
  end
  wait_switch_quiet();
  print_faults();

  // Show that frames of many records with GETs were lost and sent again
  for (int n = 0; n < NODES; n++)
  foreach (review_tx[n][i]) begin
    frame f = review_tx[n][i];
    if (!is_request(f, 1 - n)) continue;
    if (f.b[62] > most_records) most_records = f.b[62];
    if (f.b[62] >= 8 && request_has_get(f)) full_get_frames++;
  end
  $display("[%0t] %s: largest REQ frame %0d records, %0d frames of 8 or more with GETs, %0d and %0d frames sent again, %0d TX pauses",
           $time, name, most_records, full_get_frames, net.retx_frames[0], net.retx_frames[1],
           retired_pauses);
  check(net.faults.dropped[0][1] + net.faults.dropped[1][0] > 0 &&
            net.retx_frames[0] + net.retx_frames[1] > 0, $sformatf(
        "%s: frames were dropped (%0d and %0d) and sent again", name, net.faults.dropped[0][1],
        net.faults.dropped[1][0]));
  check(most_records >= 8 && full_get_frames > 0, $sformatf(
        "%s: frames carried up to %0d records, %0d of 8 or more with GETs", name, most_records,
        full_get_frames));
  check_fault_counters(name, 1);
endtask

task automatic run_retx_retired_test(string name, output bit found);
  found = 1;
  case (name)
    "retx_retired_slot": test_retx_retired_slot();
    "retx_retired_held": test_retx_retired_slot(0);
    "retx_retired_loss": test_retx_retired_loss();
    default: found = 0;
  endcase
endtask
