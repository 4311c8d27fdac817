// ACK of PUT frames behind a lost frame, included in tb_tests

// Cycles from the B handshake of the last write of a PUT-only frame to its ACK request, when
// its completion leaves the ACK PSN where it is and when it moves it by one to four PSNs, the
// cycles added by each further four PSNs of the run, and the cycle by which an atomic
// completes after its write
localparam int ACK_REQ_HELD = 7;
localparam int ACK_REQ_MOVED = 10;
localparam int ACK_REQ_STEP = 3;
localparam int ATOMIC_DONE = 1;

// Cycles from an ACK request to the first beat of the ACK frame, at most (R + 4 with R <= 81)
localparam int ACK_FRAME_WAIT = 85;
localparam int HOLE_MTU = 64;

// Writes, ACK requests and frames of node 1 towards node 0, seen at its ports
bit hole_watch;
longint unsigned hole_aw_line[int][$];
longint unsigned hole_b_at[longint unsigned];
longint unsigned hole_requests[$];
longint unsigned hole_tx_at[$];
int hole_tx_type[$];
int hole_tx_ack[$];
bit hole_tx_open;

always @(negedge clk) begin
  if (hole_watch && !g_node[1].rst) begin
    if (g_node[1].m_axi_awvalid && g_node[1].m_axi_awready)
      hole_aw_line[int'(g_node[1].m_axi_awid)].push_back(g_node[1].m_axi_awaddr >> 6);
    if (g_node[1].m_axi_bvalid && g_node[1].m_axi_bready &&
        hole_aw_line[int'(g_node[1].m_axi_bid)].size() > 0)
      hole_b_at[hole_aw_line[int'(g_node[1].m_axi_bid)].pop_front()] = net.cycle;
    if (mon_ack_valid[1] && mon_ack_peer[1] == 0) hole_requests.push_back(net.cycle);
    if (mon_tx_valid[1] && mon_tx_ready[1]) begin
      if (!hole_tx_open && header_field(mon_tx_data[1], 45, 1) == 0) begin
        hole_tx_at.push_back(net.cycle);
        hole_tx_type.push_back(header_field(mon_tx_data[1], 42, 1) % 16);
        hole_tx_ack.push_back(header_field(mon_tx_data[1], 51, 3));
      end
      hole_tx_open = !mon_tx_last[1];
    end
  end
end

// Line of node 1 that the PUT of frame index i writes
function automatic longint unsigned hole_line(int index);
  return (target_base(0) + 64 * longint'(index + 2)) >> 6;
endfunction

// First ACK request after a cycle, or 0
function automatic longint unsigned hole_request_after(longint unsigned cycle);
  foreach (hole_requests[i]) if (hole_requests[i] > cycle) return hole_requests[i];
  return 0;
endfunction

task automatic hole_wait_written(longint unsigned lines[$], int limit = 40000);
  longint unsigned start = net.cycle;
  int missing;
  do begin
    hosts[0].cycles(16);
    missing = 0;
    foreach (lines[i]) if (!hole_b_at.exists(lines[i])) missing++;
  end while (missing > 0 && net.cycle - start < limit);
  check(missing == 0, $sformatf(
        "ack_hole: %0d writes of %0d done at node 1", lines.size() - missing, lines.size()));
endtask

// Each PUT-only frame behind the hole gets an ACK request within ACK_REQ_HELD of its
// completion, which is the latest B handshake of it and the frames before it. A frame that
// completes before that count of the frame before it ends can take over its request, so the
// count runs from the last frame of such a run.
function automatic void hole_check_requests(string label, longint unsigned lines[$]);
  longint unsigned done[$];
  int worst = 0;
  foreach (lines[i]) begin
    longint unsigned written = hole_b_at[lines[i]];
    done.push_back((i > 0 && done[i-1] > written) ? done[i-1] : written);
  end
  foreach (done[i]) begin
    int k = i;
    longint unsigned request = hole_request_after(done[i]);
    while (k + 1 < done.size() && done[k+1] - done[k] < ACK_REQ_HELD) k++;
    if (request != 0 && int'(request - done[i]) > worst) worst = int'(request - done[i]);
    check(request != 0 && request <= done[k] + ACK_REQ_HELD, $sformatf(
          "%s: frame %0d completed at cycle %0d got an ACK request at cycle %0d, by %0d", label,
          i, done[i], request, done[k] + ACK_REQ_HELD));
  end
  $display("[%0t] %s: %0d PUT frames, %0d ACK requests, worst wait %0d cycles", $time, label,
           done.size(), hole_requests.size(), worst);
endfunction

// Frame N with a PUT and a GET or FADD is held by the switch, and every later copy of it
// dropped, while the PUT-only frames behind it complete. Frame N is then delivered and the
// requester sends nothing more, so only the responder's ACK can retire the frames past the
// SACK bitmap.
task automatic ack_hole_round(string label, bit fadd, int behind);
  wqe list[$];
  longint unsigned lines[$];
  longint unsigned first_lines[$];
  frame_rule hold;
  frame_rule again;
  int hole = net.next_psn[0][1];
  int expected = (hole + behind + 1) & 24'hFF_FFFF;
  longint unsigned word = ATOMIC_BASE + 64'h100;
  longint unsigned start = {$urandom, $urandom};
  longint unsigned completed = 0;
  longint unsigned request;
  longint unsigned carried = 0;
  int resp_ack = -1;
  int bound;

  $display("[%0t] %s: PSN %0d held with %0d PUT frames behind it", $time, label, hole, behind);
  hole_b_at.delete();
  hole_requests.delete();
  hole_tx_at.delete();
  hole_tx_type.delete();
  hole_tx_ack.delete();
  hold = net.faults.add_rule(0, 1, FT_REQ, hole, 1, 1, SELECT_HOLD);
  again = net.faults.add_rule(0, 1, FT_REQ, hole, 1, -1, SELECT_DROP);

  // Post the frame with the hole, then one MTU-sized PUT a frame
  list.push_back(make_put(0, 1, 32, 0, 1024));
  first_lines.push_back(target_base(0) >> 6);
  if (fadd) begin
    void'(add_word(1, word, start));
    list.push_back(expect_result(make_fadd(0, 1, word, 5), start));
    first_lines.push_back(word >> 6);
  end else list.push_back(make_get(0, 1, 32, 64, 0));
  for (int i = 1; i <= behind; i++) begin
    list.push_back(make_put(0, 1, HOLE_MTU, 64 * (i + 2), 2048 + 64 * i));
    lines.push_back(hole_line(i));
  end
  post_all(0, list);

  // Let the frames behind the hole complete, then check their requests
  wait_sent(0, 1, hole + behind + 1);
  hole_wait_written(lines);
  hosts[0].cycles(1000);
  check(hold.taken == 1 && hold.kept.size() == 1 && hold.kept[0].b[62] == 2, $sformatf(
        "%s: the switch holds PSN %0d with its two records", label, hole));
  hole_check_requests(label, lines);
  if (hold.kept.size() == 0) return;

  // Deliver the frame and find the request and ACK frame that cover the run
  hole_requests.delete();
  net.rx_queue[1].push_back(hold.kept[0]);
  hole_wait_written(first_lines);
  foreach (first_lines[i])
  if (hole_b_at[first_lines[i]] > completed) completed = hole_b_at[first_lines[i]];
  hosts[0].cycles(3000);
  request = hole_request_after(completed);
  foreach (hole_tx_at[i]) begin
    if (resp_ack < 0 && hole_tx_type[i] == FT_RESP) resp_ack = hole_tx_ack[i];
    if (carried == 0 && hole_tx_at[i] > completed && hole_tx_type[i] == FT_ACK &&
        hole_tx_ack[i] == expected)
      carried = hole_tx_at[i];
  end
  bound = ACK_REQ_MOVED + ACK_REQ_STEP * (behind / 4) + (fadd ? ATOMIC_DONE : 0);
  $display(
      "[%0t] %s: frame %0d completed at cycle %0d, its RESP carried ACK PSN %0d, ACK request at %0d, ACK PSN %0d sent at %0d",
      $time, label, hole, completed, resp_ack, request, expected, carried);
  check(request != 0 && request <= completed + bound, $sformatf(
        "%s: an ACK request within %0d cycles of the completion that moves the ACK PSN by %0d",
        label, bound, behind + 1));
  check(carried != 0 && request != 0 && carried <= request + ACK_FRAME_WAIT, $sformatf(
        "%s: an ACK frame with ACK PSN %0d within %0d cycles of the request", label, expected,
        ACK_FRAME_WAIT));
  finish_atomic_episode(label, 200000);
  net.faults.clear_rules();
endtask

// PUT-only frames one at a time, each moving the ACK PSN by one
task automatic ack_hole_in_order(string label, int count);
  longint unsigned lines[$];
  hole_b_at.delete();
  hole_requests.delete();
  for (int i = 1; i <= count; i++) begin
    wqe list[$];
    longint unsigned one[$];
    list.push_back(make_put(0, 1, HOLE_MTU, 64 * (i + 2), 2048 + 64 * i));
    one.push_back(hole_line(i));
    lines.push_back(hole_line(i));
    post_all(0, list);
    hole_wait_written(one);
    hosts[0].cycles(400);
  end
  foreach (lines[i]) begin
    longint unsigned request = hole_request_after(hole_b_at[lines[i]]);
    $display("[%0t] %s: frame %0d written at cycle %0d, ACK request %0d cycles later", $time,
             label, i + 1, hole_b_at[lines[i]], request - hole_b_at[lines[i]]);
    check(request != 0 && request <= hole_b_at[lines[i]] + ACK_REQ_MOVED, $sformatf(
          "%s: frame %0d got an ACK request within %0d cycles", label, i + 1, ACK_REQ_MOVED));
  end
  finish_atomic_episode(label);
endtask

task automatic test_ack_hole();
  bring_up(10, 10, HOLE_MTU);
  fill_all();

  // Read fast at the responder, so that a RESP can leave before the advance ends
  mem_latency[1] = 20;
  begin_episode();
  hole_watch = 1;
  ack_hole_round("ack_hole GET", 0, 120);
  ack_hole_round("ack_hole FADD", 1, 70);
  ack_hole_in_order("ack_hole in order", 4);
  hole_watch = 0;
  check_counters("ack_hole");
endtask
