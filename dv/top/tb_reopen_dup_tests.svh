// Reopen with a duplicate REQ held in the RX path, included in tb_top

localparam int DUP_STALL_HOLD = 4000;

// Node 0's GET frame (a FADD frame with +DUP_FADD) completes at node 1, and the switch keeps a
// copy. Node 2's frame of four 1 KB PUTs stalls node 1's responder on WREADY, and the copy reaches
// node 1 behind it. Both ends reopen the pair with a new epoch while the copy waits, and node 0's
// new session sends a frame of two GETs. Node 1 must stay DOWN while it holds the copy, and no
// RESP of the old session may answer the new one.
task automatic test_reopen_dup_stall();
  string label = "reopen_dup_stall";
  frame_rule keep;
  wqe list[$];
  wqe fills[$];
  wqe gets[$];
  bit [31:0] dup_req;
  int tx_from, state, epoch, stray, filled;
  longint unsigned fed, down_cycle, released, up_cycle;
  bit up_while_held = 0;
  bit fadd = $test$plusargs("DUP_FADD");
  check(NODES >= 3, "reopen_dup_stall runs with at least three engines");
  if (NODES < 3) return;
  reopen_bring_up(fadd);
  if (fadd) reset_words(1);

  // Complete one 64-byte GET or one FADD, its REQ frame kept by the switch
  keep = net.faults.add_rule(0, 1, FT_REQ, SELECT_ANY, 1, 1, SELECT_COPY);
  list.push_back(fadd ? make_fadd(0, 1, atomic_addr(0), 64'd5) : make_get(0, 1, 64, 0, 0));
  post_all(0, list);
  if (fadd) finish_atomic_episode({label, " old session"});
  else finish_episode({label, " old session"});
  net.faults.clear_rules();
  check(keep.kept.size() == 1, {label, ": the old REQ frame was kept"});
  if (keep.kept.size() != 1) return;
  clear_all_counters();

  // Stall node 1's writes under node 2's PUT frame
  mem_stall_writes[1] = 1;
  for (int i = 0; i < 4; i++) fills.push_back(make_put(2, 1, 1024, 1024 * i, 1024 * i));
  post_all(2, fills);
  while (held_delivered(
      1, 2, fills[3].raddr, 1024
  ) < 0 && net.cycle < fills[3].t_post + 5000)
    hosts[1].cycles(8);
  hosts[1].cycles(200 + $urandom_range(400));

  // Feed the copy and let node 1 classify it
  tx_from = review_tx[1].size();
  fed = net.cycle;
  net.rx_queue[1].push_back(keep.kept[0].copy());
  hosts[1].cycles(300 + $urandom_range(600));
  hosts[1].read_reg(REG_COUNTERS + 4 * CNT_RX_DUP_REQ, dup_req);
  filled = 0;
  foreach (fills[i]) filled += lines_written(1, fills[i].raddr, fills[i].raddr + 1024);
  $display("[%0t] %s: copy fed at cycle %0d, RX_DUP_REQ %0d, %0d lines of node 2's PUTs written",
           $time, label, fed, dup_req, filled);
  check(dup_req == 1 && filled == 0, $sformatf(
        "%s: node 1 took the copy as a duplicate behind the stalled PUTs (RX_DUP_REQ %0d, %0d lines written)",
        label,
        dup_req,
        filled
        ));

  // Reopen both ends with epoch 2 and start node 0's new session
  down_cycle = net.cycle;
  hosts[1].write_peer(0, PEER_DOWN, 1);
  hosts[0].write_peer(1, PEER_DOWN, 1);
  held_request_up(1, 0, 2);
  held_request_up(0, 1, 2);
  held_wait_up(0, 1, 2);
  gets.push_back(make_get(0, 1, 64, 4096, 4096));
  gets.push_back(make_get(0, 1, 64, 8192, 8192));
  post_all(0, gets);

  // Watch node 1 while the writes are held, then release them and wait for the UP
  up_cycle = 0;
  while (net.cycle < down_cycle + DUP_STALL_HOLD && !up_while_held) begin
    reopen_read_state(1, 0, state, epoch);
    if (state == PEER_UP) begin
      up_while_held = 1;
      up_cycle = net.cycle;
    end
  end
  released = net.cycle;
  mem_stall_writes[1] = 0;
  while (up_cycle == 0 && net.cycle < released + 100000) begin
    reopen_read_state(1, 0, state, epoch);
    if (state == PEER_UP) up_cycle = net.cycle;
  end
  held_wait_up(1, 0, 2);
  $display("[%0t] %s: DOWN at cycle %0d, writes released at %0d, node 1 read UP at %0d (%s)",
           $time, label, down_cycle, released, up_cycle,
           up_while_held ? "while the copy was held" : "after the release");
  check(!up_while_held, $sformatf(
        "%s: node 1 peer 0 stays DOWN while the copy waits behind the stalled responder (UP read at cycle %0d)",
        label,
        up_cycle
        ));

  // Check the new GETs' data and every RESP after the UP
  if (fadd) finish_atomic_episode({label, " new session"});
  else finish_episode({label, " new session"});
  hosts[1].cycles(2000);
  foreach (gets[i])
    check(gets[i].status_seen == ST_OK, $sformatf("%s: new GET %0d completes OK", label, i));
  stray = reopen_job_stray(label, tx_from, up_cycle, 2);
  check(stray == 0, $sformatf(
        "%s: %0d frames of node 1 after the UP are not of the new session", label, stray));
  reopen_loose_counters();
  check_counters({label, " new session"});
  check(net.fence_violations == 0, {label, ": no fence violation"});
endtask

task automatic run_reopen_dup_test(string name, output bit found);
  found = 1;
  case (name)
    "reopen_dup_stall": test_reopen_dup_stall();
    default: found = 0;
  endcase
endtask
