// Rate and latency tests, included in tb_top

localparam real LINE_BYTES = 200.0e9 / 8.0 / 575.0e6;
localparam int WIRE_OVERHEAD = 8 + 4 + 12;
localparam int EPISODE = 512;

typedef struct {
  longint unsigned first;
  longint unsigned last;
  int bytes;
  int frame_type;
  int records;
  int psn;
  int ack_psn;
} port_frame_t;

// Port monitor of node 0
bit port_monitor_on;
longint unsigned port_cycle;
port_frame_t tx_log[$];
port_frame_t rx_log[$];
port_frame_t tx_current;
port_frame_t rx_current;
bit tx_open;
bit rx_open;
longint unsigned doorbell_log[$];
longint unsigned cqe_write_log[$];
longint unsigned read_log[$];
bit read_log_payload[$];
longint unsigned read_done_log[$];
bit read_done_payload[$];
bit read_is_payload[1024][$];
int payload_reads_open;
int payload_reads_peak;
int write_beats[$];
bit write_is_cqe[$];
int write_beats_done;
longint unsigned write_data_cycles[$];

function automatic port_frame_t frame_start(logic [511:0] data, longint unsigned cycle);
  port_frame_t f;
  f.first = cycle;
  f.last = 0;
  f.bytes = 0;
  f.frame_type = int'(data[42*8+:4]);
  f.records = int'(data[62*8+:8]);
  f.psn = int'({data[48*8+:8], data[49*8+:8], data[50*8+:8]});
  f.ack_psn = int'({data[51*8+:8], data[52*8+:8], data[53*8+:8]});
  return f;
endfunction

function automatic void port_monitor_start();
  tx_log.delete();
  rx_log.delete();
  doorbell_log.delete();
  cqe_write_log.delete();
  read_log.delete();
  read_log_payload.delete();
  read_done_log.delete();
  read_done_payload.delete();
  payload_reads_peak = payload_reads_open;
  port_monitor_on = 1;
endfunction

