// ACK priority and switch fault tests, included in tb_top

// Cycles an ACK request may wait at TX beyond the rest of the frame in progress
localparam int ACK_LATENCY = 4;
localparam int FAULT_WINDOW = 131072;
localparam int REPORT_LIMIT = 8;

// A posted request and the bytes it wrote
class tracked_request;
  wqe w;
  int writes[];
  bit seen;
  longint unsigned seen_at;
endclass

// A REQ frame waiting for the requester to see its ACK or RESP
class tracked_frame;
  int psn;
  bit has_get;
  tracked_request items[$];
endclass

// An ACK request waiting for a frame that carries it
class ack_wait;
  longint unsigned requested;
  int peer;
  int target;
  int wire_frame;
  int beats_before;
  longint unsigned stalls_before;
  bit first_seen;
  int other_peers;
  int stale_frames;
  bit done;
  bit over;
endclass

//----------------------------------------------------------------------------
// Port signals of every node, copied so that one process watches them all
//----------------------------------------------------------------------------
logic mon_rst[NODES];
logic mon_ack_valid[NODES];
logic [7:0] mon_ack_peer[NODES];
logic mon_tx_valid[NODES];
logic mon_tx_ready[NODES];
logic mon_tx_last[NODES];
logic [511:0] mon_tx_data[NODES];
logic [63:0] mon_tx_keep[NODES];
logic mon_rx_valid[NODES];
logic mon_rx_ready[NODES];
logic mon_rx_last[NODES];
logic [511:0] mon_rx_data[NODES];
logic [63:0] mon_rx_keep[NODES];
logic mon_aw_valid[NODES];
logic mon_aw_ready[NODES];
logic [63:0] mon_aw_addr[NODES];
logic [7:0] mon_aw_len[NODES];
logic mon_w_valid[NODES];
logic mon_w_ready[NODES];
logic [63:0] mon_w_strb[NODES];

for (genvar n = 0; n < NODES; n++) begin : g_fault_mon
  assign mon_rst[n] = g_node[n].rst;
`ifdef MR_GATE_LEVEL
  // The netlist keeps no hierarchy, so the ACK monitor of the fault tests is
  // left idle there. The fault tests do not run on the netlist.
  assign mon_ack_valid[n] = 1'b0;
  assign mon_ack_peer[n] = '0;
`else
  assign mon_ack_valid[n] = g_node[n].u_dut.u_engine.g_lane[0].u_lane.u_tx_arb.ack_req_valid;
  assign mon_ack_peer[n] = g_node[n].u_dut.u_engine.g_lane[0].u_lane.u_tx_arb.ack_req_peer;
