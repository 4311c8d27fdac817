// Retransmission stress, included in tb_top

localparam int STRESS_SPAN = 16384;
localparam longint unsigned STRESS_SOURCE_FIRST = 64'h10_0000;
localparam longint unsigned STRESS_LANDING_FIRST = 64'h80_0000;
localparam int STRESS_WORDS = 9;

// One posted request that a REQ frame must carry, and its index in ring order
class stress_request;
  wqe w;
  int index;
  byte unsigned payload[];
endclass

// The first sending of one PSN
class stress_sending;
  byte unsigned body[];
  stress_request requests[$];
  longint unsigned first_at;
  int copies;
  int late_copies;
endclass

bit stress_watch;
bit stress_chaos;
stress_request stress_expected[NODES][NUM_PEERS][$];
stress_sending stress_sent[NODES][NUM_PEERS][int];
longint unsigned stress_landed[NODES][int];
int stress_cq_seen[NODES];
int stress_cq_base[NODES];
int stress_post_base[NODES];
byte unsigned stress_bytes[NODES][$];
longint unsigned stress_frame_at[NODES];
longint unsigned stress_copy_at[NODES][$];
int stress_copy_bytes[NODES][$];
stress_request stress_line_owner[NODES][longint unsigned];
longint unsigned stress_source_next[NODES];
stress_request stress_landing_owner[NODES][longint unsigned];
longint unsigned stress_landing_next[NODES];
stress_sending stress_copy_of[NODES][$];
string stress_copy_name[NODES][$];

// Wire statistics and faults seen
int stress_firsts[NODES];
int stress_copies[NODES];
int stress_late_copies[NODES];
int stress_record_errors;
int stress_copy_errors;
int stress_late_errors;
int stress_read_errors;
int stress_reads_owned;
int stress_write_errors;
int stress_writes_owned;
int stress_stalls[NODES];
int stress_long_stalls[NODES];
int stress_holds;
int stress_held_acks;
int stress_held_frames;
int stress_latency_changes;

//----------------------------------------------------------------------------
// Wire and completion monitor
//----------------------------------------------------------------------------
for (genvar n = 0; n < NODES; n++) begin : g_stress_wire
  always @(negedge clk) begin
    if (g_node[n].rst) stress_bytes[n].delete();
    else if (stress_watch && g_node[n].tx_tvalid && g_node[n].tx_tready) begin
      if (stress_bytes[n].size() == 0) stress_frame_at[n] = net.cycle;
      for (int i = 0; i < 64; i++)
      if (g_node[n].tx_tkeep[i]) stress_bytes[n].push_back(g_node[n].tx_tdata[i*8+:8]);
      if (g_node[n].tx_tlast) begin
        stress_frame_left(n, stress_bytes[n], stress_frame_at[n]);
        stress_bytes[n].delete();
      end
    end
  end
end

// Every PUT takes source lines of its own, so a read of one after its CQE can only be a copy
// built for a frame that had retired
for (genvar n = 0; n < NODES; n++) begin : g_stress_reads
  always @(negedge clk) begin
    if (stress_watch && !g_node[n].rst && g_node[n].m_axi_arvalid && g_node[n].m_axi_arready)
      for (int i = 0; i <= g_node[n].m_axi_arlen; i++) begin
        automatic longint unsigned line = (g_node[n].m_axi_araddr >> 6) + i;
        stress_request owner;
        if (!stress_line_owner[n].exists(line)) continue;
        owner = stress_line_owner[n][line];
        stress_reads_owned++;
        if (stress_landed[n].exists(owner.index))
          stress_fail(stress_read_errors, $sformatf(
                      "stress: node %0d reads source line %h at cycle %0d, %0d cycles after the CQE of %s",
                      n,
                      line * 64,
                      net.cycle,
                      net.cycle - stress_landed[n][owner.index],
                      owner.w.describe()
                      ));
      end
  end
end

