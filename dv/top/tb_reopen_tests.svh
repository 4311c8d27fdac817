// Reopen tests, included in tb_top

localparam int REOPEN_RTO = 3000;
localparam int REOPEN_FETCHED = 400;

int reopen_epoch;
int reopen_branches;
int reopen_no_space;
longint unsigned reopen_up_cycle[NODES];

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------

// Bring both ends up with a short retransmit timeout and sniff every stream
task automatic reopen_bring_up(bit atomics);
  if (atomics) atomic_bring_up();
  else begin
    bring_up();
    fill_all();
  end
  for (int n = 0; n < NODES; n++) begin
    hosts[n].write_reg(REG_RTO, REOPEN_RTO);
    hosts[n].write_reg(REG_RETRY_LIMIT, 15);
  end
  reopen_epoch = 1;
  review_start();
endtask

// Requests to a peer that is closing may finish, fail in the decoder or be given up
function automatic void reopen_allow(int node, int peer);
  foreach (hosts[node].posted[i]) begin
    wqe w = hosts[node].posted[i];
    if (w.done || w.dest != peer || w.predicted != ST_OK) continue;
    w.allowed.delete();
    w.allowed.push_back(ST_OK);
    w.allowed.push_back(ST_PEER_DOWN);
    w.allowed.push_back(ST_DEST_NOT_UP);
  end
endfunction

// Close one end with DOWN, or with DISABLED twice: the first write takes an UP peer DOWN, and the
// second asks for DISABLED once the peer is quiet
task automatic reopen_close(int node, int peer, bit to_disabled);
  $display("[%0t] node %0d closes peer %0d with %s at cycle %0d", $time, node, peer,
           to_disabled ? "DISABLED" : "DOWN", net.cycle);
  reopen_allow(node, peer);
  if (!to_disabled) hosts[node].write_peer(peer, PEER_DOWN, reopen_epoch);
  else begin
    hosts[node].write_reg(REG_PEERS + 16 * peer, PEER_DISABLED | (reopen_epoch << 8));
    hosts[node].peer_state[peer] = PEER_DOWN;
    net.peer_state[node][peer]   = PEER_DOWN;
    net.peer_down(node, peer);
    hosts[node].write_reg(REG_PEERS + 16 * peer, PEER_DISABLED | (reopen_epoch << 8));
  end
endtask

// Open one end with the next epoch and wait until it is UP
task automatic reopen_open(int node, int peer, bit to_disabled);
  int epoch = reopen_epoch + 1;
  net.epoch_opening[node][peer] = epoch;
  if (to_disabled) begin
    hosts[node].wait_peer(peer, PEER_DISABLED, reopen_epoch);
    hosts[node].write_peer(peer, PEER_UP, epoch);
  end else begin
    hosts[node].write_reg(REG_PEERS + 16 * peer, PEER_UP | (epoch << 8));
    hosts[node].wait_peer(peer, PEER_UP, epoch);
  end
  reopen_up_cycle[node] = net.cycle;
  net.epoch_opening[node][peer] = -1;
  $display("[%0t] node %0d peer %0d UP with epoch %0d, seen at cycle %0d", $time, node, peer,
           epoch, net.cycle);
endtask

task automatic reopen_read_state(int node, int peer, output int state, output int epoch);
  bit [31:0] value;
  hosts[node].read_reg(REG_PEERS + 16 * peer, value);
  state = value[1:0];
  epoch = value[15:8];
endtask

// Frames of the new epoch sent before any REQ of that epoch reached the sender acknowledge
// nothing, so they carry the open PSN and no SACK bit
function automatic int reopen_check_first(string label, int node, int peer, int epoch, int tx_from,
                                          int rx_from);
  longint unsigned first_request = 0;
  bit request_seen = 0;
  int early = 0;
  for (int i = rx_from; i < review_rx[node].size() && !request_seen; i++) begin
    frame f = review_rx[node][i];
    if (f.b.size() < 64 || f.frame_type() != FT_REQ || f.b[44] != peer || f.b[46] != epoch)
      continue;
    first_request = f.t_last;
    request_seen  = 1;
  end
  for (int i = tx_from; i < review_tx[node].size(); i++) begin
    frame f = review_tx[node][i];
    if (f.b.size() < 64 || f.b[45] != peer || f.b[46] != epoch) continue;
    if (request_seen && f.t_first > first_request) break;
    early++;
    check(f.field(51, 3) == sessions.open_psn && f.field64(54) == 0, $sformatf(
          "%s: node %0d frame type %0d at cycle %0d, the new session's first to node %0d, carries ACK PSN %0d SACK %h (open PSN %0d, no REQ of epoch %0d received yet)",
          label,
          node,
          f.frame_type(),
          f.t_first,
          peer,
          f.field(
              51, 3
          ),
          f.field64(
              54
          ),
          sessions.open_psn,
          epoch
          ));
  end
  return early;
