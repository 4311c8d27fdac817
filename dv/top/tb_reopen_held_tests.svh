// Reopen tests with old-session work held, included in tb_top

localparam int HELD_HOLD = 6000;
localparam int HELD_BOUND = 128;
localparam int HELD_OLD_FRAMES = 3;
localparam int HELD_FILL_FRAMES = 40;

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------

// Last cycle in which a node's memory returned read data for a line, 0 when never
function automatic longint unsigned held_line_read(int node, longint unsigned line);
  longint unsigned seen = 0;
  foreach (mem_log[node][i]) begin
    mem_event_t e = mem_log[node][i];
    if (e.kind == MEM_R && line >= e.line && line < e.line + e.beats) seen = e.cycle;
  end
  return seen;
endfunction

// Last cycle in which an engine wrote any line of a byte range, 0 when never
function automatic longint unsigned held_last_write(int node, longint unsigned low, int bytes);
  longint unsigned seen = 0;
  for (longint unsigned line = low >> 6; line <= (low + bytes - 1) >> 6; line++)
  if (memories[node].last_write.exists(line) && memories[node].last_write[line] > seen)
    seen = memories[node].last_write[line];
  return seen;
endfunction

// Index of the first REQ frame that a node's RX port took whole and that touches a byte range,
// -1 when none
function automatic int held_delivered(int node, int source, longint unsigned low, int bytes);
  foreach (review_rx[node][i]) begin
    frame f = review_rx[node][i];
    if (f.b.size() >= 64 && f.frame_type() == FT_REQ && f.b[44] == source && frame_touches(
            f, low, low + bytes
        ))
      return i;
  end
  return -1;
endfunction

// Open one end with a new epoch, without waiting for the UP
task automatic held_request_up(int node, int peer, int epoch);
  net.epoch_opening[node][peer] = epoch;
  hosts[node].write_reg(REG_PEERS + 16 * peer, PEER_UP | (epoch << 8));
endtask

// Wait for a pending UP and tell the bench model the new session is open
task automatic held_wait_up(int node, int peer, int epoch);
  hosts[node].wait_peer(peer, PEER_UP, epoch);
  net.epoch_opening[node][peer] = -1;
endtask

// Finish an episode as finish_episode does, leaving the requests to phantom peers out of the
// memory model, which holds no memory for them
task automatic held_finish(string label, int phantoms[$]);
  wqe kept[$];
  for (int n = 0; n < NODES; n++) hosts[n].wait_done(300000, label);
  for (int n = 0; n < NODES; n++) hosts[n].check_idle(label);
  foreach (hosts[0].finished[i]) begin
    bit phantom = 0;
    foreach (phantoms[k]) if (hosts[0].finished[i].dest == phantoms[k]) phantom = 1;
    if (!phantom) kept.push_back(hosts[0].finished[i]);
  end
  hosts[0].finished = kept;
  for (int n = 0; n < NODES; n++) hosts[n].resolve();
  void'(model.check_memories(NODES, label));
endtask

//----------------------------------------------------------------------------
// DOWN while a request waits behind the dispatch bound
//----------------------------------------------------------------------------

