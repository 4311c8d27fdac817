// Receive-check corpus test

// Node 7 is a peer of engine 0 that no engine plays, so its session is known to the bench
localparam int CORPUS_PHANTOM = 7;
localparam int CORPUS_EPOCH = 8'h2C;
localparam longint unsigned CORPUS_REJECT_BASE = 64'h0000_0045_0000_0000;
localparam longint unsigned CORPUS_REJECT_SPAN = 64'h0000_0000_0100_0000;

// Counters that a receive check moves, in the specification's order
localparam int CORPUS_DROPS = 11;
localparam int CORPUS_DROP_COUNTER[CORPUS_DROPS] = '{
    CNT_RX_BAD_FCS,
    CNT_RX_BAD_LENGTH,
    CNT_RX_BAD_ETH,
    CNT_RX_BAD_IP,
    CNT_RX_BAD_IP_CSUM,
    CNT_RX_BAD_UDP,
    CNT_RX_BAD_TRANSPORT,
    CNT_RX_BAD_SOURCE,
    CNT_RX_PEER_DOWN,
    CNT_RX_BAD_EPOCH,
    CNT_RX_BAD_RECORDS
};

function automatic string counter_name(int index);
  case (index)
    CNT_RX_BAD_FCS: return "RX_BAD_FCS";
    CNT_RX_BAD_LENGTH: return "RX_BAD_LENGTH";
    CNT_RX_BAD_ETH: return "RX_BAD_ETH";
    CNT_RX_BAD_IP: return "RX_BAD_IP";
    CNT_RX_BAD_IP_CSUM: return "RX_BAD_IP_CSUM";
    CNT_RX_BAD_UDP: return "RX_BAD_UDP";
    CNT_RX_BAD_TRANSPORT: return "RX_BAD_TRANSPORT";
    CNT_RX_BAD_SOURCE: return "RX_BAD_SOURCE";
    CNT_RX_PEER_DOWN: return "RX_PEER_DOWN";
    CNT_RX_BAD_EPOCH: return "RX_BAD_EPOCH";
    CNT_RX_BAD_RECORDS: return "RX_BAD_RECORDS";
    CNT_RX_FRAMES: return "RX_FRAMES";
    default: return $sformatf("counter %0d", index);
  endcase
endfunction

string corpus_name[$];
int corpus_counter[$];
string corpus_flags[$];
frame corpus_frame[$];

// Read the frames of dv/tests/cases (format in dv/tests/rx_corpus.py)
task automatic read_corpus(string path);
  int fd, code, counter, length, value;
  string line, name, flags;
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("open corpus %s", path));
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    frame f;
    if (line.len() < 6 || line.substr(0, 5) != "frame ") continue;
    code = $sscanf(line, "frame %s %d %s %d", name, counter, flags, length);
    check(code == 4 && length > 0 && length <= 2 * MAX_FRAME, $sformatf(
          "corpus line '%s' names a frame", line));
    if (code != 4 || length <= 0 || length > 2 * MAX_FRAME) break;
    f = new();
    f.src_node = CORPUS_PHANTOM;
    f.b = new[length];
    for (int i = 0; i < length; i++) begin
      code = $fscanf(fd, "%h", value);
      if (code != 1) break;
      f.b[i] = 8'(value);
    end
    check(code == 1, $sformatf("corpus frame %s holds %0d bytes", name, length));
    corpus_name.push_back(name);
    corpus_counter.push_back(counter);
    corpus_flags.push_back(flags);
    corpus_frame.push_back(f);
  end
  $fclose(fd);
  $display("[%0t] rx_corpus: %0d frames read from %s", $time, corpus_frame.size(), path);
endtask

// Apply the run-time fields named by a corpus line's flags
function automatic frame patch_corpus_frame(frame original, string flags, int next_psn);
  frame f = original.copy();
  for (int k = 0; k < flags.len(); k++) begin
    case (flags.substr(
        k, k
    ))
      "f": f.bad_fcs = 1;
      "e": f.b[46] = 8'(CORPUS_EPOCH);
      "x": f.b[46] = 8'(CORPUS_EPOCH + 1);
      "p": begin
        f.b[48] = 8'(next_psn >> 16);
        f.b[49] = 8'(next_psn >> 8);
        f.b[50] = 8'(next_psn);
      end
      "a": begin
        int ack_psn = (f.field(51, 3) + net.open_psn) & 24'hFF_FFFF;
        f.b[51] = 8'(ack_psn >> 16);
        f.b[52] = 8'(ack_psn >> 8);
        f.b[53] = 8'(ack_psn);
      end
      "-": ;
      default: check(0, $sformatf("corpus flag %s known", flags.substr(k, k)));
    endcase
  end
  return f;