// Every GET lands in lines of its own, so no write may reach one after the GET's CQE
for (genvar n = 0; n < NODES; n++) begin : g_stress_writes
  always @(negedge clk) begin
    if (stress_watch && !g_node[n].rst && g_node[n].m_axi_awvalid && g_node[n].m_axi_awready)
      for (int i = 0; i <= g_node[n].m_axi_awlen; i++) begin
        automatic longint unsigned line = (g_node[n].m_axi_awaddr >> 6) + i;
        stress_request owner;
        if (!stress_landing_owner[n].exists(line)) continue;
        owner = stress_landing_owner[n][line];
        stress_writes_owned++;
        if (stress_landed[n].exists(owner.index))
          stress_fail(stress_write_errors, $sformatf(
                      "stress: node %0d writes landing line %h at cycle %0d, %0d cycles after the CQE of %s",
                      n,
                      line * 64,
                      net.cycle,
                      net.cycle - stress_landed[n][owner.index],
                      owner.w.describe()
                      ));
      end
  end
end

// Note the cycle at which each CQE reached the ring
always @(negedge clk) begin
  if (stress_watch)
    for (int n = 0; n < NODES; n++)
    while (stress_cq_seen[n] < net.cqe_written[n] - stress_cq_base[n]) begin
      stress_landed[n][stress_cq_seen[n]] = net.cycle;
      stress_cq_seen[n]++;
    end
end

function automatic int stress_field(byte unsigned bytes[$], int offset, int count);
  int value = 0;
  for (int i = 0; i < count; i++) value = (value << 8) | bytes[offset+i];
  return value;
endfunction

function automatic longint unsigned stress_field64(byte unsigned bytes[$], int offset);
  longint unsigned value = 0;
  for (int i = 0; i < 8; i++) value = (value << 8) | bytes[offset+i];
  return value;
endfunction

// Report the first few faults of one kind in full
function automatic void stress_fail(ref int count, input string what);
  count++;
  if (count <= 8) check(0, what);
  else errors_seen++;
endfunction