endfunction

// Post random requests from one node to its peer
task automatic reopen_post(int node, int peer, int count, int max_length = 4096);
  wqe list[$];
  for (int i = 0; i < count; i++) list.push_back(random_request(node, peer, WINDOW, max_length));
  post_all(node, list);
endtask

// Receive drops and duplicates that a reopen leaves to timing
function automatic void reopen_loose_counters();
  for (int n = 0; n < NODES; n++) begin
    counter_expect[n][CNT_RX_BAD_EPOCH] = -1;
    counter_expect[n][CNT_RX_PEER_DOWN] = -1;
    counter_expect[n][CNT_RX_FRAMES] = -1;
    counter_expect[n][CNT_RX_DUP_REQ] = -1;
    counter_expect[n][CNT_RX_EXECUTING] = -1;
    counter_expect[n][CNT_RX_DUP_NO_SPACE] = -1;
    counter_expect[n][CNT_RX_OUT_OF_WINDOW] = -1;
    counter_expect[n][CNT_RX_DUP_RESP] = -1;
    counter_expect[n][CNT_RX_STRAY_RESP] = -1;
    counter_expect[n][CNT_RX_BAD_ACK] = -1;
    counter_expect[n][CNT_TIMEOUTS] = -1;
  end
endfunction

//----------------------------------------------------------------------------
// Both ends reopen under traffic
//----------------------------------------------------------------------------

// One reopen of the pair. Node 1 has requests in flight to node 0, node 0 has requests to node 1
// queued or forming and a stalled TX port, and the ends close lag cycles apart (node 1 first
// when lag is negative). Node 0's port runs again stall cycles after it closed.
task automatic reopen_once(string label, bit to_disabled, int lag, int lead, int form, int stall,
                           int fresh);
  int tx_from[NODES];
  int rx_from[NODES];
  int early[NODES];
  int start[NODES];
  frame_rule held;
  for (int n = 0; n < NODES; n++) begin
    tx_from[n] = review_tx[n].size();
    rx_from[n] = review_rx[n].size();
  end
  start[0] = lag < 0 ? -lag : 0;
  start[1] = lag > 0 ? lag : 0;
  $display("[%0t] %s: %s, lag %0d, lead %0d, form %0d, stall %0d", $time, label,
           to_disabled ? "DISABLED" : "DOWN", lag, lead, form, stall);

  // The switch duplicates node 1's frames and holds its second REQ until both ends are UP
  held = net.faults.add_rule(1, 0, FT_REQ, SELECT_ANY, 2, 1, SELECT_HOLD);
  net.faults.dup_rate[1][0] = 250;

  // Traffic in flight from node 1, then requests forming at node 0 behind a stalled port. Both
  // wait past the ring fetch, because a WQE that the decoder sees after the reopen belongs to
  // the new session.
  reopen_post(1, 0, 24);
  hosts[1].cycles(REOPEN_FETCHED + lead);
  mac_tx_ready_pct[0] = 0;
  reopen_post(0, 1, 16, 2048);
  hosts[0].cycles(REOPEN_FETCHED + form);

  // Close and open both ends; count the branches down, because Verilator cannot wait on them
  reopen_branches = 3;
  fork
    begin
      hosts[0].cycles(start[0]);
      reopen_close(0, 1, to_disabled);
      reopen_open(0, 1, to_disabled);
      reopen_post(0, 1, fresh, 2048);
      reopen_branches--;
    end
    begin
      hosts[1].cycles(start[1]);
      reopen_close(1, 0, to_disabled);
      reopen_open(1, 0, to_disabled);
      reopen_post(1, 0, fresh, 2048);
      reopen_branches--;
    end
    begin
      hosts[0].cycles(start[0] + stall);
      mac_tx_ready_pct[0] = 100;
      $display("[%0t] node 0 TX port runs again at cycle %0d", $time, net.cycle);
      reopen_branches--;
    end
  join_none
  while (reopen_branches != 0) @(posedge clk);
  reopen_epoch++;
  net.faults.dup_rate[1][0] = 0;
  foreach (held.kept[i]) net.rx_queue[0].push_back(held.kept[i]);
  net.faults.clear_rules();

  // Traffic of the new session both ways
  reopen_post(0, 1, 16);
  reopen_post(1, 0, 16);
  finish_episode(label);
  while (!net.faults.idle()) @(posedge clk);
  hosts[0].cycles(500);
  for (int n = 0; n < NODES; n++)
    early[n] = reopen_check_first(label, n, 1 - n, reopen_epoch, tx_from[n], rx_from[n]);
  $display(
      "[%0t] %s: UP at cycles %0d and %0d, %0d and %0d frames of the new epoch before its first REQ, %0d REQ held, %0d duplicated",
      $time, label, reopen_up_cycle[0], reopen_up_cycle[1], early[0], early[1], held.kept.size(),
      net.faults.duplicated[1][0]);
  reopen_loose_counters();
  check_counters(label);