// Node 0 fills the dispatch bound with small PUTs to three other peers, which wait out a long
// hold time, then posts a PUT to peer 1 behind them. Peers that no engine plays make up the
// three. Both ends take the pair DOWN and UP again with a new epoch before the hold time ends,
// and node 0 then closes the phantom peers. The waiting PUT was never answered, so it must
// complete with PEER_DOWN (or DEST_NOT_UP) and never land at peer 1.
task automatic test_down_queued_wqe();
  int peer = 1;
  wqe list[$];
  wqe held, probe, fresh;
  byte unsigned original[];
  int fill_peers[$];
  int phantoms[$];
  int state, epoch, sent_before, held_frames, changed;
  longint unsigned held_line, probe_line, fetched, probe_fetched, down_cycle, up_cycle, landed;
  bit [31:0] errors_at_down;
  check(NODES >= 3, "down_queued_wqe runs with at least three engines");
  if (NODES < 3) return;

  bring_up(10, 10, 4096, HELD_HOLD);
  fill_all();
  review_start();
  mem_log_on[0] = 1;

  // Open the phantom peers at node 0, their frames taken by the switch
  for (int d = 2; d < NODES && fill_peers.size() < 3; d++) fill_peers.push_back(d);
  for (int d = NODES; fill_peers.size() < 3; d++) begin
    fill_peers.push_back(d);
    phantoms.push_back(d);
    net.sink_macs.push_back(node_mac(d));
    hosts[0].write_peer(d, PEER_UP, 1);
  end

  // Fill the bound with PUTs that form no frame before the hold time ends
  for (int i = 0; i < HELD_BOUND; i++)
    list.push_back(make_put(0, fill_peers[i%3], 16, 16 * (i / 3), 16 * i));

  // Add the PUT to the peer that closes, and a WQE that fails in the decoder behind it
  held  = make_put(0, peer, 16 * $urandom_range(64, 1), 8192, 8192);
  probe = make_put(0, fill_peers[2] + 1, 16, 0, 0);
  list.push_back(held);
  list.push_back(probe);
  original = new[held.length];
  foreach (original[i]) original[i] = memories[peer].read_byte(held.raddr + i);
  post_all(0, list);
  check(probe.predicted == ST_DEST_NOT_UP, "down_queued_wqe: the probe WQE fails in the decoder");

  // Wait until the ring lines of both WQEs are read, and give the decoder time to see them
  held_line  = (SQ_BASE + 32 * held.slot) >> 6;
  probe_line = (SQ_BASE + 32 * probe.slot) >> 6;
  do begin
    hosts[0].cycles(16);
    fetched = held_line_read(0, held_line);
    probe_fetched = held_line_read(0, probe_line);
  end while ((fetched == 0 || probe_fetched == 0) && net.cycle < held.t_post + 4000);
  hosts[0].cycles(400 + $urandom_range(1500));
  hosts[0].read_reg(REG_COUNTERS + 4 * CNT_WQE_ERRORS, errors_at_down);
  sent_before = 0;
  foreach (review_tx[0][i])
    if (review_tx[0][i].b.size() >= 64 && review_tx[0][i].frame_type() == FT_REQ) sent_before++;
  $display(
      "[%0t] down_queued_wqe: %0d PUTs to %0d peers and the PUT to peer %0d posted at cycle %0d, its ring line read at cycle %0d, the probe's at %0d, WQE_ERRORS %0d, %0d REQ frames sent so far",
      $time, HELD_BOUND, fill_peers.size(), peer, held.t_post, fetched, probe_fetched,
      errors_at_down, sent_before);
  check(fetched != 0 && probe_fetched != 0,
        "down_queued_wqe: node 0 read the ring lines of the held PUT and the probe");
  check(errors_at_down == 1,
        "down_queued_wqe: WQE_ERRORS counted the probe, so the decoder had passed the held PUT");
  check(sent_before == 0,
        "down_queued_wqe: no REQ frame left node 0 before the DOWN, so the bound was full");

  // Close both ends before the held PUT is answered
  held.allowed.delete();
  held.allowed.push_back(ST_PEER_DOWN);
  held.allowed.push_back(ST_DEST_NOT_UP);
  down_cycle = net.cycle;
  hosts[0].write_peer(peer, PEER_DOWN, 1);
  hosts[peer].write_peer(0, PEER_DOWN, 1);

  // Open both ends with epoch 2 as soon as STATE reads DOWN
  do reopen_read_state(0, peer, state, epoch); while (state != PEER_DOWN);
  held_request_up(0, peer, 2);
  held_request_up(peer, 0, 2);
  held_wait_up(0, peer, 2);
  held_wait_up(peer, 0, 2);
  up_cycle = net.cycle;
  $display("[%0t] down_queued_wqe: DOWN written at cycle %0d, UP with epoch 2 read at cycle %0d",
           $time, down_cycle, up_cycle);

  // Close the phantom peers, whose requests were never formed
  foreach (hosts[0].posted[i]) begin
    wqe w = hosts[0].posted[i];
    foreach (phantoms[k])
    if (w.dest == phantoms[k] && w.sends()) begin
      w.allowed.delete();
      w.allowed.push_back(ST_PEER_DOWN);
    end
  end
  foreach (phantoms[i]) hosts[0].write_peer(phantoms[i], PEER_DOWN, 1);

  // A request of the new session, with the hold time back to normal
  hosts[0].write_reg(REG_HOLD, 64);
  fresh = make_put(0, peer, 256, 12288, 12288);
  list.delete();
  list.push_back(fresh);
  post_all(0, list);
  held_finish("down_queued_wqe", phantoms);

  // The held PUT completed without executing, and never left in a frame
  landed = held_last_write(peer, held.raddr, held.length);
  held_frames = 0;
  foreach (review_tx[0][i])
    if (is_request(
            review_tx[0][i], peer
        ) && frame_touches(
            review_tx[0][i], held.raddr, held.raddr + held.length
        ))
      held_frames++;
  $display(
      "[%0t] down_queued_wqe: held PUT status %h at cycle %0d, %0d frames carried it, last written at peer %0d cycle %0d",
      $time, held.status_seen, held.t_cqe, held_frames, peer, landed);
  check(held.status_seen != ST_OK, $sformatf(
        "down_queued_wqe: the PUT held behind the bound at the DOWN completes with status %h, not OK",
        held.status_seen
        ));
  check(held_frames == 0, $sformatf(
        "down_queued_wqe: %0d REQ frames carried the PUT held at the DOWN", held_frames));
  check(
      landed == 0, $sformatf(
      "down_queued_wqe: peer %0d memory at the held PUT's RADDR written at cycle %0d", peer, landed
      ));
  changed = 0;
  foreach (original[i]) if (memories[peer].read_byte(held.raddr + i) != original[i]) changed++;
  check(changed == 0, $sformatf(
        "down_queued_wqe: %0d of the held PUT's %0d bytes changed at peer %0d",
        changed,
        held.length,
        peer
        ));
  check(fresh.status_seen == ST_OK, "down_queued_wqe: the new session's PUT completes OK");
  reopen_loose_counters();
  check_counters("down_queued_wqe");
  check(net.fence_violations == 0, "down_queued_wqe: no fence violation");