`endif
  assign mon_tx_valid[n] = g_node[n].tx_tvalid;
  assign mon_tx_ready[n] = g_node[n].tx_tready;
  assign mon_tx_last[n] = g_node[n].tx_tlast;
  assign mon_tx_data[n] = g_node[n].tx_tdata;
  assign mon_tx_keep[n] = g_node[n].tx_tkeep;
  assign mon_rx_valid[n] = g_node[n].rx_tvalid;
  assign mon_rx_ready[n] = g_node[n].rx_tready;
  assign mon_rx_last[n] = g_node[n].rx_tlast;
  assign mon_rx_data[n] = g_node[n].rx_tdata;
  assign mon_rx_keep[n] = g_node[n].rx_tkeep;
  assign mon_aw_valid[n] = g_node[n].m_axi_awvalid;
  assign mon_aw_ready[n] = g_node[n].m_axi_awready;
  assign mon_aw_addr[n] = g_node[n].m_axi_awaddr;
  assign mon_aw_len[n] = g_node[n].m_axi_awlen;
  assign mon_w_valid[n] = g_node[n].m_axi_wvalid;
  assign mon_w_ready[n] = g_node[n].m_axi_wready;
  assign mon_w_strb[n] = g_node[n].m_axi_wstrb;
end

//----------------------------------------------------------------------------
// Monitor state
//----------------------------------------------------------------------------
bit fault_monitor_on;
bit ack_measure_on;

// Streams
frame mon_tx_frame[NODES];
frame mon_rx_frame[NODES];
bit mon_tx_open[NODES];
longint unsigned mon_tx_offered[NODES];
int mon_tx_id[NODES];
int mon_tx_beats[NODES];
int mon_tx_total[NODES][int];
longint unsigned mon_tx_stalls[NODES];
longint unsigned mon_aw_line[NODES][$];
int mon_aw_beats[NODES][$];
int mon_aw_done[NODES];
bit [63:0] mon_w_beats[NODES][$];

// ACK requests and their waits
ack_wait ack_open[NODES][$];
int put_only_rx[NODES][NODES][$];
int ack_requests[NODES];
int ack_unmapped[NODES];
int ack_served[NODES];
int ack_after_stale[NODES];
int ack_over_bound[NODES];
int ack_worst[NODES];
int ack_worst_bound[NODES];
int ack_worst_remaining[NODES];
int ack_worst_stalls[NODES];
longint unsigned ack_worst_cycle[NODES];
int ack_worst_excess[NODES];
int put_only_frames[NODES];

// Requests of the current round and the frames that carried them
tracked_request fault_items[$];
tracked_request put_at[NODES][longint unsigned];
tracked_request get_at_slot[NODES][int];
tracked_request put_lines[NODES][longint unsigned][$];
tracked_request land_lines[NODES][longint unsigned][$];
tracked_frame unseen[NODES][NODES][$];
bit first_left[NODES][NODES][int];
int unseen_in_epoch[NODES][int];
int put_next[NODES];
int land_next[NODES];

// Receive and send history for the duplicate counters
bit seen_req[NODES][NODES][int];
bit seen_resp[NODES][NODES][int];
bit resp_sent[NODES][NODES][int];
bit sack_sent[NODES][NODES][int];
bit ack_tx_valid[NODES][NODES];
int ack_tx_max[NODES][NODES];
bit ack_rx_valid[NODES][NODES];
int ack_rx_max[NODES][NODES];

// Counts since the last counter check
int req_copies[NODES];
int req_copies_done[NODES];
int get_copies[NODES];
int get_copies_done[NODES];
int resp_copies[NODES];
int resp_again[NODES];
int stale_acks[NODES];
int stray_bytes;
int fence_breaks;
int unmatched_records;

//----------------------------------------------------------------------------
// Frame helpers
//----------------------------------------------------------------------------
function automatic bit ack_covers(int ack_psn, bit [63:0] sack, int psn);
  int distance;
  int index;
  distance = psn_diff(ack_psn, psn);
  if (distance >= 1 && distance < 24'h80_0000) return 1;
  index = psn_diff(psn, ack_psn) - 1;
  return index >= 0 && index < 64 && sack[index];
endfunction

function automatic bit request_has_get(frame f);
  int offset;
  int op;
  int length;
  offset = 64;
  for (int r = 0; r < f.b[62] && offset + 16 <= f.b.size(); r++) begin
    op = f.b[offset] >> 4;
    length = (f.field(offset, 2) & 12'hFFF) + 1;
    if (op != OP_PUT) return 1;
    offset += 16 + round16(length);
  end
  return 0;
endfunction

function automatic bit [63:0] header_sack(logic [511:0] data);
  bit [63:0] value;
  for (int i = 0; i < 8; i++) value[i*8+:8] = data[(61-i)*8+:8];
  return value;
endfunction

function automatic int header_field(logic [511:0] data, int offset, int bytes);
  int value;
  value = 0;
  for (int i = 0; i < bytes; i++) value = (value << 8) | int'(data[(offset+i)*8+:8]);
  return value;
endfunction

function automatic frame append_beat(frame current, int node, logic [511:0] data,
                                     logic [63:0] keep, longint unsigned stamp);
  int count;
  int base;
  count = 0;
  for (int i = 0; i < 64; i++) if (keep[i]) count++;
  if (current == null) begin
    current = new();
    current.src_node = node;
    current.t_first = stamp;
  end
  base = current.b.size();
  current.b = new[base + count] (current.b);
  for (int i = 0; i < count; i++) current.b[base+i] = data[i*8+:8];
  return current;
endfunction

//----------------------------------------------------------------------------
// ACK requests
//----------------------------------------------------------------------------

// Cycles from the request to a beat taken at a stamp, leaving out TX stall cycles
function automatic int ack_count(int node, ack_wait a, longint unsigned stamp);
  return int'(stamp - a.requested) - int'(mon_tx_stalls[node] - a.stalls_before);
endfunction

function automatic int ack_remaining(int node, ack_wait a);
  if (a.wire_frame < 0 || !mon_tx_total[node].exists(a.wire_frame)) return 0;
  return mon_tx_total[node][a.wire_frame] - a.beats_before;
endfunction

function automatic void ack_over(int node, ack_wait a, string what, int count, int bound);
  if (!a.over) ack_over_bound[node]++;
  a.over = 1;
  if (count - bound > ack_worst_excess[node]) ack_worst_excess[node] = count - bound;
  if (ack_over_bound[node] <= REPORT_LIMIT)
    $display(
        "ack_priority: node %0d ACK request for peer %0d (PSN %0d) at cycle %0d: %s after %0d cycles, bound %0d (R %0d, %0d stall cycles left out)",
        node,
        a.peer,
        a.target,
        a.requested,
        what,
        count,
        bound,
        ack_remaining(
            node, a
        ),
        int'(mon_tx_stalls[node] - a.stalls_before)
    );
endfunction

// The next ACK frame after a request, and the one that carries it
function automatic void ack_frame_seen(int node, ack_wait a, int dst, bit carries,
                                       longint unsigned stamp);
  int count;
  int bound;
  count = ack_count(node, a, stamp);
  if (!a.first_seen) begin
    a.first_seen = 1;
    bound = ack_remaining(node, a) + ACK_LATENCY;
    if (count > bound) ack_over(node, a, "first ACK frame", count, bound);
  end
  if (dst != a.peer) begin
    a.other_peers++;
    return;
  end
  if (!carries) begin
    a.stale_frames++;
    return;
  end
  bound = ack_remaining(node, a) + ACK_LATENCY + a.other_peers +
      (a.stale_frames > 0 ? ACK_LATENCY : 0);
  a.done = 1;
  ack_served[node]++;
  if (a.stale_frames > 0) ack_after_stale[node]++;
  if (count > ack_worst[node]) begin
    ack_worst[node] = count;
    ack_worst_bound[node] = bound;
    ack_worst_remaining[node] = ack_remaining(node, a);
    ack_worst_stalls[node] = int'(mon_tx_stalls[node] - a.stalls_before);
    ack_worst_cycle[node] = a.requested;
  end
  if (count > bound) ack_over(node, a, "carried", count, bound);
endfunction

function automatic void ack_request(int node, int peer, longint unsigned stamp);
  ack_wait a;
  a = new();
  a.requested = stamp;
  a.peer = peer;
  a.target = -1;
  if (peer < NODES && put_only_rx[node][peer].size() > 0)
    a.target = put_only_rx[node][peer].pop_front();
  else ack_unmapped[node]++;
  // A first beat presented in this cycle opens the frame in progress
  if (mon_tx_open[node]) a.wire_frame = mon_tx_id[node];
  else if (mon_tx_valid[node]) a.wire_frame = mon_tx_id[node] + 1;
  else a.wire_frame = -1;
  a.beats_before = mon_tx_open[node] ? mon_tx_beats[node] : 0;
  a.stalls_before = mon_tx_stalls[node];
  a.first_seen = 0;
  a.other_peers = 0;
  a.stale_frames = 0;
  a.done = 0;
  a.over = 0;
  ack_requests[node]++;
  ack_open[node].push_back(a);
endfunction

// An ACK frame's first beat was taken
function automatic void ack_frame_left(int node, int dst, int ack_psn, bit [63:0] sack,
                                       longint unsigned stamp);
  ack_wait keep[$];
  for (int i = 0; i < ack_open[node].size(); i++) begin
    ack_wait a;
    a = ack_open[node][i];
    ack_frame_seen(node, a, dst, a.target < 0 || ack_covers(ack_psn, sack, a.target), stamp);
    if (!a.done) keep.push_back(a);
  end
  ack_open[node] = keep;
endfunction

//----------------------------------------------------------------------------
// Requester view: which requests the requester has seen answered
//----------------------------------------------------------------------------
function automatic void mark_seen(int node, tracked_frame t, longint unsigned stamp);
  foreach (t.items[i]) begin
    tracked_request r;
    r = t.items[i];
    if (r.seen) continue;
    r.seen = 1;
    r.seen_at = stamp;
    if (unseen_in_epoch[node].exists(r.w.epoch)) unseen_in_epoch[node][r.w.epoch]--;
  end
endfunction

// Match each record of a REQ frame to the request it carries
function automatic void request_left(int node, frame f);
  tracked_frame t;
  int dst;
  int offset;
  dst = f.b[45];
  if (dst >= NODES) return;
  t = new();
  t.psn = f.field(48, 3);
  t.has_get = 0;

  // Match only the first send. A copy can leave after its WQEs completed and their slots took
  // new WQEs, and the switch checks that it carries the records of the first send.
  if (first_left[node][dst].exists((f.b[46] << 24) | t.psn)) return;
  first_left[node][dst][(f.b[46]<<24)|t.psn] = 1;
  offset = 64;
  for (int r = 0; r < f.b[62] && offset + 16 <= f.b.size(); r++) begin
    int op;
    int length;
    int slot;
    longint unsigned raddr;
    op = f.b[offset] >> 4;
    length = (f.field(offset, 2) & 12'hFFF) + 1;
    slot = f.field(offset + 4, 2);
    raddr = f.field64(offset + 8);
    if (op == OP_PUT && put_at[dst].exists(raddr)) t.items.push_back(put_at[dst][raddr]);
    else if (op == OP_GET && get_at_slot[node].exists(
            slot
        ) && get_at_slot[node][slot].w.raddr == raddr)
      t.items.push_back(get_at_slot[node][slot]);
    else begin
      unmatched_records++;
      check(0, $sformatf(
            "node %0d REQ psn %0d record %0d (op %0d, %0d bytes at %h) matches a posted request",
            node,
            t.psn,
            r,
            op,
            length,
            raddr
            ));
    end
    if (op != OP_PUT) t.has_get = 1;
    offset += 16 + (op == OP_PUT ? round16(length) : 0);
  end
  unseen[node][dst].push_back(t);
endfunction

// A frame reached a node: note copies, ACK state and answers
function automatic void frame_arrived(int node, frame f, longint unsigned stamp);
  int src;
  int frame_type;
  int psn;
  int ack_psn;
  bit [63:0] sack;
  tracked_frame keep[$];
  if (f.b.size() < 64) return;
  src = f.b[44];
  if (src >= NODES || f.b[45] != node) return;
  frame_type = f.frame_type();
  psn = f.field(48, 3);
  ack_psn = f.field(51, 3);
  sack = f.field64(54);

  // Copies of REQ frames, and whether the original had been answered
  if (frame_type == FT_REQ) begin
    bit has_get;
    has_get = request_has_get(f);
    if (seen_req[node][src].exists(psn)) begin
      bit done;
      done = resp_sent[node][src].exists(psn) || sack_sent[node][src].exists(psn) ||
          (ack_tx_valid[node][src] && ack_covers(ack_tx_max[node][src], 0, psn));
      req_copies[node]++;
      if (done) req_copies_done[node]++;
      if (has_get) begin
        get_copies[node]++;
        if (done) get_copies_done[node]++;
      end
    end else begin
      seen_req[node][src][psn] = 1;
      if (!has_get) begin
        put_only_rx[node][src].push_back(psn);
        put_only_frames[node]++;
      end
    end
  end

  // Copies of RESP frames
  if (frame_type == FT_RESP) begin
    if (seen_resp[node][src].exists(psn)) resp_copies[node]++;
    else seen_resp[node][src][psn] = 1;
  end

  // ACK PSNs that arrive behind one already received
  if (ack_rx_valid[node][src] && psn_diff(
          ack_rx_max[node][src], ack_psn
      ) >= 1 && psn_diff(
          ack_rx_max[node][src], ack_psn
      ) < 24'h80_0000)
    stale_acks[node]++;
  else begin
    ack_rx_valid[node][src] = 1;
    ack_rx_max[node][src]   = ack_psn;
  end

  // Requests the requester now knows to be answered
  for (int i = 0; i < unseen[node][src].size(); i++) begin
    tracked_frame t;
    t = unseen[node][src][i];
    if ((!t.has_get && ack_covers(
            ack_psn, sack, t.psn
        )) || (t.has_get && frame_type == FT_RESP && psn == t.psn))
      mark_seen(node, t, stamp);
    else keep.push_back(t);
  end
  unseen[node][src] = keep;
endfunction

// A frame's first beat left a node
function automatic void frame_started(int node, logic [511:0] data, longint unsigned stamp);
  int dst;
  int frame_type;
  int ack_psn;
  int psn;
  bit [63:0] sack;
  dst = int'(data[45*8+:8]);
  frame_type = int'(data[42*8+:4]);
  psn = header_field(data, 48, 3);
  ack_psn = header_field(data, 51, 3);
  sack = header_sack(data);
  if (dst >= NODES) return;
  if (ack_measure_on && frame_type == FT_ACK) ack_frame_left(node, dst, ack_psn, sack, stamp);
  ack_tx_valid[node][dst] = 1;
  ack_tx_max[node][dst]   = ack_psn;
  for (int i = 0; i < 64; i++) if (sack[i]) sack_sent[node][dst][(ack_psn+1+i)&24'hFF_FFFF] = 1;
  if (frame_type == FT_RESP) begin
    if (resp_sent[node][dst].exists(psn)) resp_again[node]++;
    else resp_sent[node][dst][psn] = 1;
  end
endfunction

//----------------------------------------------------------------------------
// Memory writes: every byte belongs to one request, and fences hold at the write
//----------------------------------------------------------------------------
function automatic bit in_request_area(int node, longint unsigned addr);
  if (addr >= LOCAL_BASE && addr < LOCAL_BASE + FAULT_WINDOW) return 1;
  for (int r = 0; r < NODES; r++)
  if (r != node && addr >= target_base(r) && addr < target_base(r) + FAULT_WINDOW) return 1;
  return 0;
endfunction

function automatic void fence_held(tracked_request r, int node, longint unsigned stamp);
  int requester;
  int open_epochs[int];
  requester   = r.w.node;
  open_epochs = unseen_in_epoch[requester];
  foreach (open_epochs[e]) begin
    if (e >= r.w.epoch || open_epochs[e] == 0) continue;
    fence_breaks++;
    if (fence_breaks <= REPORT_LIMIT)
      check(0, $sformatf(
            "node %0d written at cycle %0d for %s of epoch %0d while %0d requests of epoch %0d are unanswered at node %0d",
            node,
            stamp,
            r.w.describe(),
            r.w.epoch,
            open_epochs[e],
            e,
            requester
            ));
  end
endfunction

function automatic void write_beat(int node, longint unsigned line, bit [63:0] strb,
                                   longint unsigned stamp);
  tracked_request candidates[$];
  bit claimed[64];
  if (!in_request_area(node, line * 64)) return;
  if (put_lines[node].exists(line)) candidates = put_lines[node][line];
  if (land_lines[node].exists(line))
    for (int i = 0; i < land_lines[node][line].size(); i++)
    candidates.push_back(land_lines[node][line][i]);
  foreach (claimed[b]) claimed[b] = 0;
  foreach (candidates[i]) begin
    tracked_request r;
    longint unsigned start;
    bit touched;
    r = candidates[i];
    start = (r.w.opcode == OP_PUT) ? r.w.raddr : r.w.laddr;
    touched = 0;
    for (int b = 0; b < 64; b++) begin
      longint unsigned addr;
      addr = line * 64 + b;
      if (!strb[b] || addr < start || addr >= start + r.w.length) continue;
      r.writes[addr-start]++;
      claimed[b] = 1;
      touched = 1;
    end
    if (touched) fence_held(r, node, stamp);
  end
  for (int b = 0; b < 64; b++)
  if (strb[b] && !claimed[b]) begin
    stray_bytes++;
    if (stray_bytes <= REPORT_LIMIT)
      check(0, $sformatf(
            "node %0d byte %h written at cycle %0d lies in no request's range",
            node,
            line * 64 + b,
            stamp
            ));
  end
endfunction

//----------------------------------------------------------------------------
// The monitor process
//----------------------------------------------------------------------------
always @(negedge clk) begin
  for (int n = 0; n < NODES && fault_monitor_on; n++) begin
    if (mon_rst[n]) begin
      mon_tx_frame[n] = null;
      mon_rx_frame[n] = null;
      mon_tx_open[n]  = 0;
      mon_tx_beats[n] = 0;
      mon_aw_line[n].delete();
      mon_aw_beats[n].delete();
      mon_aw_done[n] = 0;
      mon_w_beats[n].delete();
      continue;
    end

    // ACK requests see the wire as it was before this cycle's beat
    if (ack_measure_on && mon_ack_valid[n]) ack_request(n, int'(mon_ack_peer[n]), net.cycle);

    // TX stream
    if (mon_tx_valid[n] && !mon_tx_open[n]) begin
      mon_tx_open[n] = 1;
      mon_tx_offered[n] = net.cycle;
      mon_tx_id[n]++;
      mon_tx_beats[n] = 0;
    end
    if (mon_tx_valid[n] && !mon_tx_ready[n]) mon_tx_stalls[n]++;
    if (mon_tx_valid[n] && mon_tx_ready[n]) begin
      if (mon_tx_beats[n] == 0) frame_started(n, mon_tx_data[n], net.cycle);
      mon_tx_beats[n]++;
      mon_tx_frame[n] =
          append_beat(mon_tx_frame[n], n, mon_tx_data[n], mon_tx_keep[n], net.cycle);
      if (mon_tx_last[n]) begin
        mon_tx_total[n][mon_tx_id[n]] = mon_tx_beats[n];
        mon_tx_open[n] = 0;
        mon_tx_beats[n] = 0;
        if (mon_tx_frame[n].b.size() >= 64 && mon_tx_frame[n].frame_type() == FT_REQ)
          request_left(n, mon_tx_frame[n]);
        mon_tx_frame[n] = null;
      end
    end

    // Writes, W beats in AW order
    if (mon_aw_valid[n] && mon_aw_ready[n]) begin
      mon_aw_line[n].push_back(mon_aw_addr[n] >> 6);
      mon_aw_beats[n].push_back(int'(mon_aw_len[n]) + 1);
    end
    if (mon_w_valid[n] && mon_w_ready[n]) mon_w_beats[n].push_back(mon_w_strb[n]);
    while (mon_aw_line[n].size() > 0 && mon_w_beats[n].size() > 0) begin
      write_beat(n, mon_aw_line[n][0] + longint'(mon_aw_done[n]), mon_w_beats[n].pop_front(),
                 net.cycle);
      mon_aw_done[n]++;
      if (mon_aw_done[n] == mon_aw_beats[n][0]) begin
        void'(mon_aw_line[n].pop_front());
        void'(mon_aw_beats[n].pop_front());
        mon_aw_done[n] = 0;
      end
    end

    // RX stream
    if (mon_rx_valid[n] && mon_rx_ready[n]) begin
      mon_rx_frame[n] =
          append_beat(mon_rx_frame[n], n, mon_rx_data[n], mon_rx_keep[n], net.cycle);
      if (mon_rx_last[n]) begin
        frame_arrived(n, mon_rx_frame[n], net.cycle);
        mon_rx_frame[n] = null;
      end
    end
  end
end

// Move frames the switch released into the MAC queues
always @(negedge clk) begin
  if (!net.faults.idle()) begin
    net.faults.tick(net.cycle);
    for (int n = 0; n < NODES; n++)
    while (net.faults.released[n].size() > 0)
    net.rx_queue[n].push_back(net.faults.released[n].pop_front());
  end
end

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------
function automatic void clear_fault_counts();
  for (int n = 0; n < NODES; n++) begin
    req_copies[n] = 0;
    req_copies_done[n] = 0;
    get_copies[n] = 0;
    get_copies_done[n] = 0;
    resp_copies[n] = 0;
    resp_again[n] = 0;
    stale_acks[n] = 0;
  end
endfunction

function automatic void start_round();
  fault_items.delete();
  for (int n = 0; n < NODES; n++) begin
    put_at[n].delete();
    put_lines[n].delete();
    land_lines[n].delete();
    put_next[n]  = 0;
    land_next[n] = 0;
  end
endfunction

function automatic void track(wqe w);
  tracked_request  r;
  longint unsigned start;
  r = new();
  r.w = w;
  r.writes = new[w.length];
  r.seen = 0;
  fault_items.push_back(r);
  if (!unseen_in_epoch[w.node].exists(w.epoch)) unseen_in_epoch[w.node][w.epoch] = 0;
  unseen_in_epoch[w.node][w.epoch]++;
  if (w.opcode == OP_PUT) begin
    put_at[w.dest][w.raddr] = r;
    for (longint unsigned line = w.raddr >> 6; line <= (w.raddr + w.length - 1) >> 6; line++)
    put_lines[w.dest][line].push_back(r);
  end else begin
    get_at_slot[w.node][w.slot] = r;
    for (longint unsigned line = w.laddr >> 6; line <= (w.laddr + w.length - 1) >> 6; line++)
    land_lines[w.node][line].push_back(r);
  end
endfunction

function automatic int random_length();
  int pick;
  pick = $urandom_range(99);
  if (pick < 45) return 1 + $urandom_range(63);
  if (pick < 75) return 65 + $urandom_range(447);
  if (pick < 95) return 513 + $urandom_range(3582);
  return 4096;
endfunction

// One request with its own remote PUT range or local landing range
function automatic wqe fault_request(int node, int dest, int put_pct, int inline_pct,
                                     int fence_pct, int length);
  wqe w;
  bit is_put;
  int gap;
  is_put = ($urandom_range(99) < put_pct);
  gap = $urandom_range(40);
  if (is_put && put_next[node] + gap + length > FAULT_WINDOW) is_put = 0;
  if (!is_put && land_next[node] + gap + length > FAULT_WINDOW) return null;
  if (is_put) begin
    w = make_put(
        node,
        dest,
        length,
        put_next[node] + gap,
        $urandom_range(
            FAULT_WINDOW - length
        ),
        length <= 96 && $urandom_range(
            99) < inline_pct
    );
    put_next[node] += gap + length;
  end else begin
    w = make_get(node, dest, length, $urandom_range(FAULT_WINDOW - length),
                 land_next[node] + gap);
    land_next[node] += gap + length;
  end
  w.fence = ($urandom_range(99) < fence_pct);
  return w;
endfunction

// Post a round of requests from every node to the next one, tracking each
task automatic post_fault_round(int count, int put_pct, int inline_pct, int fence_pct,
                                int long_pct = 0);
  start_round();
  for (int n = 0; n < NODES; n++) begin
    int dest;
    dest = (n + 1) % NODES;
    for (int i = 0; i < count; i++) begin
      wqe w;
      w = fault_request(
          n,
          dest,
          put_pct,
          inline_pct,
          fence_pct,
          ($urandom_range(
              99) < long_pct) ? 4096 : random_length()
      );
      if (w == null) break;
      hosts[n].post(w);
      track(w);
    end
    hosts[n].doorbell();
  end
endtask

// Every request answered to its requester, and every byte written exactly once
function automatic void check_round(string label);
  int unseen_count;
  int wrong_writes;
  unseen_count = 0;
  wrong_writes = 0;
  foreach (fault_items[i]) begin
    tracked_request r;
    int bad;
    r = fault_items[i];
    if (!r.w.done || r.w.status_seen != ST_OK) continue;
    if (!r.seen) begin
      unseen_count++;
      if (unseen_count <= REPORT_LIMIT)
        $display("%s: no ACK or RESP reached the requester for %s", label, r.w.describe());
    end
    bad = 0;
    foreach (r.writes[b]) if (r.writes[b] != 1) bad++;
    if (bad > 0) begin
      wrong_writes++;
      if (wrong_writes <= REPORT_LIMIT)
        $display(
            "%s: %0d bytes of %s not written exactly once (first byte %0d times)",
            label,
            bad,
            r.w.describe(),
            r.writes[0]
        );
    end
  end
  $display("[%0t] %s: %0d requests, %0d without an answer seen, %0d not written exactly once",
           $time, label, fault_items.size(), unseen_count, wrong_writes);
  check(unseen_count == 0, $sformatf("%s: the requester saw an answer for every request", label));
  check(wrong_writes == 0, $sformatf("%s: every request wrote its bytes exactly once", label));
  check(stray_bytes == 0, $sformatf(
        "%s: no byte written outside a request (%0d)", label, stray_bytes));
  check(fence_breaks == 0, $sformatf(
        "%s: no write after a fence before the requester saw the earlier answers (%0d)",
        label,
        fence_breaks
        ));
  check(unmatched_records == 0, $sformatf(
        "%s: every REQ record matches a request (%0d)", label, unmatched_records));
endfunction

// Wait until the switch holds nothing and no node has sent for a while
task automatic wait_switch_quiet(int limit = 200000);
  longint unsigned start = net.cycle;
  int sent;
  int quiet = 0;
  while (quiet < 2 && net.cycle - start < limit) begin
    sent = 0;
    for (int n = 0; n < NODES; n++)
    sent += net.tx_frames[n][FT_REQ] + net.tx_frames[n][FT_RESP] + net.tx_frames[n][FT_ACK];
    hosts[0].cycles(1000);
    for (int n = 0; n < NODES; n++)
    sent -= net.tx_frames[n][FT_REQ] + net.tx_frames[n][FT_RESP] + net.tx_frames[n][FT_ACK];
    if (sent == 0 && net.faults.idle() && net.rx_queue[0].size() == 0 &&
        net.rx_queue[NODES-1].size() == 0)
      quiet++;
    else quiet = 0;
  end
  check(quiet >= 2, "the switch drained");
endtask

// Duplicate and answer counters against what the switch delivered
task automatic check_fault_counters(string label, bit ordered);
  for (int n = 0; n < NODES; n++) begin
    int values[NUM_COUNTERS];
    int duplicates;
    hosts[n].read_counters(values);
    duplicates = values[CNT_RX_DUP_REQ] + values[CNT_RX_EXECUTING] + values[CNT_RX_DUP_NO_SPACE] +
        values[CNT_RX_OUT_OF_WINDOW];
    $display(
        "[%0t] %s: node %0d received %0d REQ copies (%0d of answered frames, %0d with GETs), RX_DUP_REQ %0d, RX_EXECUTING %0d, RX_DUP_NO_SPACE %0d, RX_OUT_OF_WINDOW %0d",
        $time, label, n, req_copies[n], req_copies_done[n], get_copies[n], values[CNT_RX_DUP_REQ],
        values[CNT_RX_EXECUTING], values[CNT_RX_DUP_NO_SPACE], values[CNT_RX_OUT_OF_WINDOW]);
    $display(
        "[%0t] %s: node %0d sent %0d RESPs again, received %0d RESP copies (RX_DUP_RESP %0d, RX_STRAY_RESP %0d), %0d stale ACK PSNs (RX_BAD_ACK %0d)",
        $time, label, n, resp_again[n], resp_copies[n], values[CNT_RX_DUP_RESP],
        values[CNT_RX_STRAY_RESP], stale_acks[n], values[CNT_RX_BAD_ACK]);
    check(duplicates == req_copies[n], $sformatf(
          "%s: node %0d counted each of %0d REQ copies once (%0d)",
          label,
          n,
          req_copies[n],
          duplicates
          ));
    check(values[CNT_RX_DUP_REQ] + values[CNT_RX_DUP_NO_SPACE] >= req_copies_done[n], $sformatf(
          "%s: node %0d answered again the %0d copies of answered frames",
          label,
          n,
          req_copies_done[n]
          ));
    check(values[CNT_RX_DUP_NO_SPACE] <= get_copies[n], $sformatf(
          "%s: node %0d RX_DUP_NO_SPACE only for copies with GETs", label, n));
    check(
        resp_again[n] <= get_copies[n] &&
              resp_again[n] + values[CNT_RX_DUP_NO_SPACE] >= get_copies_done[n],
        $sformatf(
        "%s: node %0d read GETs again for copies of answered frames (%0d RESPs again, %0d such copies)",
        label,
        n,
        resp_again[n],
        get_copies_done[n]
        ));
    check(values[CNT_RX_DUP_RESP] + values[CNT_RX_STRAY_RESP] == resp_copies[n], $sformatf(
          "%s: node %0d counted each of %0d RESP copies once", label, n, resp_copies[n]));
    if (ordered)
      check(values[CNT_RX_BAD_ACK] == 0, $sformatf(
            "%s: node %0d no RX_BAD_ACK when frames keep their order", label, n));
    else
      check(values[CNT_RX_BAD_ACK] <= stale_acks[n], $sformatf(
            "%s: node %0d RX_BAD_ACK only for stale ACK PSNs", label, n));
    counter_expect[n][CNT_RX_DUP_REQ] = -1;
    counter_expect[n][CNT_RX_EXECUTING] = -1;
    counter_expect[n][CNT_RX_DUP_NO_SPACE] = -1;
    counter_expect[n][CNT_RX_DUP_RESP] = -1;
    counter_expect[n][CNT_RX_STRAY_RESP] = -1;
    counter_expect[n][CNT_RX_BAD_ACK] = -1;
    if (net.faults.dropped[0][1] + net.faults.dropped[1][0] > 0) counter_expect[n][CNT_TIMEOUTS] = -1;
  end
  check_counters(label);
  clear_fault_counts();
endtask

function automatic void print_faults();
  for (int s = 0; s < NODES; s++)
  for (int d = 0; d < NODES; d++) if (s != d) $display("switch %s", net.faults.summary(s, d));
endfunction

// Start the monitors and let duplicated REQs be answered twice
task automatic fault_bring_up();
  bring_up();
  fill_all(FAULT_WINDOW);
  clear_fault_counts();
  fault_monitor_on = 1;
  for (int n = 0; n < NODES; n++) for (int d = 0; d < NODES; d++) net.reanswers[n][d] = 1;
endtask

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// ACK requests under full load both ways: wait until a frame carries them
task automatic test_ack_priority();
  int rounds;
  int requests;
  int violations;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  fault_bring_up();
  ack_measure_on = 1;
  for (int r = 0; r < rounds; r++) begin
    string label;
    label = $sformatf("ack_priority round %0d", r);
    $display("[%0t] %s: long PUTs, GETs and short PUTs both ways", $time, label);
    post_fault_round(200, 60, 0, 0, 40);
    finish_episode(label, 400000);
    check_round(label);
  end
  wait_switch_quiet();
  ack_measure_on = 0;
  requests = 0;
  violations = 0;
  for (int n = 0; n < NODES; n++) begin
    $display(
        "[%0t] ack_priority: node %0d: %0d ACK requests after %0d PUT-only frames, %0d carried by ACK frames (%0d behind an older ACK frame), %0d never carried",
        $time, n, ack_requests[n], put_only_frames[n], ack_served[n], ack_after_stale[n],
        ack_open[n].size());
    $display(
        "[%0t] ack_priority: node %0d: worst wait %0d cycles without stalls from the request at cycle %0d, bound %0d (R %0d + %0d), %0d TX stall cycles left out of it and %0d in all; %0d waits over the bound, by up to %0d cycles",
        $time, n, ack_worst[n], ack_worst_cycle[n], ack_worst_bound[n], ack_worst_remaining[n],
        ack_worst_bound[n] - ack_worst_remaining[n], ack_worst_stalls[n], mon_tx_stalls[n],
        ack_over_bound[n], ack_worst_excess[n]);
    requests += ack_served[n];
    violations += ack_over_bound[n];
    check(ack_open[n].size() == 0, $sformatf(
          "ack_priority: node %0d every ACK request reached the wire (%0d left)",
          n,
          ack_open[n].size()
          ));
    check(ack_unmapped[n] == 0, $sformatf(
          "ack_priority: node %0d each ACK request follows a PUT-only frame (%0d without one)",
          n,
          ack_unmapped[n]
          ));
  end
  check(requests > 0, "ack_priority: ACK requests were measured");
  check(violations == 0, $sformatf(
        "ack_priority: %0d ACK requests waited past the bound", violations));
  check_fault_counters("ack_priority", 1);
endtask

// Random PUT and GET rounds with fences while the switch misbehaves
task automatic fault_rounds(string name, int drop, int dup, int reorder, int delay, bit ordered,
                            int count = 64, int limit = 300000);
  int rounds;
  int rto;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  if (!$value$plusargs("RTO=%d", rto)) rto = 8192;
  fault_bring_up();

  // Lost frames wait for the timer when no later frame shows the hole
  if (drop > 0) for (int n = 0; n < NODES; n++) hosts[n].write_reg(REG_RTO, rto);
  net.faults.set_pair(0, 1, drop, dup, reorder, delay);
  for (int r = 0; r < rounds; r++) begin
    string label;
    label = $sformatf("%s round %0d", name, r);
    $display("[%0t] %s", $time, label);
    post_fault_round(count, 55, 30, 12);
    finish_episode(label, limit);
    check_round(label);
  end
  wait_switch_quiet();
  print_faults();
  check(net.faults.dropped[0][1] + net.faults.dropped[1][0] >= (drop > 0), $sformatf(
        "%s: frames were dropped", name));
  check(net.faults.duplicated[0][1] + net.faults.duplicated[1][0] >= (dup > 0), $sformatf(
        "%s: frames were duplicated", name));
  check(net.faults.overtaken[0][1] + net.faults.overtaken[1][0] >= (reorder > 0), $sformatf(
        "%s: frames were reordered", name));
  check(net.faults.delayed[0][1] + net.faults.delayed[1][0] >= (delay > 0), $sformatf(
        "%s: frames were delayed", name));
  check_fault_counters(name, ordered);
endtask

task automatic test_fault_dup();
  fault_rounds("fault_dup", 0, 150, 0, 0, 0);
endtask

task automatic test_fault_reorder();
  fault_rounds("fault_reorder", 0, 0, 150, 0, 0);
endtask

task automatic test_fault_delay();
  fault_rounds("fault_delay", 0, 0, 0, 150, 1);
endtask

task automatic test_fault_mix();
  int drop;
  if (!$value$plusargs("DROP=%d", drop)) drop = 0;
  fault_rounds("fault_mix", drop, 100, 100, 100, 0);
endtask

// One frame in a hundred lost each way, recovered by retransmission
task automatic test_fault_drop();
  // Drop 3% so that a round of about 300 frames always loses some. A run of
  // timeouts on one peer can take most of 100,000 cycles at RTO 8,192.
  fault_rounds("fault_drop", 30, 0, 0, 0, 1, 400, 300000);
endtask