endtask

// Sweep the lag between the ends, the lead of the traffic and the stall over their ranges
task automatic test_reopen_sweep();
  int rounds, mode, lag_max, lead_max, stall_max;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  if (!$value$plusargs("REOPEN_MODE=%d", mode)) mode = 2;
  if (!$value$plusargs("LAG_MAX=%d", lag_max)) lag_max = 400;
  if (!$value$plusargs("LEAD_MAX=%d", lead_max)) lead_max = 900;
  if (!$value$plusargs("STALL_MAX=%d", stall_max)) stall_max = 1500;
  reopen_bring_up(0);
  net.reanswers[0][1] = 1;
  net.reanswers[1][0] = 1;
  for (int r = 0; r < rounds; r++) begin
    int step = rounds > 1 ? rounds - 1 : 1;
    int lag = -lag_max + 2 * lag_max * r / step + $urandom_range(15);
    int lead = lead_max * ((3 * r) % rounds) / step;
    int stall = stall_max * ((7 * r + 1) % rounds) / step;
    int form = (13 * r + $urandom_range(7)) % 64;
    bit to_disabled = (mode == 2) ? r[0] : mode[0];
    reopen_once($sformatf("reopen_sweep round %0d", r), to_disabled, lag, lead, form, stall,
                4 + r % 5);
  end
  check(net.fence_violations == 0, "reopen_sweep: no fence violation");
  $display("[%0t] reopen_sweep: %0d frames checked for their ACK state, %0d with SACK bits", $time,
           sessions.frames_checked, sessions.sack_frames_checked);
endtask

//----------------------------------------------------------------------------
// Reopen while the responder completes the old session's PUTs
//----------------------------------------------------------------------------