endtask

//----------------------------------------------------------------------------
// Reopen with old-session REQ frames in the RX buffer
//----------------------------------------------------------------------------

// Post one PUT frame from a node to node 0 and wait until node 0's RX port has taken it whole.
// delivered stays 0 when the frame is still outside the port after the wait.
task automatic held_send_one(int node, wqe w, int limit, output bit delivered);
  wqe list[$];
  int waited = 0;
  list.push_back(w);
  post_all(node, list);
  while (held_delivered(
      0, node, w.raddr, w.length
  ) < 0 && waited < limit) begin
    hosts[0].cycles(8);
    waited += 8;
  end
  delivered = held_delivered(0, node, w.raddr, w.length) >= 0;
endtask

// Count the PUTs that node 0's RX port took whole and that have not been written
function automatic int held_unwritten(wqe list[$]);
  int count = 0;
  foreach (list[i])
  if (held_delivered(
          0, list[i].node, list[i].raddr, list[i].length
      ) >= 0 && lines_written(
          0, list[i].raddr, list[i].raddr + list[i].length
      ) == 0)
    count++;
  return count;
endfunction

// Read node 0's STATE for a peer once, and note when it was last seen DOWN and first seen UP
task automatic held_poll_up(int peer, inout longint unsigned last_down,
                            inout longint unsigned up_cycle);
  longint unsigned asked = net.cycle;
  int state, epoch;
  reopen_read_state(0, peer, state, epoch);
  if (state == PEER_UP) up_cycle = net.cycle;
  else last_down = asked;
endtask