endfunction

// ACK PSN of the last frame that engine 0 sent to node 7, or -1 before the first
function automatic int phantom_ack_psn();
  if (net.sunk.size() == 0) return -1;
  return net.sunk[$].field(51, 3);
endfunction

// Inject the corpus into engine 0 while both engines exchange random traffic
task automatic test_rx_corpus();
  string path;
  int expected[NUM_COUNTERS];
  int counts_before[NUM_COUNTERS];
  int counts_after[NUM_COUNTERS];
  int malformed = 0;
  int valid_requests = 0;
  int next_psn;
  int injected_before;
  int delivered_before;
  int ack_psn;
  int waited;
  bit in_flight;
  byte unsigned scratch[longint unsigned];
  int scratch_wrong = 0;
  int reject_lines = 0;

  if (!$value$plusargs("RX_CORPUS=%s", path)) path = "";
  check(path != "", "the corpus file is given with +RX_CORPUS");
  if (path == "") return;
  read_corpus(path);
  check(corpus_frame.size() > 0, "the corpus holds frames");
  if (corpus_frame.size() == 0) return;

  // Tally the counter of every frame, and collect the PUT bytes of the valid REQs
  for (int c = 0; c < NUM_COUNTERS; c++) expected[c] = 0;
  foreach (corpus_frame[i]) begin
    frame f = corpus_frame[i];
    if (corpus_counter[i] == CNT_RX_FRAMES) begin
      if (f.b[42] == 8'h11) begin
        int offset = 64;
        for (int r = 0; r < f.b[62]; r++) begin
          int length = (f.field(offset, 2) & 12'hFFF) + 1;
          longint unsigned raddr = f.field64(offset + 8);
          check(f.b[offset] >> 4 == OP_PUT, $sformatf("valid corpus frame %0d carries PUTs", i));
          for (int k = 0; k < length; k++) scratch[raddr+k] = f.b[offset+16+k];
          offset += 16 + round16(length);
        end
      end
    end else begin
      check(corpus_counter[i] >= 0 && corpus_counter[i] < NUM_COUNTERS, $sformatf(
            "corpus frame %s names a counter", corpus_name[i]));
      expected[corpus_counter[i]]++;
      malformed++;
    end
  end
  foreach (CORPUS_DROP_COUNTER[d])
    check(expected[CORPUS_DROP_COUNTER[d]] > 0, $sformatf(
          "the corpus has a frame for %s", counter_name(CORPUS_DROP_COUNTER[d])));
  $display("[%0t] rx_corpus: %0d malformed frames, %0d scratch bytes, drops expected %p", $time,
           malformed, scratch.size(), expected);

  $display("[%0t] rx_corpus: bring up, with node %0d UP at engine 0 in epoch %0d", $time,
           CORPUS_PHANTOM, CORPUS_EPOCH);
  bring_up();
  fill_all();
  hosts[0].write_peer(CORPUS_PHANTOM, PEER_UP, CORPUS_EPOCH);
  hosts[0].wait_peer(CORPUS_PHANTOM, PEER_UP, CORPUS_EPOCH);
  net.sink_macs.push_back(node_mac(CORPUS_PHANTOM));
  foreach (scratch[addr]) model.backdoor(0, addr, ~scratch[addr]);
  clear_all_counters();
  hosts[0].read_counters(counts_before);
  injected_before = net.injected[0];
  delivered_before = net.rx_delivered[0];
  next_psn = net.open_psn;

  // Inject between switch frames, posting a batch of traffic every 30 frames
  foreach (corpus_frame[i]) begin
    frame f;
    if (i % 30 == 0) begin
      for (int n = 0; n < NODES; n++) begin
        wqe list[$];
        for (int k = 0; k < 40; k++) list.push_back(random_request(n, 1 - n, WINDOW, 2048));
        post_all(n, list);
      end
      $display("[%0t] rx_corpus: traffic posted, frame %0d of %0d next", $time, i,
               corpus_frame.size());
      hosts[0].cycles(200);
    end
    hosts[0].cycles($urandom_range(40, 8));
    f = patch_corpus_frame(corpus_frame[i], corpus_flags[i], next_psn);
    if (net.verbose)
      $display("[%0t] rx_corpus: inject %s (%0d bytes)", $time, corpus_name[i], f.b.size());
    net.inject(0, f);
    if (corpus_counter[i] != CNT_RX_FRAMES) note_rejected(0, f);
    if (corpus_counter[i] == CNT_RX_FRAMES && f.b[42] == 8'h11) begin
      next_psn = (next_psn + 1) & 24'hFF_FFFF;
      valid_requests++;
    end
  end
  in_flight = 0;
  for (int n = 0; n < NODES; n++) if (hosts[n].cq_count < hosts[n].posted.size()) in_flight = 1;
  check(in_flight, "traffic still in flight when the last corpus frame is injected");
  $display("[%0t] rx_corpus: %0d frames injected, %0d of them valid REQs", $time,
           net.injected[0] - injected_before, valid_requests);

  // Wait for engine 0 to acknowledge exactly the valid REQs of node 7, or more
  waited = 0;
  while (waited < 200000) begin
    int acked = phantom_ack_psn() < 0 ? -1 : psn_diff(phantom_ack_psn(), net.open_psn);
    if (net.rx_queue[0].size() == 0 && acked == valid_requests) break;
    if (acked > valid_requests && acked < 24'h80_0000) break;
    hosts[0].cycles(100);
    waited += 100;
  end
  ack_psn = phantom_ack_psn();
  check(ack_psn == next_psn, $sformatf(
        "ACK PSN %0d to node %0d covers exactly its %0d valid REQs from %0d",
        ack_psn,
        CORPUS_PHANTOM,
        valid_requests,
        net.open_psn
        ));
  foreach (net.sunk[i])
    check(net.sunk[i].frame_type() == FT_ACK && psn_diff(net.sunk[i].field(51, 3), net.open_psn
          ) <= valid_requests && net.sunk[i].field64(54) == 0, $sformatf(
          "frame %0d to node %0d is an ACK within its valid REQs", i, CORPUS_PHANTOM));

  // Check the scratch writes of the valid REQs and that no rejected record landed
  foreach (scratch[addr]) begin
    if (memories[0].read_byte(addr) != scratch[addr]) scratch_wrong++;
    model.images[0].set_known(addr, scratch[addr]);
  end
  check(scratch_wrong == 0, $sformatf(
        "valid corpus PUTs wrote their %0d bytes (%0d wrong)", scratch.size(), scratch_wrong));
  foreach (memories[0].lines[line])
    if (line * 64 >= CORPUS_REJECT_BASE && line * 64 < CORPUS_REJECT_BASE + CORPUS_REJECT_SPAN)
      reject_lines++;
  check(reject_lines == 0, $sformatf(
        "no write from a rejected frame (%0d lines written)", reject_lines));

  // Finish the traffic and compare the moves of the receive counters
  finish_episode("rx_corpus");
  hosts[0].read_counters(counts_after);
  foreach (CORPUS_DROP_COUNTER[d]) begin
    int c = CORPUS_DROP_COUNTER[d];
    $display("[%0t] rx_corpus: %-16s moved %0d, expected %0d", $time, counter_name(c),
             counts_after[c] - counts_before[c], expected[c]);
    check(counts_after[c] - counts_before[c] == expected[c], $sformatf(
          "%s moved by its %0d corpus frames", counter_name(c), expected[c]));
  end
  expected[CNT_RX_FRAMES] = net.rx_delivered[0] - delivered_before - malformed;
  $display("[%0t] rx_corpus: %-16s moved %0d, expected %0d", $time, counter_name(CNT_RX_FRAMES),
           counts_after[CNT_RX_FRAMES] - counts_before[CNT_RX_FRAMES], expected[CNT_RX_FRAMES]);
  check(counts_after[CNT_RX_FRAMES] - counts_before[CNT_RX_FRAMES] == expected[CNT_RX_FRAMES],
        "RX_FRAMES moved by the frames delivered less the malformed ones");

  // Compare every counter of both engines with the bench's own count
  foreach (CORPUS_DROP_COUNTER[d])
    counter_expect[0][CORPUS_DROP_COUNTER[d]] = expected[CORPUS_DROP_COUNTER[d]];
  counter_expect[0][CNT_RX_FRAMES] = net.rx_delivered[0] - base_rx[0] - malformed;
  check_counters("rx_corpus");
endtask

task automatic run_rx_corpus_test(string name, output bit found);
  found = 1;
  case (name)
    "rx_corpus": test_rx_corpus();
    default: found = 0;
  endcase
endtask