// Node 1's PUTs are being written at node 0 when node 0 goes DOWN with UP pending, so node 0
// becomes quiet as their ACK is due. Node 0 sends REQs of the new session at once, which must
// carry the open state until node 1's first REQ of the new session reaches it.
task automatic reopen_race_round(string label, int lead, int lag, int latency);
  wqe list[$];
  int tx_from[NODES];
  int rx_from[NODES];
  int early[NODES];
  for (int n = 0; n < NODES; n++) begin
    tx_from[n] = review_tx[n].size();
    rx_from[n] = review_rx[n].size();
  end
  $display("[%0t] %s: lead %0d, lag %0d, node 0 memory latency %0d", $time, label, lead, lag,
           latency);
  mem_latency[0] = latency;
  for (int i = 0; i < 12; i++) list.push_back(make_put(1, 0, 64 + 32 * i, 1024 * i, 512 * i));
  post_all(1, list);
  hosts[1].cycles(REOPEN_FETCHED + lead);

  reopen_branches = 2;
  fork
    begin
      reopen_close(0, 1, 0);
      reopen_open(0, 1, 0);
      reopen_post(0, 1, 6, 512);
      reopen_branches--;
    end
    begin
      hosts[1].cycles(lag);
      reopen_close(1, 0, 0);
      reopen_open(1, 0, 0);
      reopen_post(1, 0, 6, 512);
      reopen_branches--;
    end
  join_none
  while (reopen_branches != 0) @(posedge clk);
  reopen_epoch++;
  mem_latency[0] = 115;
  finish_episode(label);
  for (int n = 0; n < NODES; n++)
    early[n] = reopen_check_first(label, n, 1 - n, reopen_epoch, tx_from[n], rx_from[n]);
  $display(
      "[%0t] %s: UP at cycles %0d and %0d, %0d and %0d frames of the new epoch before its first REQ",
      $time, label, reopen_up_cycle[0], reopen_up_cycle[1], early[0], early[1]);
  reopen_loose_counters();
  check_counters(label);
endtask

// Sweep the close over the PUTs' execution and the memory latency that sets their completion
task automatic test_reopen_ack_race();
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
  reopen_bring_up(0);
  for (int r = 0; r < rounds; r++) begin
    int step = rounds > 1 ? rounds - 1 : 1;
    int lead = 400 * r / step + $urandom_range(7);
    int latency = 60 + 40 * ((5 * r) % 8);
    int lag = 200 + 25 * (r % 8);
    reopen_race_round($sformatf("reopen_ack_race round %0d", r), lead, lag, latency);
  end
  check(net.fence_violations == 0, "reopen_ack_race: no fence violation");
endtask

//----------------------------------------------------------------------------
// DOWN while duplicates are answered with the RESP buffer full
//----------------------------------------------------------------------------

