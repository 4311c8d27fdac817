// Retransmission tests, included in tb_top

// Cycles from an expiry to the first beat of the frame built again, with its payload read
localparam int RETX_REBUILD = 1500;
localparam int TIMER_STEP_SLACK = 128;

bit retx_sniff;
longint unsigned retx_read_at[NODES][$];
longint unsigned retx_read_addr[NODES][$];
int retx_read_beats[NODES][$];

// Record the read bursts of every node, to see how far the fenced lookahead read
for (genvar n = 0; n < NODES; n++) begin : g_retx_reads
  always @(negedge clk) begin
    if (retx_sniff && !g_node[n].rst && g_node[n].m_axi_arvalid && g_node[n].m_axi_arready) begin
      retx_read_at[n].push_back(net.cycle);
      retx_read_addr[n].push_back(g_node[n].m_axi_araddr);
      retx_read_beats[n].push_back(int'(g_node[n].m_axi_arlen) + 1);
    end
  end
end

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------

// Set the timer and the retry limit everywhere and watch the ports
task automatic retx_setup(int rto, int retry_limit = 7);
  for (int n = 0; n < NODES; n++) begin
    hosts[n].write_reg(REG_RTO, rto);
    hosts[n].write_reg(REG_RETRY_LIMIT, retry_limit);
    for (int d = 0; d < NODES; d++) net.reanswers[n][d] = 1;
  end
  net.retx_same_payload = 1;
  review_start();
  retx_sniff = 1;
  clear_all_counters();
endtask

task automatic retx_bring_up(int rto, int mtu = 4096, int hold = 64, int retry_limit = 7);
  bring_up(10, 10, mtu, hold);
  fill_all(32768);
  retx_setup(rto, retry_limit);
endtask

// Every copy of one REQ PSN that left a node, in order
function automatic void request_copies(int src, int dst, int psn, ref frame copies[$]);
  copies.delete();
  foreach (review_tx[src][i])
  if (is_request(review_tx[src][i], dst) && review_tx[src][i].field(48, 3) == (psn & 24'hFF_FFFF))
    copies.push_back(review_tx[src][i]);
endfunction

// Last beat of the first frame at the requester's RX port that acknowledges a PSN
function automatic longint unsigned acknowledged_at(int requester, int responder, int psn);
  foreach (review_rx[requester][i]) begin
    frame f = review_rx[requester][i];
    if (f.b.size() < 64 || f.b[44] != responder) continue;
    if (ack_covers(f.field(51, 3), f.field64(54), psn)) return f.t_last;
  end
  return 0;
endfunction

// Last beat of the first RESP for a PSN at the requester's RX port
function automatic longint unsigned answered_at(int requester, int responder, int psn);
  foreach (review_rx[requester][i]) begin
    frame f = review_rx[requester][i];
    if (f.b.size() < 64 || f.b[44] != responder || f.frame_type() != FT_RESP) continue;
    if (f.field(48, 3) == (psn & 24'hFF_FFFF)) return f.t_last;
  end
  return 0;
endfunction

// Last beat of the first frame at the requester that shows a hole at a PSN
function automatic longint unsigned hole_shown_at(int requester, int responder, int psn);
  foreach (review_rx[requester][i]) begin
    frame f = review_rx[requester][i];
    if (f.b.size() < 64 || f.b[44] != responder) continue;
    if (f.field(51, 3) == (psn & 24'hFF_FFFF) && f.field64(54) != 0) return f.t_last;
  end
  return 0;
endfunction

// An ACK frame as a responder would send it, with any ACK PSN and SACK bitmap
function automatic frame crafted_ack(int src, int dst, int ack_psn, bit [63:0] sack);
  byte unsigned none[];
  frame f;
  f = build_frame(src, dst, FT_ACK, hosts[dst].peer_epoch[src], 0, ack_psn & 24'hFF_FFFF, 0, none);
  for (int i = 0; i < 8; i++) f.b[54+i] = sack[63-8*i-:8];
  return f;
endfunction

task automatic counter_now(int node, int index, output int value);
  bit [31:0] word;
  hosts[node].read_reg(REG_COUNTERS + 4 * index, word);
  value = int'(word);
endtask

// Deliver a frame to a node, then check that it was dropped as a bad ACK and retired nothing
task automatic inject_bad_ack(int node, frame f, ref int bad, input string what);
  int seen;
  int done_before = hosts[node].cq_count;
  net.rx_queue[node].push_back(f);
  hosts[node].cycles(800);
  bad++;
  counter_now(node, CNT_RX_BAD_ACK, seen);
  $display("[%0t] %s: ACK PSN %0d SACK %h, RX_BAD_ACK %0d", $time, what, f.field(51, 3),
           f.field64(54), seen);
  check(seen == bad, $sformatf("%s: counted in RX_BAD_ACK (%0d, expected %0d)", what, seen, bad));
  check(hosts[node].cq_count == done_before, $sformatf(
        "%s: retired nothing (%0d CQEs, %0d before)", what, hosts[node].cq_count, done_before));
endtask

// Wait until a node has sent a number of new REQ frames to a peer
task automatic wait_sent(int src, int dst, int psn, int limit = 50000);
  longint unsigned start = net.cycle;
  psn &= 24'hFF_FFFF;
  while (net.next_psn[src][dst] != psn && net.cycle - start < limit) hosts[src].cycles(8);
  check(net.next_psn[src][dst] == psn, $sformatf(
        "node %0d sent up to PSN %0d to node %0d (next %0d)", src, psn, dst, net.next_psn[src][dst]));
endtask

// The copies of one PSN, the first timer_copies of them sent by the timer. Expiry i comes
// between i RTO and i (RTO + 128) cycles after the first copy, because each timeout sets the
// next deadline, and its copy leaves once it is built again.
function automatic void check_copies(string label, int src, int dst, int psn, int sent_again,
                                     int timer_copies, int rto);
  frame copies[$];
  request_copies(src, dst, psn, copies);
  check(copies.size() == sent_again + 1, $sformatf(
        "%s: PSN %0d left %0d times, expected %0d", label, psn, copies.size(), sent_again + 1));
  for (int i = 1; i < copies.size() && i <= timer_copies; i++) begin
    longint unsigned gap = copies[i].t_first - copies[0].t_first;
    $display("[%0t] %s: copy %0d of PSN %0d left %0d cycles after the first (RTO %0d)", $time,
             label, i, psn, gap, rto);
    check(gap >= i * rto && gap <= i * (rto + TIMER_STEP_SLACK) + RETX_REBUILD, $sformatf(
          "%s: copy %0d of PSN %0d left %0d cycles after the first, RTO %0d", label, i, psn, gap,
          rto));
  end
endfunction

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// One lost frame of each kind, each recovered by the retransmit timer
task automatic test_retx_timeout();
  int rto = 4000;
  string kinds[4] = '{"REQ of a PUT", "REQ of a GET", "RESP of a GET", "ACK of a PUT"};
  retx_bring_up(rto);
  foreach (kinds[kind]) begin
    wqe list[$];
    frame_rule rule;
    int psn = net.next_psn[0][1];
    int retx_start = net.retx_pair[0][1];
    string label = $sformatf("retx_timeout %s lost", kinds[kind]);
    $display("[%0t] %s at PSN %0d", $time, label, psn);
    case (kind)
      0: begin
        rule = net.faults.add_rule(0, 1, FT_REQ, psn);
        list.push_back(make_put(0, 1, 4096, 0, 0));
      end
      1: begin
        rule = net.faults.add_rule(0, 1, FT_REQ, psn);
        list.push_back(make_get(0, 1, 4096, 4096, 8192));
      end
      2: begin
        rule = net.faults.add_rule(1, 0, FT_RESP, psn);
        list.push_back(make_get(0, 1, 2048, 12288, 16384));
      end
      default: begin
        rule = net.faults.add_rule(1, 0, FT_ACK);
        list.push_back(make_put(0, 1, 1024, 16384, 20480));
      end
    endcase
    post_all(0, list);
    finish_episode(label, 4 * rto + 20000);
    check(rule.taken == 1, $sformatf("%s: the switch dropped one frame (%0d)", label, rule.taken));
    check_copies(label, 0, 1, psn, 1, 1, rto);
    check(net.retx_pair[0][1] - retx_start == 1, $sformatf(
          "%s: one frame sent again (%0d)", label, net.retx_pair[0][1] - retx_start));
    counter_expect[0][CNT_TIMEOUTS] = 1;
    counter_expect[1][CNT_RX_DUP_REQ] = (kind >= 2);
    check_counters(label);
    net.faults.clear_rules();
  end
endtask

// A lost REQ with later frames arriving, recovered from the SACK bitmap
task automatic test_retx_fast();
  int rto = 20000;
  retx_bring_up(rto);
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    frame copies[$];
    frame_rule rule;
    int first = net.next_psn[0][1];
    int lost = first + 2 + mode;
    int retx_start = net.retx_pair[0][1];
    string label = $sformatf("retx_fast %s", mode == 0 ? "PUT frames" : "GET frames");

    // Eight frames of 4096 bytes, the third or fourth lost
    $display("[%0t] %s: PSN %0d lost of %0d to %0d", $time, label, lost, first, first + 7);
    for (int i = 0; i < 8; i++)
    list.push_back(mode == 0 ? make_put(0, 1, 4096, 4096 * i, 4096 * (i % 4)) :
                       make_get(0, 1, 4096, 4096 * i, 4096 * i));
    rule = net.faults.add_rule(0, 1, FT_REQ, lost);
    post_all(0, list);
    finish_episode(label, 100000);
    check(rule.taken == 1, $sformatf("%s: the switch dropped one frame (%0d)", label, rule.taken));

    // Sent again after the hole showed, long before the timer
    request_copies(0, 1, lost, copies);
    check(copies.size() == 2, $sformatf("%s: PSN %0d left twice (%0d)", label, lost, copies.size()));
    if (copies.size() == 2) begin
      longint unsigned hole = hole_shown_at(0, 1, lost);
      longint unsigned gap = copies[1].t_first - copies[0].t_first;
      longint after_hole = longint'(copies[1].t_first) - longint'(hole);
      $display("[%0t] %s: sent again %0d cycles after the first copy, %0d after the hole showed",
               $time, label, gap, after_hole);
      check(hole != 0 && copies[1].t_first > hole, $sformatf(
            "%s: sent again after a frame showed the hole (hole at %0d, sent at %0d)", label, hole,
            copies[1].t_first));
      check(gap < rto / 4, $sformatf("%s: recovered in %0d cycles, well before RTO %0d", label, gap,
                                     rto));
    end
    check(net.retx_pair[0][1] - retx_start == 1, $sformatf(
          "%s: one frame sent again (%0d)", label, net.retx_pair[0][1] - retx_start));
    check_counters(label);
    net.faults.clear_rules();

    // A destination starts one fast retransmission in RTO cycles
    hosts[0].cycles(rto + 500);
  end
endtask

// ACK PSNs never sent, one behind the base, and a SACK bit of a frame held behind a fence
task automatic test_retx_bad_ack();
  wqe list[$];
  int base;
  int bad = 0;
  longint unsigned start;
  retx_bring_up(65536);
  base = net.next_psn[0][1];

  // The first PUT leaves, the fenced one is formed and waits for its ACK
  net.hold_pair[1][0] = 1;
  list.push_back(make_put(0, 1, 512, 0, 0));
  list.push_back(make_put(0, 1, 512, 1024, 1024, 0, 1));
  post_all(0, list);
  wait_sent(0, 1, base + 1);
  start = net.cycle;
  while (net.held.size() == 0 && net.cycle - start < 20000) hosts[0].cycles(16);
  hosts[0].cycles(2000);
  check(net.held.size() > 0, "retx_bad_ack: the ACK of the first PUT is held");
  check(psn_diff(net.next_psn[0][1], base) == 1, "retx_bad_ack: the fenced PUT waits");

  // ACK PSNs outside the oldest unretired to the sent PSN
  inject_bad_ack(0, crafted_ack(1, 0, base + 2, 0), bad, "retx_bad_ack PSN formed, not sent");
  inject_bad_ack(0, crafted_ack(1, 0, base + 100, 0), bad, "retx_bad_ack PSN never formed");
  inject_bad_ack(0, crafted_ack(1, 0, base - 1, 0), bad, "retx_bad_ack PSN behind the base");
  inject_bad_ack(0, crafted_ack(1, 0, base + 24'h80_0000, 0), bad, "retx_bad_ack half the space away");

  // A SACK bit at the sent PSN is ignored and counted, the ACK PSN still acts
  inject_bad_ack(0, crafted_ack(1, 0, base, 64'h1), bad, "retx_bad_ack SACK bit of the fenced frame");
  check(psn_diff(net.next_psn[0][1], base) == 1, $sformatf(
        "retx_bad_ack: the fenced PUT still waits (next PSN %0d)", net.next_psn[0][1]));
  $display("[%0t] retx_bad_ack: %0d frames sent again after the SACK bit (either is allowed)",
           $time, net.retx_pair[0][1]);

  // The real ACKs retire both PUTs
  net.release_held(1, 0);
  finish_episode("retx_bad_ack", 50000);
  counter_expect[0][CNT_RX_BAD_ACK] = bad;
  counter_expect[1][CNT_RX_DUP_REQ] = net.retx_pair[0][1];
  check_counters("retx_bad_ack");
endtask

// A late copy of an old ACK and ACK PSNs one descriptor ring behind the open frames
task automatic test_retx_wrap_ack();
  wqe list[$];
  frame_rule capture;
  frame stale;
  int base;
  int bad = 0;
  retx_bring_up(65536, 64, 0);

  // PSNs 0 to 3 one at a time, keeping a copy of the first ACK
  capture = net.faults.add_rule(1, 0, FT_ACK, SELECT_ANY, 1, 1, SELECT_COPY);
  for (int i = 0; i < 4; i++) begin
    list.delete();
    list.push_back(make_put(0, 1, 64, 64 * i, 64 * i));
    post_all(0, list);
    hosts[0].wait_done(20000, "retx_wrap_ack first PSNs");
  end
  check(capture.kept.size() == 1, "retx_wrap_ack: an ACK was copied");
  if (capture.kept.size() == 0) return;
  stale = capture.kept[0];

  // Move the base past the wrap of the descriptor ring
  list.delete();
  for (int i = 4; i < 304; i++) list.push_back(make_put(0, 1, 64, 64 * (i % 400), 64 * (i % 256)));
  post_all(0, list);
  finish_episode("retx_wrap_ack window moved", 100000);
  base = net.next_psn[0][1];
  $display("[%0t] retx_wrap_ack: base PSN %0d, old ACK PSN %0d", $time, base, stale.field(51, 3));

  // Three frames open past the wrap with their ACKs held
  net.hold_pair[1][0] = 1;
  list.delete();
  for (int i = 0; i < 3; i++) list.push_back(make_put(0, 1, 64, 28000 + 64 * i, 64 * i));
  post_all(0, list);
  wait_sent(0, 1, base + 3);
  hosts[0].cycles(1500);

  // Old and wrapped ACK PSNs are dropped
  inject_bad_ack(0, stale.copy(), bad, "retx_wrap_ack old ACK delivered late");
  inject_bad_ack(0, crafted_ack(1, 0, base + 2 - 256, 0), bad,
                 "retx_wrap_ack ACK PSN one ring behind an open frame");
  inject_bad_ack(0, crafted_ack(1, 0, base + 3 - 256, 0), bad,
                 "retx_wrap_ack ACK PSN one ring behind the sent PSN");
  inject_bad_ack(0, crafted_ack(1, 0, base - 1, 64'h3), bad,
                 "retx_wrap_ack ACK PSN one behind the base");

  net.release_held(1, 0);
  finish_episode("retx_wrap_ack", 50000);
  counter_expect[0][CNT_RX_BAD_ACK] = bad;
  check_counters("retx_wrap_ack");
  net.faults.clear_rules();
endtask

// Lose the head frame while the window is full, hold the ACKs until no frame can leave
task automatic head_full_case(string label, int count, int drops, int rto, int fewest, int most,
                              int timeouts);
  wqe list[$];
  frame copies[$];
  frame_rule rule;
  int psn = net.next_psn[0][1];
  int retx_start = net.retx_pair[0][1];
  int sent;
  longint unsigned released;
  rule = net.faults.add_rule(0, 1, FT_REQ, psn, 1, drops);
  net.hold_pair[1][0] = 1;
  for (int i = 0; i < count; i++) list.push_back(make_put(0, 1, 64, 64 * (i % 400), 64 * (i % 256)));
  post_all(0, list);
  wait_tx_quiet(0, 2000);
  sent = psn_diff(net.next_psn[0][1], psn);
  $display("[%0t] %s: %0d frames sent from PSN %0d, head lost %0d times", $time, label, sent, psn,
           drops);
  check(sent >= fewest && sent <= most, $sformatf(
        "%s: the window filled with %0d frames (%0d to %0d)", label, sent, fewest, most));
  check(rule.taken == 1, $sformatf("%s: the head was lost (%0d)", label, rule.taken));

  // Release the ACKs: they show the hole at the head
  released = net.cycle;
  net.release_held(1, 0);
  finish_episode(label, 4 * rto + 60000);
  check(rule.taken == drops, $sformatf("%s: %0d copies of the head lost (%0d)", label, drops,
                                       rule.taken));
  request_copies(0, 1, psn, copies);
  check(copies.size() == drops + 1, $sformatf(
        "%s: the head left %0d times (%0d)", label, drops + 1, copies.size()));
  if (copies.size() >= 2)
    check(copies[1].t_first > released, $sformatf(
          "%s: the head was sent again after the ACKs came (%0d, released %0d)", label,
          copies[1].t_first, released));
  if (copies.size() >= 3) begin
    longint unsigned gap = copies[2].t_first - copies[0].t_first;
    $display("[%0t] %s: the timer sent the head again %0d cycles after its first copy", $time,
             label, gap);
    check(gap >= rto && gap <= rto + TIMER_STEP_SLACK + RETX_REBUILD, $sformatf(
          "%s: timer copy %0d cycles after the first, RTO %0d", label, gap, rto));
  end
  check(net.retx_pair[0][1] - retx_start == drops, $sformatf(
        "%s: the head sent again %0d times (%0d frames)", label, drops, net.retx_pair[0][1] - retx_start
        ));
  counter_expect[0][CNT_TIMEOUTS] = timeouts;
  check_counters(label);
  net.faults.clear_rules();
endtask

task automatic test_retx_head_full();
  int rto = 20000;
  retx_bring_up(rto, 64, 0);

  // 256-frame window full, head recovered from the SACK bitmap
  head_full_case("retx_head_full 256 frames", 300, 1, rto, 255, 256, 0);
  hosts[0].cycles(rto + 500);

  // The fast copy lost as well, so the timer sends the head
  head_full_case("retx_head_full 256 frames, fast copy lost", 300, 2, rto, 255, 256, 1);
endtask

// The same with a credit window of four frames, set before the peers go UP
task automatic test_retx_head_credit();
  int rto = 20000;
  for (int n = 0; n < NODES; n++) hosts[n].write_reg(REG_CREDIT_MAX, 4);
  retx_bring_up(rto, 64, 0);
  head_full_case("retx_head_credit window 4", 20, 1, rto, 4, 4, 0);
  hosts[0].cycles(rto + 500);
  head_full_case("retx_head_credit window 4, fast copy lost", 20, 2, rto, 4, 4, 1);
endtask

// Post FADDs to one word, a few at a time
task automatic post_adds(int node, int dest, int count, int burst, int gap);
  for (int i = 0; i < count; i++) begin
    hosts[node].post(make_fadd(node, dest, atomic_addr(0), {$urandom, $urandom}));
    if (i % burst == burst - 1) begin
      hosts[node].doorbell();
      hosts[node].cycles(gap);
    end
  end
  hosts[node].doorbell();
endtask

// Atomics sent again after a lost RESP or REQ while another engine adds to the same word
task automatic test_retx_atomic_ack();
  int rto = 6000;
  int target = 2;
  int posting;
  if (NODES < 3) $fatal(1, "retx_atomic_ack needs three engines");
  atomic_bring_up();
  reset_words(1);
  retx_setup(rto);
  for (int mode = 0; mode < 2; mode++) begin
    frame_rule rule;
    int values[NUM_COUNTERS];
    int psn = net.next_psn[0][target];
    int retx_start = net.retx_pair[0][target] + net.retx_pair[1][target];
    int replays = net.atomic_replays[target];
    int again;
    string label = $sformatf("retx_atomic_ack %s lost", mode == 0 ? "RESP" : "REQ");
    $display("[%0t] %s: nodes 0 and 1 add to one word of node 2", $time, label);
    if (mode == 0) rule = net.faults.add_rule(target, 0, FT_RESP);
    else rule = net.faults.add_rule(0, target, FT_REQ, psn);

    // Both requesters post at once
    posting = 2;
    for (int n = 0; n < 2; n++) begin
      automatic int k = n;
      fork
        begin
          post_adds(k, target, 24, 4, 150);
          posting--;
        end
      join_none
    end
    while (posting != 0) @(posedge clk);
    finish_atomic_episode(label, 4 * rto + 40000);
    check(rule.taken == 1, $sformatf("%s: the switch dropped one frame (%0d)", label, rule.taken));

    // Every copy that reached node 2 counted as a duplicate, none executed again. Node 1 may
    // send frames again too, when a SACK shows a frame that was still executing.
    again = net.retx_pair[0][target] + net.retx_pair[1][target] - retx_start;
    hosts[target].read_counters(values);
    $display("[%0t] %s: %0d frames sent again, %0d answered again from the replay cache, RX_DUP_REQ %0d, RX_EXECUTING %0d",
             $time, label, again, net.atomic_replays[target] - replays, values[CNT_RX_DUP_REQ],
             values[CNT_RX_EXECUTING]);
    check(again >= 1, $sformatf("%s: the frame was sent again", label));
    check(values[CNT_RX_DUP_REQ] + values[CNT_RX_EXECUTING] == again - mode, $sformatf(
          "%s: %0d copies reached node 2 after the first, counted %0d", label, again - mode,
          values[CNT_RX_DUP_REQ] + values[CNT_RX_EXECUTING]));
    if (mode == 0) begin
      check(net.atomic_replays[target] - replays >= 1, {label, ": the lost answer was sent again"});
      counter_expect[0][CNT_TIMEOUTS] = 1;
    end else counter_expect[0][CNT_TIMEOUTS] = -1;
    counter_expect[target][CNT_RX_DUP_REQ] = -1;
    counter_expect[target][CNT_RX_EXECUTING] = -1;
    check_counters(label);
    net.faults.clear_rules();
    hosts[0].cycles(rto + 500);
  end
endtask

// The predecessor of a fenced frame lost, so the fenced frame waits for the copy's answer
task automatic test_retx_fence_pred();
  int rto = 3000;
  retx_bring_up(rto, 4096, 64, 2);
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    frame fenced[$];
    frame_rule rule;
    int psn = net.next_psn[0][1];
    int retx_start = net.retx_pair[0][1];
    int drops = mode == 0 ? 2 : 1;
    longint unsigned answer;
    bit [31:0] state;
    string label = $sformatf("retx_fence_pred %s", mode == 0 ? "PUT lost twice" :
                                 "GET answer lost");

    // A PUT lost up to the retry limit, or a GET whose RESP is lost with a PUT of its data behind
    $display("[%0t] %s at PSN %0d", $time, label, psn);
    if (mode == 0) begin
      rule = net.faults.add_rule(0, 1, FT_REQ, psn, 1, drops);
      list.push_back(make_put(0, 1, 2048, 0, 0));
      list.push_back(make_put(0, 1, 1024, 4096, 4096, 0, 1));
      list.push_back(make_put(0, 1, 64, 8192, 8192));
    end else begin
      rule = net.faults.add_rule(1, 0, FT_RESP, psn, 1, drops);
      list.push_back(make_get(0, 1, 4096, 12288, 16384));
      list.push_back(make_put(0, 1, 4096, 20480, 16384, 0, 1));
    end
    post_all(0, list);
    finish_episode(label, 6 * rto + 20000);
    check(rule.taken == drops, $sformatf("%s: %0d frames dropped (%0d)", label, drops, rule.taken));
    check_copies(label, 0, 1, psn, drops, drops, rto);

    // The fenced frame left once, after the requester had the answer
    answer = mode == 0 ? acknowledged_at(0, 1, psn) : answered_at(0, 1, psn);
    request_copies(0, 1, psn + 1, fenced);
    check(fenced.size() == 1, $sformatf("%s: the fenced frame left once (%0d)", label, fenced.size()
          ));
    if (fenced.size() > 0)
      check(answer != 0 && fenced[0].t_first > answer, $sformatf(
            "%s: fenced PSN %0d left at cycle %0d, its predecessor was answered at %0d", label,
            psn + 1, fenced[0].t_first, answer));
    hosts[0].read_reg(REG_PEERS + 16, state);
    check(state[1:0] == PEER_UP, $sformatf("%s: the peer stays UP at the retry limit (%h)", label,
                                           state));
    check(net.retx_pair[0][1] - retx_start == drops, $sformatf(
          "%s: %0d frames sent again (%0d)", label, drops, net.retx_pair[0][1] - retx_start));
    counter_expect[0][CNT_TIMEOUTS] = drops;
    counter_expect[1][CNT_RX_DUP_REQ] = mode;
    check_counters(label);
    net.faults.clear_rules();
  end
endtask

// Fenced frames fill the payload buffer while the frame before the fence waits for the timer
task automatic test_retx_fence_full();
  int rto = 8000;
  int count;
  int length;
  int total;
  longint unsigned low = LOCAL_BASE + 65536;
  longint unsigned high = low + 8 * 4096;
  wqe list[$];
  frame copies[$];
  frame_rule rule;
  int psn;
  int first_read;
  int beats = 0;
  longint unsigned last_read = 0;
  longint unsigned answer;
  int early = 0;
  if (!$value$plusargs("FENCED_PUTS=%d", count)) count = 100;
  if (!$value$plusargs("FENCED_LENGTH=%d", length)) length = 4096;
  total = count * ((length + 63) / 64);
  retx_bring_up(rto);
  fill_region(0, low, 8 * 4096);
  psn = net.next_psn[0][1];
  rule = net.faults.add_rule(0, 1, FT_REQ, psn);

  // One PUT, a fence and 400 KB of PUTs behind it
  list.push_back(make_put(0, 1, 4096, 0, 0));
  for (int i = 0; i < count; i++)
  list.push_back(make_put(0, 1, length, 32768 + 4096 * (i % 8), 65536 + 4096 * (i % 8), 0, i == 0));
  first_read = retx_read_at[0].size();
  $display("[%0t] retx_fence_full: PSN %0d lost, %0d fenced PUTs of %0d bytes behind it", $time,
           psn, count, length);
  post_all(0, list);
  finish_episode("retx_fence_full", 200000);
  check(rule.taken == 1, "retx_fence_full: the first PUT was lost");
  check_copies("retx_fence_full", 0, 1, psn, 1, 1, rto);
  request_copies(0, 1, psn, copies);
  if (copies.size() < 2) return;

  // The lookahead stopped short, so the payload buffer was full when the copy left
  for (int i = first_read; i < retx_read_at[0].size(); i++)
  if (retx_read_addr[0][i] >= low && retx_read_addr[0][i] < high &&
      retx_read_at[0][i] < copies[1].t_first) begin
    beats += retx_read_beats[0][i];
    last_read = retx_read_at[0][i];
  end
  $display("[%0t] retx_fence_full: %0d of %0d fenced payload beats read before the copy left, the last %0d cycles before it",
           $time, beats, total, copies[1].t_first - last_read);
  check(beats > 0 && beats < total, $sformatf(
        "retx_fence_full: the fenced lookahead stopped short (%0d of %0d beats)", beats, total));
  check(copies[1].t_first - last_read > 1000, $sformatf(
        "retx_fence_full: no fenced read for %0d cycles before the copy left",
        copies[1].t_first - last_read));

  // No fenced frame left before the first PUT was acknowledged
  answer = acknowledged_at(0, 1, psn);
  foreach (review_tx[0][i])
  if (is_request(review_tx[0][i], 1) && review_tx[0][i].field(48, 3) != psn &&
      review_tx[0][i].t_first <= answer)
    early++;
  check(answer != 0 && early == 0, $sformatf(
        "retx_fence_full: %0d fenced frames left before the ACK at %0d", early, answer));
  counter_expect[0][CNT_TIMEOUTS] = 1;
  check_counters("retx_fence_full");
  net.faults.clear_rules();
endtask

// Statuses of the requests to a peer that gave up, in ring order
function automatic void check_give_up_order(string label, wqe list[$]);
  int retry_exceeded = 0;
  int down = 0;
  int not_up = 0;
  int out_of_order = 0;
  foreach (list[i]) begin
    int status = list[i].status_seen;
    if (status == ST_RETRY_EXCEEDED) begin
      retry_exceeded++;
      if (down + not_up > 0) out_of_order++;
    end else if (status == ST_PEER_DOWN) begin
      down++;
      if (not_up > 0) out_of_order++;
    end else if (status == ST_DEST_NOT_UP) not_up++;
  end
  $display("[%0t] %s: %0d RETRY_EXCEEDED, %0d PEER_DOWN, %0d DEST_NOT_UP in ring order", $time,
           label, retry_exceeded, down, not_up);
  check(out_of_order == 0, $sformatf(
        "%s: RETRY_EXCEEDED, then PEER_DOWN, then DEST_NOT_UP in ring order (%0d out of order)",
        label, out_of_order));
endfunction

// The peer unreachable until the retry limit, with requests of three epochs open
task automatic test_retx_limit();
  int rto = 2000;
  int limit = 3;
  wqe list[$];
  wqe to_peer[$];
  wqe later_live[$];
  frame copies[$];
  int psn;
  int early;
  longint unsigned start, down_at, first_sent;
  bit [31:0] state;
  if (NODES < 3) $fatal(1, "retx_limit needs three engines");
  retx_bring_up(rto, 4096, 64, limit);
  psn = net.next_psn[0][1];
  net.faults.drop_rate[0][1] = 1000;

  // Three epochs, each with requests to the lost peer and to a live one. Those of the first
  // epoch are sent and must exceed the retry limit. Later ones may be in a frame, queued or not
  // yet decoded when the peer goes DOWN.
  list.push_back(make_put(0, 1, 1024, 0, 0));
  list.push_back(make_get(0, 1, 512, 2048, 20000));
  list.push_back(make_put(0, 2, 256, 0, 1024));
  list.push_back(make_put(0, 1, 300, 4096, 1400));
  list.push_back(make_get(0, 2, 700, 1024, 21000));
  list.push_back(make_put(0, 1, 64, 6000, 2000, 0, 1));
  list.push_back(make_put(0, 2, 2000, 4096, 2100));
  list.push_back(make_get(0, 1, 128, 8192, 22000));
  list.push_back(make_put(0, 1, 100, 9000, 4200));
  list.push_back(make_put(0, 2, 64, 8000, 4400, 0, 1));
  list.push_back(make_get(0, 1, 256, 10000, 23000));
  list.push_back(make_put(0, 1, 512, 11000, 4500));
  list.push_back(make_get(0, 2, 512, 12000, 24000));
  post_all(0, list);
  foreach (list[i]) begin
    if (list[i].dest == 2) begin
      if (list[i].epoch > list[0].epoch) later_live.push_back(list[i]);
      continue;
    end
    to_peer.push_back(list[i]);
    list[i].allowed.delete();
    list[i].allowed.push_back(ST_RETRY_EXCEEDED);
    if (list[i].epoch > list[0].epoch) begin
      list[i].allowed.push_back(ST_PEER_DOWN);
      list[i].allowed.push_back(ST_DEST_NOT_UP);
    end
  end
  $display("[%0t] retx_limit: peer 1 unreachable, RTO %0d, RETRY_LIMIT %0d", $time, rto, limit);

  // Wait for the copies the retry limit allows, then for DOWN
  start = net.cycle;
  do begin
    hosts[0].cycles(64);
    request_copies(0, 1, psn, copies);
  end while (copies.size() < limit + 1 && net.cycle - start < (limit + 3) * (rto + 1000));
  check(copies.size() == limit + 1, $sformatf(
        "retx_limit: PSN %0d left %0d times before the limit (%0d)", psn, limit + 1, copies.size()));
  if (copies.size() == 0) return;
  first_sent = copies[0].t_first;
  net.peer_down(0, 1);
  do begin
    hosts[0].read_reg(REG_PEERS + 16, state);
  end while (state[1:0] != PEER_DOWN && net.cycle - start < (limit + 4) * (rto + 1000));
  down_at = net.cycle;
  hosts[0].peer_state[1] = PEER_DOWN;
  net.peer_state[0][1] = PEER_DOWN;
  $display("[%0t] retx_limit: peer 1 DOWN at cycle %0d, %0d cycles after the first copy", $time,
           down_at, down_at - first_sent);
  check(state[1:0] == PEER_DOWN, $sformatf("retx_limit: peer 1 went DOWN (%h)", state));
  check(down_at >= first_sent + (limit + 1) * rto &&
            down_at <= first_sent + (limit + 1) * (rto + TIMER_STEP_SLACK) + 500, $sformatf(
        "retx_limit: DOWN %0d cycles after the first copy, expected %0d to %0d",
        down_at - first_sent, (limit + 1) * rto, (limit + 1) * (rto + TIMER_STEP_SLACK) + 500));

  // A request posted after DOWN fails in the decoder
  list.delete();
  list.push_back(make_put(0, 1, 64, 13000, 4600));
  post_all(0, list);
  to_peer.push_back(list[0]);
  check(list[0].predicted == ST_DEST_NOT_UP, "retx_limit: the late request expects DEST_NOT_UP");
  finish_episode("retx_limit", 100000);
  check_give_up_order("retx_limit", to_peer);
  check(net.retx_pair[0][1] == limit, $sformatf(
        "retx_limit: %0d frames sent again (%0d)", limit, net.retx_pair[0][1]));

  // The later epochs to the live peer waited for the expiry that gave up
  early = 0;
  foreach (review_tx[0][i]) begin
    frame f = review_tx[0][i];
    if (!is_request(f, 2)) continue;
    foreach (later_live[k])
    if (frame_touches(f, later_live[k].raddr, later_live[k].raddr + 1) &&
        f.t_first < first_sent + (limit + 1) * rto)
      early++;
  end
  check(early == 0, $sformatf(
        "retx_limit: %0d fenced frames to the live peer left before the limit was reached", early));
  counter_expect[0][CNT_TIMEOUTS] = limit + 1;
  counter_expect[0][CNT_RETRY_LIMIT] = 1;
  check_counters("retx_limit");

  // Both ends reopen with a new epoch and traffic flows again
  net.faults.drop_rate[0][1] = 0;
  hosts[0].write_peer(1, PEER_UP, 2);
  hosts[0].wait_peer(1, PEER_UP, 2);
  hosts[1].write_peer(0, PEER_DOWN, 1);
  hosts[1].write_peer(0, PEER_UP, 2);
  hosts[1].wait_peer(0, PEER_UP, 2);
  clear_all_counters();
  random_round("retx_limit new session", 16);
  check_counters("retx_limit new session");
endtask

//----------------------------------------------------------------------------
// Sessions opened just below the PSN wrap
//----------------------------------------------------------------------------

// Send one-PUT frames from one node to another until its next PSN is the target
task automatic advance_psn(int src, int dst, int target, string label);
  wqe list[$];
  int frames = 0;
  target &= 24'hFF_FFFF;
  while (net.next_psn[src][dst] != target && frames < 256) begin
    int next = net.next_psn[src][dst];
    list.delete();
    list.push_back(make_put(src, dst, 64, 64 * (frames % 200), 64 * (frames % 256)));
    post_all(src, list);
    wait_sent(src, dst, next + 1);
    frames++;
  end
  finish_episode(label, 100000);
  check(net.next_psn[src][dst] == target, $sformatf(
        "%s: node %0d next PSN to node %0d is %0d, expected %0d", label, src, dst,
        net.next_psn[src][dst], target));
endtask

// Deliver an ACK that passes the range check, and wait for the CQEs of the frames it retires
task automatic inject_good_ack(int node, frame f, int bad, int retires, input string what);
  int seen;
  int done_before = hosts[node].cq_count;
  longint unsigned start = net.cycle;
  net.rx_queue[node].push_back(f);
  while (hosts[node].cq_count < done_before + retires && net.cycle - start < 4000)
    hosts[node].cycles(16);
  hosts[node].cycles(800);
  counter_now(node, CNT_RX_BAD_ACK, seen);
  $display("[%0t] %s: ACK PSN %0d SACK %h, %0d CQEs, RX_BAD_ACK %0d", $time, what, f.field(51, 3),
           f.field64(54), hosts[node].cq_count - done_before, seen);
  check(seen == bad, $sformatf("%s: not counted in RX_BAD_ACK (%0d, expected %0d)", what, seen,
                               bad));
  check(hosts[node].cq_count == done_before + retires, $sformatf(
        "%s: retired %0d frames (%0d CQEs)", what, retires, hosts[node].cq_count - done_before));
endtask

// Four frames open across the wrap, ACK PSNs around them, and late ACKs once they have retired
task automatic wrap_late_ack();
  wqe list[$];
  frame late[$];
  int base, sent;
  int bad = 0;
  int bad_released = 0;
  advance_psn(0, 1, -1, "retx_wrap_psn late ACKs up to the wrap");

  // Open PSNs 2^24 - 1 to 2 with their ACKs held
  base = net.next_psn[0][1];
  net.hold_pair[1][0] = 1;
  for (int i = 0; i < 4; i++) begin
    list.delete();
    list.push_back(make_put(0, 1, 64, 20000 + 64 * i, 64 * i));
    post_all(0, list);
    wait_sent(0, 1, base + i + 1);
  end
  sent = net.next_psn[0][1];
  hosts[0].cycles(1500);
  foreach (net.held[i])
  if (net.held[i].src_node == 1 && net.held[i].frame_type() == FT_ACK)
    late.push_back(net.held[i].copy());
  $display("[%0t] retx_wrap_psn: PSNs %0d to %0d open, %0d ACKs held", $time, base,
           psn_diff(sent, 1), late.size());
  check(late.size() > 0, "retx_wrap_psn: the ACKs of the open frames are held");

  // Deliver ACK PSNs outside the open range, on either side of the wrap
  inject_bad_ack(0, crafted_ack(1, 0, base - 1, 64'hF), bad,
                 "retx_wrap_psn ACK PSN one behind the base, SACK bits of the open frames");
  inject_bad_ack(0, crafted_ack(1, 0, sent + 1, 0), bad,
                 "retx_wrap_psn ACK PSN one past the sent PSN");
  inject_bad_ack(0, crafted_ack(1, 0, sent - 256, 0), bad,
                 "retx_wrap_psn ACK PSN one ring behind the sent PSN");
  inject_bad_ack(0, crafted_ack(1, 0, base + 24'h80_0000, 0), bad,
                 "retx_wrap_psn ACK PSN half the space away");

  // Acknowledge the base, which retires nothing, then the frames on both sides of the wrap
  inject_good_ack(0, crafted_ack(1, 0, base, 0), bad, 0, "retx_wrap_psn ACK PSN at the base");
  inject_good_ack(0, crafted_ack(1, 0, base + 2, 0), bad, 2,
                  "retx_wrap_psn ACK PSN two past the base");

  // Release the held ACKs. Those behind the new base are stale, and the others retire the rest.
  base = (base + 2) & 24'hFF_FFFF;
  foreach (late[i]) begin
    int ack_psn = late[i].field(51, 3);
    if (psn_diff(ack_psn, base) > psn_diff(sent, base)) bad_released++;
    else base = ack_psn;
  end
  $display("[%0t] retx_wrap_psn: %0d held ACKs released, %0d of them behind the base", $time,
           late.size(), bad_released);
  net.release_held(1, 0);
  finish_episode("retx_wrap_psn open across the wrap", 50000);
  bad += bad_released;

  // Move the base on, then deliver the held ACKs again and ACK PSNs below the wrap
  advance_psn(0, 1, sent + 8, "retx_wrap_psn base moved on");
  foreach (late[i])
  inject_bad_ack(0, late[i].copy(), bad, $sformatf("retx_wrap_psn held ACK %0d delivered late", i));
  inject_bad_ack(0, crafted_ack(1, 0, -1, 64'h7), bad,
                 "retx_wrap_psn ACK PSN 2^24 - 1, SACK bits of the retired frames");
  inject_good_ack(0, crafted_ack(1, 0, net.next_psn[0][1], 0), bad, 0,
                  "retx_wrap_psn ACK PSN at the sent PSN");
  counter_expect[0][CNT_RX_BAD_ACK] = bad;
  check_counters("retx_wrap_psn late ACKs");
endtask

// The oldest frame sent again by the timer, its answer retiring frames on both sides of the wrap
task automatic wrap_timeout(int rto);
  wqe list[$];
  frame copies[$];
  frame_rule rule;
  int base;
  int retx_start = net.retx_pair[0][2];
  longint unsigned start;
  bit acknowledged = 0;
  int first_ack;
  string label = "retx_wrap_psn timeout";
  hosts[0].write_reg(REG_RTO, rto);
  advance_psn(0, 2, -1, "retx_wrap_psn timeout up to the wrap");
  clear_all_counters();

  // Lose every ACK of PSNs 2^24 - 1 to 2
  base = net.next_psn[0][2];
  first_ack = review_tx[2].size();
  rule = net.faults.add_rule(2, 0, FT_ACK, SELECT_ANY, 1, -1);
  for (int i = 0; i < 4; i++) begin
    list.delete();
    list.push_back(make_put(0, 2, 512, 20000 + 512 * i, 512 * i));
    post_all(0, list);
    wait_sent(0, 2, base + i + 1);
  end
  start = net.cycle;
  while (!acknowledged && net.cycle - start < rto / 2) begin
    hosts[0].cycles(16);
    for (int i = first_ack; i < review_tx[2].size(); i++)
    if (review_tx[2][i].b.size() >= 64 && review_tx[2][i].b[45] == 0 &&
        review_tx[2][i].field(51, 3) == ((base + 4) & 24'hFF_FFFF))
      acknowledged = 1;
  end
  check(acknowledged, $sformatf("%s: node 2 acknowledged up to PSN %0d before the timer", label,
                                (base + 4) & 24'hFF_FFFF));

  // The review and the switch see a frame end in the same cycle, so wait one
  // cycle for the switch to drop the last ACK before the rule goes
  hosts[0].cycles(1);
  net.faults.clear_rules();
  $display("[%0t] %s: PSNs %0d to %0d open, %0d ACKs lost", $time, label, base,
           (base + 3) & 24'hFF_FFFF, rule.taken);
  finish_episode(label, 4 * rto + 20000);

  // Check that only the oldest frame left again, once
  check_copies(label, 0, 2, base, 1, 1, rto);
  for (int i = 1; i < 4; i++) begin
    request_copies(0, 2, base + i, copies);
    check(copies.size() == 1, $sformatf("%s: PSN %0d left once (%0d)", label,
                                        (base + i) & 24'hFF_FFFF, copies.size()));
  end
  check(net.retx_pair[0][2] - retx_start == 1, $sformatf(
        "%s: one frame sent again (%0d)", label, net.retx_pair[0][2] - retx_start));
  counter_expect[0][CNT_TIMEOUTS] = 1;
  counter_expect[2][CNT_RX_DUP_REQ] = 1;
  check_counters(label);
endtask

// Eight frames from 2^24 - 1, one of them lost and recovered from the SACK bitmap
task automatic wrap_fast(int src, int dst, bit gets, int lost_index, int rto);
  wqe list[$];
  frame copies[$];
  frame_rule rule;
  int first, lost;
  int retx_start = net.retx_pair[src][dst];
  string label = $sformatf("retx_wrap_psn fast %s from node %0d", gets ? "GET frames" :
                               "PUT frames", src);
  hosts[src].write_reg(REG_RTO, rto);
  advance_psn(src, dst, -1, $sformatf("%s up to the wrap", label));
  clear_all_counters();

  // Send eight frames of 4096 bytes and lose one
  first = net.next_psn[src][dst];
  lost = (first + lost_index) & 24'hFF_FFFF;
  $display("[%0t] %s: PSN %0d lost of %0d to %0d", $time, label, lost, first,
           (first + 7) & 24'hFF_FFFF);
  for (int i = 0; i < 8; i++)
  list.push_back(gets ? make_get(src, dst, 4096, 4096 * i, 4096 * i) :
                     make_put(src, dst, 4096, 4096 * i, 4096 * (i % 4)));
  rule = net.faults.add_rule(src, dst, FT_REQ, lost);
  post_all(src, list);
  finish_episode(label, 100000);
  check(rule.taken == 1, $sformatf("%s: the switch dropped one frame (%0d)", label, rule.taken));
  check(psn_diff(net.next_psn[src][dst], first) == 8, $sformatf(
        "%s: eight frames sent (next PSN %0d)", label, net.next_psn[src][dst]));

  // Check that it was sent again after the hole showed, long before the timer
  request_copies(src, dst, lost, copies);
  check(copies.size() == 2, $sformatf("%s: PSN %0d left twice (%0d)", label, lost, copies.size()));
  if (copies.size() == 2) begin
    longint unsigned hole = hole_shown_at(src, dst, lost);
    longint unsigned gap = copies[1].t_first - copies[0].t_first;
    $display("[%0t] %s: sent again %0d cycles after the first copy, hole shown at cycle %0d",
             $time, label, gap, hole);
    check(hole != 0 && copies[1].t_first > hole, $sformatf(
          "%s: sent again after a frame showed the hole (hole at %0d, sent at %0d)", label, hole,
          copies[1].t_first));
    check(gap < rto / 4, $sformatf("%s: recovered in %0d cycles, well before RTO %0d", label, gap,
                                   rto));
  end
  check(net.retx_pair[src][dst] - retx_start == 1, $sformatf(
        "%s: one frame sent again (%0d)", label, net.retx_pair[src][dst] - retx_start));
  check_counters(label);
  net.faults.clear_rules();
endtask

// Late ACKs, a timeout and a fast retransmission across the 24-bit PSN wrap, one pair each
task automatic test_retx_wrap_psn();
  int below = psn_diff(0, net.open_psn);
  if (NODES < 3) $fatal(1, "retx_wrap_psn needs three engines");
  if (below < 1 || below > 200)
    $fatal(1, "retx_wrap_psn needs sessions opened 1 to 200 PSNs below the wrap (OPEN_PSN %0d)",
           net.open_psn);
  retx_bring_up(65536, 4096, 0);
  $display("[%0t] retx_wrap_psn: sessions open at PSN %0d, %0d below the wrap", $time,
           net.open_psn, below);
  wrap_late_ack();
  wrap_timeout(8000);

  // Lose the frame at 2^24 - 1, so the SACK bits lie past the wrap, then the one at 0
  wrap_fast(1, 2, 0, 0, 20000);
  wrap_fast(2, 0, 1, 1, 20000);

  // Check that every pair used crossed the wrap and that random traffic still completes
  check(psn_diff(net.next_psn[0][1], net.open_psn) > below &&
            psn_diff(net.next_psn[0][2], net.open_psn) > below &&
            psn_diff(net.next_psn[1][2], net.open_psn) > below &&
            psn_diff(net.next_psn[2][0], net.open_psn) > below,
        "retx_wrap_psn: every pair used crossed the wrap");
  random_round("retx_wrap_psn traffic after the wrap", 48);
  check_counters("retx_wrap_psn traffic after the wrap");
endtask

//----------------------------------------------------------------------------
// Out-of-order completion with nothing lost
//----------------------------------------------------------------------------

// Lines whose B responses are held, with the cycles each is held after its write data
int ooo_hold_time[NODES][longint unsigned];
int ooo_scanned[NODES];
bit ooo_release_running;

// Start the hold of each held line once its write data has arrived, so that the hold always
// covers the write whatever the load
task automatic ooo_release_holds();
  ooo_release_running = 1;
  while (ooo_release_running) begin
    for (int n = 0; n < NODES; n++)
    while (ooo_scanned[n] < mem_log[n].size()) begin
      mem_event_t e = mem_log[n][ooo_scanned[n]];
      ooo_scanned[n]++;
      if (e.kind != MEM_W) continue;
      for (int b = 0; b < e.beats; b++) begin
        longint unsigned line = e.line + b;
        if (ooo_hold_time[n].exists(line) && mem_hold_b_line[n].exists(line) &&
            mem_hold_b_line[n][line] == HOLD_FOREVER)
          mem_hold_b_line[n][line] = e.cycle + ooo_hold_time[n][line];
      end
    end
    hosts[0].cycles(4);
  end
endtask

// Last B response of every line written at a node, from the memory log
function automatic void ooo_line_done(int node, ref longint unsigned done[longint unsigned]);
  done.delete();
  foreach (mem_log[node][i]) begin
    mem_event_t e = mem_log[node][i];
    if (e.kind != MEM_B) continue;
    for (int b = 0; b < e.beats; b++) done[e.line+b] = e.cycle;
  end
endfunction

// Count frames of one requester whose PUT writes all finished before those of an earlier frame
function automatic int ooo_overtakes(int requester, int responder);
  longint unsigned line_done[longint unsigned];
  longint unsigned frame_done[int];
  int count = 0;
  ooo_line_done(responder, line_done);
  foreach (fault_items[i]) begin
    wqe w = fault_items[i].w;
    longint unsigned last = 0;
    if (w.node != requester || w.opcode != OP_PUT || w.psn < 0) continue;
    for (longint unsigned line = w.raddr >> 6; line <= (w.raddr + w.length - 1) >> 6; line++)
    if (line_done.exists(line) && line_done[line] > last) last = line_done[line];
    if (!frame_done.exists(w.psn) || frame_done[w.psn] < last) frame_done[w.psn] = last;
  end
  foreach (frame_done[later]) begin
    bit passed = 0;
    foreach (frame_done[earlier]) begin
      int distance = psn_diff(later, earlier);
      if (distance >= 1 && distance < 256 && frame_done[earlier] > frame_done[later]) passed = 1;
    end
    if (passed) count++;
  end
  return count;
endfunction

// PUTs and GETs both ways while the B responses of some PUTs are held, so that later frames to
// a responder finish before an earlier one. Nothing is lost, so no REQ may leave twice.
task automatic test_ooo_complete();
  int rounds;
  int overtakes = 0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  fault_bring_up();
  for (int n = 0; n < NODES; n++) mem_log_on[n] = 1;
  fork
    ooo_release_holds();
  join_none
  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("ooo_complete round %0d", r);
    int held = 0;
    $display("[%0t] %s: long PUTs, GETs and short PUTs both ways, B responses of some PUTs held",
             $time, label);
    for (int n = 0; n < NODES; n++) begin
      mem_log[n].delete();
      ooo_scanned[n] = 0;
      ooo_hold_time[n].delete();
    end

    // Hold the first line of one early PUT in four for 1,000 to 3,000 cycles after its data
    post_fault_round(160, 60, 0, 0, 30);
    foreach (fault_items[i]) begin
      wqe w = fault_items[i].w;
      int dest = w.dest;
      if (w.opcode != OP_PUT || $urandom_range(3) != 0 || ooo_hold_time[dest].num() >= 24)
        continue;
      mem_hold_b_line[dest][w.raddr>>6] = HOLD_FOREVER;
      ooo_hold_time[dest][w.raddr>>6] = $urandom_range(3000, 1000);
      held++;
    end
    finish_episode(label, 400000);
    check_round(label);
    for (int n = 0; n < NODES; n++) begin
      int passed = ooo_overtakes(n, 1 - n);
      $display("[%0t] %s: node %0d to node %0d, %0d frames finished their writes before an earlier frame",
               $time, label, n, 1 - n, passed);
      overtakes += passed;
      mem_hold_b_line[n].delete();
    end
    $display("[%0t] %s: %0d PUTs held, %0d REQ frames sent twice", $time, label, held,
             net.retx_frames[0] + net.retx_frames[1]);
  end
  ooo_release_running = 0;
  wait_switch_quiet();
  check(overtakes > 0, $sformatf(
        "ooo_complete: later frames finished their writes before earlier ones (%0d)", overtakes));
  check(net.lossless(), "ooo_complete: nothing was lost, held or duplicated");
  check(net.retx_frames[0] + net.retx_frames[1] == 0, $sformatf(
        "ooo_complete: no REQ frame sent twice (%0d)", net.retx_frames[0] + net.retx_frames[1]));
  check_fault_counters("ooo_complete", 1);
endtask
