// MTU change and deficit round robin tests

// A request that passed check 9 waits behind a full credit window while MTU is lowered below it
task automatic test_mtu_lowered();
  int opcodes[3] = '{OP_PUT, OP_GET, OP_PUT};
  int lengths[3] = '{4096, 1100, 2000};
  int mtus[3] = '{1024, 16, 1000};
  credit_bring_up(1, 0, 4096, 0, 4000);
  fill_all();
  review_start();
  foreach (mtus[round]) begin
    string label = $sformatf("mtu_lowered %s of %0d bytes, MTU %0d",
                             opcodes[round] == OP_PUT ? "PUT" : "GET", lengths[round], mtus[round]);
    frame_rule held, lost;
    wqe list[$];
    int first = review_tx[0].size();
    int sent = 0;

    // Fill the window with one short PUT and hold its ACK
    held = net.faults.add_rule(1, 0, FT_ACK, SELECT_ANY, 1, -1, SELECT_HOLD);
    post_all(0, '{make_put(0, 1, 64, 12000, 12000)});
    while (held.kept.size() == 0) hosts[0].cycles(16);

    // Post the long request and lower MTU while it waits
    if (opcodes[round] == OP_PUT) list.push_back(make_put(0, 1, lengths[round], 0, 0));
    else list.push_back(make_get(0, 1, lengths[round], 6000, 6000));
    list.push_back(make_put(0, 1, 16, 13000, 13000));
    post_all(0, list);
    hosts[0].cycles(1500);
    hosts[0].set_mtu(mtus[round]);
    hosts[0].cycles(100);
    $display("[%0t] %s: MTU written, first ACK released", $time, label);
    foreach (held.kept[i]) net.rx_queue[0].push_back(held.kept[i]);
    net.faults.clear_rules();

    // Lose the long request's first frame, so that it is also rebuilt under the new MTU
    lost = net.faults.add_rule(0, 1, FT_REQ);
    finish_episode(label, 20000);
    net.faults.clear_rules();

    // Find the long request at the head of one frame
    for (int i = first; i < review_tx[0].size(); i++) begin
      frame f = review_tx[0][i];
      if (is_request(f, 1) && f.field64(72) == list[0].raddr) begin
        sent++;
        $display("[%0t] %s: sent in a frame of %0d bytes with %0d records", $time, label,
                 f.b.size(), f.b[62]);
      end
    end
    check(lost.taken == 1 && sent == 2, $sformatf(
          "%s: long request sent twice (%0d), first copy lost (%0d)", label, sent, lost.taken));
    hosts[0].set_mtu(4096);
  end
  counter_expect[0][CNT_TIMEOUTS] = $size(mtus);
  check_counters("mtu_lowered");
endtask

task automatic run_dispatch_test(string name, output bit found);
  found = 1;
  case (name)
    "mtu_lowered": test_mtu_lowered();
    default: found = 0;
  endcase
endtask
