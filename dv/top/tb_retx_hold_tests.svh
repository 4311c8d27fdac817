// A frame that retires while its copy is built, included in tb_top

// One REQ frame of many PUTs, each with its own LADDR line. The peer executes it and its ACKs
// are held. At the first expiry the frame is built again, and the ACKs are delivered as the
// copy's first payload read is seen, so the frame retires while its copy still reads. Its
// WQEs must complete only after the copy's last payload read.
task automatic test_retx_build_hold();
  int peer = 1;
  int psn = net.open_psn;
  int records = 48;
  int length = 48;
  string label = "retx_build_hold";
  longint unsigned source_low = LOCAL_BASE;
  longint unsigned source_high = LOCAL_BASE + 64 * records;
  longint unsigned start;
  longint unsigned released = 0;
  longint unsigned first_cqe = 0;
  longint unsigned last_read = 0;
  int first_index;
  int copy_reads = 0;
  int cqes;
  int timeouts = 0;
  wqe list[$];
  frame_rule held;
  frame copies[$];

  // Gather the PUTs in one frame
  for (int n = 0; n < NODES; n++) mem_latency[n] = 40;
  bring_up(7, 10, 4096, 400);
  fill_all(16384);
  retx_setup(1500, 15);

  // Spread the copy's payload reads over about 200 cycles
  mem_ready_pct[0] = 25;

  // Post the PUTs, holding every ACK from the peer
  held = net.faults.add_rule(peer, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
  for (int i = 0; i < records; i++) list.push_back(make_put(0, peer, length, 64 * i, 64 * i));
  post_all(0, list);
  wait_sent(0, peer, psn + 1, 20000);
  start = net.cycle;
  while (held.kept.size() == 0 && net.cycle - start < 20000) hosts[0].cycles(4);
  check(held.kept.size() > 0, $sformatf("%s: the peer executed PSN %0d and sent its ACK", label,
                                        psn));
  request_copies(0, peer, psn, copies);
  check(copies.size() == 1 && copies[0].b[62] == records, $sformatf(
        "%s: PSN %0d left once with %0d records (%0d copies, %0d records)", label, psn, records,
        copies.size(), copies.size() > 0 ? copies[0].b[62] : 0));

  // Wait for the copy's first payload read, then deliver the ACKs
  first_index = retx_read_at[0].size();
  start = net.cycle;
  while (released == 0 && net.cycle - start < 6000) begin
    hosts[0].cycles(1);
    for (int i = first_index; i < retx_read_addr[0].size(); i++)
    if (retx_read_addr[0][i] >= source_low && retx_read_addr[0][i] < source_high) begin
      released = net.cycle;
      first_index = i;
      break;
    end
  end
  check(released != 0, $sformatf("%s: the copy read a PUT source after an expiry", label));
  cqes = net.cqe_written[0];
  net.faults.clear_rules();
  foreach (held.kept[i]) begin
    held.kept[i].switched = 1;
    net.rx_queue[0].push_back(held.kept[i]);
  end
  $display("[%0t] %s: copy's first payload read at cycle %0d, %0d ACK frames delivered", $time,
           label, released, held.kept.size());

  // Note the first CQE after the delivery, then let the copy finish
  start = net.cycle;
  while (net.cqe_written[0] == cqes && net.cycle - start < 20000) hosts[0].cycles(1);
  first_cqe = net.cycle;
  hosts[0].wait_done(20000, label);
  mem_ready_pct[0] = 100;
  finish_episode(label, 40000);

  // Every payload read of the copy comes before the first CQE
  for (int i = first_index; i < retx_read_addr[0].size(); i++)
  if (retx_read_addr[0][i] >= source_low && retx_read_addr[0][i] < source_high) begin
    copy_reads += retx_read_beats[0][i];
    if (retx_read_at[0][i] > last_read) last_read = retx_read_at[0][i];
  end
  $display("[%0t] %s: %0d payload lines read by the copy, the last at cycle %0d, first CQE at %0d",
           $time, label, copy_reads, last_read, first_cqe);
  check(copy_reads == records, $sformatf("%s: the copy read all %0d PUT sources (%0d)", label,
                                         records, copy_reads));
  check(first_cqe > last_read, $sformatf(
        "%s: the first CQE (cycle %0d) follows the copy's last payload read (cycle %0d)", label,
        first_cqe, last_read));
  counter_now(0, CNT_TIMEOUTS, timeouts);
  check(timeouts == 1, $sformatf("%s: one expiry (%0d)", label, timeouts));
  counter_expect[0][CNT_TIMEOUTS] = 1;
  counter_expect[peer][CNT_RX_DUP_REQ] = 1;
  check_counters(label);
endtask

task automatic run_retx_hold_test(string name, output bit found);
  found = 1;
  case (name)
    "retx_build_hold": test_retx_build_hold();
    default: found = 0;
  endcase
endtask
