// Second-review and receive-window tests

bit review_sniff;
frame review_tx[NODES][$];
frame review_rx[NODES][$];
int review_aw[NODES][longint unsigned];

// PSNs already copied by the late-duplicate injector. The set is kept out of the task, because
// a forked process cannot write an associative array it shares with its parent in Verilator.
bit review_copied[int];

// Rebuild the frames at every stream and count AW bursts per memory line
function automatic void review_beat(ref frame current, input int node, input bit [511:0] data,
                                    input bit [63:0] keep, input bit last, input bit transmit);
  int count = 0;
  int base;
  for (int i = 0; i < 64; i++) if (keep[i]) count++;
  if (current == null) begin
    current = new();
    current.src_node = node;
    current.t_first = net.cycle;
  end
  base = current.b.size();
  current.b = new[base + count] (current.b);
  for (int i = 0; i < count; i++) current.b[base+i] = data[i*8+:8];
  if (last) begin
    current.t_last = net.cycle;
    if (current.b.size() >= 64) current.src_node = current.b[44];
    if (transmit) review_tx[node].push_back(current);
    else review_rx[node].push_back(current);
    current = null;
  end
endfunction

for (genvar n = 0; n < NODES; n++) begin : g_review
  frame tx_current;
  frame rx_current;

  always @(negedge clk) begin
    if (g_node[n].rst) begin
      tx_current = null;
      rx_current = null;
    end else if (review_sniff) begin
      if (g_node[n].tx_tvalid && g_node[n].tx_tready)
        review_beat(tx_current, n, g_node[n].tx_tdata, g_node[n].tx_tkeep, g_node[n].tx_tlast, 1);
      if (g_node[n].rx_tvalid && g_node[n].rx_tready)
        review_beat(rx_current, n, g_node[n].rx_tdata, g_node[n].rx_tkeep, g_node[n].rx_tlast, 0);
      if (g_node[n].m_axi_awvalid && g_node[n].m_axi_awready)
        for (int i = 0; i <= g_node[n].m_axi_awlen; i++) begin
          automatic longint unsigned line = (g_node[n].m_axi_awaddr >> 6) + i;
          if (review_aw[n].exists(line)) review_aw[n][line]++;
          else review_aw[n][line] = 1;
        end
    end
  end
end

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------
function automatic void review_start();
  for (int n = 0; n < NODES; n++) begin
    review_tx[n].delete();
    review_rx[n].delete();
    review_aw[n].delete();
  end
  review_sniff = 1;
endfunction

function automatic bit is_request(frame f, int dst);
  return f.b.size() >= 64 && f.frame_type() == FT_REQ && f.b[45] == dst;
endfunction

