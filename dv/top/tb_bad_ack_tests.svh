// Bursts of bad acknowledgments, included in tb_tests

// Node 7 plays no engine, so engine 0 never sends it a REQ, and its oldest unretired and sent
// PSNs both stay at the open PSN
localparam int BAD_ACK_PEER = 7;
localparam int BAD_ACK_EPOCH = 8'h51;
localparam int BAD_ACK_BURST = 16;

// Kinds of injected ACK frame
localparam int ACK_GOOD = 0;
localparam int ACK_UNSENT = 1;
localparam int ACK_RETIRED = 2;
localparam int ACK_SACK = 3;

// Cycles of the last RX beats of engine 0, while a phase without traffic watches them. The
// watch is a thread of the test rather than an always block, because a new process in tb_top
// would change the random streams of every other test.
bit bad_ack_watch;
longint unsigned bad_ack_last_beats[$];

task automatic watch_bad_ack_beats();
  while (bad_ack_watch) begin
    @(negedge clk);
    if (g_node[0].rx_tvalid && g_node[0].rx_tready && g_node[0].rx_tlast)
      bad_ack_last_beats.push_back(net.cycle);
  end
endtask

// Draw an ACK PSN offset from the open PSN that is out of range, edges of both halves included
function automatic int bad_ack_offset();
  case ($urandom_range(
      7
  ))
    0: return 1;
    1: return 24'h7F_FFFF;
    2: return 24'h80_0000;
    3: return 24'hFF_FFFF;
    4, 5: return $urandom_range(24'h7F_FFFF, 1);
    default: return $urandom_range(24'hFF_FFFF, 24'h80_0000);
  endcase
endfunction

// One ACK frame from the phantom peer, and the kind the range rule gives it. An ACK PSN out of
// range is dropped with its SACK bitmap, so such a frame counts once whatever its bitmap.
function automatic frame bad_ack_frame(output int kind);
  byte unsigned none[];
  int offset = 0;
  longint unsigned sack = 0;
  frame f;
  case ($urandom_range(
      5
  ))
    0: kind = ACK_GOOD;
    1, 2: kind = ACK_SACK;
    default: begin
      offset = bad_ack_offset();
      kind   = offset < 24'h80_0000 ? ACK_UNSENT : ACK_RETIRED;
    end
  endcase
  if (kind == ACK_SACK || (kind != ACK_GOOD && $urandom_range(1)))
    while (sack == 0) sack = {$urandom, $urandom} >> $urandom_range(63);
  f = build_frame(BAD_ACK_PEER, 0, FT_ACK, BAD_ACK_EPOCH, 0, (net.open_psn + offset) & 24'hFF_FFFF,
                  0, none);
  for (int i = 0; i < 8; i++) f.b[54+i] = sack[63-8*i-:8];
  return f;
endfunction

// Inject bursts of ACK frames into engine 0 and count each kind
task automatic inject_bad_acks(int bursts, ref int counts[4], ref int kinds[$]);
  for (int b = 0; b < bursts; b++) begin
    for (int i = 0; i < BAD_ACK_BURST; i++) begin
      int   kind;
      frame f = bad_ack_frame(kind);
      net.inject(0, f);
      counts[kind]++;
      kinds.push_back(kind);
    end
    while (net.rx_queue[0].size() != 0) @(posedge clk);
    hosts[0].cycles($urandom_range(200, 20));
  end
endtask

// Compare RX_BAD_ACK, RX_ACK_UNSENT and RX_ACK_RETIRED of engine 0 with the frames injected
task automatic check_bad_acks(string label, int counts[4]);
  bit [31:0] unsent, retired;
  int bad = counts[ACK_UNSENT] + counts[ACK_RETIRED] + counts[ACK_SACK];
  hosts[0].read_reg(REG_COUNTERS + 4 * CNT_RX_ACK_UNSENT, unsent);
  hosts[0].read_reg(REG_COUNTERS + 4 * CNT_RX_ACK_RETIRED, retired);
  $display(
      "[%0t] %s: %0d good, %0d unsent, %0d retired and %0d SACK-only ACK frames; RX_ACK_UNSENT %0d, RX_ACK_RETIRED %0d",
      $time, label, counts[ACK_GOOD], counts[ACK_UNSENT], counts[ACK_RETIRED], counts[ACK_SACK],
      unsent, retired);
  check(unsent == counts[ACK_UNSENT], $sformatf(
        "%s: RX_ACK_UNSENT %0d counts the %0d ACK PSNs above the sent PSN",
        label,
        unsent,
        counts[ACK_UNSENT]
        ));
  check(retired == counts[ACK_RETIRED], $sformatf(
        "%s: RX_ACK_RETIRED %0d counts the %0d ACK PSNs below the oldest unretired PSN",
        label,
        retired,
        counts[ACK_RETIRED]
        ));
  counter_expect[0][CNT_RX_BAD_ACK] = bad;
  check_counters(label);
endtask

// ACK frames out of range, with SACK bits at or above the sent PSN, or both, in bursts of 16
// from a peer that was never sent to, first alone and then between the frames of traffic both
// ways. RX_BAD_ACK counts each bad frame once, so it must equal their number.
task automatic test_bad_ack_burst();
  int counts[4];
  int kinds[$];
  int close_pairs = 0;
  int mixed_pairs = 0;
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2;
  bring_up();
  fill_all();
  hosts[0].write_peer(BAD_ACK_PEER, PEER_UP, BAD_ACK_EPOCH);
  hosts[0].wait_peer(BAD_ACK_PEER, PEER_UP, BAD_ACK_EPOCH);
  net.sink_macs.push_back(node_mac(BAD_ACK_PEER));
  clear_all_counters();

  // Bursts alone, with their last beats watched
  $display("[%0t] bad_ack_burst: bursts alone", $time);
  foreach (counts[k]) counts[k] = 0;
  bad_ack_watch = 1;
  fork
    watch_bad_ack_beats();
  join_none
  inject_bad_acks(8, counts, kinds);
  hosts[0].cycles(500);
  bad_ack_watch = 0;
  check(bad_ack_last_beats.size() == kinds.size(), $sformatf(
        "bad_ack_burst: %0d frames reached engine 0 alone (%0d injected)",
        bad_ack_last_beats.size(),
        kinds.size()
        ));
  for (int i = 1; i < kinds.size() && i < bad_ack_last_beats.size(); i++) begin
    if (kinds[i] == ACK_GOOD || kinds[i-1] == ACK_GOOD) continue;
    if (bad_ack_last_beats[i] - bad_ack_last_beats[i-1] > 2) continue;
    close_pairs++;
    if ((kinds[i] == ACK_SACK) != (kinds[i-1] == ACK_SACK)) mixed_pairs++;
  end
  $display(
      "[%0t] bad_ack_burst: %0d bad frames within two cycles of the bad frame before, %0d of them one by the range rule and one by a SACK bit",
      $time, close_pairs, mixed_pairs);
  check(mixed_pairs > 0, "bad_ack_burst: range and SACK frames arrived within two cycles");
  check_bad_acks("bad_ack_burst alone", counts);

  // Bursts between the frames of random traffic
  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("bad_ack_burst round %0d", r);
    $display("[%0t] %s", $time, label);
    foreach (counts[k]) counts[k] = 0;
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      for (int i = 0; i < 48; i++) list.push_back(random_request(n, 1 - n, WINDOW, 512));
      post_all(n, list);
    end
    inject_bad_acks(6, counts, kinds);
    finish_episode(label);
    check_bad_acks(label, counts);
  end
endtask

task automatic run_bad_ack_test(string name, output bit found);
  found = 1;
  case (name)
    "bad_ack_burst": test_bad_ack_burst();
    default: found = 0;
  endcase
endtask
