// Register changes under traffic, included in tb_top

localparam int RECONFIG_WORDS = 6;
localparam int RECONFIG_OPEN_LIMIT = 16000;
localparam int RECONFIG_DRR_PUTS = 48;

bit reconfig_active;
int reconfig_kinds;
int reconfig_posting;
int reconfig_branches;
bit reconfig_closed[NODES][NODES];
int reconfig_pair[2];

// DOWN writes of a round, checked against the frames sent after them
int reconfig_down_node[$];
int reconfig_down_peer[$];
int reconfig_down_epoch[$];
longint unsigned reconfig_down_cycle[$];
longint unsigned reconfig_drr_start;

//----------------------------------------------------------------------------
// Traffic
//----------------------------------------------------------------------------

// A random peer of a node that is not being reopened, -1 when there is none
function automatic int reconfig_dest(int node);
  int first = $urandom_range(NODES - 2);
  for (int i = 0; i < NODES - 1; i++) begin
    int dest = (node + 1 + (first + i) % (NODES - 1)) % NODES;
    if (!reconfig_closed[node][dest]) return dest;
  end
  return -1;
endfunction

// Atomics stay off the pair that the round reopens, because an atomic given up after it
// executed leaves its word unknown. GETs read and land one window above the bytes that PUTs
// write and read, which keeps the reference model to one pass an epoch.
function automatic wqe reconfig_request(int node, int dest);
  int pick = $urandom_range(99);
  bit reopened = (node == reconfig_pair[0] && dest == reconfig_pair[1]) ||
      (node == reconfig_pair[1] && dest == reconfig_pair[0]);
  wqe w;
  if (dest < 0 || pick < 6) return make_nop(node, $urandom_range(3) == 0);
  if (pick < 26 && !reopened) return random_atomic(node, dest, RECONFIG_WORDS, 5);
  w = random_request(node, dest, WINDOW, hosts[node].mtu / 16 * 16, 6);
  if (w.opcode == OP_GET) begin
    w.raddr += WINDOW;
    w.laddr += WINDOW;
  end
  return w;
endfunction