// Node 2's PUTs to node 0 fill the responder while node 0 holds every B response, until a frame
// stays unwritten. FILL_AHEAD more of node 2's frames (8 by default) and then node 1's PUT frames
// follow, and node 2 fills node 0's RX buffer behind them until the RX port stalls. Both ends
// reopen the pair with a new epoch. Once the B responses run again, none of node 1's old frames
// may write after the reopen or take a PSN of the new session.
task automatic test_reopen_rx_buffered();
  int peer = 1;
  int filler = 2;
  wqe list[$];
  wqe old_puts[$];
  wqe new_puts[$];
  int ahead, fill_frames, behind, buffered_down, buffered_release, state, epoch, early;
  int tx_from, rx_from, late_writes;
  longint unsigned down_cycle, up_cycle, last_down, released, landed;
  bit delivered, stuck, up_while_held;
  check(NODES >= 3, "reopen_rx_buffered runs with at least three engines");
  if (NODES < 3) return;
  if (!$value$plusargs("FILL_AHEAD=%d", ahead)) ahead = 8;

  bring_up();
  fill_all(81920);
  review_start();

  // Hold node 0's B responses and send single PUT frames until one is left unwritten
  mem_hold_b[0] = 1;
  stuck = 0;
  fill_frames = 0;
  while (fill_frames < HELD_FILL_FRAMES && !stuck) begin
    wqe w = make_put(filler, 0, 1024, 1024 * fill_frames, 1024 * (fill_frames % 16));
    held_send_one(filler, w, 5000, delivered);
    fill_frames++;
    hosts[0].cycles(600);
    stuck = delivered && lines_written(0, w.raddr, w.raddr + w.length) == 0;
  end
  check(stuck, $sformatf(
        "reopen_rx_buffered: the responder stops taking frames within %0d frames with B held",
        HELD_FILL_FRAMES
        ));
  for (int i = 0; i < ahead; i++) begin
    held_send_one(filler, make_put(filler, 0, 1024, 1024 * fill_frames, 0), 5000, delivered);
    fill_frames++;
  end
  $display("[%0t] reopen_rx_buffered: node %0d sent %0d frames to node 0, the last %0d unwritten",
           $time, filler, fill_frames, ahead + 1);

  // Old-session PUT frames from the peer, one at a time
  for (int i = 0; i < HELD_OLD_FRAMES; i++) begin
    wqe w = make_put(peer, 0, 256, 4096 + 1024 * i, 1024 * i);
    old_puts.push_back(w);
    held_send_one(peer, w, 5000, delivered);
  end

  // More filler frames behind them, until node 0's RX port stops taking frames
  behind = 0;
  delivered = 1;
  while (delivered && behind < 16) begin
    held_send_one(filler, make_put(filler, 0, 1024, 1024 * fill_frames, 0), 1500, delivered);
    fill_frames++;
    behind++;
  end
  $display("[%0t] reopen_rx_buffered: %0d filler frames sent behind the old frames, RX port %s",
           $time, behind, delivered ? "still taking frames" : "stalled");

  // Close both ends. Node 0 could not complete a frame, so no old PUT was answered.
  foreach (old_puts[i]) begin
    old_puts[i].allowed.delete();
    old_puts[i].allowed.push_back(ST_PEER_DOWN);
  end
  buffered_down = held_unwritten(old_puts);
  tx_from = review_tx[0].size();
  rx_from = review_rx[0].size();
  down_cycle = net.cycle;
  hosts[peer].write_peer(0, PEER_DOWN, 1);
  hosts[0].write_peer(peer, PEER_DOWN, 1);
  do reopen_read_state(0, peer, state, epoch); while (state != PEER_DOWN);

  // Ask for UP at both ends, and see whether node 0 opens while the B responses are held
  held_request_up(peer, 0, 2);
  held_request_up(0, peer, 2);
  last_down = down_cycle;
  up_cycle  = 0;
  while (up_cycle == 0 && net.cycle < down_cycle + 4000) held_poll_up(peer, last_down, up_cycle);
  up_while_held = (up_cycle != 0);
  buffered_release = held_unwritten(old_puts);

  // Run the B responses again and poll closely for the UP
  released = net.cycle;
  mem_hold_b[0] = 0;
  while (up_cycle == 0 && net.cycle < released + 100000) held_poll_up(peer, last_down, up_cycle);
  held_wait_up(0, peer, 2);
  held_wait_up(peer, 0, 2);
  $display(
      "[%0t] reopen_rx_buffered: %0d of %0d old frames of node %0d taken whole by node 0 and unwritten at the DOWN (cycle %0d) and %0d when B runs again (cycle %0d), UP %s, read DOWN at cycle %0d and UP at %0d",
      $time, buffered_down, HELD_OLD_FRAMES, peer, down_cycle, buffered_release, released,
      up_while_held ? "while B was held" : "after B ran again", last_down, up_cycle);
  check(buffered_down > 0,
        "reopen_rx_buffered: old-session frames waited unwritten at node 0 when the pair closed");

  // New-session PUTs from the peer, at their own addresses
  for (int i = 0; i < 6; i++)
    new_puts.push_back(make_put(peer, 0, 256, 16384 + 1024 * i, 8192 + 1024 * i));
  post_all(peer, new_puts);
  finish_episode("reopen_rx_buffered", 100000);

  // No old frame wrote after the UP, and node 0 acknowledged none of them in the new session
  late_writes = 0;
  foreach (old_puts[i]) begin
    landed = held_last_write(0, old_puts[i].raddr, old_puts[i].length);
    $display("[%0t] reopen_rx_buffered: old PUT %0d status %h, last written at node 0 cycle %0d",
             $time, i, old_puts[i].status_seen, landed);
    if (landed >= up_cycle) late_writes++;
  end
  check(late_writes == 0, $sformatf(
        "reopen_rx_buffered: %0d old PUTs of node %0d written at node 0 after the UP read at cycle %0d",
        late_writes,
        peer,
        up_cycle
        ));
  early = reopen_check_first("reopen_rx_buffered", 0, peer, 2, tx_from, rx_from);
  $display("[%0t] reopen_rx_buffered: %0d frames of epoch 2 from node 0 before the first new REQ",
           $time, early);
  foreach (new_puts[i])
    check(new_puts[i].status_seen == ST_OK && held_last_write(
          0, new_puts[i].raddr, new_puts[i].length) >= up_cycle, $sformatf(
          "reopen_rx_buffered: new PUT %0d completes OK and is written at node 0 after the UP", i));
  reopen_loose_counters();
  check_counters("reopen_rx_buffered");
  check(net.fence_violations == 0, "reopen_rx_buffered: no fence violation");
endtask

task automatic run_reopen_held_test(string name, output bit found);
  found = 1;
  case (name)
    "down_queued_wqe": test_down_queued_wqe();
    "reopen_rx_buffered": test_reopen_rx_buffered();
    default: found = 0;
  endcase
endtask