// List the RADDR of every record in a frame
function automatic void frame_raddrs(frame f, ref longint unsigned raddrs[$]);
  int offset = 64;
  for (int r = 0; r < f.b[62] && offset + 16 <= f.b.size(); r++) begin
    int op = f.b[offset] >> 4;
    int length = (f.field(offset, 2) & 12'hFFF) + 1;
    bit has_data = (f.frame_type() == FT_REQ && op == OP_PUT) ||
        (f.frame_type() == FT_RESP && op == OP_GET);
    raddrs.push_back(f.field64(offset + 8));
    offset += 16 + (has_data ? round16(length) : 0);
  end
endfunction

function automatic bit frame_touches(frame f, longint unsigned low, longint unsigned high);
  longint unsigned raddrs[$];
  frame_raddrs(f, raddrs);
  foreach (raddrs[i]) if (raddrs[i] >= low && raddrs[i] < high) return 1;
  return 0;
endfunction

// Count REQ frames and records from one node to another, from a queue index on
function automatic void count_requests(int src, int dst, int first, output int frames,
                                       output int records);
  frames  = 0;
  records = 0;
  for (int i = first; i < review_tx[src].size(); i++)
  if (is_request(review_tx[src][i], dst)) begin
    frames++;
    records += review_tx[src][i].b[62];
  end
endfunction

function automatic int lines_written(int node, longint unsigned low, longint unsigned high);
  int count = 0;
  foreach (review_aw[node][line])
  if (line * 64 + 64 > low && line * 64 < high) count += review_aw[node][line];
  return count;
endfunction

// Wait until a node has sent nothing for a number of cycles
task automatic wait_tx_quiet(int node, int gap, int limit = 200000);
  longint unsigned start = net.cycle;
  int last_size;
  do begin
    last_size = review_tx[node].size();
    hosts[node].cycles(gap);
  end while (review_tx[node].size() != last_size && net.cycle - start < limit);
endtask

// Widest PSN span a requester opened, against the ACK PSNs it had received
function automatic int widest_span(int requester, int responder);
  int ack = 0;
  int widest = 0;
  int j = 0;
  foreach (review_tx[requester][i]) begin
    frame f = review_tx[requester][i];
    int span;
    if (!is_request(f, responder)) continue;
    while (j < review_rx[requester].size() && review_rx[requester][j].t_last < f.t_first) begin
      frame a = review_rx[requester][j++];
      if (a.b.size() >= 64 && a.b[44] == responder && psn_diff(a.field(51, 3), ack) < 24'h80_0000)
        ack = a.field(51, 3);
    end
    span = psn_diff(f.field(48, 3), ack) + 1;
    if (span > widest) widest = span;
  end
  return widest;
endfunction

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// A fenced PUT to peer 2 waits for the ACK of an earlier PUT to peer 1
task automatic test_fence_two_peers();
  check(NODES >= 3, "fence_two_peers runs with at least three engines");
  if (NODES < 3) return;
  bring_up();
  fill_all();
  review_start();
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    wqe late;
    int first = review_tx[0].size();
    int frames_a, records_a, frames_b, records_b;
    longint unsigned released, waited;
    string label = $sformatf("fence_two_peers mode %0d", mode);

    // Stall peer 1's ACKs at the switch, or stall the requester's RX port
    $display("[%0t] %s: %s", $time, label, mode == 0 ? "ACKs held at the switch" :
                 "requester RX port stalled");
    if (mode == 0) net.hold_pair[1][0] = 1;
    else mac_rx_gate[0] = 1;
    list.push_back(make_put(0, 1, 4096, 0, 0));
    list.push_back(make_put(0, 1, 64, 8192, 4096));
    list.push_back(make_put(0, 2, 2048, 0, 8192, 0, 1));
    list.push_back(make_put(0, 2, 64, 4096, 12000));
    late = make_put(0, 1, 100, 12000, 12500);
    list.push_back(late);
    post_all(0, list);

    // Wait for the first epoch on the wire, then give the fence time to break
    waited = net.cycle;
    do begin
      hosts[0].cycles(16);
      count_requests(0, 1, first, frames_a, records_a);
    end while (records_a < 2 && net.cycle - waited < 20000);
    hosts[0].cycles(4000);
    count_requests(0, 1, first, frames_a, records_a);
    count_requests(0, 2, first, frames_b, records_b);
    $display("[%0t] %s: %0d records to peer 1 and %0d to peer 2 before the ACK", $time, label,
             records_a, records_b);
    check(records_a == 2, $sformatf(
          "%s: only the first epoch went to peer 1 before its ACK (%0d records)", label, records_a));
    check(frames_b == 0, $sformatf(
          "%s: no fenced frame to peer 2 before peer 1's ACK (%0d frames)", label, frames_b));
    check(hosts[0].cq_count == hosts[0].posted.size() - list.size(), {
          label, ": no CQE before the ACK"});

    // Release the ACKs and check that the fenced epoch follows
    released = net.cycle;
    if (mode == 0) net.release_held(1, 0);
    else mac_rx_gate[0] = 0;
    finish_episode(label);
    count_requests(0, 2, first, frames_b, records_b);
    check(records_b == 2, $sformatf("%s: both fenced PUTs reached peer 2 (%0d)", label, records_b));
    for (int i = first; i < review_tx[0].size(); i++) begin
      frame f = review_tx[0][i];
      if (is_request(f, 2) || (is_request(f, 1) && frame_touches(f, late.raddr, late.raddr + 1)))
        check(f.t_first > released, $sformatf(
              "%s: fenced REQ psn %0d to node %0d left at cycle %0d, ACK released at %0d",
              label,
              f.field(
                  48, 3
              ),
              f.b[45],
              f.t_first,
              released
              ));
    end
  end
  check(net.fence_violations == 0, "no fence violation");
  check_counters("fence_two_peers");
endtask

// Single-record frames to one peer while its answers cannot reach the requester
task automatic test_psn_span();
  int count;
  if (!$value$plusargs("SPAN_PUTS=%d", count)) count = 300;
  bring_up(10, 10, 64, 0);
  fill_all(32768);
  review_start();
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    int first = review_tx[0].size();
    int frames, records, widest;
    int done_before = hosts[0].cq_count;
    string label = $sformatf("psn_span mode %0d", mode);

    // Hold the ACKs, or back-pressure the responder's RX port
    $display("[%0t] %s: %0d PUTs with %s", $time, label, count, mode == 0 ?
                 "ACKs held at the switch" : "the responder's RX port stalled");
    if (mode == 0) net.hold_pair[1][0] = 1;
    else mac_rx_gate[1] = 1;
    for (int i = 0; i < count; i++) list.push_back(make_put(0, 1, 64, 64 * i, 64 * (i % 256)));
    post_all(0, list);
    wait_tx_quiet(0, 3000);

    count_requests(0, 1, first, frames, records);
    $display("[%0t] %s: %0d frames sent while nothing was acknowledged, last PSN %0d", $time,
             label, frames, review_tx[0][review_tx[0].size()-1].field(48, 3));
    check(frames <= 256, $sformatf(
          "%s: at most 256 frames from the oldest unacknowledged PSN (%0d sent)", label, frames));
    check(frames == records, $sformatf(
          "%s: one record a frame (%0d frames, %0d records)", label, frames, records));
    check(hosts[0].cq_count == done_before, {label, ": no CQE before an ACK"});

    // Release and complete every PUT
    if (mode == 0) net.release_held(1, 0);
    else mac_rx_gate[1] = 0;
    finish_episode(label);
    widest = widest_span(0, 1);
    $display("[%0t] %s: widest PSN span %0d", $time, label, widest);
    check(widest <= 256, $sformatf("%s: PSN span %0d stays within 256", label, widest));
  end
  check_counters("psn_span");
endtask

// GETs both ways with slow responders, then a fence and large PUTs behind it
task automatic test_fence_resp_buffer();
  int gets, puts;
  if (!$value$plusargs("GETS=%d", gets)) gets = 12;
  if (!$value$plusargs("PUTS=%d", puts)) puts = 40;
  bring_up();
  fill_all(65536);
  for (int round = 0; round < 2; round++) begin
    string label = $sformatf("fence_resp_buffer round %0d", round);
    for (int n = 0; n < NODES; n++) mem_latency[n] = 1500 + 500 * round;
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      int d = (n + 1) % NODES;
      for (int i = 0; i < gets; i++) list.push_back(make_get(n, d, 4096, 4096 * i, 4096 * i));
      for (int i = 0; i < puts; i++)
      list.push_back(make_put(n, d, 4096, 32768 + 4096 * (i % 8), 4096 * (i % 16), 0, i == 0));
      post_all(n, list);
    end
    $display("[%0t] %s: %0d GETs, a fence and %0d PUTs of 4096 bytes each way", $time, label,
             gets, puts);
    finish_episode(label, 500000);
  end
  for (int n = 0; n < NODES; n++) mem_latency[n] = 115;
  check(net.fence_violations == 0, "no fence violation");
  check_counters("fence_resp_buffer");
endtask

// Frames of the old session left in TX never leave with the new epoch
task automatic test_old_session_tx();
  longint unsigned old_low = target_base(0) + 16384;
  longint unsigned old_high = target_base(0) + 32768;
  bring_up();
  fill_all(32768);
  review_start();
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    byte unsigned original[];
    int first = review_tx[0].size();
    int old_epoch = 1 + mode;
    int new_epoch = 2 + mode;
    int held, stale_frames, first_psn;
    longint unsigned down_cycle;
    string label = $sformatf("old_session_tx mode %0d", mode);

    original = new[old_high - old_low];
    foreach (original[i]) original[i] = memories[1].read_byte(old_low + i);
    void'(lines_written(1, old_low, old_high));

    // Form frames to peer 1 and keep them in TX
    if (mode == 0) begin
      $display("[%0t] %s: fenced PUTs wait behind an unacknowledged PUT", $time, label);
      net.hold_pair[1][0] = 1;
      list.push_back(make_put(0, 1, 64, 0, 0));
      for (int i = 0; i < 8; i++)
      list.push_back(make_put(0, 1, 2048, 16384 + 2048 * i, 2048 * i, 0, i == 0));
    end else begin
      $display("[%0t] %s: PUTs wait at a stalled TX port", $time, label);
      mac_tx_ready_pct[0] = 0;
      for (int i = 0; i < 8; i++) list.push_back(make_put(0, 1, 2048, 16384 + 2048 * i, 2048 * i));
    end
    post_all(0, list);
    hosts[0].cycles(4000);
    foreach (list[i]) begin
      list[i].allowed.delete();
      list[i].allowed.push_back(ST_PEER_DOWN);
    end

    // Take the peer DOWN on the requester
    down_cycle = net.cycle;
    hosts[0].write_peer(1, PEER_DOWN, old_epoch);
    hosts[0].wait_done(100000, {label, " DOWN"});

    // Reopen both ends with a new epoch
    hosts[1].write_peer(0, PEER_DOWN, old_epoch);
    hosts[1].write_reg(REG_PEERS, PEER_UP | (new_epoch << 8));
    hosts[1].wait_peer(0, PEER_UP, new_epoch);
    hosts[0].write_reg(REG_PEERS + 16, PEER_UP | (new_epoch << 8));
    if (mode == 1) mac_tx_ready_pct[0] = 100;
    hosts[0].wait_peer(1, PEER_UP, new_epoch);
    held = 0;
    foreach (net.held[i]) held++;
    net.release_held(1, 0);
    hosts[0].cycles(2000);

    // New PUTs over other bytes of the same peer
    list.delete();
    for (int i = 0; i < 6; i++) list.push_back(make_put(0, 1, 1024, 2048 * i, 1024 * i));
    post_all(0, list);
    finish_episode(label);

    // Nothing of the old session on the wire after DOWN with the new epoch
    stale_frames = 0;
    first_psn = -1;
    for (int i = first; i < review_tx[0].size(); i++) begin
      frame f = review_tx[0][i];
      if (!is_request(f, 1) || f.t_first < down_cycle) continue;
      if (f.b[46] == new_epoch) begin
        if (first_psn < 0) first_psn = f.field(48, 3);
        check(!frame_touches(f, old_low, old_high), $sformatf(
              "%s: REQ psn %0d of epoch %0d carries an old request", label, f.field(48, 3),
              new_epoch));
      end else stale_frames++;
    end
    $display("[%0t] %s: %0d old-epoch REQ frames after DOWN, %0d ACKs held, new session from PSN %0d",
             $time, label, stale_frames, held, first_psn);
    check(first_psn == net.open_psn, $sformatf("%s: the new session starts at PSN %0d (%0d)", label,
                                               net.open_psn, first_psn));
    check(mode == 1 || stale_frames == 0, $sformatf(
          "%s: no held frame left after DOWN (%0d)", label, stale_frames));
    check(stale_frames <= 1, $sformatf(
          "%s: at most the frame already presented left after DOWN (%0d)", label, stale_frames));
    check(lines_written(1, old_low, old_high) == 0, $sformatf(
          "%s: the old PUTs were never written at the peer", label));
    begin
      int changed = 0;
      foreach (original[i]) if (memories[1].read_byte(old_low + i) != original[i]) changed++;
      check(changed == 0, $sformatf("%s: %0d bytes of the old PUTs changed", label, changed));
    end
    counter_expect[0][CNT_RX_BAD_EPOCH] = held;
    counter_expect[0][CNT_RX_FRAMES] = -1;
    counter_expect[0][CNT_RX_PEER_DOWN] = -1;
    counter_expect[1][CNT_RX_BAD_EPOCH] = stale_frames;
    counter_expect[1][CNT_RX_FRAMES] = -1;
    check_counters(label);
  end
endtask

// Duplicated REQ frames of 32 GETs each, at once and after the original completed
task automatic test_dup_get_credit();
  int copies_made;
  bring_up();
  fill_all();
  review_start();

  // Relax the RESP pairing, because re-answered duplicates put a second RESP of a PSN on the wire
  net.lenient[0][1] = 1;
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    int values[NUM_COUNTERS];
    int scanned = 0;
    string label = $sformatf("dup_get_credit mode %0d", mode);
    bit injecting = (mode == 1);

    // Copy every REQ three times once its first RESP has left, and never copy a re-answer
    copies_made = 0;
    if (mode == 0) net.duplicate_mask[0] = 1 << FT_REQ;
    else begin
      net.duplicate_mask[0] = 0;
      scanned = review_tx[1].size();
      review_copied.delete();
      fork
        while (injecting) begin
          @(posedge clk);
          while (scanned < review_tx[1].size()) begin
            frame r = review_tx[1][scanned++];
            if (r.b.size() < 64 || r.frame_type() != FT_RESP || r.b[45] != 0) continue;
            if (review_copied.exists(r.field(48, 3))) continue;
            review_copied[r.field(48, 3)] = 1;
            foreach (review_tx[0][i])
            if (is_request(review_tx[0][i], 1) && review_tx[0][i].field(48, 3) == r.field(48, 3))
              for (int c = 0; c < 3; c++) begin
                net.rx_queue[1].push_back(review_tx[0][i].copy());
                copies_made++;
              end
          end
        end
      join_none
    end

    $display("[%0t] %s: %s", $time, label, mode == 0 ? "switch duplicates every REQ" :
                 "three late copies of every answered REQ");
    for (int i = 0; i < 128; i++) list.push_back(make_get(0, 1, 128, 128 * i, 128 * i));
    for (int i = 0; i < 32; i++)
    list.push_back(make_get(0, 1, 1 + $urandom_range(2047), $urandom_range(14000),
                            $urandom_range(14000)));
    post_all(0, list);
    finish_episode(label);
    hosts[0].cycles(3000);
    injecting = 0;
    if (mode == 0) copies_made = net.duplicates_made[0];
    net.duplicate_mask[0] = 0;

    hosts[1].read_counters(values);
    $display("[%0t] %s: %0d copies, RX_DUP_REQ %0d, RX_EXECUTING %0d, RX_DUP_NO_SPACE %0d", $time,
             label, copies_made, values[CNT_RX_DUP_REQ], values[CNT_RX_EXECUTING],
             values[CNT_RX_DUP_NO_SPACE]);
    check(copies_made > 0, {label, ": copies were made"});
    check(values[CNT_RX_DUP_REQ] + values[CNT_RX_EXECUTING] <= copies_made &&
              values[CNT_RX_DUP_REQ] + values[CNT_RX_EXECUTING] + values[CNT_RX_DUP_NO_SPACE] >=
              copies_made && values[CNT_RX_DUP_NO_SPACE] <= copies_made, $sformatf(
          "%s: every copy counted as a duplicate", label));
    counter_expect[1][CNT_RX_DUP_REQ] = -1;
    counter_expect[1][CNT_RX_EXECUTING] = -1;
    counter_expect[1][CNT_RX_DUP_NO_SPACE] = -1;
    counter_expect[0][CNT_RX_DUP_RESP] = -1;
    counter_expect[0][CNT_RX_STRAY_RESP] = -1;
    check_counters(label);
  end
  net.lenient[0][1] = 0;
endtask

// A copy of a completed PUT frame arrives late and is answered again
task automatic test_late_dup_put();
  wqe list[$];
  frame copies[$];
  byte unsigned later[longint unsigned];
  int acks_before, done_before;
  bit [31:0] tail;
  bring_up();
  fill_all();
  review_start();
  list.push_back(make_put(0, 1, 1000, 0, 0));
  list.push_back(make_put(0, 1, 200, 4096, 2048));
  list.push_back(make_put(0, 1, 4096, 8192, 4096, 0, 1));
  post_all(0, list);
  finish_episode("late_dup_put first");
  check_counters("late_dup_put first");

  // Overwrite the target bytes as a later writer would
  foreach (list[i])
  for (int b = 0; b < list[i].length; b++) begin
    byte unsigned value = 8'($urandom);
    model.backdoor(1, list[i].raddr + b, value);
    later[list[i].raddr+b] = value;
  end
  foreach (review_tx[0][i]) if (is_request(review_tx[0][i], 1)) copies.push_back(review_tx[0][i]);
  review_aw[1].delete();
  acks_before = net.tx_frames[1][FT_ACK];
  done_before = hosts[0].cq_count;

  // Deliver each completed frame again
  $display("[%0t] late_dup_put: %0d completed frames sent again", $time, copies.size());
  foreach (copies[i]) net.rx_queue[1].push_back(copies[i].copy());
  hosts[0].cycles(3000);
  check(copies.size() > 0, "late_dup_put: frames were copied");
  check(lines_written(1, target_base(0), target_base(0) + WINDOW) == 0,
        "late_dup_put: no write for a completed duplicate");
  begin
    int changed = 0;
    foreach (later[addr]) if (memories[1].read_byte(addr) != later[addr]) changed++;
    check(changed == 0, $sformatf("late_dup_put: %0d bytes written again", changed));
  end
  check(net.tx_frames[1][FT_ACK] > acks_before, "late_dup_put: the duplicates were answered");
  check(hosts[0].cq_count == done_before, "late_dup_put: no CQE for a duplicate");
  hosts[0].read_reg(REG_CQ_TAIL, tail);
  check(tail[15:0] == 16'(done_before), $sformatf("late_dup_put: CQ_TAIL stays at %0d (%0d)",
                                                  done_before, tail[15:0]));
  counter_expect[1][CNT_RX_DUP_REQ] = copies.size();
  check_counters("late_dup_put duplicates");
  void'(model.check_memories(NODES, "late_dup_put duplicates"));

  // Traffic continues over the same bytes
  list.delete();
  for (int i = 0; i < 16; i++) list.push_back(random_request(0, 1, WINDOW, 2048));
  post_all(0, list);
  finish_episode("late_dup_put after");
  check_counters("late_dup_put after");
endtask

// A REQ frame and its copy back to back at the responder's RX port
task automatic test_dup_back_to_back();
  int lengths[8] = '{1, 16, 17, 48, 64, 8, 33, 60};
  int closest = 1 << 30;
  int copies = 0;
  bring_up();
  fill_all();
  review_start();
  net.duplicate_mask[0] = 1 << FT_REQ;
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    string label = $sformatf("dup_back_to_back mode %0d", mode);

    // Stall the responder's memory so that the frames queue in its RX buffer
    $display("[%0t] %s: %s", $time, label, mode == 0 ? "one frame at a time" :
                 "frames queued behind a stalled memory");
    if (mode == 1) mem_ready_pct[1] = 0;
    for (int i = 0; i < 16; i++) begin
      wqe w = make_put(0, 1, lengths[i%8], 256 * (16 * mode + i), 64 * i);
      list.push_back(w);
      hosts[0].post(w);
      hosts[0].doorbell();
      if (mode == 0) hosts[0].wait_done(20000, label);
      else hosts[0].cycles(200);
    end
    mem_ready_pct[1] = 100;
    finish_episode(label);

    // Each PUT line written exactly once
    foreach (list[i]) begin
      int writes = lines_written(1, list[i].raddr, list[i].raddr + list[i].length);
      check(writes == 1, $sformatf(
            "%s: PUT of %0d bytes at %h written %0d times", label, list[i].length, list[i].raddr,
            writes));
    end
  end

  // Gaps between a frame and its copy at the RX port
  for (int i = 1; i < review_rx[1].size(); i++)
  if (review_rx[1][i].b == review_rx[1][i-1].b && review_rx[1][i].frame_type() == FT_REQ) begin
    int gap = int'(review_rx[1][i].t_first - review_rx[1][i-1].t_last) - 1;
    copies++;
    if (gap < closest) closest = gap;
  end
  $display("[%0t] dup_back_to_back: %0d copies, %0d made, closest gap %0d cycles", $time, copies,
           net.duplicates_made[0], closest);
  check(copies == net.duplicates_made[0], "dup_back_to_back: every copy followed its original");
  begin
    bit [31:0] dup_req, executing;
    hosts[1].read_reg(REG_COUNTERS + 4 * CNT_RX_DUP_REQ, dup_req);
    hosts[1].read_reg(REG_COUNTERS + 4 * CNT_RX_EXECUTING, executing);
    $display("[%0t] dup_back_to_back: RX_DUP_REQ %0d, RX_EXECUTING %0d", $time, dup_req, executing);
    check(dup_req + executing == net.duplicates_made[0], $sformatf(
          "dup_back_to_back: %0d + %0d copies counted, %0d made", dup_req, executing,
          net.duplicates_made[0]));
  end
  net.duplicate_mask[0] = 0;
  counter_expect[1][CNT_RX_DUP_REQ] = -1;
  counter_expect[1][CNT_RX_EXECUTING] = -1;
  check_counters("dup_back_to_back");
endtask

// A completed duplicate answered again, then the same receive-window entry one wrap later
task automatic test_late_dup_wrap();
  wqe list[$];
  frame copy;
  int first;
  int early = 0;
  bring_up(10, 10, 64, 0);
  fill_all(32768);
  review_start();

  // Complete PSN 0 and deliver it again
  list.push_back(make_put(0, 1, 64, 0, 0));
  post_all(0, list);
  finish_episode("late_dup_wrap PSN 0");
  foreach (review_tx[0][i]) if (is_request(review_tx[0][i], 1)) copy = review_tx[0][i];
  if (!$test$plusargs("NO_COPY")) net.rx_queue[1].push_back(copy.copy());
  hosts[0].cycles(2000);

  // Complete PSNs 1 to 255
  list.delete();
  for (int i = 1; i < 256; i++) list.push_back(make_put(0, 1, 64, 64 * i, 64 * (i % 256)));
  post_all(0, list);
  finish_episode("late_dup_wrap PSNs 1 to 255", 60000);

  // Send PSN 256 while the responder's B responses are held
  $display("[%0t] late_dup_wrap: PSN 256 with B responses held", $time);
  mem_hold_b[1] = 1;
  first = review_tx[1].size();
  list.delete();
  list.push_back(make_put(0, 1, 64, 20000, 0));
  post_all(0, list);
  hosts[0].cycles(4000);
  for (int i = first; i < review_tx[1].size(); i++) begin
    frame f = review_tx[1][i];
    if (f.b.size() >= 64 && f.b[45] == 0 && psn_diff(f.field(51, 3), net.open_psn + 256) >= 1 &&
        psn_diff(f.field(51, 3), net.open_psn + 256) < 24'h80_0000)
      early++;
  end
  check(early == 0, $sformatf(
        "late_dup_wrap: %0d frames acknowledge PSN 256 before its write has a B response", early));
  check(hosts[0].cq_count == hosts[0].posted.size() - 1,
        "late_dup_wrap: no CQE for PSN 256 before its write completes");
  mem_hold_b[1] = 0;
  finish_episode("late_dup_wrap PSN 256");
  counter_expect[1][CNT_RX_DUP_REQ] = $test$plusargs("NO_COPY") ? 0 : 1;
  check_counters("late_dup_wrap");
endtask

//----------------------------------------------------------------------------
// Third-review cases
//----------------------------------------------------------------------------

// DR21: an atomic that fails validation at the ring head never opens the 32-atomic gate
task automatic test_review_invalid_atomic();
  int peer_a = 1;
  int peer_b = 2;
  wqe list[$];
  wqe blocker[$];
  wqe first_at_a, last_at_a;
  atomic_word word;
  int sent_before, sent, waited;
  longint unsigned released, start;
  check(NODES >= 3, "review_invalid_atomic runs with at least three engines");
  if (NODES < 3) return;
  atomic_bring_up();
  review_start();

  // An earlier frame from B to A whose write keeps its B response
  mem_hold_b[peer_a] = 1;
  blocker.push_back(make_put(peer_b, peer_a, 256, 0, 0));
  post_all(peer_b, blocker);
  start = net.cycle;
  waited = 0;
  while (waited == 0 && net.cycle - start < 20000) begin
    hosts[0].cycles(16);
    foreach (review_rx[peer_a][i]) if (is_request(review_rx[peer_a][i], peer_a)) waited = 1;
  end
  check(waited == 1, "review_invalid_atomic: the blocking frame reached peer A");

  // Slot 0 unaligned, slots 1 and 33 to A, slots 2 to 32 to B, each on a word of its own
  list.push_back(make_fadd(0, peer_a, atomic_addr(0) + 4, 1));
  word = add_word(peer_a, ATOMIC_BASE + 64'h1000, {$urandom, $urandom});
  first_at_a = expect_result(make_fadd(0, peer_a, word.addr, 7), word.start_value);
  list.push_back(first_at_a);
  for (int i = 2; i <= 32; i++) begin
    word = add_word(peer_b, atomic_addr(i), {$urandom, $urandom});
    list.push_back(expect_result(make_fadd(0, peer_b, word.addr, 64'(i)), word.start_value));
  end
  word = add_word(peer_a, ATOMIC_BASE + 64'h2000, {$urandom, $urandom});
  last_at_a = expect_result(make_fadd(0, peer_a, word.addr, 9), word.start_value);
  list.push_back(last_at_a);
  sent_before = net.atomic_sent[0];
  $display("[%0t] review_invalid_atomic: a BAD_ALIGN FADD, then 33 FADDs with A's B responses held",
           $time);
  post_all(0, list);

  // 32 atomics leave and the 33rd waits, although slot 0 has its CQE
  start = net.cycle;
  while (net.atomic_sent[0] - sent_before < 32 && net.cycle - start < 30000) hosts[0].cycles(64);
  hosts[0].cycles(20000);
  sent = net.atomic_sent[0] - sent_before;
  check(sent == ATOMIC_LIMIT, $sformatf(
        "review_invalid_atomic: %0d FADDs left, limit %0d", sent, ATOMIC_LIMIT));
  check(list[0].done && list[0].status_seen == ST_BAD_ALIGN && hosts[0].cq_count == 1, $sformatf(
        "review_invalid_atomic: only slot 0 has its CQE, BAD_ALIGN (%0d CQEs)", hosts[0].cq_count));
  foreach (review_tx[0][i])
  check(!(is_request(review_tx[0][i], peer_a) && frame_touches(
      review_tx[0][i], last_at_a.raddr, last_at_a.raddr + 8
  )), $sformatf(
        "review_invalid_atomic: slot %0d left at cycle %0d with 32 atomics uncommitted",
        last_at_a.slot,
        review_tx[0][i].t_first
        ));

  // Release A's B responses: every result is the word's start value
  released = net.cycle;
  mem_hold_b[peer_a] = 0;
  finish_atomic_episode("review_invalid_atomic");
  foreach (review_tx[0][i])
  if (is_request(review_tx[0][i], peer_a) && frame_touches(
          review_tx[0][i], last_at_a.raddr, last_at_a.raddr + 8
      ))
    check(review_tx[0][i].t_first > released, $sformatf(
          "review_invalid_atomic: slot %0d left at cycle %0d, after the release at %0d",
          last_at_a.slot,
          review_tx[0][i].t_first,
          released
          ));
  check(first_at_a.result_wire_seen && last_at_a.result_wire_seen,
        "review_invalid_atomic: both FADDs at A were answered");
  check_counters("review_invalid_atomic");
endtask

// DR22: ACK requests that arrive as the MAC takes the last beat of a full-size REQ frame
int dr22_beats;
int dr22_total;
int dr22_type;
bit dr22_last_stalled;
bit dr22_on;
bit dr22_pending;
bit dr22_exact;
longint unsigned dr22_hit_cycle;
int dr22_stalls;
int dr22_hits;
int dr22_exact_hits;
int dr22_late;
int dr22_worst;

always @(negedge clk) begin
  if (g_node[0].rst || !dr22_on) begin
    dr22_beats = 0;
    dr22_last_stalled = 0;
    dr22_pending = 0;
  end else begin
    bit last_taken;

    // A request in the cycle the last beat of an 81-beat REQ frame is taken
    last_taken = g_node[0].tx_tvalid && g_node[0].tx_tready && g_node[0].tx_tlast;
    if (dr22_pending && g_node[0].tx_tvalid && g_node[0].tx_tready && dr22_beats == 0) begin
      int count;
      int frame_type;
      count = int'(net.cycle - dr22_hit_cycle) - dr22_stalls;
      frame_type = int'(g_node[0].tx_tdata[42*8+:4]);
      if (count > dr22_worst) dr22_worst = count;
      if (frame_type != FT_ACK || count > 1 + ACK_LATENCY) begin
        dr22_late++;
        check(0, $sformatf(
              "review_ack_boundary: ACK request at cycle %0d%s met frame type %0d after %0d cycles, bound %0d",
              dr22_hit_cycle,
              dr22_exact ? " (last beat held one cycle)" : "",
              frame_type,
              count,
              1 + ACK_LATENCY
              ));
      end
      dr22_pending = 0;
    end
    if (dr22_pending && g_node[0].tx_tvalid && !g_node[0].tx_tready) dr22_stalls++;
    if (!dr22_pending && mon_ack_valid[0] && last_taken && dr22_type == FT_REQ &&
        dr22_total == 81 && dr22_beats == 80) begin
      dr22_pending = 1;
      dr22_exact = dr22_last_stalled;
      dr22_hit_cycle = net.cycle;
      dr22_stalls = 0;
      dr22_hits++;
      if (dr22_last_stalled) dr22_exact_hits++;
    end

    // Beats of the frame in progress
    dr22_last_stalled = g_node[0].tx_tvalid && !g_node[0].tx_tready && g_node[0].tx_tlast &&
        dr22_total == 81 && dr22_beats == 80;
    if (g_node[0].tx_tvalid && g_node[0].tx_tready) begin
      if (dr22_beats == 0) begin
        dr22_type = int'(g_node[0].tx_tdata[42*8+:4]);
        dr22_total = (int'({g_node[0].tx_tdata[16*8+:8], g_node[0].tx_tdata[17*8+:8]}) + 14 + 63) / 64;
      end
      dr22_beats = last_taken ? 0 : dr22_beats + 1;
    end
  end
end

task automatic test_review_ack_boundary();
  int rounds, wanted;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 16;
  if (!$value$plusargs("BOUNDARY_HITS=%d", wanted)) wanted = 4;
  fault_bring_up();
  ack_measure_on = 1;

  // Node 0 packs 64 PUTs of 64 bytes into 81-beat frames, node 1 sends one PUT a frame
  hosts[0].write_reg(REG_HOLD, 4000);
  hosts[1].set_mtu(64);
  hosts[1].write_reg(REG_HOLD, 0);
  dr22_on = 1;
  for (int r = 0; r < rounds && dr22_exact_hits < wanted; r++) begin
    string label = $sformatf("review_ack_boundary round %0d", r);
    start_round();
    for (int i = 0; i < 1024; i++) begin
      wqe w = make_put(0, 1, 64, 64 * i, 64 * (i % 2048));
      hosts[0].post(w);
      track(w);
    end
    hosts[0].doorbell();
    for (int i = 0; i < 240; i++) begin
      wqe w = make_put(1, 0, 64, 64 * i, 64 * i);
      hosts[1].post(w);
      track(w);
      hosts[1].doorbell();
      hosts[1].cycles($urandom_range(12));
    end
    finish_episode(label, 400000);
    check_round(label);
    $display("[%0t] %s: %0d requests at the last beat of a full-size REQ frame, %0d after a held last beat",
             $time, label, dr22_hits, dr22_exact_hits);
  end
  dr22_on = 0;
  ack_measure_on = 0;
  $display("[%0t] review_ack_boundary: %0d requests at the boundary, %0d after a held last beat, worst wait %0d cycles, %0d late",
           $time, dr22_hits, dr22_exact_hits, dr22_worst, dr22_late);
  check(dr22_exact_hits >= wanted, $sformatf(
        "review_ack_boundary: %0d requests arrived as a held last beat was taken (wanted %0d)",
        dr22_exact_hits, wanted));
  check(ack_over_bound[0] == 0 && ack_open[0].size() == 0, $sformatf(
        "review_ack_boundary: node 0 ACK waits within the bound (%0d over, %0d never carried)",
        ack_over_bound[0], ack_open[0].size()));
  check_fault_counters("review_ack_boundary", 1);
endtask

// DR24: two pushes into an empty RAM-form FIFO, the consumer always ready
`ifndef MR_GATE_LEVEL
localparam int DR24_WIDTH = 40;
logic dr24_rst = 1'b1;
logic dr24_s_valid = 1'b0;
logic [DR24_WIDTH-1:0] dr24_s_data = '0;
logic dr24_m_ready = 1'b1;
wire dr24_s_ready;
wire dr24_m_valid;
wire [DR24_WIDTH-1:0] dr24_m_data;
wire [4:0] dr24_count;
bit dr24_on;
logic [DR24_WIDTH-1:0] dr24_model[$];
int dr24_gaps;
int dr24_pops;

mr_fifo #(
    .WIDTH(DR24_WIDTH),
    .DEPTH(16),
    .ADDR_W(4),
    .FLOP_MAX_BITS(64)
) u_dr24_fifo (
    .clk(clk),
    .rst(dr24_rst),
    .s_valid(dr24_s_valid),
    .s_ready(dr24_s_ready),
    .s_data(dr24_s_data),
    .m_valid(dr24_m_valid),
    .m_ready(dr24_m_ready),
    .m_data(dr24_m_data),
    .count(dr24_count)
);

// Compare each cycle with a queue: valid whenever a word is held, words in order
always @(posedge clk) begin
  if (dr24_on && !dr24_rst) begin
    if ((dr24_model.size() != 0) != dr24_m_valid) begin
      dr24_gaps++;
      check(0, $sformatf("review_fifo_bypass: cycle %0d holds %0d words with m_valid %b",
                         net.cycle, dr24_model.size(), dr24_m_valid));
    end
    check(dr24_count == dr24_model.size(), $sformatf(
          "review_fifo_bypass: count %0d, %0d words pushed and not popped", dr24_count,
          dr24_model.size()));
    if (dr24_m_valid && dr24_m_ready) begin
      check(dr24_model.size() > 0 && dr24_m_data == dr24_model[0], $sformatf(
            "review_fifo_bypass: popped %h in order", dr24_m_data));
      if (dr24_model.size() > 0) void'(dr24_model.pop_front());
      dr24_pops++;
    end
    if (dr24_s_valid && dr24_s_ready) dr24_model.push_back(dr24_s_data);
  end
end

task automatic test_review_fifo_bypass();
  @(negedge clk);
  dr24_rst = 1'b1;
  repeat (4) @(negedge clk);
  dr24_rst = 1'b0;
  dr24_on  = 1;

  // Bursts of one to six pushes into an empty FIFO, with gaps between the pushes
  for (int burst = 1; burst <= 6; burst++)
  for (int gap = 0; gap <= 3; gap++)
  for (int ready_pattern = 0; ready_pattern < 3; ready_pattern++) begin
    for (int i = 0; i < burst; i++) begin
      dr24_s_valid = 1'b1;
      dr24_s_data  = {8'(burst), 8'(gap), 8'(ready_pattern), 16'($urandom)};
      dr24_m_ready = (ready_pattern == 0) || (ready_pattern == 1 && i % 2 == 0) ||
          (ready_pattern == 2 && $urandom_range(1));
      @(negedge clk);
      dr24_s_valid = 1'b0;
      for (int g = 0; g < gap; g++) @(negedge clk);
    end
    dr24_m_ready = 1'b1;
    while (dr24_model.size() != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  end

  // Random pushes and pops, so that the RAM holds words while more arrive
  for (int i = 0; i < 4000; i++) begin
    dr24_s_valid = $urandom_range(2) != 0;
    dr24_s_data  = {$urandom, 8'(i)};
    dr24_m_ready = $urandom_range(3) != 0;
    @(negedge clk);
  end
  dr24_s_valid = 1'b0;
  dr24_m_ready = 1'b1;
  repeat (40) @(negedge clk);
  dr24_on = 0;
  $display("[%0t] review_fifo_bypass: %0d words popped, %0d cycles with a word held and m_valid low",
           $time, dr24_pops, dr24_gaps);
  check(dr24_model.size() == 0, "review_fifo_bypass: every word came out");
  check(dr24_pops > 2000, $sformatf("review_fifo_bypass: %0d words passed", dr24_pops));
endtask
`else
task automatic test_review_fifo_bypass();
  check(0, "review_fifo_bypass runs on the RTL only");
endtask
`endif

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "review_invalid_atomic": test_review_invalid_atomic();
    "review_ack_boundary": test_review_ack_boundary();
    "review_fifo_bypass": test_review_fifo_bypass();
    default: found = 0;
  endcase
endtask