// Post bursts of requests while the round runs. A request is drawn and posted in one step,
// after the ring has room for it, so that no request is drawn for a peer that closes meanwhile.
task automatic reconfig_post(int node);
  int size = 1 << hosts[node].sq_log2;
  while (reconfig_active) begin
    int burst = 1 + $urandom_range(5);
    for (int i = 0; i < burst; i++) begin
      while (((hosts[node].sq_tail - hosts[node].sq_head_seen) & 16'hFFFF) + 4 > size) begin
        bit [31:0] head;
        hosts[node].doorbell();
        hosts[node].read_reg(REG_SQ_HEAD, head);
        hosts[node].sq_head_seen = int'(head[15:0]);
        hosts[node].cycles(64);
      end
      hosts[node].post(reconfig_request(node, reconfig_dest(node)));
    end
    hosts[node].doorbell();
    hosts[node].cycles(200 + $urandom_range(2000));
  end
endtask

//----------------------------------------------------------------------------
// Register writes
//----------------------------------------------------------------------------

// Requests that wait for the decoder when MTU is lowered below their data may fail with
// OVER_MTU. Frames formed before the write may still carry the old MTU, so the switch keeps
// the largest MTU until the round ends.
task automatic reconfig_mtu(string label, int node, int value);
  int loose = 0;
  if (value < hosts[node].mtu) begin
    for (int d = 0; d < NODES; d++)
      foreach (net.expected_records[node][d][i]) begin
        wqe w = net.expected_records[node][d][i];
        if (w.optional || w.atomic() || round16(w.length) <= value) continue;
        net.make_optional(node, w);
        w.allowed.push_back(ST_OVER_MTU);
        loose++;
      end
    hosts[node].mtu = value;
    hosts[node].write_reg(REG_MTU, value);
  end else begin
    if (value > net.own_mtu[node]) net.own_mtu[node] = value;
    hosts[node].write_reg(REG_MTU, value);
    hosts[node].mtu = value;
  end
  $display("[%0t] %s: node %0d MTU %0d at cycle %0d, %0d requests may fail in the decoder", $time,
           label, node, value, net.cycle, loose);
endtask

// A reopen resets the allowed statuses, so put OVER_MTU back where an MTU write allowed it
function automatic void reconfig_keep_mtu_status(int node);
  foreach (hosts[node].posted[i]) begin
    wqe w = hosts[node].posted[i];
    if (w.optional && !w.done && !hosts[node].list_has_int(w.allowed, ST_OVER_MTU))
      w.allowed.push_back(ST_OVER_MTU);
  end
endfunction

// One of the first count values
function automatic int reconfig_pick(int count, int v0, int v1, int v2, int v3, int v4 = 0,
                                     int v5 = 0, int v6 = 0);
  int values[7] = '{v0, v1, v2, v3, v4, v5, v6};
  return values[$urandom_range(count - 1)];
endfunction

task automatic reconfig_write(string label, int node, int addr, string name, int value);
  $display("[%0t] %s: node %0d %s %0d at cycle %0d", $time, label, node, name, value, net.cycle);
  hosts[node].write_reg(addr, value);
endtask

// Hold one engine's memory writes, its read data and B responses, or its TX port
task automatic reconfig_stall(int node, int kind, bit on);
  case (kind)
    1: mem_stall_writes[node] = on;
    2: mem_valid_pct[node] = on ? 0 : 100;
    3: mac_tx_ready_pct[node] = on ? 0 : 100;
    default: ;
  endcase
endtask

function automatic string reconfig_stall_name(int kind);
  case (kind)
    1: return "WREADY";
    2: return "RVALID";
    3: return "TREADY";
    default: return "nothing";
  endcase
endfunction

//----------------------------------------------------------------------------
// Reopen
//----------------------------------------------------------------------------

// Close one end, fail a request to the closed peer in the decoder, and open it again. The
// failed request also shows that every request posted before the close has been decoded, so
// none of them can pass the peer check in the new session.
task automatic reconfig_cycle(string label, int node, int peer, bit to_disabled,
                              longint unsigned stall_end);
  int old_epoch = hosts[node].peer_epoch[peer];
  longint unsigned start, from;
  wqe probe;
  reopen_close(node, peer, to_disabled);
  reconfig_keep_mtu_status(node);
  reconfig_down_node.push_back(node);
  reconfig_down_peer.push_back(peer);
  reconfig_down_epoch.push_back(old_epoch);
  reconfig_down_cycle.push_back(net.cycle);

  probe = random_request(node, peer, WINDOW, 256, 0);
  hosts[node].post(probe);
  hosts[node].doorbell();
  check(probe.predicted == ST_DEST_NOT_UP, $sformatf(
        "%s: node %0d predicts DEST_NOT_UP for a request to closed peer %0d", label, node, peer));
  while (!probe.done) hosts[node].cycles(16);

  // A peer that is quiet takes its pending request within a cycle per peer
  start = net.cycle;
  reopen_open(node, peer, to_disabled);
  from = start > stall_end ? start : stall_end;
  check(net.cycle <= from + RECONFIG_OPEN_LIMIT, $sformatf(
        "%s: node %0d peer %0d reached UP at cycle %0d, %0d cycles after it was asked at %0d and the stall ended at %0d",
        label,
        node,
        peer,
        net.cycle,
        net.cycle - from,
        start,
        stall_end
        ));
endtask

// Reopen a pair with DOWN or DISABLED at both ends, lag cycles apart, sometimes while one
// engine's memory or TX port is held
task automatic reconfig_reopen(string label, int a, int b);
  bit to_disabled = $urandom_range(1);
  int kind = $urandom_range(3);
  int held = $urandom_range(1) ? a : b;
  int lead = kind != 0 ? $urandom_range(2500) : 0;
  int stall = kind != 0 ? lead + $urandom_range(3000) : 0;
  int lag = $urandom_range(400);
  bit b_first = $urandom_range(1);
  longint unsigned stall_end = net.cycle + stall;
  $display(
      "[%0t] %s: reopen nodes %0d and %0d with %s, lag %0d, node %0d %s held for %0d cycles, closing after %0d",
      $time, label, a, b, to_disabled ? "DISABLED" : "DOWN", lag, held,
      reconfig_stall_name(kind), stall, lead);
  reconfig_closed[a][b] = 1;
  reconfig_closed[b][a] = 1;
  reconfig_stall(held, kind, 1);

  reconfig_branches = 3;
  fork
    begin
      hosts[held].cycles(stall);
      reconfig_stall(held, kind, 0);
      reconfig_branches--;
    end
    begin
      hosts[a].cycles(lead + (b_first ? lag : 0));
      reconfig_cycle(label, a, b, to_disabled, stall_end);
      reconfig_branches--;
    end
    begin
      hosts[b].cycles(lead + (b_first ? 0 : lag));
      reconfig_cycle(label, b, a, to_disabled, stall_end);
      reconfig_branches--;
    end
  join_none
  while (reconfig_branches != 0) @(posedge clk);
  reopen_epoch++;
  reconfig_closed[a][b] = 0;
  reconfig_closed[b][a] = 0;
endtask

//----------------------------------------------------------------------------
// Events
//----------------------------------------------------------------------------
task automatic reconfig_event(string label);
  int node = $urandom_range(NODES - 1);
  int kind = $urandom_range(10);
  int length = 200 + $urandom_range(2800);
  if (!reconfig_kinds[kind]) return;
  case (kind)
    0, 1:
    reconfig_mtu(label, node, reconfig_pick(
                 7, 16, 64, 100 + $urandom_range(400), 1024, 16 + $urandom_range(4080), 4096,
                 4096));
    2:
    reconfig_write(label, node, REG_HOLD, "HOLD", reconfig_pick(
                   5, 0, $urandom_range(64), 64, $urandom_range(2000), 4000));
    3:
    reconfig_write(label, node, REG_DRR_QUANTUM, "DRR_QUANTUM", reconfig_pick(
                   5, 0, 1, 16 + $urandom_range(496), 4096, 65535));
    4:
    reconfig_write(label, node, REG_CREDIT_PERIOD, "CREDIT_PERIOD", reconfig_pick(
                   5, 0, 16, 100 + $urandom_range(3900), 1024, 65535));
    5:
    reconfig_write(label, node, REG_RTO, "RTO", reconfig_pick(
                   3, 2000 + $urandom_range(6000), 20000, 65536, 0));
    6:
    reconfig_write(label, node, REG_PROBE, "PROBE", reconfig_pick(
                   4, 0, 0, 600 + $urandom_range(3400), 10000));
    7, 8: begin
      int held = kind == 7 ? 3 : 1 + $urandom_range(1);
      $display("[%0t] %s: node %0d %s held for %0d cycles from cycle %0d", $time, label, node,
               reconfig_stall_name(held), length, net.cycle);
      reconfig_stall(node, held, 1);
      hosts[node].cycles(length);
      reconfig_stall(node, held, 0);
    end
    default: reconfig_reopen(label, reconfig_pair[0], reconfig_pair[1]);
  endcase
endtask

//----------------------------------------------------------------------------
// Checks on the frames of a round
//----------------------------------------------------------------------------

// No REQ frame of a closed session leaves after its DOWN. The first frame to start after the
// write is exempt, because its first beat may already have been presented.
function automatic void reconfig_check_downs(string label);
  foreach (reconfig_down_node[k]) begin
    int node = reconfig_down_node[k];
    int peer = reconfig_down_peer[k];
    bit exempt = 1;
    int late = 0;
    foreach (review_tx[node][i]) begin
      frame f = review_tx[node][i];
      if (f.t_first < reconfig_down_cycle[k]) continue;
      if (exempt) begin
        exempt = 0;
        continue;
      end
      if (!is_request(f, peer) || f.b[46] != reconfig_down_epoch[k]) continue;
      if (late++ == 0)
        $display("%s: node %0d REQ psn %0d of epoch %0d to node %0d left at cycle %0d", label,
                 node, f.field(48, 3), f.b[46], peer, f.t_first);
    end
    check(late == 0, $sformatf(
          "%s: %0d REQ frames of epoch %0d left node %0d for node %0d after the DOWN written at cycle %0d",
          label,
          late,
          reconfig_down_epoch[k],
          node,
          peer,
          reconfig_down_cycle[k]
          ));
  end
  reconfig_down_node.delete();
  reconfig_down_peer.delete();
  reconfig_down_epoch.delete();
  reconfig_down_cycle.delete();
endfunction

// RADDR of every record of a RESP frame
function automatic void reconfig_resp_raddrs(frame f, ref longint unsigned raddrs[$]);
  int offset = 64;
  for (int r = 0; r < f.b[62] && offset + 16 <= f.b.size(); r++) begin
    int op = f.b[offset] >> 4;
    raddrs.push_back(f.field64(offset + 8));
    offset += 16 + (op == OP_GET ? round16((f.field(offset, 2) & 12'hFFF) + 1) : 16);
  end
endfunction

// Every RESP answers a REQ of its own session that reached the responder before it, record
// for record
function automatic void reconfig_check_resps(string label);
  int stray = 0;
  int answered = 0;
  for (int n = 0; n < NODES; n++) begin
    int first_copy[longint];
    foreach (review_rx[n][i]) begin
      frame f = review_rx[n][i];
      longint k;
      if (f.b.size() < 64 || f.frame_type() != FT_REQ) continue;
      k = (longint'(f.b[44]) << 32) | (longint'(f.b[46]) << 24) | longint'(f.field(48, 3));
      if (!first_copy.exists(k)) first_copy[k] = i;
    end
    foreach (review_tx[n][i]) begin
      frame f = review_tx[n][i];
      longint k;
      bit ok;
      if (f.b.size() < 64 || f.frame_type() != FT_RESP) continue;
      k = (longint'(f.b[45]) << 32) | (longint'(f.b[46]) << 24) | longint'(f.field(48, 3));
      ok = first_copy.exists(k);
      if (ok) begin
        frame request = review_rx[n][first_copy[k]];
        longint unsigned sent[$];
        longint unsigned asked[$];
        reconfig_resp_raddrs(f, sent);
        answered_raddrs(request, asked);
        ok = request.t_last < f.t_first && sent.size() == asked.size();
        foreach (sent[r]) if (ok && sent[r] != asked[r]) ok = 0;
      end
      answered++;
      if (!ok && stray++ < 4)
        $display(
            "%s: node %0d RESP psn %0d epoch %0d to node %0d at cycle %0d answers no REQ of its session that reached it",
            label, n, f.field(48, 3), f.b[46], f.b[45], f.t_first);
    end
  end
  check(stray == 0, $sformatf("%s: %0d of %0d RESP frames answer no REQ of their session", label,
                              stray, answered));
endfunction

//----------------------------------------------------------------------------
// Deficit round robin
//----------------------------------------------------------------------------

// One engine's TX port is held while it posts PUTs of exactly MTU bytes to its two peers in
// turn, until formation stops with both queues holding ready frames. A run of REQ frames to
// one peer while the other still has frames to send then holds at most DRR_QUANTUM / MTU + 2
// frames. The frames formed before formation stopped leave first, in ring order, and never
// make a longer run. The PUTs to a peer stay within RX_THROTTLE, because a THROTTLE frame can
// close one peer's credit window and leave the other to run alone, and a burst that still
// meets one is not checked.
task automatic reconfig_drr(string label);
  int source = $urandom_range(NODES - 1);
  int peers[2];
  int mtu = 64 << $urandom_range(2);
  int throttled = 0;
  int quantum;
  int from, run, longest, runs, bound;
  int order[$];
  bit seen[longint];
  wqe list[$];
  peers[0] = (source + 1) % NODES;
  peers[1] = (source + 2) % NODES;
  quantum  = reconfig_pick(6, 0, 16, mtu / 2, mtu, 4 * mtu, $urandom_range(65535));

  // Let every credit window grow back, with no retransmission to interleave
  net.own_mtu[source] = mtu;
  hosts[source].mtu = mtu;
  hosts[source].write_reg(REG_MTU, mtu);
  hosts[source].write_reg(REG_DRR_QUANTUM, quantum);
  hosts[source].write_reg(REG_CREDIT_PERIOD, 16);
  hosts[source].write_reg(REG_RTO, RTO_RESET);
  hosts[source].write_reg(REG_PROBE, 0);
  hosts[source].cycles(2000);

  from = review_tx[source].size();
  reconfig_drr_start = net.cycle;
  mac_tx_ready_pct[source] = 0;
  for (int i = 0; i < 2 * RECONFIG_DRR_PUTS; i++)
    list.push_back(make_put(
                   source, peers[i%2], mtu, (mtu * i) % WINDOW, $urandom_range(WINDOW - mtu)));
  post_all(source, list);
  hosts[source].cycles(2000);
  mac_tx_ready_pct[source] = 100;
  finish_episode(label);

  // Order of the new REQ frames to the two peers
  foreach (review_rx[source][i]) begin
    frame f = review_rx[source][i];
    if (f.t_last >= reconfig_drr_start && f.b.size() >= 64 && (f.b[43] & 1)) throttled++;
  end
  for (int i = from; i < review_tx[source].size(); i++) begin
    frame f = review_tx[source][i];
    longint k;
    if (!is_request(f, peers[0]) && !is_request(f, peers[1])) continue;
    k = (longint'(f.b[45]) << 24) | longint'(f.field(48, 3));
    if (seen.exists(k)) continue;
    seen[k] = 1;
    order.push_back(f.b[45]);
  end

  // Longest run that another peer's frame follows
  run = 0;
  longest = 0;
  runs = 0;
  foreach (order[i]) begin
    run++;
    if (i + 1 < order.size() && order[i+1] != order[i]) begin
      if (run > longest) longest = run;
      runs++;
      run = 0;
    end
  end
  bound = quantum / mtu + 2;
  $display(
      "[%0t] %s: node %0d, MTU %0d, DRR_QUANTUM %0d, %0d frames to nodes %0d and %0d in %0d runs, longest %0d before the last, %0d THROTTLE frames received",
      $time, label, source, mtu, quantum, order.size(), peers[0], peers[1], runs + 1, longest,
      throttled);
  check(order.size() == 2 * RECONFIG_DRR_PUTS, $sformatf(
        "%s: one REQ frame per PUT (%0d)", label, order.size()));
  if (quantum > 0 && throttled == 0)
    check(longest <= bound, $sformatf(
          "%s: node %0d sent %0d frames in a row to one peer with the other ready, DRR_QUANTUM %0d and MTU %0d allow %0d",
          label,
          source,
          longest,
          quantum,
          mtu,
          bound
          ));
endtask

//----------------------------------------------------------------------------
// Test
//----------------------------------------------------------------------------
task automatic reconfig_round(string label, int events);
  reconfig_pair[0] = $urandom_range(NODES - 1);
  reconfig_pair[1] = other_node(reconfig_pair[0]);
  $display("[%0t] %s: %0d events, nodes %0d and %0d may reopen", $time, label, events,
           reconfig_pair[0], reconfig_pair[1]);
  review_start();

  // Traffic from every node while the events run
  reconfig_active  = 1;
  reconfig_posting = NODES;
  for (int n = 0; n < NODES; n++) begin
    automatic int k = n;
    fork
      begin
        reconfig_post(k);
        reconfig_posting--;
      end
    join_none
  end
  for (int e = 0; e < events; e++) begin
    hosts[0].cycles(200 + $urandom_range(2500));
    reconfig_event(label);
  end
  reconfig_active = 0;
  while (reconfig_posting != 0) @(posedge clk);

  // Every request completes, with its memory, atomics, frames and counters
  finish_atomic_episode(label, 1000000);
  hosts[0].cycles(500);
  reconfig_check_downs(label);
  reconfig_check_resps(label);
  for (int n = 0; n < NODES; n++) net.own_mtu[n] = hosts[n].mtu;
  reopen_loose_counters();
  check_counters(label);

  reconfig_drr({label, " DRR"});
  reopen_loose_counters();
  check_counters({label, " DRR"});
endtask

task automatic test_reconfig_mix();
  int rounds;
  int posted = 0;
  check(NODES >= 3, "reconfig_mix runs with at least three engines");
  if (NODES < 3) return;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  if (!$value$plusargs("RECONFIG_KINDS=%h", reconfig_kinds)) reconfig_kinds = 'h7FF;
  reopen_bring_up(1);
  reset_words(RECONFIG_WORDS);
  for (int n = 0; n < NODES; n++) for (int d = 0; d < NODES; d++) net.reanswers[n][d] = 1;
  for (int r = 0; r < rounds; r++) reconfig_round($sformatf("reconfig_mix round %0d", r), 8);
  for (int n = 0; n < NODES; n++) posted += hosts[n].posted.size();
  $display(
      "[%0t] reconfig_mix: %0d WQEs completed, %0d reopens, %0d frames checked for their ACK state",
      $time, posted, reopen_epoch - 1, sessions.frames_checked);
  check(net.fence_violations == 0, "reconfig_mix: no fence violation");
endtask