function automatic void stress_frame_left(int node, byte unsigned bytes[$], longint unsigned at);
  int dst;
  int psn;
  if (bytes.size() < 64 || (bytes[42] & 8'h0F) != FT_REQ) return;
  dst = net.node_of_mac({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]});
  psn = stress_field(bytes, 48, 3);
  if (dst < 0) begin
    stress_fail(stress_record_errors, $sformatf(
                "stress: node %0d REQ PSN %0d to an unknown MAC", node, psn));
    return;
  end
  if (stress_sent[node][dst].exists(psn)) stress_copy_left(node, dst, psn, bytes, at);
  else stress_first_left(node, dst, psn, bytes, at);
endfunction

// A first sending carries the next requests to its destination in ring order, with their
// operands and payload
function automatic void stress_first_left(int node, int dst, int psn, byte unsigned bytes[$],
                                          longint unsigned at);
  stress_sending sending = new();
  int offset = 64;
  string tag = $sformatf("stress: node %0d PSN %0d to node %0d at cycle %0d", node, psn, dst, at);
  sending.first_at = at;
  sending.body = new[bytes.size() - 62];
  foreach (sending.body[i]) sending.body[i] = bytes[62+i];
  stress_sent[node][dst][psn] = sending;
  stress_firsts[node]++;
  for (int r = 0; r < bytes[62]; r++) begin
    int op = bytes[offset] >> 4;
    int length = (stress_field(bytes, offset, 2) & 12'hFFF) + 1;
    int rkey = stress_field(bytes, offset + 2, 2);
    int slot = stress_field(bytes, offset + 4, 2);
    longint unsigned raddr = stress_field64(bytes, offset + 8);
    bit is_atomic = op == OP_FADD || op == OP_CAS;
    int data_bytes = op == OP_PUT ? round16(length) : (is_atomic ? 16 : 0);
    stress_request expected;
    wqe w;
    bit same;
    if (offset + 16 + data_bytes > bytes.size()) begin
      stress_fail(stress_record_errors, $sformatf("%s: record %0d runs past the frame", tag, r));
      return;
    end
    if (stress_expected[node][dst].size() == 0) begin
      stress_fail(stress_record_errors, $sformatf(
                  "%s: record %0d (op %0d raddr %h) has no request waiting", tag, r, op, raddr));
      return;
    end
    expected = stress_expected[node][dst].pop_front();
    w = expected.w;
    same = op == w.opcode && length == w.length && rkey == w.rkey && raddr == w.raddr &&
      slot == (op == OP_PUT ? 0 : w.slot);
    if (same && is_atomic)
      same = stress_field64(
          bytes, offset + 16
      ) == w.operand_a && stress_field64(
          bytes, offset + 24
      ) == (op == OP_CAS ? w.operand_b : 0);
    if (same && op == OP_PUT)
      for (int i = 0; i < length; i++) if (bytes[offset+16+i] != expected.payload[i]) same = 0;
    if (!same)
      stress_fail(stress_record_errors, $sformatf(
                  "%s: record %0d (op %0d len %0d raddr %h slot %0d) is not the next request, %s",
                  tag,
                  r,
                  op,
                  length,
                  raddr,
                  slot,
                  w.describe()
                  ));
    sending.requests.push_back(expected);
    offset += 16 + data_bytes;
  end
endfunction

// A copy keeps the records and payload of its first sending. One that leaves after the CQEs
// of all its requests were written was built before them. It waited for TX with the copies
// that left between that cycle and its own, so all of them fit in the retransmission room of
// one frame of the largest size.
function automatic void stress_copy_left(int node, int dst, int psn, byte unsigned bytes[$],
                                         longint unsigned at);
  stress_sending sending = stress_sent[node][dst][psn];
  string tag = $sformatf(
      "stress: node %0d copy of PSN %0d to node %0d at cycle %0d", node, psn, dst, at
  );
  longint unsigned completed = 0;
  int differs = -1;
  bit all_done = 1;
  stress_copies[node]++;
  sending.copies++;
  if (bytes.size() - 62 != sending.body.size()) differs = 0;
  else
    foreach (sending.body[i])
    if (i != 1 && differs < 0 && bytes[62+i] != sending.body[i]) differs = i;
  if (differs >= 0)
    stress_fail(stress_copy_errors, $sformatf(
                "%s: carries %0d records in %0d bytes, first sent at cycle %0d with %0d records in %0d bytes (first difference at byte %0d)",
                tag,
                bytes[62],
                bytes.size(),
                sending.first_at,
                sending.body[0],
                sending.body.size() + 62,
                differs + 62
                ));
  foreach (sending.requests[i]) begin
    int index = sending.requests[i].index;
    if (!stress_landed[node].exists(index)) all_done = 0;
    else if (stress_landed[node][index] > completed) completed = stress_landed[node][index];
  end
  if (all_done && sending.requests.size() > 0 && completed < at) begin
    int waiting = bytes.size() - 64;
    int count = 1;
    for (
        int i = stress_copy_at[node].size() - 1;
        i >= 0 && stress_copy_at[node][i] > completed;
        i--
    ) begin
      waiting += stress_copy_bytes[node][i];
      count++;
    end
    stress_late_copies[node]++;
    sending.late_copies++;
    if (waiting > MAX_FRAME - 64) begin
      stress_fail(stress_late_errors, $sformatf(
                  "%s: %0d cycles after the last CQE of its %0d requests (cycle %0d), behind %0d other copies, %0d record bytes in all",
                  tag,
                  at - completed,
                  sending.requests.size(),
                  completed,
                  count - 1,
                  waiting
                  ));
      if (stress_late_errors <= 2) stress_show_copy(node, sending, completed, at);
    end
  end
  stress_copy_at[node].push_back(at);
  stress_copy_bytes[node].push_back(bytes.size() - 64);
  stress_copy_name[node].push_back($sformatf("PSN %0d to node %0d", psn, dst));
  stress_copy_of[node].push_back(sending);
endfunction

// Print the copies, completions and reads around a late copy
function automatic void stress_show_copy(int node, stress_sending sending,
                                         longint unsigned completed, longint unsigned at);
  $display("  first sent at cycle %0d", sending.first_at);
  foreach (sending.requests[i])
  $display(
      "  CQE at cycle %0d: %s",
      stress_landed[node][sending.requests[i].index],
      sending.requests[i].w.describe()
  );
  foreach (stress_copy_at[node][i])
  if (stress_copy_at[node][i] + 6000 > at) begin
    stress_sending other = stress_copy_of[node][i];
    $display("  copy of %s left at cycle %0d, first sent at cycle %0d",
             stress_copy_name[node][i], stress_copy_at[node][i], other.first_at);
    foreach (other.requests[k])
    $display(
        "    CQE at cycle %0d: %s",
        stress_landed[node].exists(
            other.requests[k].index
        ) ? stress_landed[node][other.requests[k].index] : 0,
        other.requests[k].w.describe()
    );
  end
  foreach (retx_read_at[node][i])
  if (retx_read_at[node][i] + 6000 > at && retx_read_at[node][i] <= at)
    $display(
        "  read %h, %0d beats, at cycle %0d",
        retx_read_addr[node][i],
        retx_read_beats[node][i],
        retx_read_at[node][i]
    );
endfunction

//----------------------------------------------------------------------------
// Requests
//----------------------------------------------------------------------------

// Take fresh landing lines for a GET, at a random offset in the first line
function automatic longint unsigned stress_landing(int node, int length);
  longint unsigned offset = stress_landing_next[node] + $urandom_range(63);
  stress_landing_next[node] = ((offset + length + 63) >> 6) << 6;
  return offset;
endfunction

function automatic wqe stress_request_for(int node, int dest, int max_length, int fence_pct);
  int pick = $urandom_range(99);
  int length;
  wqe w;
  if (pick < 22) return random_atomic(node, dest, STRESS_WORDS, fence_pct);
  if (pick < 30) begin
    w = make_get(node, dest, 8 * (1 + $urandom_range(2)), 0, stress_landing(node, 24));
    w.fence = $urandom_range(99) < fence_pct;
    return at_address(w, atomic_addr($urandom_range(STRESS_WORDS - 3)));
  end
  length = draw_length(max_length);
  if (pick < 68) begin
    w = make_put(
        node,
        dest,
        length,
        $urandom_range(
            STRESS_SPAN - length
        ),
        stress_source_next[node] + $urandom_range(
            63
        ),
        length <= 96 && $urandom_range(
            1)
    );
    if (!w.inline_data)
      stress_source_next[node] = ((w.laddr - LOCAL_BASE + length + 63) >> 6) << 6;
  end else
    w = make_get(
        node, dest, length, $urandom_range(STRESS_SPAN - length), stress_landing(node, length)
    );
  w.fence = $urandom_range(99) < fence_pct;
  return w;
endfunction

// Post one request and hand it to the wire monitor
task automatic stress_post(int node, wqe w);
  stress_request entry = new();
  hosts[node].post(w);
  entry.w = w;
  entry.index = hosts[node].posted.size() - 1 - stress_post_base[node];
  if (w.opcode == OP_PUT && !w.inline_data)
    for (longint unsigned line = w.laddr >> 6; line <= (w.laddr + w.length - 1) >> 6; line++)
      stress_line_owner[node][line] = entry;
  if (w.opcode == OP_GET)
    for (longint unsigned line = w.laddr >> 6; line <= (w.laddr + w.length - 1) >> 6; line++)
      stress_landing_owner[node][line] = entry;
  if (w.opcode == OP_PUT) begin
    entry.payload = new[w.length];
    foreach (entry.payload[i])
    entry.payload[i] = w.inline_data ? w.data[i] : memories[node].read_byte(w.laddr + i);
  end
  if (w.sends()) stress_expected[node][w.dest].push_back(entry);
endtask

// Post requests in bursts of 1 to 8 with random gaps, to random peers
task automatic stress_post_all(int node, int count, int max_length, int fence_pct, int gap);
  int burst = 0;
  for (int i = 0; i < count; i++) begin
    int dest = node == 0 ? 1 + $urandom_range(NODES - 2) : 0;
    stress_post(node, stress_request_for(node, dest, max_length, fence_pct));
    if (burst == 0) burst = 1 + $urandom_range(7);
    if (--burst == 0) begin
      hosts[node].doorbell();
      hosts[node].cycles($urandom_range(gap));
    end
  end
  hosts[node].doorbell();
endtask

//----------------------------------------------------------------------------
// Faults
//----------------------------------------------------------------------------
task automatic stress_wait(int count);
  for (int c = 0; c < count && stress_chaos; c++) @(posedge clk);
endtask

// Stop a node's TX port for random spans, some longer than PROBE
task automatic stress_stall_tx(int node, int stall_max, int run_max, int probe);
  while (stress_chaos) begin
    int length;
    stress_wait(50 + $urandom_range(run_max));
    if (!stress_chaos) break;
    length = $urandom_range(1) ? 20 + $urandom_range(stall_max / 4) :
        stall_max / 4 + $urandom_range(stall_max * 3 / 4);
    stress_stalls[node]++;
    if (length > probe) stress_long_stalls[node]++;
    mac_tx_ready_pct[node] = 0;
    stress_wait(length);
    mac_tx_ready_pct[node] = $urandom_range(2) == 0 ? 40 + $urandom_range(50) : 100;
  end
  mac_tx_ready_pct[node] = 100;
endtask

// Hold the frames of one peer to a node for random spans, then deliver them at once. Every
// frame carries the peer's ACK state, so a hold takes either the ACK frames alone or every
// frame, because a peer that has RESP or REQ frames to send sends few ACK frames.
task automatic stress_hold_acks(int peer, int node, int hold_max, int gap_max);
  while (stress_chaos) begin
    frame_rule rule;
    stress_wait(100 + $urandom_range(gap_max));
    if (!stress_chaos) break;
    rule = net.faults.add_rule(peer, node, $urandom_range(1) ? FT_ACK : SELECT_ANY, SELECT_ANY, 1,
                               -1, SELECT_HOLD);
    stress_holds++;
    stress_wait(100 + $urandom_range(hold_max));
    foreach (net.faults.rules[i])
    if (net.faults.rules[i] == rule) begin
      net.faults.rules.delete(i);
      break;
    end
    stress_held_frames += rule.kept.size();
    foreach (rule.kept[i]) if (rule.kept[i].frame_type() == FT_ACK) stress_held_acks++;
    deliver_held(node, rule.kept);
  end
endtask

// Move the memory latency of a node between 20 and 400 cycles, with jitter
task automatic stress_vary_memory(int node);
  while (stress_chaos) begin
    mem_latency[node] = 20 + $urandom_range(380);
    mem_jitter[node]  = $urandom_range(3) == 0 ? 0 : $urandom_range(200);
    stress_latency_changes++;
    stress_wait(500 + $urandom_range(4000));
  end
  mem_latency[node] = 115;
  mem_jitter[node]  = 0;
endtask

task automatic stress_start_chaos(int stall_max, int run_max, int probe, int hold_max,
                                  int gap_max);
  stress_chaos = 1;
  for (int n = 0; n < NODES; n++) begin
    automatic int k = n;
    fork
      stress_stall_tx(k, k == 0 ? stall_max : stall_max / 2, k == 0 ? run_max : 2 * run_max,
                      probe);
      stress_vary_memory(k);
    join_none
    if (k != 0)
      fork
        stress_hold_acks(k, 0, hold_max, gap_max);
      join_none
  end
endtask

// Stop every fault process and let each one put its knob back
task automatic stress_stop_chaos();
  stress_chaos = 0;
  repeat (40) @(posedge clk);
  for (int n = 0; n < NODES; n++)
    check(mac_tx_ready_pct[n] == 100, $sformatf("stress: node %0d TX port running again", n));
endtask

//----------------------------------------------------------------------------
// Test
//----------------------------------------------------------------------------

// A small ring on every node, node 0 posting PUT, GET, FADD and CAS to every peer and the
// peers a share of that to node 0, under TX stalls, ACK holds, loss both ways, short RTO and
// PROBE and changing memory latency
task automatic test_retx_stress();
  int rounds;
  int requests;
  int peer_share;
  int sq_log2;
  int drop;
  int rto;
  int probe;
  int stall_max;
  int run_max;
  int hold_max;
  int gap_max;
  int max_length;
  int fence_pct;
  int gap;
  int hold;
  int posting;
  int retx_timeout;
  int retx_sack;
  int copies_all = 0;
  string name = "retx_stress";

  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  if (!$value$plusargs("REQUESTS=%d", requests)) requests = 150;
  if (!$value$plusargs("PEER_SHARE=%d", peer_share)) peer_share = 25;
  if (!$value$plusargs("SQ_LOG2=%d", sq_log2)) sq_log2 = 4;
  if (!$value$plusargs("DROP=%d", drop)) drop = 30;
  if (!$value$plusargs("RTO=%d", rto)) rto = 2500;
  if (!$value$plusargs("PROBE=%d", probe)) probe = 700;
  if (!$value$plusargs("STALL_MAX=%d", stall_max)) stall_max = 1200;
  if (!$value$plusargs("RUN_MAX=%d", run_max)) run_max = 1500;
  if (!$value$plusargs("HOLD_MAX=%d", hold_max)) hold_max = 3000;
  if (!$value$plusargs("GAP_MAX=%d", gap_max)) gap_max = 4000;
  if (!$value$plusargs("MAX_LENGTH=%d", max_length)) max_length = 4096;
  if (!$value$plusargs("FENCE_PCT=%d", fence_pct)) fence_pct = 3;
  if (!$value$plusargs("GAP=%d", gap)) gap = 300;
  if (!$value$plusargs("HOLD=%d", hold)) hold = 32;
  check(NODES >= 3, $sformatf("%s runs with three or more engines", name));

  // Bring up small rings, short timers, words and loss
  check_search();
  bring_up(sq_log2, 10, 4096, hold);
  fill_all(2 * STRESS_SPAN);
  reset_words(STRESS_WORDS);
  cas_succeeded = 0;
  cas_failed = 0;
  retx_setup(rto, 15);
  for (int n = 0; n < NODES; n++) hosts[n].write_reg(REG_PROBE, probe);
  for (int p = 1; p < NODES; p++) net.faults.set_pair(0, p, drop, 0, 0, 0);
  for (int n = 0; n < NODES; n++) begin
    stress_cq_base[n] = net.cqe_written[n];
    stress_post_base[n] = hosts[n].posted.size();
    stress_cq_seen[n] = 0;
    stress_source_next[n] = STRESS_SOURCE_FIRST;
    stress_landing_next[n] = STRESS_LANDING_FIRST;
  end
  stress_watch = 1;
  begin_episode();
  $display(
      "[%0t] %s: %0d rounds of %0d requests from node 0 and %0d%% of that from each peer, SQ %0d slots, drop %0d per thousand, RTO %0d, PROBE %0d, stalls to %0d cycles, ACK holds to %0d cycles",
      $time, name, rounds, requests, peer_share, 1 << sq_log2, drop, rto, probe, stall_max,
      hold_max + 100);

  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("%s round %0d", name, r);
    $display("[%0t] %s", $time, label);
    stress_start_chaos(stall_max, run_max, probe, hold_max, gap_max);
    posting = NODES;
    for (int n = 0; n < NODES; n++) begin
      automatic int k = n;
      fork
        begin
          stress_post_all(k, k == 0 ? requests : requests * peer_share / 100, max_length,
                          fence_pct, gap);
          posting--;
        end
      join_none
    end
    while (posting != 0) @(posedge clk);

    // Wait for the CQEs under the faults, then end them and check the round
    for (int n = 0; n < NODES; n++) hosts[n].wait_done(400000, label);
    stress_stop_chaos();
    finish_atomic_episode(label, 100000);
    for (int n = 0; n < NODES; n++)
    check(net.cqe_written[n] - stress_cq_base[n] == hosts[n].posted.size() - stress_post_base[n],
          $sformatf(
          "%s: node %0d wrote %0d CQEs for %0d requests",
          label,
          n,
          net.cqe_written[n] - stress_cq_base[n],
          hosts[n].posted.size() - stress_post_base[n]
          ));
    $display("[%0t] %s: node 0 sent %0d first sendings and %0d copies, %0d after their CQEs",
             $time, label, stress_firsts[0], stress_copies[0], stress_late_copies[0]);
  end
  wait_switch_quiet();
  print_faults();

  // Every request sent was seen on the wire
  for (int n = 0; n < NODES; n++)
    for (int d = 0; d < NODES; d++)
      check(stress_expected[n][d].size() == 0, $sformatf(
            "%s: node %0d has %0d requests to node %0d never seen on the wire",
            name,
            n,
            stress_expected[n][d].size(),
            d
            ));

  // Show that the faults met the retransmissions
  counter_now(0, CNT_RETX_TIMEOUT, retx_timeout);
  counter_now(0, CNT_RETX_SACK, retx_sack);
  for (int n = 0; n < NODES; n++) copies_all += stress_copies[n];
  $display(
      "[%0t] %s: node 0 RETX_TIMEOUT %0d RETX_SACK %0d; copies seen %p, after their CQEs %p; TX stalls %p, %p longer than PROBE; %0d holds took %0d frames, %0d of them ACK frames; %0d latency changes; %0d CAS succeeded, %0d failed",
      $time, name, retx_timeout, retx_sack, stress_copies, stress_late_copies, stress_stalls,
      stress_long_stalls, stress_holds, stress_held_frames, stress_held_acks,
      stress_latency_changes, cas_succeeded, cas_failed);
  check(stress_copies[0] > 0 && retx_timeout > 0, $sformatf(
        "%s: node 0 sent copies, %0d of them by the timer", name, retx_timeout));
  check(stress_long_stalls[0] > 0 && stress_held_acks > 0, $sformatf(
        "%s: TX stalls longer than PROBE (%0d) and held ACKs (%0d) happened",
        name,
        stress_long_stalls[0],
        stress_held_acks
        ));
  check(hosts[0].posted.size() - stress_post_base[0] > 4 * (1 << sq_log2), $sformatf(
        "%s: node 0 reused its ring slots", name));
  check(stress_reads_owned > 0 && stress_writes_owned > 0, $sformatf(
        "%s: the monitor saw %0d source line reads and %0d landing line writes",
        name,
        stress_reads_owned,
        stress_writes_owned
        ));
  $display(
      "[%0t] %s: %0d record faults, %0d copy faults, %0d late copy faults, %0d late reads of %0d source line reads, %0d late writes of %0d landing line writes",
      $time, name, stress_record_errors, stress_copy_errors, stress_late_errors,
      stress_read_errors, stress_reads_owned, stress_write_errors, stress_writes_owned);
  stress_watch = 0;

  for (int n = 0; n < NODES; n++) begin
    counter_expect[n][CNT_RX_DUP_REQ] = -1;
    counter_expect[n][CNT_RX_EXECUTING] = -1;
    counter_expect[n][CNT_RX_DUP_NO_SPACE] = -1;
    counter_expect[n][CNT_RX_DUP_RESP] = -1;
    counter_expect[n][CNT_RX_STRAY_RESP] = -1;
    counter_expect[n][CNT_RX_OUT_OF_WINDOW] = -1;
    counter_expect[n][CNT_RX_BAD_ACK] = -1;
    counter_expect[n][CNT_TIMEOUTS] = -1;
  end
  check_counters(name);
endtask

task automatic run_retx_stress_test(string name, output bit found);
  found = 1;
  case (name)
    "retx_stress": test_retx_stress();
    default: found = 0;
  endcase
endtask