// Node 0's GET and FADD frames are kept by the switch, completed, then fed back to node 1 as
// copies while node 1's TX port is stalled, or ready only pace percent of the cycles. Node 1
// goes DOWN and asks for UP while the copies are answered, and must stay DOWN until its RESPs
// to node 0 have left.
task automatic reopen_dup_round(string label, int copies, int down_delay, int release_delay,
                                int pace);
  frame_rule keep;
  wqe list[$];
  int values[NUM_COUNTERS];
  int tx_from = review_tx[1].size();
  int old_epoch = reopen_epoch;
  int new_epoch = reopen_epoch + 1;
  int state, epoch, reads_down, fed;
  longint unsigned up_read, down_write, released;
  int old_after_up, resp_after_up, resp_while_down;

  // Old session: GETs and FADDs, each REQ frame kept by the switch
  keep = net.faults.add_rule(0, 1, FT_REQ, SELECT_ANY, 1, -1, SELECT_COPY);
  for (int i = 0; i < 24; i++) begin
    if (i % 3 == 2) list.push_back(make_fadd(0, 1, atomic_addr(i % 6), 64'(1 + i)));
    else list.push_back(make_get(0, 1, 1024 + 64 * i, 1024 * i, 1024 * i));
  end
  post_all(0, list);
  finish_atomic_episode({label, " old session"});
  net.faults.clear_rules();
  $display(
      "[%0t] %s: %0d REQ frames kept, %0d copies each, DOWN after %0d, port at %0d%% until %0d later",
      $time, label, keep.kept.size(), copies, down_delay, pace, release_delay);
  check(keep.kept.size() > 0, {label, ": REQ frames were kept"});

  // Node 0 closes first, so node 1's RESPs to it are dropped there
  hosts[0].write_peer(1, PEER_DOWN, old_epoch);
  net.reanswers[0][1] = 1;
  hosts[0].clear_counters();
  hosts[1].clear_counters();

  // Stall or slow node 1's port and feed the copies
  mac_tx_ready_pct[1] = pace;
  fed = 0;
  for (int c = 0; c < copies; c++)
    foreach (keep.kept[i]) begin
      net.rx_queue[1].push_back(keep.kept[i].copy());
      fed++;
    end
  hosts[1].cycles(down_delay);

  // DOWN and a pending UP at node 1 while the copies are answered
  down_write = net.cycle;
  hosts[1].write_peer(0, PEER_DOWN, old_epoch);
  net.epoch_opening[1][0] = new_epoch;
  hosts[1].write_reg(REG_PEERS, PEER_UP | (new_epoch << 8));
  reads_down = 0;
  up_read = 0;
  while (net.cycle < down_write + release_delay) begin
    reopen_read_state(1, 0, state, epoch);
    if (pace > 0 && state == PEER_UP) begin
      up_read = net.cycle;
      break;
    end
    check(pace > 0 || state == PEER_DOWN, $sformatf(
          "%s: node 1 peer 0 stays DOWN while its port is stalled (reads state %0d epoch %0d at cycle %0d)",
          label,
          state,
          epoch,
          net.cycle
          ));
    reads_down++;
  end

  // Free the port and watch for the UP
  released = net.cycle;
  mac_tx_ready_pct[1] = 100;
  while (up_read == 0 && net.cycle < released + 100000) begin
    reopen_read_state(1, 0, state, epoch);
    if (state == PEER_UP) begin
      up_read = net.cycle;
      break;
    end
  end
  check(up_read != 0 && epoch == new_epoch, $sformatf(
        "%s: node 1 peer 0 reached UP with epoch %0d (reads state %0d epoch %0d)",
        label,
        new_epoch,
        state,
        epoch
        ));
  hosts[1].wait_peer(0, PEER_UP, new_epoch);
  net.epoch_opening[1][0] = -1;
  hosts[1].cycles(2000);

  // Nothing of the old session after the UP, and no RESP while node 0 sent nothing new
  old_after_up = 0;
  resp_after_up = 0;
  resp_while_down = 0;
  for (int i = tx_from; i < review_tx[1].size(); i++) begin
    frame f = review_tx[1][i];
    if (f.b.size() < 64 || f.b[45] != 0) continue;
    if (f.frame_type() == FT_RESP && f.t_first >= down_write && f.t_first < up_read)
      resp_while_down++;
    if (f.t_first < up_read) continue;
    if (f.b[46] != new_epoch) old_after_up++;
    if (f.frame_type() == FT_RESP) resp_after_up++;
  end
  hosts[1].read_counters(values);
  $display(
      "[%0t] %s: %0d copies fed, %0d reads DOWN, UP read at %0d (%0d after the port ran), %0d RESPs left while DOWN, counters DUP_REQ %0d EXECUTING %0d DUP_NO_SPACE %0d PEER_DOWN %0d",
      $time, label, fed, reads_down, up_read, up_read - released, resp_while_down,
      values[CNT_RX_DUP_REQ], values[CNT_RX_EXECUTING], values[CNT_RX_DUP_NO_SPACE],
      values[CNT_RX_PEER_DOWN]);
  reopen_no_space += values[CNT_RX_DUP_NO_SPACE];
  check(old_after_up == 0, $sformatf(
        "%s: %0d frames of epoch %0d from node 1 to node 0 left after the UP read at cycle %0d",
        label,
        old_after_up,
        old_epoch,
        up_read
        ));
  check(resp_after_up == 0, $sformatf(
        "%s: %0d RESP frames from node 1 left after the UP read at cycle %0d with no new REQ",
        label,
        resp_after_up,
        up_read
        ));

  // Node 0 opens, then traffic of the new session with GETs and FADDs
  net.epoch_opening[0][1] = new_epoch;
  hosts[0].write_reg(REG_PEERS + 16, PEER_UP | (new_epoch << 8));
  hosts[0].wait_peer(1, PEER_UP, new_epoch);
  net.epoch_opening[0][1] = -1;
  net.reanswers[0][1] = 0;
  reopen_epoch = new_epoch;
  clear_all_counters();
  list.delete();
  for (int i = 0; i < 24; i++) begin
    if (i % 3 == 2) list.push_back(make_fadd(0, 1, atomic_addr(i % 6), 64'(100 + i)));
    else list.push_back(make_get(0, 1, 512 + 32 * i, 2048 * (i % 8), 1024 * i));
  end
  post_all(0, list);
  reopen_post(1, 0, 12, 2048);
  finish_atomic_episode({label, " new session"});
  reopen_loose_counters();
  check_counters({label, " new session"});
endtask

task automatic test_reopen_dup_resp();
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
  reopen_no_space = 0;
  reopen_bring_up(1);
  reset_words(6);
  for (int r = 0; r < rounds; r++) begin
    int step = rounds > 1 ? rounds - 1 : 1;
    int copies = 2 + r % 3;
    int down_delay = 600 * r / step + $urandom_range(31);
    int release_delay = 300 + 1700 * ((5 * r + 2) % rounds) / step;
    int pace = r[0] ? 8 + 4 * (r % 3) : 0;
    reopen_dup_round($sformatf("reopen_dup_resp round %0d", r), copies, down_delay, release_delay,
                     pace);
  end
  check(
      reopen_no_space > 0, $sformatf(
      "reopen_dup_resp: copies were dropped for lack of response descriptors (%0d)", reopen_no_space
      ));
  check(net.fence_violations == 0, "reopen_dup_resp: no fence violation");
endtask

//----------------------------------------------------------------------------
// DOWN while a duplicate's RESP job waits at the responder
//----------------------------------------------------------------------------

// RADDR of every GET and atomic record of a REQ frame, in record order
function automatic void answered_raddrs(frame f, ref longint unsigned raddrs[$]);
  int offset = 64;
  raddrs.delete();
  for (int r = 0; r < f.b[62] && offset + 16 <= f.b.size(); r++) begin
    int op = f.b[offset] >> 4;
    int length = (f.field(offset, 2) & 12'hFFF) + 1;
    if (op != OP_PUT) raddrs.push_back(f.field64(offset + 8));
    offset += 16 + (op == OP_PUT ? round16(length) : (op == OP_GET ? 0 : 16));
  end
endfunction

// Every RESP that node 1 sends to node 0 from a cycle on carries the new epoch and answers a REQ
// of the new session that reached node 1 before it, record for record
function automatic int reopen_job_stray(string label, int tx_from, longint unsigned up_cycle,
                                        int new_epoch);
  int stray = 0;
  for (int i = tx_from; i < review_tx[1].size(); i++) begin
    frame f = review_tx[1][i];
    frame request = null;
    longint unsigned sent[$];
    longint unsigned asked[$];
    if (f.b.size() < 64 || f.b[45] != 0 || f.t_first < up_cycle) continue;
    if (f.b[46] != new_epoch) begin
      stray++;
      $display("%s: node 1 frame type %0d of epoch %0d left at cycle %0d, after the UP at %0d",
               label, f.frame_type(), f.b[46], f.t_first, up_cycle);
      continue;
    end
    if (f.frame_type() != FT_RESP) continue;
    foreach (review_rx[1][j]) begin
      frame a = review_rx[1][j];
      if (a.t_last >= f.t_first) break;
      if (is_request(a, 1) && a.b[44] == 0 && a.b[46] == new_epoch &&
          a.field(48, 3) == f.field(48, 3))
        request = a;
    end
    if (request != null) begin
      frame_raddrs(f, sent);
      answered_raddrs(request, asked);
      if (sent.size() != asked.size()) request = null;
      else foreach (sent[k]) if (sent[k] != asked[k]) request = null;
    end
    if (request == null) begin
      stray++;
      $display("%s: node 1 RESP psn %0d at cycle %0d answers no REQ of epoch %0d that reached it",
               label, f.field(48, 3), f.t_first, new_epoch);
    end
  end
  return stray;
endfunction

// Node 0's GET frames are kept by the switch and fed back to node 1 once they completed. The
// reads of the copies are held, so their RESP jobs wait at node 1 when both ends go DOWN and ask
// for UP. With a blocker, node 2's 4 KB GETs with held reads come first, so that node 0's jobs
// wait in the queue behind them. Node 1 either waits for the jobs before it goes UP or drops
// them, so no RESP of the old session leaves in the new one, and the new session can hold its
// whole response credit of GETs.
task automatic reopen_job_round(string label, int frames, int job_wait, int up_wait,
                               bit opens_first, bit blocker);
  frame_rule keep;
  wqe list[$];
  bit [31:0] dup_req, no_space;
  int blocked;
  int tx_from = review_tx[1].size();
  int old_epoch = reopen_epoch;
  int new_epoch = reopen_epoch + 1;
  int state, epoch, stray, built;
  bit posted_new = 0;
  bit up_while_held = 0;
  longint unsigned down_write, up_read, release_cycle;
  longint unsigned held_lines[$];
  $display("[%0t] %s: jobs wait %0d cycles, UP polled %0d cycles with the reads held, node 0 opens %s, %s",
           $time, label, job_wait, up_wait, opens_first ? "first" : "second",
           blocker ? "behind node 2's GETs" : "no blocker");

  // Old session: one GET a frame, each frame kept by the switch
  keep = net.faults.add_rule(0, 1, FT_REQ, SELECT_ANY, 1, -1, SELECT_COPY);
  for (int i = 0; i < frames; i++) begin
    list.delete();
    list.push_back(make_get(0, 1, 256 + 64 * i, 1024 * i, 1024 * i));
    post_all(0, list);
    hosts[0].cycles(300);
  end
  finish_episode({label, " old session"});
  net.faults.clear_rules();
  check(keep.kept.size() == frames, $sformatf("%s: %0d REQ frames kept (%0d)", label, frames,
                                              keep.kept.size()));

  // Hold the reads of every kept GET and feed the copies, then close node 0
  foreach (keep.kept[i]) begin
    longint unsigned raddrs[$];
    answered_raddrs(keep.kept[i], raddrs);
    foreach (raddrs[k]) begin
      mem_hold_r_line[1][raddrs[k]>>6] = HOLD_FOREVER;
      held_lines.push_back(raddrs[k] >> 6);
    end
  end
  mem_log[1].delete();
  mem_log_on[1] = 1;
  hosts[1].clear_counters();

  // Fill node 1's RESP builder with node 2's GETs first
  if (blocker) begin
    list.delete();
    for (int i = 0; i < 6; i++) begin
      wqe w = make_get(2, 1, 4096, 4096 * (i % 3), 4096 * i);
      mem_hold_r_line[1][w.raddr>>6] = HOLD_FOREVER;
      held_lines.push_back(w.raddr >> 6);
      list.push_back(w);
    end
    post_all(2, list);
    hosts[2].cycles(600);
  end
  foreach (keep.kept[i]) net.rx_queue[1].push_back(keep.kept[i].copy());
  net.reanswers[0][1] = 1;
  hosts[0].write_peer(1, PEER_DOWN, old_epoch);
  hosts[1].cycles(job_wait);

  // Both ends go DOWN and ask for UP while the jobs wait
  down_write = net.cycle;
  built = 0;
  blocked = 0;
  foreach (held_lines[i])
  if (find_access(1, MEM_AR, held_lines[i], 0) >= 0) begin
    if (i < frames) built++;
    else blocked++;
  end
  hosts[1].write_peer(0, PEER_DOWN, old_epoch);
  net.epoch_opening[1][0] = new_epoch;
  net.epoch_opening[0][1] = new_epoch;
  if (opens_first) hosts[0].write_reg(REG_PEERS + 16, PEER_UP | (new_epoch << 8));
  hosts[1].write_reg(REG_PEERS, PEER_UP | (new_epoch << 8));
  if (!opens_first) hosts[0].write_reg(REG_PEERS + 16, PEER_UP | (new_epoch << 8));
  hosts[0].wait_peer(1, PEER_UP, new_epoch);
  net.epoch_opening[0][1] = -1;
  net.reanswers[0][1] = 0;

  // Watch node 1 with the reads held. An UP now means the jobs were dropped.
  up_read = 0;
  while (net.cycle < down_write + up_wait) begin
    reopen_read_state(1, 0, state, epoch);
    if (state == PEER_UP) begin
      up_read = net.cycle;
      up_while_held = 1;
      break;
    end
  end
  hosts[1].read_reg(REG_COUNTERS + 4 * CNT_RX_DUP_REQ, dup_req);
  hosts[1].read_reg(REG_COUNTERS + 4 * CNT_RX_DUP_NO_SPACE, no_space);
  if (up_while_held) begin
    hosts[1].wait_peer(0, PEER_UP, new_epoch);
    clear_all_counters();
    net.peak_gets[0][1] = 0;
    reopen_job_post(label);
    posted_new = 1;
    hosts[0].cycles(up_wait / 2);
  end

  // Release the reads and wait for the UP
  release_cycle = net.cycle;
  foreach (held_lines[i]) mem_hold_r_line[1].delete(held_lines[i]);
  if (!up_while_held) begin
    while (up_read == 0 && net.cycle < release_cycle + 100000) begin
      reopen_read_state(1, 0, state, epoch);
      if (state == PEER_UP) up_read = net.cycle;
    end
    check(up_read != 0, $sformatf("%s: node 1 peer 0 reached UP (reads state %0d epoch %0d)",
                                  label, state, epoch));
    hosts[1].wait_peer(0, PEER_UP, new_epoch);
  end
  net.epoch_opening[1][0] = -1;
  reopen_epoch = new_epoch;
  $display(
      "[%0t] %s: DOWN at cycle %0d with %0d of %0d copies and %0d of node 2's GETs read, UP read at %0d (%s), reads released at %0d, RX_DUP_REQ %0d RX_DUP_NO_SPACE %0d",
      $time, label, down_write, built, frames, blocked, up_read,
      up_while_held ? "jobs dropped" : "after the jobs", release_cycle, dup_req, no_space);
  check(dup_req > 0 && dup_req + no_space <= frames, $sformatf(
        "%s: node 1 took %0d of %0d copies as jobs, %0d dropped for lack of space", label,
        dup_req, frames, no_space));
  check(blocker ? blocked > 0 : built > 0, $sformatf(
        "%s: node 1 was reading for %s before the DOWN (%0d, %0d)", label,
        blocker ? "node 2's GETs" : "the copies", blocked, built));

  // New session: a full response credit of GETs
  if (!posted_new) begin
    hosts[1].cycles(500);
    clear_all_counters();
    net.peak_gets[0][1] = 0;
    reopen_job_post(label);
  end
  finish_episode({label, " new session"});
  hosts[1].cycles(2000);
  mem_log_on[1] = 0;
  stray = reopen_job_stray(label, tx_from, up_read, new_epoch);
  check(stray == 0, $sformatf("%s: %0d frames of node 1 after the UP are not of the new session",
                              label, stray));
  check(net.peak_gets[0][1] == RESP_CREDIT, $sformatf(
        "%s: node 0 held %0d GET records open at node 1 in the new session, credit %0d", label,
        net.peak_gets[0][1], RESP_CREDIT));
  check_counters({label, " new session"});
endtask

// GETs from node 0 past the response credit, with node 1's reads held for a while so that the
// whole credit is open at once
task automatic reopen_job_post(string label);
  wqe list[$];
  longint unsigned hold_end = net.cycle + 3000;
  for (int i = 0; i < RESP_CREDIT + 8; i++) begin
    wqe w = make_get(0, 1, 64 + 16 * (i % 8), 8192 + 128 * i, 8192 + 128 * i);
    mem_hold_r_line[1][w.raddr>>6] = hold_end;
    list.push_back(w);
  end
  $display("[%0t] %s: %0d GETs of the new session, reads held until cycle %0d", $time, label,
           list.size(), hold_end);
  post_all(0, list);
endtask

task automatic test_reopen_dup_job();
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  bring_up();
  fill_all();
  reopen_epoch = 1;
  review_start();
  for (int r = 0; r < rounds; r++) begin
    int job_wait = 100 + $urandom_range(700);
    int up_wait = 1000 + $urandom_range(3000);
    reopen_job_round($sformatf("reopen_dup_job round %0d", r), 8, job_wait, up_wait,
                     (r + $urandom_range(1)) % 2, NODES > 2 && r % 2 == 0);
    mem_hold_r_line[1].delete();
  end
  check(net.fence_violations == 0, "reopen_dup_job: no fence violation");
endtask

task automatic run_reopen_test(string name, output bit found);
  found = 1;
  case (name)
    "reopen_sweep": test_reopen_sweep();
    "reopen_dup_resp": test_reopen_dup_resp();
    "reopen_ack_race": test_reopen_ack_race();
    "reopen_dup_job": test_reopen_dup_job();
    default: found = 0;
  endcase
endtask