always @(posedge clk) begin
  if (port_monitor_on && !g_node[0].rst) begin
    // Frames leaving node 0
    if (g_node[0].tx_tvalid && g_node[0].tx_tready) begin
      if (!tx_open) tx_current = frame_start(g_node[0].tx_tdata, port_cycle);
      tx_open = 1;
      tx_current.bytes += $countones(g_node[0].tx_tkeep);
      if (g_node[0].tx_tlast) begin
        tx_current.last = port_cycle;
        tx_log.push_back(tx_current);
        tx_open = 0;
      end
    end

    // Frames arriving at node 0
    if (g_node[0].rx_tvalid && g_node[0].rx_tready) begin
      if (!rx_open) rx_current = frame_start(g_node[0].rx_tdata, port_cycle);
      rx_open = 1;
      rx_current.bytes += $countones(g_node[0].rx_tkeep);
      if (g_node[0].rx_tlast) begin
        rx_current.last = port_cycle;
        rx_log.push_back(rx_current);
        rx_open = 0;
      end
    end

    // Doorbell write data accepted
    if (vifs[0].wvalid && vifs[0].wready && vifs[0].awaddr == REG_SQ_TAIL)
      doorbell_log.push_back(port_cycle);

    // Payload reads open, told from ring fetches by address
    if (g_node[0].m_axi_rvalid && g_node[0].m_axi_rready && g_node[0].m_axi_rlast) begin
      int id;
      id = int'(g_node[0].m_axi_rid);
      if (read_is_payload[id].size() > 0) begin
        read_done_log.push_back(port_cycle);
        read_done_payload.push_back(read_is_payload[id][0]);
        if (read_is_payload[id].pop_front()) payload_reads_open--;
      end
    end
    if (g_node[0].m_axi_arvalid && g_node[0].m_axi_arready) begin
      bit payload;
      payload = g_node[0].m_axi_araddr >= LOCAL_BASE && g_node[0].m_axi_araddr < TARGET_BASE;
      read_is_payload[int'(g_node[0].m_axi_arid)].push_back(payload);
      read_log.push_back(port_cycle);
      read_log_payload.push_back(payload);
      if (payload) payload_reads_open++;
      if (payload_reads_open > payload_reads_peak) payload_reads_peak = payload_reads_open;
    end

    // Match W beats to their AW and keep the first data beat of each CQE write
    if (g_node[0].m_axi_awvalid && g_node[0].m_axi_awready) begin
      write_beats.push_back(int'(g_node[0].m_axi_awlen) + 1);
      write_is_cqe.push_back(g_node[0].m_axi_awaddr >= CQ_BASE &&
                             g_node[0].m_axi_awaddr < CQ_BASE + 16 * (1 << net.cq_log2[0]));
    end
    if (g_node[0].m_axi_wvalid && g_node[0].m_axi_wready) write_data_cycles.push_back(port_cycle);
    while (write_beats.size() > 0 && write_data_cycles.size() > 0) begin
      longint unsigned at;
      at = write_data_cycles.pop_front();
      if (write_is_cqe[0] && write_beats_done == 0) cqe_write_log.push_back(at);
      write_beats_done++;
      if (write_beats_done == write_beats[0]) begin
        void'(write_beats.pop_front());
        void'(write_is_cqe.pop_front());
        write_beats_done = 0;
      end
    end
  end
  port_cycle++;
end

//----------------------------------------------------------------------------
// Rate in steady state
//----------------------------------------------------------------------------

// Post one episode and ring its doorbell once it fits the ring. An episode that can never fit
// (inline PUTs), or any episode when reposting is asked for, is posted request by request as
// slots free, and the host rings the doorbell each time the ring fills.
task automatic post_episode(wqe list[$], bit repost);
  int size = 1 << hosts[0].sq_log2;
  int blocks = 0;
  foreach (list[i]) blocks += list[i].inline_data ? 1 + (list[i].length + 31) / 32 : 1;
  if (blocks <= size && !repost) begin
    bit [31:0] head;
    forever begin
      hosts[0].read_reg(REG_SQ_HEAD, head);
      hosts[0].sq_head_seen = int'(head[15:0]);
      if (((hosts[0].sq_tail - hosts[0].sq_head_seen) & 16'hFFFF) + blocks <= size) break;
      hosts[0].cycles(8);
    end
  end
  foreach (list[i]) hosts[0].post(list[i]);
  hosts[0].doorbell();
endtask

task automatic test_rate_steady();
  int episodes;
  int peers = NODES - 1;
  bit use_inline = $test$plusargs("RATE_INLINE");
  bit fenced = $test$plusargs("RATE_FENCED");
  bit repost = $test$plusargs("RATE_REPOST");
  string mode;
  bit posting = 1;
  longint unsigned window_start = 0, window_end = 0;
  int in_flight_peak = 0;
  real in_flight_sum = 0.0;
  longint unsigned in_flight_samples = 0;
  int first_frame = -1, end_frame = -1;
  longint unsigned bytes = 0, records = 0, cycles, all_bytes = 0;
  real wire_pct, goodput_pct, all_pct;
  real floor_pct;
  bit has_floor;

  if (!$value$plusargs("EPISODES=%d", episodes)) episodes = 16;
  has_floor = $value$plusargs("RATE_FLOOR=%f", floor_pct);
  mode = use_inline ? "inline" : "non-inline";
  if (fenced) mode = {mode, ", one fence per episode"};
  if (repost) mode = {mode, ", reposted as slots free"};
  check(peers >= 1, "the rate bench has peers");
  check(episodes >= 6, "enough episodes to leave out the ramp and the drain");

  // Bring up node 0 and its peers
  for (int n = 0; n < NODES; n++) begin
    hosts[n].configure(4096, 64);
    hosts[n].setup_rings(RING_LOG2, RING_LOG2);
  end
  for (int d = 1; d < NODES; d++) begin
    hosts[0].write_peer(d, PEER_UP, 1);
    hosts[d].write_peer(0, PEER_UP, 1);
  end
  start_services();
  clear_all_counters();
  fill_region(0, LOCAL_BASE, 4096);
  $display("[%0t] rate_steady: %0d episodes of %0d %s PUTs of 64 bytes to %0d peers, memory latency %0d",
           $time, episodes, EPISODE, mode, peers, mem_latency[0]);
  port_monitor_start();

  fork
    // Post episodes as completions free the ring
    begin
      for (int e = 0; e < episodes; e++) begin
        wqe list[$];
        for (int i = 0; i < EPISODE; i++) begin
          wqe w = make_put(0, 1 + i % peers, 64, 64 * (i / peers) + 4096 * e, 64 * (i % 64),
                           use_inline);
          w.fence = fenced && i == 0;
          list.push_back(w);
        end
        post_episode(list, repost);
        if (net.verbose) $display("[%0t] rate_steady: episode %0d posted", $time, e);
      end
      posting = 0;
    end

    // Sample requests in flight and mark the window from the end of episode 1 to the end of
    // episode E-3, so the ramp and the drain stay outside it
    begin
      while (posting || hosts[0].cq_count < hosts[0].posted.size()) begin
        int in_flight;
        @(posedge clk);
        in_flight = hosts[0].posted.size() - hosts[0].cq_count;
        if (in_flight > in_flight_peak) in_flight_peak = in_flight;
        if (window_start == 0 && hosts[0].cq_count >= 2 * EPISODE) window_start = port_cycle;
        if (window_end == 0 && hosts[0].cq_count >= (episodes - 2) * EPISODE)
          window_end = port_cycle;
        if (window_start != 0 && window_end == 0) begin
          in_flight_sum += in_flight;
          in_flight_samples++;
        end
      end
    end
  join
  finish_episode("rate_steady", 400000);

  // Count whole frames that start inside the window
  foreach (tx_log[i]) begin
    all_bytes += tx_log[i].bytes + WIRE_OVERHEAD;
    if (first_frame < 0 && tx_log[i].first >= window_start) first_frame = i;
    if (end_frame < 0 && tx_log[i].first >= window_end) end_frame = i;
  end
  check(first_frame >= 0 && end_frame > first_frame, $sformatf(
        "frames start inside the window (%0d to %0d)", window_start, window_end));
  if (first_frame >= 0 && end_frame > first_frame) begin
    for (int i = first_frame; i < end_frame; i++) begin
      bytes += tx_log[i].bytes + WIRE_OVERHEAD;
      if (tx_log[i].frame_type == FT_REQ) records += tx_log[i].records;
    end
    cycles = tx_log[end_frame].first - tx_log[first_frame].first;
    wire_pct = 100.0 * real'(bytes) / (real'(cycles) * LINE_BYTES);
    goodput_pct = 100.0 * real'(records * 64) / (real'(cycles) * LINE_BYTES);
    all_pct = 100.0 * real'(all_bytes) /
        (real'(tx_log[$].last + 1 - tx_log[0].first) * LINE_BYTES);

    // Report the figures
    $display("[%0t] rate_steady: window of %0d cycles holds %0d frames, %0d PUTs, %0d wire bytes",
             $time, cycles, end_frame - first_frame, records, bytes);
    $display("[%0t] rate_steady: wire rate %0.2f bytes a cycle, %0.1f%% of 200 Gb/s (%s)", $time,
             real'(bytes) / real'(cycles), wire_pct, mode);
    $display("[%0t] rate_steady: payload goodput %0.1f Gb/s, %0.1f%% of 200 Gb/s", $time,
             2.0 * goodput_pct, goodput_pct);
    $display("[%0t] rate_steady: whole run with ramp and drain %0.1f%% of 200 Gb/s", $time,
             all_pct);
    $display("[%0t] rate_steady: requests in flight peak %0d, mean %0.0f in the window", $time,
             in_flight_peak, in_flight_sum / real'(in_flight_samples));
    $display("[%0t] rate_steady: payload reads outstanding peak %0d", $time, payload_reads_peak);
    $display("[%0t] rate_steady: %0d doorbells for %0d episodes", $time, doorbell_log.size(),
             episodes);

    // Only the non-inline rate with a doorbell per episode has a target. A floor given with
    // +RATE_FLOOR is the figure that the previous release measured on the same bench, and it
    // holds a rate without a target from falling back.
    if (!use_inline && !fenced && !repost)
      check(wire_pct >= 90.0, $sformatf(
            "wire rate %0.1f%% reaches 90%% of 200 Gb/s", wire_pct));
    else if (has_floor)
      check(wire_pct >= floor_pct, $sformatf(
            "wire rate %0.2f%% (%s) holds the regression floor of %0.1f%%, the previous release's figure on this bench (not a target)",
            wire_pct, mode, floor_pct));
    else $display("[%0t] rate_steady: figure is informational, no target", $time);
  end
  port_monitor_on = 0;
  check_counters("rate_steady");
endtask

// First logged read event of one kind at or after a cycle
function automatic longint unsigned next_read(longint unsigned log[$], bit payload_flags[$],
                                              bit payload, longint unsigned after);
  foreach (log[i]) if (log[i] >= after && payload_flags[i] == payload) return log[i];
  return after;
endfunction

//----------------------------------------------------------------------------
// Latency of a lone PUT
//----------------------------------------------------------------------------
task automatic test_latency();
  int samples;
  int request_worst = 0, completion_worst = 0;
  int request_target = 24 + 2 * mem_latency[0];
  int completion_target = 16;
  if (!$value$plusargs("SAMPLES=%d", samples)) samples = 4;
  bring_up(RING_LOG2, RING_LOG2, 4096, 0);
  fill_all();
  port_monitor_start();

  for (int s = 0; s < samples; s++) begin
    wqe list[$];
    int doorbells = doorbell_log.size();
    int sent = tx_log.size();
    int received = rx_log.size();
    int written = cqe_write_log.size();
    int request = -1, ack = -1, cqe = -1;
    longint unsigned doorbell_at;

    // Post one PUT on a quiet engine and wait for its CQE
    hosts[0].cycles(200);
    list.push_back(make_put(0, 1, 64, 64 * s, 64 * s));
    post_all(0, list);
    finish_episode($sformatf("latency sample %0d", s));

    // Find its doorbell, REQ frame, ACK and CQE write
    check(doorbell_log.size() == doorbells + 1, $sformatf(
          "latency sample %0d: one doorbell (%0d seen)", s, doorbell_log.size() - doorbells));
    if (doorbell_log.size() <= doorbells) continue;
    doorbell_at = doorbell_log[doorbells];
    for (int i = sent; i < tx_log.size() && request < 0; i++)
      if (tx_log[i].frame_type == FT_REQ) request = i;
    check(request >= 0, $sformatf("latency sample %0d: REQ frame seen at the TX port", s));
    if (request < 0) continue;
    for (int i = received; i < rx_log.size() && ack < 0; i++)
      if (rx_log[i].frame_type == FT_ACK && rx_log[i].last > tx_log[request].last &&
          psn_diff(rx_log[i].ack_psn, tx_log[request].psn) >= 1 &&
          psn_diff(rx_log[i].ack_psn, tx_log[request].psn) < 24'h80_0000)
        ack = i;
    check(ack >= 0, $sformatf("latency sample %0d: ACK covering PSN %0d seen at the RX port", s,
                              tx_log[request].psn));
    if (ack < 0) continue;
    for (int i = written; i < cqe_write_log.size() && cqe < 0; i++)
      if (cqe_write_log[i] > rx_log[ack].last) cqe = i;
    check(cqe == written, $sformatf(
          "latency sample %0d: its CQE is written after the ACK (%0d CQE writes before it)", s,
          (cqe < 0 ? cqe_write_log.size() : cqe) - written));
    if (cqe < 0) continue;

    // Split the request latency at the memory port
    begin
      longint unsigned fetch_ar = next_read(read_log, read_log_payload, 0, doorbell_at);
      longint unsigned fetch_r = next_read(read_done_log, read_done_payload, 0, fetch_ar);
      longint unsigned payload_ar = next_read(read_log, read_log_payload, 1, fetch_r);
      longint unsigned payload_r = next_read(read_done_log, read_done_payload, 1, payload_ar);
      $display("[%0t] latency: sample %0d after the doorbell: ring fetch AR +%0d, R last +%0d, payload AR +%0d, R last +%0d",
               $time, s, fetch_ar - doorbell_at, fetch_r - doorbell_at,
               payload_ar - doorbell_at, payload_r - doorbell_at);
    end
    $display("[%0t] latency: sample %0d doorbell W at %0d, REQ first beat %0d cycles later, ACK last beat at %0d, CQE W %0d cycles later",
             $time, s, doorbell_at, tx_log[request].first - doorbell_at, rx_log[ack].last,
             cqe_write_log[cqe] - rx_log[ack].last);
    if (tx_log[request].first - doorbell_at > request_worst)
      request_worst = int'(tx_log[request].first - doorbell_at);
    if (cqe_write_log[cqe] - rx_log[ack].last > completion_worst)
      completion_worst = int'(cqe_write_log[cqe] - rx_log[ack].last);
  end

  // Check both figures against their targets
  check(request_worst <= request_target, $sformatf(
        "latency: doorbell to first REQ beat %0d cycles within %0d", request_worst, request_target));
  check(completion_worst <= completion_target, $sformatf(
        "latency: ACK to CQE %0d cycles within %0d", completion_worst, completion_target));
  $display("[%0t] latency: doorbell W to first REQ beat %0d cycles, target %0d (24 + 2 x %0d), %s",
           $time, request_worst, request_target, mem_latency[0],
           request_worst <= request_target ? "met" : "missed");
  $display("[%0t] latency: ACK last beat to CQE W %0d cycles, target %0d, %s", $time,
           completion_worst, completion_target,
           completion_worst <= completion_target ? "met" : "missed");
  port_monitor_on = 0;
  check_counters("latency");
endtask

//----------------------------------------------------------------------------
// Committed rate under loss
//----------------------------------------------------------------------------

// The rate bench twice, first without loss and then with frames dropped each way, each rate
// counted from the CQEs written between the end of episode 2 and the end of episode E-2
task automatic test_rate_loss();
  int episodes;
  int drop;
  int rto;
  int probe;
  int peers = NODES - 1;
  real rate[2];
  real ratio;
  if (!$value$plusargs("EPISODES=%d", episodes)) episodes = 16;
  if (!$value$plusargs("DROP=%d", drop)) drop = 10;
  if (!$value$plusargs("RTO=%d", rto)) rto = 8192;
  if (!$value$plusargs("PROBE=%d", probe)) probe = 1024;
  check(peers >= 1, "the rate bench has peers");
  check(episodes >= 6, "enough episodes to leave out the ramp and the drain");

  // Bring up node 0 and its peers
  for (int n = 0; n < NODES; n++) begin
    hosts[n].configure(4096, 64);
    hosts[n].setup_rings(RING_LOG2, RING_LOG2);
    hosts[n].write_reg(REG_RTO, rto);
    hosts[n].write_reg(REG_PROBE, probe);
  end
  for (int d = 1; d < NODES; d++) begin
    hosts[0].write_peer(d, PEER_UP, 1);
    hosts[d].write_peer(0, PEER_UP, 1);
  end
  start_services();
  clear_all_counters();
  fill_region(0, LOCAL_BASE, 4096);

  for (int phase = 0; phase < 2; phase++) begin
    string label = phase == 0 ? "rate_loss without loss" : "rate_loss with loss";
    int start_count = hosts[0].cq_count;
    bit posting = 1;
    longint unsigned window_start = 0, window_end = 0;
    int dropped = 0;
    int sent_again = net.retx_frames[0];

    // Drop frames each way between node 0 and every peer
    if (phase == 1) for (int d = 1; d < NODES; d++) net.faults.set_pair(0, d, drop, 0, 0, 0);
    $display("[%0t] %s: %0d episodes of %0d PUTs of 64 bytes to %0d peers, %0d frames in 1000 dropped each way, RTO %0d, PROBE %0d",
             $time, label, episodes, EPISODE, peers, phase == 0 ? 0 : drop, rto, probe);
    fork
      begin
        for (int e = 0; e < episodes; e++) begin
          wqe list[$];
          for (int i = 0; i < EPISODE; i++)
          list.push_back(make_put(0, 1 + i % peers, 64, 64 * (i / peers) + 4096 * e,
                                  64 * (i % 64)));
          post_episode(list, 0);
        end
        posting = 0;
      end
      begin
        while (posting || hosts[0].cq_count < hosts[0].posted.size()) begin
          @(posedge clk);
          if (window_start == 0 && hosts[0].cq_count - start_count >= 2 * EPISODE)
            window_start = net.cycle;
          if (window_end == 0 && hosts[0].cq_count - start_count >= (episodes - 2) * EPISODE)
            window_end = net.cycle;
        end
      end
    join
    finish_episode(label, 600000);
    for (int d = 1; d < NODES; d++) begin
      dropped += net.faults.dropped[0][d] + net.faults.dropped[d][0];
      net.faults.set_pair(0, d, 0, 0, 0, 0);
    end

    // Committed payload rate in the window
    rate[phase] = real'((episodes - 4) * EPISODE * 64 * 8) /
        (real'(window_end - window_start) * 1.739);
    $display("[%0t] %s: %0d requests committed in %0d cycles, %0.1f Gb/s of payload, %0d frames dropped, %0d sent again",
             $time, label, (episodes - 4) * EPISODE, window_end - window_start, rate[phase],
             dropped, net.retx_frames[0] - sent_again);
    if (phase == 1) check(dropped > 0, "rate_loss: frames were dropped");
  end

  // Loss target
  ratio = 100.0 * rate[1] / rate[0];
  $display("[%0t] rate_loss: committed rate with loss %0.1f%% of the rate without, target 70%%, %s",
           $time, ratio, ratio >= 70.0 ? "met" : "missed");
  check(ratio >= 70.0, $sformatf("rate_loss: committed rate %0.1f%% of the loss-free rate", ratio));
  for (int n = 0; n < NODES; n++) begin
    counter_expect[n][CNT_RX_DUP_REQ] = -1;
    counter_expect[n][CNT_RX_EXECUTING] = -1;
    counter_expect[n][CNT_RX_OUT_OF_WINDOW] = -1;
    counter_expect[n][CNT_RX_BAD_ACK] = -1;
    counter_expect[n][CNT_TIMEOUTS] = -1;
  end
  check_counters("rate_loss");
endtask
