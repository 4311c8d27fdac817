// Credit window, dispatch bound and same-word ordering tests

// A new REQ frame and the frames open before it, as the requester's ports show them
class credit_sample;
  longint unsigned t;
  int psn;
  int in_flight;
  bit throttle;
endclass

// Frames open after every event of the last walk, as a step function of the cycle
longint unsigned credit_step_time[$];
int credit_step_open[$];

bit credit_posting;
bit credit_poster_busy;
int credit_posted;

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------

// Bring the engines up with the credit and retransmission registers written before the peers
task automatic credit_bring_up(int credit_max, int period, int mtu = 4096, int hold = 64,
                               int rto = 65536, int retry_limit = 7);
  for (int n = 0; n < NODES; n++) begin
    hosts[n].configure(mtu, hold);
    hosts[n].write_reg(REG_CREDIT_MAX, credit_max);
    hosts[n].write_reg(REG_CREDIT_PERIOD, period);
    hosts[n].write_reg(REG_RTO, rto);
    hosts[n].write_reg(REG_RETRY_LIMIT, retry_limit);
    hosts[n].expect_reg(REG_CREDIT_MAX, credit_max, 32'h1FF, "CREDIT_MAX");
    hosts[n].expect_reg(REG_CREDIT_PERIOD, period, 32'hFFFF, "CREDIT_PERIOD");
    hosts[n].expect_reg(REG_RTO, rto, 32'hFF_FFFF, "RTO");
    hosts[n].expect_reg(REG_RETRY_LIMIT, retry_limit, 32'hF, "RETRY_LIMIT");
    hosts[n].setup_rings(10, 10);
  end
  for (int n = 0; n < NODES; n++)
  for (int d = 0; d < NODES; d++) if (d != n) hosts[n].write_peer(d, PEER_UP, 1);
  start_services();
  clear_all_counters();
endtask

// Take both ends of a pair DOWN and open them again with a new epoch
task automatic credit_reopen(int a, int b, int old_epoch, int new_epoch);
  hosts[a].write_peer(b, PEER_DOWN, old_epoch);
  hosts[b].write_peer(a, PEER_DOWN, old_epoch);
  hosts[a].write_reg(REG_PEERS + 16 * b, PEER_UP | (new_epoch << 8));
  hosts[b].write_reg(REG_PEERS + 16 * a, PEER_UP | (new_epoch << 8));
  hosts[a].wait_peer(b, PEER_UP, new_epoch);
  hosts[b].wait_peer(a, PEER_UP, new_epoch);
endtask

// Post 64-byte PUTs without a break until told to stop
task automatic credit_poster(int node, int dest);
  int i = 0;
  int limit;
  if (!$value$plusargs("POST_AHEAD=%d", limit)) limit = 1 << 20;
  credit_poster_busy = 1;
  while (credit_posting) begin
    if (hosts[node].posted.size() - hosts[node].cq_count >= limit) begin
      if (hosts[node].doorbell_due) hosts[node].doorbell();
      hosts[node].cycles(16);
      continue;
    end
    hosts[node].post(make_put(node, dest, 64, 64 * (i % 1024), 64 * (i % 256)));
    i++;
    if (i % 8 == 0) hosts[node].doorbell();
  end
  hosts[node].doorbell();
  credit_posted = i;
  credit_poster_busy = 0;
endtask

// Walk a requester's TX and RX streams in time order. A PUT-only frame counts as retired when
// an ACK PSN or SACK bit covers it and a frame with a GET or atomic when its RESP arrives, so
// the count of open frames is never above the requester's own.
function automatic void credit_walk(int requester, int responder, int tx_first, int rx_first,
                                    int epoch, ref credit_sample samples[$],
                                    ref longint unsigned throttles[$]);
  bit open_get[int];
  bit sent[int];
  int j = rx_first;
  int last_psn = -1;
  samples.delete();
  throttles.delete();
  credit_step_time.delete();
  credit_step_open.delete();
  for (int i = tx_first; i <= review_tx[requester].size(); i++) begin
    frame f = (i < review_tx[requester].size()) ? review_tx[requester][i] : null;

    // Answers that arrived before this frame's first beat
    while (j < review_rx[requester].size() && (f == null ||
                                                 review_rx[requester][j].t_last < f.t_first)) begin
      frame a = review_rx[requester][j++];
      int keys[$];
      if (a.b.size() < 64 || a.b[44] != responder || a.b[46] != epoch) continue;
      if (a.b[43] & 1) throttles.push_back(a.t_last);
      foreach (open_get[p]) keys.push_back(p);
      foreach (keys[k])
      if ((!open_get[keys[k]] && ack_covers(a.field(51, 3), a.field64(54), keys[k])) ||
          (open_get[keys[k]] && a.frame_type() == FT_RESP && a.field(48, 3) == keys[k]))
        open_get.delete(keys[k]);
      credit_step_time.push_back(a.t_last);
      credit_step_open.push_back(credit_open(open_get, last_psn));
    end
    if (f == null) break;
    if (!is_request(f, responder) || f.b[46] != epoch) continue;
    if (sent.exists(f.field(48, 3))) continue;
    begin
      credit_sample s = new();
      int psn = f.field(48, 3);
      s.t = f.t_first;
      s.psn = psn;
      s.in_flight = 1;
      s.throttle = f.b[43] & 1;
      foreach (open_get[p])
      if (psn_diff(psn, p) + 1 > s.in_flight) s.in_flight = psn_diff(psn, p) + 1;
      samples.push_back(s);
      sent[psn] = 1;
      open_get[psn] = request_has_get(f);
      last_psn = psn;
      credit_step_time.push_back(f.t_first);
      credit_step_open.push_back(s.in_flight);
    end
  end
endfunction

// Frames from the oldest open PSN to the last one sent
function automatic int credit_open(bit open_get[int], int last_psn);
  int count = 0;
  foreach (open_get[p]) if (psn_diff(last_psn, p) + 1 > count) count = psn_diff(last_psn, p) + 1;
  return count;
endfunction

function automatic int credit_open_at(longint unsigned t);
  int count = 0;
  foreach (credit_step_time[i]) if (credit_step_time[i] <= t) count = credit_step_open[i];
  return count;
endfunction

// Largest window the requester may hold at a cycle. Only the first THROTTLE frame of a credit
// period halves, and the tick phase is not known, so a frame counts only when it comes more than
// a period and the acceptance delay after the last one counted. The period that holds it then has
// a halving between a period before its last beat and its acceptance (accept cycles after the
// last beat). The halving is counted from the end of that span and regrowth from its start, less
// the tick that ends the halving's own period, so the bound never falls below the window.
function automatic int credit_bound(longint unsigned t, longint unsigned throttles[$],
                                    int credit_max, int period, int accept);
  int window = credit_max;
  longint unsigned previous = 0;
  bit any = 0;
  foreach (throttles[i]) begin
    if (throttles[i] + accept > t) break;
    if (any && throttles[i] <= previous + period + accept) continue;
    if (any) window += int'((throttles[i] - previous + accept + period) / period);
    if (window > credit_max) window = credit_max;
    window = (window / 2 < 1) ? 1 : window / 2;
    previous = throttles[i];
    any = 1;
  end
  if (any) window += int'((t - previous + period) / period);
  return (window > credit_max) ? credit_max : window;
endfunction

// Smallest window the requester may hold at a cycle. Every THROTTLE frame seen counts at once,
// and a tick is counted only where the period and the acceptance delay leave no doubt.
function automatic int credit_low(longint unsigned t, longint unsigned throttles[$],
                                  int credit_max, int period, int accept);
  int window = credit_max;
  longint unsigned previous = 0;
  bit any = 0;
  foreach (throttles[i]) begin
    if (throttles[i] > t) break;
    if (any && throttles[i] > previous + accept)
      window += credit_ticks(throttles[i] - previous - accept, period);
    if (window > credit_max) window = credit_max;
    window = (window / 2 < 1) ? 1 : window / 2;
    previous = throttles[i];
    any = 1;
  end
  if (any && t > previous + accept) window += credit_ticks(t - previous - accept, period);
  return (window > credit_max) ? credit_max : window;
endfunction

// Growth over an interval: the first tick after a THROTTLE frame adds nothing
function automatic int credit_ticks(longint unsigned length, int period);
  int ticks = int'(length / period);
  return (ticks > 1) ? ticks - 1 : 0;
endfunction

// Largest bound over the cycles in which the frame sent at t may have been formed
function automatic int credit_bound_formed(longint unsigned t, longint unsigned throttles[$],
                                           int credit_max, int period, int accept, int slack);
  longint unsigned from = (t > slack) ? t - slack : 0;
  int bound = credit_bound(t, throttles, credit_max, period, accept);
  int other = credit_bound(from, throttles, credit_max, period, accept);
  if (other > bound) bound = other;
  foreach (throttles[i]) begin
    longint unsigned edge_cycle = throttles[i] + accept - 1;
    if (edge_cycle < from || edge_cycle > t) continue;
    other = credit_bound(edge_cycle, throttles, credit_max, period, accept);
    if (other > bound) bound = other;
  end
  return bound;
endfunction

function automatic int credit_peak(credit_sample samples[$], longint unsigned from,
                                   longint unsigned to_cycle);
  int peak = 0;
  foreach (samples[i])
  if (samples[i].t >= from && samples[i].t < to_cycle && samples[i].in_flight > peak)
    peak = samples[i].in_flight;
  return peak;
endfunction

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// A THROTTLE episode halves the window, which then grows back one frame a period
task automatic test_credit_throttle();
  int credit_max, period, slack, accept, over, shown, slow_pct;
  int low_bound, low_seen;
  longint unsigned t_start, t_throttle_on, t_throttle_off, t_last, t_full;
  credit_sample samples[$];
  longint unsigned throttles[$];
  int early_throttles, late_throttles, own_throttles;
  int hold = 600;
  longint unsigned probe_from[$];
  longint unsigned probe_to[$];
  if (!$value$plusargs("CREDIT_MAX=%d", credit_max)) credit_max = 16;
  if (!$value$plusargs("CREDIT_PERIOD=%d", period)) period = 1024;
  if (!$value$plusargs("CREDIT_SLACK=%d", slack)) slack = 1024;
  if (!$value$plusargs("SLOW_PCT=%d", slow_pct)) slow_pct = 2;
  accept = 256;

  // One PUT a frame, so that the window limits the frames in flight
  credit_bring_up(credit_max, period, 64, 0);
  fill_all(65536);
  review_start();
  credit_posting = 1;
  fork
    credit_poster(0, 1);
  join_none
  t_start = net.cycle;
  $display("[%0t] credit_throttle: window %0d, period %0d, PUTs from node 0 to node 1", $time,
           credit_max, period);
  hosts[0].cycles(6000);

  // Slow the responder's writes and throttle above 64 bytes
  t_throttle_on = net.cycle;
  $display("[%0t] credit_throttle: node 1 writes slowed, RX_THROTTLE 64", $time);
  hosts[1].write_reg(REG_RX_THROTTLE, 64);
  hosts[1].expect_reg(REG_RX_THROTTLE, 64, 32'hFFFF, "RX_THROTTLE");
  mem_ready_pct[1] = slow_pct;
  hosts[0].cycles(8000);

  // Let the buffer drain and the window grow back
  t_throttle_off = net.cycle;
  $display("[%0t] credit_throttle: writes restored, RX_THROTTLE 12288", $time);
  mem_ready_pct[1] = 100;
  hosts[1].write_reg(REG_RX_THROTTLE, 12288);

  // Hold the answers to node 0 for part of every period, so that the frames sent during the hold
  // show the whole window
  hosts[0].cycles(2000);
  for (int k = 0; k < (credit_max < 20 ? credit_max : 20) + 6; k++) begin
    probe_from.push_back(net.cycle);
    net.hold_pair[1][0] = 1;
    hosts[0].cycles(hold);
    probe_to.push_back(net.cycle);
    net.release_held(1, 0);
    hosts[0].cycles(period - hold);
  end
  credit_posting = 0;
  while (credit_poster_busy) @(posedge clk);
  finish_episode("credit_throttle");

  // THROTTLE only from the slowed responder, and only while it was slowed
  credit_walk(0, 1, 0, 0, 1, samples, throttles);
  early_throttles = 0;
  late_throttles = 0;
  foreach (throttles[i]) begin
    if (throttles[i] < t_throttle_on) early_throttles++;
    if (throttles[i] > t_throttle_off + 4000) late_throttles++;
  end
  own_throttles = 0;
  foreach (review_tx[0][i]) if (review_tx[0][i].b.size() >= 64 && review_tx[0][i].b[43] & 1)
    own_throttles++;
  $display("[%0t] credit_throttle: %0d REQ frames, %0d THROTTLE frames from node 1", $time,
           samples.size(), throttles.size());
  foreach (throttles[i])
    $display("[%0t] credit_throttle: THROTTLE frame %0d ends at cycle %0d", $time, i, throttles[i]);
  check(throttles.size() > 0, "credit_throttle: node 1 sent THROTTLE while its writes were slow");
  check(early_throttles == 0, $sformatf(
        "credit_throttle: no THROTTLE before the threshold was lowered (%0d)", early_throttles));
  check(late_throttles == 0, $sformatf(
        "credit_throttle: no THROTTLE once the buffer drained (%0d)", late_throttles));
  check(own_throttles == 0, $sformatf(
        "credit_throttle: node 0 never throttled (%0d frames)", own_throttles));

  // Frames in flight never above the window the requester may have held when it formed them
  over = 0;
  shown = 0;
  low_bound = credit_max;
  low_seen = credit_max;
  foreach (samples[i]) begin
    int bound = credit_bound_formed(samples[i].t, throttles, credit_max, period, accept, slack);
    if (samples[i].t > t_throttle_on && samples[i].t < t_throttle_off) begin
      if (bound < low_bound) low_bound = bound;
    end
    if (samples[i].in_flight > bound) begin
      over++;
      if (shown++ < REPORT_LIMIT)
        $display(
            "credit_throttle: REQ psn %0d at cycle %0d with %0d frames open, window at most %0d",
            samples[i].psn,
            samples[i].t,
            samples[i].in_flight,
            bound
        );
    end
  end
  check(over == 0, $sformatf(
        "credit_throttle: %0d REQ frames left with more frames open than the window allows",
        over));
  check(low_bound <= credit_max / 2, $sformatf(
        "credit_throttle: the THROTTLE frames halved the window to %0d", low_bound));

  // Compare the frames open late in the episode with the bound of the THROTTLE frames seen. The
  // responder's write path holds several frames before its RX buffer passes RX_THROTTLE, so how
  // far the window stays shrunk depends on that depth and not on CREDIT_MAX.
  begin
    int late_peak = credit_peak(samples, t_throttle_off - 2000, t_throttle_off);
    int late_bound = 0;
    foreach (samples[i])
    if (samples[i].t >= t_throttle_off - 2000 && samples[i].t < t_throttle_off) begin
      int bound = credit_bound_formed(samples[i].t, throttles, credit_max, period, accept, slack);
      if (bound > late_bound) late_bound = bound;
    end
    $display("[%0t] credit_throttle: up to %0d frames open in the last 2000 cycles of the episode, window at most %0d",
             $time, late_peak, late_bound);
    check(late_peak > 0 && late_peak <= late_bound, $sformatf(
          "credit_throttle: %0d frames open late in the episode, window at most %0d", late_peak,
          late_bound));
    check(late_bound < credit_max, $sformatf(
          "credit_throttle: THROTTLE frames held the window below %0d late in the episode (%0d)",
          credit_max, late_bound));
  end

  // Window used in full before the episode
  begin
    int peak = credit_peak(samples, t_start, t_throttle_on);
    $display("[%0t] credit_throttle: up to %0d frames open before the episode", $time, peak);
    check(peak == credit_max, $sformatf(
          "credit_throttle: %0d frames open before the episode, window %0d", peak, credit_max));
  end

  // Frames open in each period after the last THROTTLE frame
  t_last = (throttles.size() > 0) ? throttles[$] : t_throttle_off;
  for (int k = 0; k <= credit_max + 4; k++) begin
    longint unsigned from = t_last + longint'(k) * period;
    $display("[%0t] credit_throttle: period %0d after the last THROTTLE: up to %0d frames open, bound %0d",
             $time, k, credit_peak(samples, from, from + period),
             credit_bound(from + period, throttles, credit_max, period, accept));
  end

  // Each hold shows the window: at least the lowest the regrowth allows, and the maximum at last
  foreach (probe_from[k]) begin
    int low = credit_low(probe_from[k], throttles, credit_max, period, accept);
    int high = credit_bound(probe_to[k], throttles, credit_max, period, accept);
    int seen = credit_open_at(probe_to[k]);
    $display("[%0t] credit_throttle: hold %0d from cycle %0d: %0d frames open, window %0d to %0d",
             $time, k, probe_from[k], seen, low, high);
    check(seen >= low, $sformatf(
          "credit_throttle: hold %0d from cycle %0d shows a window of %0d, regrowth gives at least %0d",
          k, probe_from[k], seen, low));
  end
  t_full = t_last + accept + longint'(credit_max + 1) * period;
  if (credit_max < 20)
    check(probe_from.size() > 0 && probe_from[$] > t_full, $sformatf(
          "credit_throttle: the last hold at cycle %0d follows the full regrowth at %0d",
          probe_from[$], t_full));
  check_counters("credit_throttle");
endtask

// Windows of one and two frames, and a CREDIT_MAX of 0 that acts as 1
task automatic test_credit_max_small();
  int settings[3] = '{1, 2, 0};
  int tx_first[NODES];
  int rx_first[NODES];
  credit_bring_up(settings[0], 1024, 4096, 0);
  fill_all();
  review_start();
  for (int mode = 0; mode < 3; mode++) begin
    int window = (settings[mode] == 0) ? 1 : settings[mode];
    string label = $sformatf("credit_max_small CREDIT_MAX %0d", settings[mode]);
    if (mode > 0) begin
      for (int n = 0; n < NODES; n++) hosts[n].write_reg(REG_CREDIT_MAX, settings[mode]);
      credit_reopen(0, 1, mode, mode + 1);
      clear_all_counters();
    end
    for (int n = 0; n < NODES; n++) begin
      tx_first[n] = review_tx[n].size();
      rx_first[n] = review_rx[n].size();
    end

    // Post full frames at once, enough for the frame count below whatever the bursts add, then
    // short bursts both ways
    $display("[%0t] %s: PUTs and GETs both ways", $time, label);
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      for (int i = 0; i < window + 7; i++)
        list.push_back(make_put(n, 1 - n, 4096, 0, 4096 * (i % 4)));
      post_all(n, list);
    end
    for (int burst = 0; burst < 24; burst++) begin
      for (int n = 0; n < NODES; n++) begin
        wqe list[$];
        for (int i = 0; i < 4; i++) list.push_back(random_request(n, 1 - n, WINDOW, 1024, 8));
        post_all(n, list);
      end
      hosts[0].cycles($urandom_range(300));
    end
    finish_episode(label);

    for (int n = 0; n < NODES; n++) begin
      credit_sample samples[$];
      longint unsigned throttles[$];
      int over = 0;
      int peak = 0;
      credit_walk(n, 1 - n, tx_first[n], rx_first[n], mode + 1, samples, throttles);
      foreach (samples[i]) begin
        if (samples[i].in_flight > peak) peak = samples[i].in_flight;
        if (samples[i].in_flight > window) begin
          over++;
          if (over <= REPORT_LIMIT)
            $display("%s: node %0d REQ psn %0d at cycle %0d with %0d frames open", label, n,
                     samples[i].psn, samples[i].t, samples[i].in_flight);
        end
      end
      $display("[%0t] %s: node %0d sent %0d REQ frames, up to %0d open", $time, label, n,
               samples.size(), peak);
      check(samples.size() >= 8, $sformatf("%s: node %0d sent several frames", label, n));
      check(throttles.size() == 0, $sformatf("%s: node %0d saw no THROTTLE", label, n));
      check(over == 0, $sformatf(
            "%s: node %0d sent %0d frames beyond a window of %0d", label, n, over, window));
      check(peak == window, $sformatf(
            "%s: node %0d filled its window of %0d (%0d open)", label, n, window, peak));
    end
    check_counters(label);
  end
endtask

// A peer that never answers holds many queued requests while the others go on
task automatic test_stall_peer();
  int stalled = NODES - 1;
  int rto, retry_limit;
  check(NODES >= 3, "stall_peer runs with at least three engines");
  if (NODES < 3) return;
  if (!$value$plusargs("RTO=%d", rto)) rto = 8192;
  if (!$value$plusargs("RETRY=%d", retry_limit)) retry_limit = 2;

  // The window or the 256-frame limit closes the stalled peer
  for (int mode = 0; mode < 2; mode++) begin
    string label = $sformatf("stall_peer mode %0d", mode);
    int stalled_count = (mode == 0) ? 180 : 420;
    int stalled_length = (mode == 0) ? 1024 : 64;
    int other_count = 200;
    int other_length = (mode == 0) ? 128 : 64;
    int mtu = (mode == 0) ? 4096 : 64;
    int epoch = mode + 1;
    wqe stalled_list[$];
    wqe other_list[$];
    wqe list[$];
    int first = 0;
    int formed, other_records, queued, landed_wrong, resends, done_before;
    longint unsigned t_posted, t_first_sent, t_down_seen, t_landed;
    longint unsigned resend_times[$];
    int resend_psns[$];
    bit [31:0] state;
    int values[NUM_COUNTERS];

    if (mode == 0) begin
      credit_bring_up(4, 1024, mtu, 64, rto, retry_limit);
      fill_all(32768);
      review_start();
    end else begin
      // Reopen the stalled peer at both ends and close the others' window by the frame limit
      for (int n = 0; n < NODES; n++) begin
        hosts[n].write_reg(REG_CREDIT_MAX, 256);
        hosts[n].set_mtu(mtu);
      end
      hosts[stalled].write_peer(0, PEER_DOWN, epoch - 1);
      hosts[0].write_reg(REG_PEERS + 16 * stalled, PEER_UP | (epoch << 8));
      hosts[stalled].write_reg(REG_PEERS, PEER_UP | (epoch << 8));
      hosts[0].wait_peer(stalled, PEER_UP, epoch);
      hosts[stalled].wait_peer(0, PEER_UP, epoch);
      for (int d = 1; d < NODES - 1; d++) credit_reopen(0, d, epoch - 1, epoch);
      clear_all_counters();
      first = review_tx[0].size();
    end
    net.faults.set_pair(0, stalled, 1000, 0, 0, 0);
    net.resend_allowed[0][stalled] = 1;
    net.resent[0][stalled] = 0;

    // The stalled peer's requests first, then the others' behind them in the ring
    for (int i = 0; i < stalled_count; i++) begin
      wqe w = make_put(0, stalled, stalled_length, (stalled_length * i) % 32768,
                       (stalled_length * i) % 16384);
      if (i % 40 == 1)
        w = make_get(0, stalled, stalled_length, (stalled_length * i) % 32768, 16384 + 1024 * (i % 16));
      stalled_list.push_back(w);
      list.push_back(w);
    end
    for (int i = 0; i < other_count; i++) begin
      wqe w = make_put(0, 1 + i % (NODES - 2), other_length, other_length * (i / (NODES - 2)),
                       other_length * i % 16384);
      other_list.push_back(w);
      list.push_back(w);
    end
    $display("[%0t] %s: %0d requests to stalled peer %0d, then %0d to the others", $time, label,
             stalled_count, stalled, other_count);
    t_posted = net.cycle;
    done_before = hosts[0].cq_count;
    post_all(0, list);

    // Wait until every request to the others has left and landed, or the peer went DOWN
    t_landed = 0;
    while (hosts[0].cq_count == done_before && net.cycle - t_posted < 4 * rto) begin
      int frames_now, other_now;
      hosts[0].cycles(64);
      other_records = 0;
      for (int d = 1; d < NODES - 1; d++) begin
        count_requests(0, d, first, frames_now, other_now);
        other_records += other_now;
      end
      if (other_records < other_count) continue;
      landed_wrong = 0;
      foreach (other_list[i])
      for (int b = 0; b < other_list[i].length; b++)
      if (memories[other_list[i].dest].read_byte(other_list[i].raddr + b) !=
          memories[0].read_byte(other_list[i].laddr + b))
        landed_wrong++;
      if (landed_wrong == 0) begin
        t_landed = net.cycle;
        break;
      end
    end

    // Records formed to the stalled peer, counting each PSN once
    formed = 0;
    begin
      bit seen_psn[int];
      for (int i = first; i < review_tx[0].size(); i++)
      if (is_request(review_tx[0][i], stalled) && !seen_psn.exists(review_tx[0][i].field(48, 3)))
      begin
        seen_psn[review_tx[0][i].field(48, 3)] = 1;
        formed += review_tx[0][i].b[62];
      end
    end
    queued = stalled_count - formed;
    hosts[0].read_reg(REG_PEERS + 16 * stalled, state);
    $display("[%0t] %s: %0d records formed to the stalled peer, %0d queued; %0d records to the others, all landed at cycle %0d",
             $time, label, formed, queued, other_records, t_landed);
    check(t_landed != 0, $sformatf(
          "%s: the others' PUTs left and landed while the stalled peer was UP", label));
    check(hosts[0].cq_count == done_before && state[1:0] == PEER_UP, $sformatf(
          "%s: the stalled peer was still UP with no CQE (%0d CQEs, state %0d)", label,
          hosts[0].cq_count - done_before, state[1:0]));
    check(queued > 128, $sformatf(
          "%s: more than 128 requests queued for the stalled peer (%0d)", label, queued));

    // Open frames end with RETRY_EXCEEDED, queued requests with PEER_DOWN
    foreach (stalled_list[i]) begin
      stalled_list[i].allowed.delete();
      stalled_list[i].allowed.push_back(i < formed ? ST_RETRY_EXCEEDED : ST_PEER_DOWN);
    end
    hosts[0].wait_done(8 * rto + 20000, label);
    if (hosts[0].cq_count < hosts[0].posted.size()) return;
    hosts[0].read_reg(REG_PEERS + 16 * stalled, state);
    check(state[1:0] == PEER_DOWN, $sformatf(
          "%s: the stalled peer is DOWN after the retry limit (state %0d)", label, state[1:0]));
    hosts[0].peer_state[stalled] = PEER_DOWN;
    net.peer_state[0][stalled] = PEER_DOWN;
    net.peer_down(0, stalled);

    // Timeouts of the oldest frame: one deadline a timeout, the retry limit, then DOWN
    t_first_sent = 0;
    resends = 0;
    begin
      bit seen_psn[int];
      for (int i = first; i < review_tx[0].size(); i++) begin
        frame f = review_tx[0][i];
        if (!is_request(f, stalled)) continue;
        if (t_first_sent == 0) t_first_sent = f.t_first;
        if (seen_psn.exists(f.field(48, 3))) begin
          resends++;
          resend_times.push_back(f.t_first);
          resend_psns.push_back(f.field(48, 3));
        end
        seen_psn[f.field(48, 3)] = 1;
      end
    end
    t_down_seen = stalled_list[0].t_cqe;
    $display("[%0t] %s: first frame to the stalled peer at cycle %0d, sent again at %p (PSNs %p), first CQE seen at %0d",
             $time, label, t_first_sent, resend_times, resend_psns, t_down_seen);
    check(resends == retry_limit, $sformatf(
          "%s: %0d frames sent again, retry limit %0d", label, resends, retry_limit));
    foreach (resend_times[k]) begin
      longint unsigned low = t_first_sent + longint'(k + 1) * rto;
      longint unsigned high = t_first_sent + longint'(k + 1) * (rto + 128) + 1024;
      check(resend_psns[k] == net.open_psn && resend_times[k] >= low && resend_times[k] <= high,
            $sformatf("%s: retransmission %0d of PSN %0d at cycle %0d, expected PSN %0d in %0d to %0d",
                      label, k + 1, resend_psns[k], resend_times[k], net.open_psn, low, high));
    end
    check(t_down_seen >= t_first_sent + longint'(retry_limit + 1) * rto &&
              t_down_seen <= t_first_sent + longint'(retry_limit + 1) * (rto + 128) + 4000,
          $sformatf("%s: CQEs of the stalled peer from cycle %0d, expiry %0d due at %0d", label,
                    t_down_seen, retry_limit + 1,
                    t_first_sent + longint'(retry_limit + 1) * rto));

    // The others' CQEs follow in ring order
    foreach (other_list[i])
    check(other_list[i].done && other_list[i].t_cqe >= t_down_seen, $sformatf(
          "%s: CQE of %s after the stalled peer's", label, other_list[i].describe()));

    // New requests to the DOWN peer fail in the decoder, the others still complete
    list.delete();
    for (int i = 0; i < 6; i++)
    list.push_back(make_put(0, (i % 2) ? stalled : 1 + i % (NODES - 2), 64, 20000 + 64 * i,
                            64 * i));
    post_all(0, list);
    finish_episode(label);

    // Counters: the switch dropped every frame of the pair
    hosts[0].read_counters(values);
    $display("[%0t] %s: node 0 TIMEOUTS %0d, RETRANSMITS %0d, TX_REQ %0d (%0d on the wire, %0d sent again)",
             $time, label, values[CNT_TIMEOUTS], values[CNT_RETRANSMITS], values[CNT_TX_REQ],
             net.tx_frames[0][FT_REQ] - base_tx[0][FT_REQ], resends);
    check(values[CNT_TX_REQ] == net.tx_frames[0][FT_REQ] - base_tx[0][FT_REQ] ||
              values[CNT_TX_REQ] == net.tx_frames[0][FT_REQ] - base_tx[0][FT_REQ] - resends,
          $sformatf("%s: TX_REQ counts the REQ frames sent", label));
    counter_expect[0][CNT_TX_REQ] = -1;
    counter_expect[0][CNT_TIMEOUTS] = retry_limit + 1;
    counter_expect[0][CNT_RETRANSMITS] = resends;
    counter_expect[0][CNT_RETRY_LIMIT] = 1;
    check_counters(label);
    net.faults.set_pair(0, stalled, 0, 0, 0, 0);
    net.resend_allowed[0][stalled] = 0;
  end
endtask

//----------------------------------------------------------------------------
// PUT and atomic on one remote word
//----------------------------------------------------------------------------

// Check one PUT and one atomic on a word against the ordering table
function automatic void check_put_word(wqe put, wqe atomic, longint unsigned start,
                                       longint unsigned seen, int order, string label,
                                       ref int saw_put[4], ref int put_lost);
  longint unsigned after_put = start;
  longint unsigned result = atomic.result_seen;
  longint unsigned written;
  bit [7:0] covered = 0;
  bit writes;
  bit ok;
  for (int b = 0; b < 8; b++) begin
    longint unsigned addr = atomic.raddr + b;
    if (addr >= put.raddr && addr < put.raddr + put.length) begin
      after_put[b*8+:8] = memories[0].read_byte(put.laddr + (addr - put.raddr));
      covered[b] = 1;
    end
  end
  ok = atomic.done && atomic.status_seen == ST_OK && put.done && put.status_seen == ST_OK;

  // Same epoch: before or after the PUT; a fence keeps ring order
  if (order == 0 || order == 3) ok &= (result == start || result == after_put);
  else if (order == 1) ok &= (result == after_put);
  else ok &= (result == start);
  writes = (atomic.opcode == OP_FADD) || (result == atomic.operand_a);
  written = apply_op_value(atomic, result);
  for (int b = 0; b < 8; b++) begin
    byte unsigned value = seen[b*8+:8];
    if (!covered[b]) ok &= (value == (writes ? written[b*8+:8] : start[b*8+:8]));
    else if (order == 1) ok &= (value == (writes ? written[b*8+:8] : after_put[b*8+:8]));
    else if (order == 2) ok &= (value == after_put[b*8+:8]);
    else ok &= (value == after_put[b*8+:8] || (writes && value == written[b*8+:8]));
  end
  if (result == after_put && after_put != start) saw_put[order]++;
  if (result == start && after_put != start && writes && covered != 0 &&
      seen[7:0] == written[7:0] && covered[0])
    put_lost++;
  check(ok, $sformatf(
        "%s: word %h from %h, PUT of %0d bytes at %h makes %h, %s returned %h and left %h",
        label,
        atomic.raddr,
        start,
        put.length,
        put.raddr,
        after_put,
        atomic.opcode == OP_FADD ? "FADD" : "CAS",
        result,
        seen
        ));
endfunction

// PUTs and atomics on the same words, in one epoch and across a fence
task automatic test_atomic_put_word();
  int rounds;
  int saw_put[4] = '{0, 0, 0, 0};
  int pairs[4] = '{0, 0, 0, 0};
  int put_lost = 0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  atomic_bring_up();
  for (int r = 0; r < rounds; r++) begin
    wqe puts[$];
    wqe atomics[$];
    longint unsigned starts[$];
    int orders[$];
    wqe list[$];
    string label = $sformatf("atomic_put_word round %0d", r);
    for (int i = 0; i < 40; i++) begin
      longint unsigned word = ATOMIC_BASE + 64'h100 * longint'(i);
      longint unsigned start = {$urandom, $urandom};
      int kind = $urandom_range(2);
      int order = (i % 4 == 3) ? 1 + $urandom_range(1) : 0;
      bit put_first = (order == 1) || (order == 0 && $urandom_range(1));
      longint unsigned after;
      wqe put, atomic;
      write_word(1, word, start);

      // The whole word, a part of it, or a longer run over it
      case (kind)
        0: put = make_put(0, 1, 8, 0, 256 * i);
        1: begin
          int offset = $urandom_range(7);
          put = make_put(0, 1, 1 + $urandom_range(7 - offset), 0, 256 * i);
          put.raddr = word + offset;
        end
        default: put = make_put(0, 1, 24 + $urandom_range(100), 0, 256 * i);
      endcase
      if (kind != 1) put.raddr = word - 8 * $urandom_range(kind == 0 ? 0 : 2);
      after = start;
      for (int b = 0; b < 8; b++)
      if (word + b >= put.raddr && word + b < put.raddr + put.length)
        after[b*8+:8] = memories[0].read_byte(put.laddr + (word + b - put.raddr));
      if ($urandom_range(1)) atomic = make_fadd(0, 1, word, {$urandom, $urandom});
      else atomic = make_cas(0, 1, word, $urandom_range(1) ? start : after, {$urandom, $urandom});
      if (order != 0) begin
        if (put_first) atomic.fence = 1;
        else put.fence = 1;
      end

      // Requests to other bytes between them, so that they share a frame or not
      if (put_first) list.push_back(put);
      else list.push_back(atomic);
      for (int k = $urandom_range(3); k > 0; k--)
      list.push_back(make_put(0, 1, 1 + $urandom_range(200), 8192 + 256 * $urandom_range(31),
                              12288 + $urandom_range(2000)));
      if (put_first) list.push_back(atomic);
      else list.push_back(put);
      if (order != 0) void'(expect_result(atomic, put_first ? after : start));
      puts.push_back(put);
      atomics.push_back(atomic);
      starts.push_back(start);
      orders.push_back(put_first ? order : (order == 0 ? 3 : 2));
      pairs[orders[$]]++;
    end

    // Post in bursts, so that a pair sometimes spans two frames
    $display("[%0t] %s: %0d PUT and atomic pairs", $time, label, puts.size());
    foreach (list[i]) begin
      hosts[0].post(list[i]);
      if ($urandom_range(5) == 0) begin
        hosts[0].doorbell();
        hosts[0].cycles($urandom_range(150));
      end
    end
    hosts[0].doorbell();
    for (int n = 0; n < NODES; n++) hosts[n].wait_done(300000, label);
    for (int n = 0; n < NODES; n++) hosts[n].check_idle(label);

    // Each pair against the ordering table
    foreach (atomics[i])
    check_put_word(puts[i], atomics[i], starts[i], read_word(1, atomics[i].raddr), orders[i],
                   label, saw_put, put_lost);

    // Hand the PUTs to the byte model, then take the words as checked above
    for (int n = 0; n < NODES; n++) hosts[n].resolve();
    foreach (atomics[i]) begin
      longint unsigned seen = read_word(1, atomics[i].raddr);
      for (int b = 0; b < 8; b++)
      model.images[1].set_known(atomics[i].raddr + b, seen[b*8+:8]);
    end
    void'(model.check_memories(NODES, label));
    begin_episode();
  end
  $display("[%0t] atomic_put_word: same epoch, PUT first in the ring: %0d of %0d atomics read the PUT's bytes",
           $time, saw_put[0], pairs[0]);
  $display("[%0t] atomic_put_word: same epoch, atomic first in the ring: %0d of %0d atomics read the PUT's bytes",
           $time, saw_put[3], pairs[3]);
  $display("[%0t] atomic_put_word: fenced: %0d of %0d and %0d of %0d; %0d atomics wrote over a PUT they did not read",
           $time, saw_put[1], pairs[1], saw_put[2], pairs[2], put_lost);
  check_counters("atomic_put_word");
endtask

// Post PUTs from one node to another in a short burst, one per frame
task automatic credit_burst(int node, int dest, int count);
  wqe list[$];
  for (int i = 0; i < count; i++) list.push_back(make_put(node, dest, 64, 65536 + 64 * i, 64 * i));
  post_all(node, list);
endtask

// Node 1 throttles node 0 with a burst of frames inside one credit period. The burst halves node
// 0's window once, or twice if a tick falls inside it, and never collapses it. The window then
// grows by one a period back to CREDIT_MAX.
task automatic test_credit_throttle_burst();
  int credit_max, period, slack, accept, hold, over, shown, burst_frames;
  longint unsigned t_start, t_stall, t_unstall, t_first, t_last, span;
  credit_sample samples[$];
  longint unsigned throttles[$];
  longint unsigned probe_from[$];
  longint unsigned probe_to[$];
  int seen[$];
  int own_throttles, outside;
  if (!$value$plusargs("CREDIT_MAX=%d", credit_max)) credit_max = 16;
  if (!$value$plusargs("CREDIT_PERIOD=%d", period)) period = 4096;
  if (!$value$plusargs("BURST_FRAMES=%d", burst_frames)) burst_frames = 24;
  slack = 1024;
  accept = 256;
  hold = 600;

  // One PUT a frame from node 0, so that the window limits the frames in flight
  credit_bring_up(credit_max, period, 64, 0);
  fill_all(131072);
  review_start();
  credit_posting = 1;
  fork
    credit_poster(0, 1);
  join_none
  t_start = net.cycle;
  $display("[%0t] credit_throttle_burst: window %0d, period %0d, PUTs from node 0 to node 1",
           $time, credit_max, period);
  hosts[0].cycles(6000);

  // Stall node 1's writes so that its RX buffer fills, and let it send a burst of REQs that all
  // carry THROTTLE
  hosts[1].write_reg(REG_RX_THROTTLE, 64);
  t_stall = net.cycle;
  mem_stall_writes[1] = 1;
  $display("[%0t] credit_throttle_burst: node 1 writes stalled, RX_THROTTLE 64, %0d PUTs to node 0",
           $time, burst_frames);
  hosts[1].cycles(200);
  credit_burst(1, 0, burst_frames);
  hosts[1].cycles(500);
  mem_stall_writes[1] = 0;
  t_unstall = net.cycle;
  hosts[1].write_reg(REG_RX_THROTTLE, 12288);
  $display("[%0t] credit_throttle_burst: node 1 writes run again", $time);

  // Hold the answers to node 0 for part of every period, so that the frames sent during the
  // hold show the whole window
  hosts[0].cycles(1500);
  for (int k = 0; k < credit_max / 2 + 6; k++) begin
    probe_from.push_back(net.cycle);
    net.hold_pair[1][0] = 1;
    hosts[0].cycles(hold);
    probe_to.push_back(net.cycle);
    net.release_held(1, 0);
    hosts[0].cycles(period - hold);
  end
  credit_posting = 0;
  while (credit_poster_busy) @(posedge clk);
  finish_episode("credit_throttle_burst");

  // The THROTTLE frames form one burst inside a period, and only node 1 sends them
  credit_walk(0, 1, 0, 0, 1, samples, throttles);
  check(throttles.size() >= 8, $sformatf(
        "credit_throttle_burst: node 1 sent a burst of THROTTLE frames (%0d)", throttles.size()));
  if (throttles.size() == 0) return;
  t_first = throttles[0];
  t_last = throttles[$];
  span = t_last - t_first;
  outside = 0;
  foreach (throttles[i]) if (throttles[i] < t_stall || throttles[i] > t_unstall + 2000) outside++;
  own_throttles = 0;
  foreach (review_tx[0][i])
  if (review_tx[0][i].b.size() >= 64 && review_tx[0][i].b[43] & 1) own_throttles++;
  $display("[%0t] credit_throttle_burst: %0d THROTTLE frames from cycle %0d to %0d, %0d REQ frames",
           $time, throttles.size(), t_first, t_last, samples.size());
  check(span + accept < period / 2, $sformatf(
        "credit_throttle_burst: the burst lasts %0d cycles, under half a period", span));
  check(outside == 0, $sformatf(
        "credit_throttle_burst: no THROTTLE frame outside the stall (%0d)", outside));
  check(own_throttles == 0, $sformatf(
        "credit_throttle_burst: node 0 never throttled (%0d frames)", own_throttles));
  begin
    int peak = credit_peak(samples, t_start, t_stall);
    $display("[%0t] credit_throttle_burst: up to %0d frames open before the burst", $time, peak);
    check(peak == credit_max, $sformatf(
          "credit_throttle_burst: %0d frames open before the burst, window %0d", peak, credit_max
          ));
  end

  // Frames formed after the burst stay within the window halved once and grown by one a period
  over = 0;
  shown = 0;
  foreach (samples[i]) begin
    int bound;
    if (samples[i].t <= t_first + accept + slack) continue;
    bound = credit_max / 2 + int'((samples[i].t - t_last) / period);
    if (bound > credit_max) bound = credit_max;
    if (samples[i].in_flight > bound) begin
      over++;
      if (shown++ < REPORT_LIMIT)
        $display("credit_throttle_burst: REQ psn %0d at cycle %0d with %0d frames open, window at most %0d",
                 samples[i].psn, samples[i].t, samples[i].in_flight, bound);
    end
  end
  check(over == 0, $sformatf(
        "credit_throttle_burst: %0d REQ frames left beyond the window halved once", over));

  // Each hold shows at least a quarter of the window, a tick in the burst allowed, plus the
  // ticks since, and the last one the whole window
  foreach (probe_from[k]) begin
    int ticks = int'((probe_from[k] - t_last - accept) / period);
    int low = credit_max / 4 + (ticks > 1 ? ticks - 1 : 0);
    int high = credit_max / 2 + int'((probe_to[k] - t_last) / period);
    if (low > credit_max) low = credit_max;
    if (high > credit_max) high = credit_max;
    seen.push_back(credit_open_at(probe_to[k]));
    $display("[%0t] credit_throttle_burst: hold %0d from cycle %0d: %0d frames open, window %0d to %0d",
             $time, k, probe_from[k], seen[k], low, high);
    check(seen[k] >= low && seen[k] <= high, $sformatf(
          "credit_throttle_burst: hold %0d shows a window of %0d, expected %0d to %0d", k,
          seen[k], low, high));
  end
  check(seen[$] == credit_max, $sformatf(
        "credit_throttle_burst: the window grew back to %0d (%0d)", credit_max, seen[$]));
  check_counters("credit_throttle_burst");
endtask

task automatic run_credit_test(string name, output bit found);
  found = 1;
  case (name)
    "credit_throttle": test_credit_throttle();
    "credit_throttle_burst": test_credit_throttle_burst();
    "credit_max_small": test_credit_max_small();
    "stall_peer": test_stall_peer();
    "atomic_put_word": test_atomic_put_word();
    default: found = 0;
  endcase
endtask
