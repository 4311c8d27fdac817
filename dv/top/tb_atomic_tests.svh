// Fetch-and-add and compare-and-swap tests, included in tb_top

localparam longint unsigned ATOMIC_BASE = 64'h0000_0044_0000_0000;
localparam int SERIAL_BUDGET = 200000;

// One word that atomics act on, and its value at the start of the episode
class atomic_word;
  int node;
  longint unsigned addr;
  longint unsigned start_value;
  bit checked;
endclass

// One completed atomic, as the serialization search sees it
class atomic_op;
  wqe w;
  int node;
  int epoch;
  longint unsigned result;
endclass

atomic_word atomic_words[$];
int episode_start[NODES];
int cas_succeeded;
int cas_failed;
longint unsigned cas_tokens[16][$];
int token_count;

// Landing bytes whose value a test knows better than the byte model
int known_node[$];
longint unsigned known_addr[$];
byte unsigned known_value[$];

//----------------------------------------------------------------------------
// Requests and words
//----------------------------------------------------------------------------
function automatic wqe make_fadd(int node, int dest, longint unsigned raddr,
                                 longint unsigned addend, bit fence = 0);
  wqe w = new(node);
  w.opcode = OP_FADD;
  w.dest = dest;
  w.length = 8;
  w.raddr = raddr;
  w.operand_a = addend;
  w.fence = fence;
  return w;
endfunction

function automatic wqe make_cas(int node, int dest, longint unsigned raddr,
                                longint unsigned compare, longint unsigned swap, bit fence = 0);
  wqe w = new(node);
  w.opcode = OP_CAS;
  w.dest = dest;
  w.length = 8;
  w.raddr = raddr;
  w.operand_a = compare;
  w.operand_b = swap;
  w.fence = fence;
  return w;
endfunction

function automatic wqe expect_result(wqe w, longint unsigned value);
  w.result_known = 1;
  w.result_expected = value;
  return w;
endfunction

function automatic wqe at_address(wqe w, longint unsigned raddr);
  w.raddr = raddr;
  return w;
endfunction

function automatic longint unsigned read_word(int node, longint unsigned addr);
  longint unsigned value = 0;
  for (int i = 7; i >= 0; i--) value = (value << 8) | memories[node].read_byte(addr + i);
  return value;
endfunction

// Store a word little-endian in memory and in the model image
function automatic void write_word(int node, longint unsigned addr, longint unsigned value);
  for (int i = 0; i < 8; i++) model.backdoor(node, addr + i, value[i*8+:8]);
endfunction

// Register a word with a known value; a word seen before keeps its record
function automatic atomic_word add_word(int node, longint unsigned addr, longint unsigned value,
                                        bit store = 1);
  atomic_word word = null;
  foreach (atomic_words[i])
  if (atomic_words[i].node == node && atomic_words[i].addr == addr) word = atomic_words[i];
  if (word == null) begin
    word = new();
    word.node = node;
    word.addr = addr;
    atomic_words.push_back(word);
  end
  word.start_value = value;
  if (store) write_word(node, addr, value);
  return word;
endfunction

function automatic longint unsigned atomic_addr(int index);
  return ATOMIC_BASE + 8 * longint'(index);
endfunction

//----------------------------------------------------------------------------
// Serialization search
//----------------------------------------------------------------------------
function automatic longint unsigned apply_op(atomic_op op, longint unsigned value);
  return apply_op_value(op.w, value);
endfunction

// A fence orders the atomics of one requester: an op may run only after the earlier epochs
function automatic bit op_ready(atomic_op ops[$], bit used[], int index);
  foreach (ops[j])
  if (!used[j] && ops[j].node == ops[index].node && ops[j].epoch < ops[index].epoch) return 0;
  return 1;
endfunction

// Search for one order in which every op reads the value its CQE returned. Ops that leave
// the word unchanged are taken as soon as they fit, and only ops that change it are branched
// on, with an explicit stack because the simulators differ on recursion.
function automatic int find_serialization(atomic_op ops[$], longint unsigned start_value,
                                          output longint unsigned final_value);
  bit used[];
  int taken[$];
  int level_mark[$];
  int level_choice[$];
  longint unsigned level_value[$];
  longint unsigned value;
  int used_count;
  int steps;
  bit enter;

  used = new[ops.size()];
  foreach (used[i]) used[i] = 0;
  used_count = 0;
  value = start_value;
  steps = 0;
  enter = 1;
  final_value = start_value;
  if (ops.size() == 0) return 1;

  while (
  steps++
  < SERIAL_BUDGET) begin
    int level;
    int pick;
    if (enter) begin
      bit grew;

      // Open a level and take the ops that keep the value
      level_mark.push_back(taken.size());
      level_choice.push_back(-1);
      level_value.push_back(value);
      do begin
        grew = 0;
        foreach (ops[i])
        if (!used[i] && ops[i].result == value && apply_op(
                ops[i], value
            ) == value && op_ready(
                ops, used, i
            )) begin
          used[i] = 1;
          used_count++;
          taken.push_back(i);
          grew = 1;
        end
      end while (grew);
      if (used_count == ops.size()) begin
        final_value = value;
        return 1;
      end
    end

    // Try the next op that changes the value at this level
    level = level_choice.size() - 1;
    value = level_value[level];
    pick  = -1;
    for (int i = level_choice[level] + 1; i < ops.size(); i++)
    if (!used[i] && ops[i].result == value && apply_op(
            ops[i], value
        ) != value && op_ready(
            ops, used, i
        )) begin
      pick = i;
      break;
    end
    if (pick >= 0) begin
      level_choice[level] = pick;
      used[pick] = 1;
      used_count++;
      value = apply_op(ops[pick], value);
      enter = 1;
      continue;
    end

    // Undo this level and the choice that led to it
    while (taken.size() > level_mark[level]) begin
      used[taken.pop_back()] = 0;
      used_count--;
    end
    void'(level_mark.pop_back());
    void'(level_choice.pop_back());
    void'(level_value.pop_back());
    if (level == 0) return 0;
    used[level_choice[level-1]] = 0;
    used_count--;
    enter = 0;
  end
  return -1;
endfunction

// Every completed atomic on every word forms one serialization that ends in memory
function automatic void check_atomics(string label);
  foreach (atomic_words[k]) begin
    atomic_word word = atomic_words[k];
    atomic_op ops[$];
    longint unsigned final_value;
    longint unsigned seen;
    int found;
    for (int n = 0; n < NODES; n++)
    for (int i = episode_start[n]; i < hosts[n].posted.size(); i++) begin
      wqe w = hosts[n].posted[i];
      if (!w.atomic() || w.dest != word.node || w.raddr != word.addr) continue;
      if (!w.done || w.status_seen != ST_OK) continue;
      begin
        atomic_op op = new();
        op.w = w;
        op.node = n;
        op.epoch = w.epoch;
        op.result = w.result_seen;
        ops.push_back(op);
      end
      if (w.opcode == OP_CAS) begin
        if (w.result_seen == w.operand_a) cas_succeeded++;
        else cas_failed++;
      end
    end
    if (ops.size() == 0) continue;
    found = find_serialization(ops, word.start_value, final_value);
    seen  = read_word(word.node, word.addr);
    check(found == 1, $sformatf(
          "%s: the %0d atomics on node %0d word %h from %h form one serialization (search %s)",
          label,
          ops.size(),
          word.node,
          word.addr,
          word.start_value,
          found == 0 ? "failed" : (found < 0 ? "undecided" : "found")
          ));
    if (found != 1)
      foreach (ops[i])
      if (i < REPORT_LIMIT) $display("  returned %h to %s", ops[i].result, ops[i].w.describe());
    if (found == 1)
      check(seen == final_value, $sformatf(
            "%s: node %0d word %h holds %h after %0d atomics, expected %h",
            label,
            word.node,
            word.addr,
            seen,
            ops.size(),
            final_value
            ));
    $display("[%0t] %s: node %0d word %h: %0d atomics from %h to %h", $time, label, word.node,
             word.addr, ops.size(), word.start_value, seen);
    word.start_value = (found == 1) ? final_value : seen;
    word.checked = 1;
  end
endfunction

// A GET of a word in the episode may see any value the word took, byte by byte
function automatic void widen_words();
  foreach (atomic_words[k]) begin
    atomic_word word = atomic_words[k];
    for (int n = 0; n < NODES; n++)
    for (int i = episode_start[n]; i < hosts[n].posted.size(); i++) begin
      wqe w = hosts[n].posted[i];
      if (!w.atomic() || w.dest != word.node || w.raddr != word.addr || !w.done) continue;
      if (w.status_seen != ST_OK) continue;
      for (int b = 0; b < 8; b++) begin
        byte_list_t one;
        longint unsigned after = apply_op_value(w, w.result_seen);
        one.push_back(w.result_seen[b*8+:8]);
        one.push_back(after[b*8+:8]);
        model.images[word.node].values[word.addr+b] =
            merged(model.images[word.node].get(word.addr + b), one);
      end
    end
  end
endfunction

function automatic longint unsigned apply_op_value(wqe w, longint unsigned value);
  if (w.opcode == OP_FADD) return value + w.operand_a;
  return (value == w.operand_a) ? w.operand_b : value;
endfunction

// The words end with the value the serialization left
function automatic void settle_words();
  foreach (atomic_words[k]) begin
    atomic_word word = atomic_words[k];
    for (int b = 0; b < 8; b++)
    model.images[word.node].set_known(word.addr + b, word.start_value[b*8+:8]);
    model.check_node.push_back(word.node);
    model.check_addr.push_back(word.addr);
  end
endfunction

function automatic void begin_episode();
  for (int n = 0; n < NODES; n++) episode_start[n] = hosts[n].posted.size();
endfunction

// Wait for every CQE, check the atomics, then the memory images
task automatic finish_atomic_episode(string label, int limit = 300000);
  for (int n = 0; n < NODES; n++) hosts[n].wait_done(limit, label);
  for (int n = 0; n < NODES; n++) hosts[n].check_idle(label);
  check_atomics(label);
  widen_words();
  for (int n = 0; n < NODES; n++) hosts[n].resolve();
  settle_words();
  foreach (known_addr[i]) model.images[known_node[i]].set_known(known_addr[i], known_value[i]);
  known_node.delete();
  known_addr.delete();
  known_value.delete();
  void'(model.check_memories(NODES, label));
  begin_episode();
endtask

function automatic int other_node(int node);
  return (node + 1 + $urandom_range(NODES - 2)) % NODES;
endfunction

// Random atomic on one of a few words of a node: FADD words, CAS words and mixed words
function automatic wqe random_atomic(int node, int dest, int words, int fence_pct);
  int index = $urandom_range(words - 1);
  longint unsigned addr = atomic_addr(index);
  longint unsigned guess;
  wqe w;
  case (index % 3)
    0: w = make_fadd(node, dest, addr, {$urandom, $urandom});
    1: begin
      // Compare with a value the word may hold, and swap in a value it never held
      if (cas_tokens[index].size() == 0 || $urandom_range(3) == 0) guess = 64'(index);
      else guess = cas_tokens[index][$urandom_range(cas_tokens[index].size()-1)];
      token_count++;
      w = make_cas(node, dest, addr, guess, {16'(index), 16'(node), 32'(token_count)});
      cas_tokens[index].push_back(w.operand_b);
    end
    default: begin
      if ($urandom_range(1)) w = make_fadd(node, dest, addr, 64'($urandom_range(7)));
      else
        w = make_cas(node, dest, addr, 64'(index) + 64'($urandom_range(20)), {$urandom, $urandom});
    end
  endcase
  w.fence = ($urandom_range(99) < fence_pct);
  return w;
endfunction

// Give every node the words at their index values
function automatic void reset_words(int words);
  atomic_words.delete();
  for (int n = 0; n < NODES; n++)
  for (int i = 0; i < words; i++) void'(add_word(n, atomic_addr(i), 64'(i)));
endfunction

function automatic atomic_op synthetic_op(int opcode, longint unsigned a, longint unsigned b,
                                          longint unsigned result, int node = 0, int epoch = 0);
  atomic_op op = new();
  op.w = new(node);
  op.w.opcode = opcode;
  op.w.operand_a = a;
  op.w.operand_b = b;
  op.node = node;
  op.epoch = epoch;
  op.result = result;
  return op;
endfunction

// Run the search on cases with a known answer before trusting it with the design's results
function automatic void check_search();
  atomic_op ops[$];
  longint unsigned final_value;
  int found;

  // Add 3 and 4 from 10, with a failed and a successful CAS in between
  ops.push_back(synthetic_op(OP_FADD, 4, 0, 13));
  ops.push_back(synthetic_op(OP_CAS, 99, 1, 17));
  ops.push_back(synthetic_op(OP_FADD, 3, 0, 10));
  ops.push_back(synthetic_op(OP_CAS, 17, 50, 17));
  ops.push_back(synthetic_op(OP_FADD, 1, 0, 50));
  found = find_serialization(ops, 10, final_value);
  check(found == 1 && final_value == 51, $sformatf(
        "serialization search finds the order of a known case (%0d, %0d)", found, final_value));

  // The same results with one FADD executed twice have no serialization
  ops.push_back(synthetic_op(OP_FADD, 3, 0, 10));
  found = find_serialization(ops, 10, final_value);
  check(found == 0, $sformatf("serialization search refuses a repeated result (%0d)", found));

  // Two branches from one value, where only the second leads on
  ops.delete();
  ops.push_back(synthetic_op(OP_CAS, 5, 9, 5));
  ops.push_back(synthetic_op(OP_FADD, 1, 0, 5));
  ops.push_back(synthetic_op(OP_FADD, 64'hFFFF_FFFF_FFFF_FFFF, 0, 6));
  found = find_serialization(ops, 5, final_value);
  check(found == 1 && final_value == 9, $sformatf(
        "serialization search backtracks (%0d, %0d)", found, final_value));

  // A fence keeps the order of one requester
  ops.delete();
  ops.push_back(synthetic_op(OP_FADD, 2, 0, 0, 0, 1));
  ops.push_back(synthetic_op(OP_FADD, 1, 0, 2, 0, 0));
  found = find_serialization(ops, 0, final_value);
  check(found == 0, $sformatf("serialization search keeps fence order (%0d)", found));
endfunction

task automatic atomic_bring_up();
  check_search();
  bring_up();
  fill_all();
  cas_succeeded = 0;
  cas_failed = 0;
  begin_episode();
endtask

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------

// Each kind of FADD and CAS between two engines, with the results known in advance
task automatic test_atomic_basic();
  atomic_bring_up();
  for (int n = 0; n < NODES; n++) begin
    wqe list[$];
    int d = (n + 1) % NODES;
    longint unsigned start = {$urandom, $urandom};
    longint unsigned put_value = {$urandom, $urandom};
    longint unsigned base = ATOMIC_BASE + 64'h1000 * longint'(n);

    // Set the words: a counter, a CAS word and a word a PUT writes first
    void'(add_word(d, base, start));
    void'(add_word(d, base + 8, 64'h1111));
    void'(add_word(d, base + 64, put_value, 0));
    write_word(d, base + 64, ~put_value);
    write_word(n, LOCAL_BASE + 64'h2000, put_value);

    // Add small, large and wrapping values in fence-separated steps
    list.push_back(expect_result(make_fadd(n, d, base, 5), start));
    list.push_back(expect_result(make_fadd(n, d, base, 0, 1), start + 5));
    list.push_back(expect_result(make_fadd(n, d, base, 64'hFFFF_FFFF_FFFF_FFFF, 1), start + 5));
    list.push_back(expect_result(make_fadd(n, d, base, 64'h8000_0000_0000_0000, 1), start + 4));

    // Swap on a match, keep on a mismatch, swap to the same value
    list.push_back(expect_result(make_cas(n, d, base + 8, 64'h1111, 64'h2222), 64'h1111));
    list.push_back(expect_result(make_cas(n, d, base + 8, 64'h1111, 64'h3333, 1), 64'h2222));
    list.push_back(expect_result(make_cas(n, d, base + 8, 64'h2222, 64'h2222, 1), 64'h2222));
    list.push_back(expect_result(
                   make_cas(n, d, base + 8, 64'h2222, 64'hFFFF_0000_FFFF_0000, 1), 64'h2222));

    // A PUT, then behind a fence a FADD, then behind a fence a GET of the word
    list.push_back(at_address(make_put(n, d, 8, 0, 64'h2000, 0, 1), base + 64));
    list.push_back(expect_result(make_fadd(n, d, base + 64, 3, 1), put_value));
    list.push_back(at_address(make_get(n, d, 8, 0, 64'h3000, 1), base + 64));
    for (int b = 0; b < 8; b++) begin
      longint unsigned after = put_value + 3;
      known_node.push_back(n);
      known_addr.push_back(LOCAL_BASE + 64'h3000 + b);
      known_value.push_back(after[b*8+:8]);
    end

    // An atomic in a frame of PUTs and GETs to other bytes
    list.push_back(make_put(n, d, 200, 512, 0, 0, 1));
    list.push_back(expect_result(make_fadd(n, d, base, 1), start + 64'h8000_0000_0000_0004));
    list.push_back(make_get(n, d, 64, 1024, 4096));
    post_all(n, list);
  end
  finish_atomic_episode("atomic_basic");

  // Check the GETs behind the fence read what the FADD wrote
  for (int n = 0; n < NODES; n++) begin
    longint unsigned landed = read_word(n, LOCAL_BASE + 64'h3000);
    longint unsigned put_value = read_word(n, LOCAL_BASE + 64'h2000);
    check(landed == put_value + 3, $sformatf(
          "atomic_basic: node %0d GET behind the fence landed %h, expected %h",
          n,
          landed,
          put_value + 3
          ));
  end
  check_counters("atomic_basic");
endtask

// Several engines add to and swap the same few words at once
task automatic test_atomic_contend();
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  atomic_bring_up();
  reset_words(6);
  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("atomic_contend round %0d", r);
    $display("[%0t] %s", $time, label);
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      for (int i = 0; i < 48; i++) list.push_back(random_atomic(n, (n == 0) ? 1 : 0, 6, 0));
      if (NODES > 2)
        for (int i = 0; i < 24; i++) list.push_back(random_atomic(n, other_node(n), 6, 0));
      post_all(n, list);
    end
    finish_atomic_episode(label);
  end
  $display("[%0t] atomic_contend: %0d CAS succeeded, %0d failed", $time, cas_succeeded, cas_failed);
  check(cas_succeeded > 0 && cas_failed > 0, "atomic_contend: CAS both succeeded and failed");
  check_counters("atomic_contend");
endtask

// The 32-atomic gate behind a stalled PUT and behind held answers, then atomics and fences
task automatic test_atomic_window();
  wqe list[$];
  longint unsigned start;
  longint unsigned total;
  int sent_before;
  int sent;
  int d = 1;
  int slow = 2;
  if (NODES < 3) $fatal(1, "atomic_window needs three engines");
  atomic_bring_up();
  reset_words(4);

  // A PUT to a stalled peer, then 40 FADDs to another: the FADDs go on, commit waits
  $display("[%0t] atomic_window: FADDs behind a stalled PUT", $time);
  net.hold_pair[0][slow] = 1;
  list.push_back(make_put(0, slow, 4096, 0, 0));
  for (int i = 0; i < 40; i++) list.push_back(make_fadd(0, d, atomic_addr(0), 64'(i + 1)));
  sent_before = net.atomic_sent[0];
  post_all(0, list);
  start = net.cycle;
  while (net.atomic_sent[0] - sent_before < 40 && net.cycle - start < 30000) hosts[0].cycles(64);
  sent = net.atomic_sent[0] - sent_before;
  $display("[%0t] atomic_window: %0d of 40 FADDs left behind the stalled PUT", $time, sent);
  check(sent >= ATOMIC_LIMIT, $sformatf(
        "atomic_window: at least %0d FADDs left behind the stalled PUT (%0d)", ATOMIC_LIMIT, sent));
  check(hosts[0].cq_count == 0, $sformatf(
        "atomic_window: no CQE before the stalled PUT completes (%0d)", hosts[0].cq_count));
  net.release_held(0, slow);
  finish_atomic_episode("atomic_window stalled PUT");

  // Hold the answers of two peers: 32 FADDs leave and the 33rd waits for a RESP to land
  $display("[%0t] atomic_window: 33 FADDs to two peers with the answers held", $time);
  list.delete();
  net.hold_pair[d][0] = 1;
  net.hold_pair[slow][0] = 1;
  for (int i = 0; i < 33; i++)
    list.push_back(make_fadd(0, (i % 2) ? slow : d, atomic_addr(i % 2 ? 0 : 1), 64'(1) << (i % 60)
                   ));
  sent_before = net.atomic_sent[0];
  post_all(0, list);
  start = net.cycle;
  while (net.atomic_sent[0] - sent_before < 32 && net.cycle - start < 30000) hosts[0].cycles(64);
  hosts[0].cycles(20000);
  sent = net.atomic_sent[0] - sent_before;
  check(sent == ATOMIC_LIMIT, $sformatf(
        "atomic_window: %0d FADDs left while their answers were held (%0d)", ATOMIC_LIMIT, sent));
  net.release_held(d, 0);
  net.release_held(slow, 0);
  finish_atomic_episode("atomic_window gate");
  sent = net.atomic_sent[0] - sent_before;
  check(sent == 33, $sformatf("atomic_window: the 33rd FADD left once answers landed (%0d)", sent));

  // Atomics and fences mixed, with results known from ring order
  $display("[%0t] atomic_window: atomics and fences", $time);
  list.delete();
  start = read_word(d, atomic_addr(2));
  total = start;
  for (int i = 0; i < 60; i++) begin
    bit fence = (i % 5 == 0);
    if (i % 7 == 3) list.push_back(make_nop(0, 1));
    if (fence) begin
      list.push_back(expect_result(make_fadd(0, d, atomic_addr(2), 64'(i), 1), total));
      total += 64'(i);
    end else list.push_back(make_fadd(0, d, atomic_addr(3), 64'(i) * 64'h1_0000_0001));
  end
  list.push_back(expect_result(make_cas(0, d, atomic_addr(2), total, 64'h5A5A, 1), total));
  list.push_back(expect_result(make_fadd(0, d, atomic_addr(2), 1, 1), 64'h5A5A));
  post_all(0, list);
  finish_atomic_episode("atomic_window fences");
  check_counters("atomic_window");
endtask

// Post atomics a few at a time, so that they travel in many small frames
task automatic post_spaced(int node, int count, int burst, int gap);
  for (int i = 0; i < count; i++) begin
    hosts[node].post(random_atomic(node, (node + 1) % NODES, 6, (i % 16 == 15) ? 100 : 0));
    if (i % burst == burst - 1) begin
      hosts[node].doorbell();
      hosts[node].cycles(gap);
    end
  end
  hosts[node].doorbell();
endtask

// Duplicated frames: atomics answered again from the replay cache, never executed twice
task automatic test_atomic_dup();
  int rounds;
  int posting;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  atomic_bring_up();
  reset_words(6);
  for (int n = 0; n < NODES; n++) for (int d = 0; d < NODES; d++) net.reanswers[n][d] = 1;
  net.faults.set_pair(0, 1, 0, 400, 0, 0);
  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("atomic_dup round %0d", r);
    $display("[%0t] %s", $time, label);
    // Count the posting processes down, because a wait on the forks would also wait on the
    // completion services. Poll the count each cycle, because Verilator cannot wait on a
    // task's automatic variable.
    posting = NODES;
    for (int n = 0; n < NODES; n++) begin
      automatic int k = n;
      fork
        begin
          post_spaced(k, 64, 2, 300);
          posting--;
        end
      join_none
    end
    while (posting != 0) @(posedge clk);
    finish_atomic_episode(label);
  end
  wait_switch_quiet();
  print_faults();
  check(net.faults.duplicated[0][1] + net.faults.duplicated[1][0] > 0,
        "atomic_dup: frames were duplicated");
  $display("[%0t] atomic_dup: %0d atomics answered again", $time,
           net.atomic_replays[0] + net.atomic_replays[1]);
  check(net.atomic_replays[0] + net.atomic_replays[1] > 0,
        "atomic_dup: duplicate atomics were answered again");
  for (int n = 0; n < NODES; n++) begin
    counter_expect[n][CNT_RX_DUP_REQ] = -1;
    counter_expect[n][CNT_RX_EXECUTING] = -1;
    counter_expect[n][CNT_RX_DUP_NO_SPACE] = -1;
    counter_expect[n][CNT_RX_DUP_RESP] = -1;
    counter_expect[n][CNT_RX_STRAY_RESP] = -1;
    counter_expect[n][CNT_RX_OUT_OF_WINDOW] = -1;
    counter_expect[n][CNT_RX_BAD_ACK] = -1;
  end
  check_counters("atomic_dup");
endtask

// Random PUT, GET, FADD and CAS with fences, under duplication and reordering
// One random PUT, GET, FADD or CAS, some of the GETs reading atomic words back
function automatic wqe mixed_request(int node, int dest, int index);
  wqe w;
  int pick = $urandom_range(99);
  if (pick < 40) return random_atomic(node, dest, 9, 10);
  if (pick < 50) begin
    w = make_get(node, dest, 8 * (1 + $urandom_range(2)), 0, 64'h3000 + 64 * index,
                 $urandom_range(99) < 10);
    return at_address(w, atomic_addr($urandom_range(8)));
  end
  return random_request(node, dest, WINDOW, 1024, 10);
endfunction

task automatic post_mixed(int node, int count, int burst, int gap);
  for (int i = 0; i < count; i++) begin
    hosts[node].post(mixed_request(node, (node + 1) % NODES, i));
    if (i % burst == burst - 1) begin
      hosts[node].doorbell();
      hosts[node].cycles(gap);
    end
  end
  hosts[node].doorbell();
endtask

task automatic test_atomic_mix();
  int rounds;
  int posting;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  atomic_bring_up();
  reset_words(9);
  for (int n = 0; n < NODES; n++) for (int d = 0; d < NODES; d++) net.reanswers[n][d] = 1;
  net.faults.set_pair(0, 1, 0, 200, 200, 0);
  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("atomic_mix round %0d", r);
    $display("[%0t] %s", $time, label);
    posting = NODES;
    for (int n = 0; n < NODES; n++) begin
      automatic int k = n;
      fork
        begin
          post_mixed(k, 96, 1 + $urandom_range(5), 200);
          posting--;
        end
      join_none
    end
    while (posting != 0) @(posedge clk);
    finish_atomic_episode(label);
  end
  wait_switch_quiet();
  print_faults();
  check(net.faults.duplicated[0][1] + net.faults.duplicated[1][0] > 0,
        "atomic_mix: frames were duplicated");
  check(net.faults.overtaken[0][1] + net.faults.overtaken[1][0] > 0,
        "atomic_mix: frames were reordered");
  for (int n = 0; n < NODES; n++) begin
    counter_expect[n][CNT_RX_DUP_REQ] = -1;
    counter_expect[n][CNT_RX_EXECUTING] = -1;
    counter_expect[n][CNT_RX_DUP_NO_SPACE] = -1;
    counter_expect[n][CNT_RX_DUP_RESP] = -1;
    counter_expect[n][CNT_RX_STRAY_RESP] = -1;
    counter_expect[n][CNT_RX_OUT_OF_WINDOW] = -1;
    counter_expect[n][CNT_RX_BAD_ACK] = -1;
  end
  check_counters("atomic_mix");
endtask

//----------------------------------------------------------------------------
// Atomic locks
//----------------------------------------------------------------------------
localparam int ATOMICS_HELD = 8;
localparam longint unsigned LOCK_BASE = 64'h0000_0045_0000_0000;
localparam longint unsigned HOLD_FOREVER = 64'hFFFF_FFFF_FFFF_FFFF;
localparam int PASS_WAIT = 6000;

longint unsigned lock_words[$];

// Lock of a word: the XOR of the 6-bit groups of RADDR[63:3], the last group padded with zeros
function automatic int lock_index(longint unsigned addr);
  bit [5:0] index = 0;
  longint unsigned rest = addr >> 3;
  for (int g = 0; g < 11; g++) begin
    index ^= rest[5:0];
    rest = rest >> 6;
  end
  return int'(index);
endfunction

// Check the lock index on addresses worked out by hand
function automatic void check_lock_index();
  longint unsigned addrs[8] = '{
      64'h0, 64'h8, 64'h1F8, 64'h200, 64'h208, 64'h8000_0000_0000_0000,
      64'h4000_0000_0000_0000, 64'h0000_0044_0000_0000
  };
  int locks[8] = '{0, 1, 63, 1, 0, 1, 32, 34};
  foreach (addrs[i])
  check(lock_index(addrs[i]) == locks[i], $sformatf(
        "lock index of %h is %0d, expected %0d", addrs[i], lock_index(addrs[i]), locks[i]));
endfunction

// A word in a 4 KB block of its own, with random bits in RADDR[11:9], that maps to a lock
function automatic longint unsigned word_on_lock(int lock, int block);
  longint unsigned addr = LOCK_BASE + (longint'(block) << 12) + (longint'($urandom_range(7)) << 9);
  bit [5:0] low = 6'(lock) ^ 6'(lock_index(addr));
  addr = addr | (longint'(low) << 3);
  check(lock_index(addr) == lock, $sformatf("word %h maps to lock %0d", addr, lock));
  return addr;
endfunction

// Distinct random locks
function automatic void pick_locks(int count, ref int locks[$]);
  locks.delete();
  while (locks.size() < count) begin
    int lock = $urandom_range(63);
    bit seen = 0;
    foreach (locks[i]) if (locks[i] == lock) seen = 1;
    if (!seen) locks.push_back(lock);
  end
endfunction

function automatic longint unsigned random_word();
  return {$urandom, $urandom};
endfunction

function automatic longint unsigned line_of(wqe w);
  return w.raddr >> 6;
endfunction

// Index of the first logged access of a kind to a line, from an index on, or -1
function automatic int find_access(int node, int kind, longint unsigned line, int from);
  for (int i = from; i < mem_log[node].size(); i++)
  if (mem_log[node][i].kind == kind && mem_log[node][i].line == line) return i;
  return -1;
endfunction

function automatic int count_accesses(int node, int kind, longint unsigned line);
  int count = 0;
  foreach (mem_log[node][i]) if (mem_log[node][i].kind == kind && mem_log[node][i].line == line)
      count++;
  return count;
endfunction

// Wait until a line has seen a number of accesses of a kind
task automatic wait_access(int node, int kind, longint unsigned line, int count, int limit);
  longint unsigned start = net.cycle;
  while (count_accesses(node, kind, line) < count && net.cycle - start < limit) hosts[node].cycles(8);
endtask

function automatic string access_name(int kind);
  case (kind)
    MEM_AR: return "read address";
    MEM_R: return "read data";
    MEM_AW: return "write address";
    MEM_W: return "write data";
    default: return "write response";
  endcase
endfunction

// An atomic passing a held lock reads and writes its word before a cycle
function automatic void check_passed(string label, int node, wqe w, longint unsigned released);
  int read = find_access(node, MEM_AR, line_of(w), 0);
  int written = find_access(node, MEM_W, line_of(w), 0);
  check(read >= 0 && mem_log[node][read].cycle < released, $sformatf(
        "%s: atomic on word %h (lock %0d) read before the release at cycle %0d (%0d)",
        label,
        w.raddr,
        lock_index(w.raddr),
        released,
        read >= 0 ? longint'(mem_log[node][read].cycle) : -1
        ));
  check(written >= 0 && mem_log[node][written].cycle < released, $sformatf(
        "%s: atomic on word %h (lock %0d) written before the release at cycle %0d (%0d)",
        label,
        w.raddr,
        lock_index(w.raddr),
        released,
        written >= 0 ? longint'(mem_log[node][written].cycle) : -1
        ));
endfunction

// Atomics of one lock, in their expected order, each reading its word only after the one
// before it finished: at its B response, or at its read data for a CAS that writes nothing
function automatic void check_lock_order(string label, int node, wqe order[$], bit writes[$]);
  int last_read[longint unsigned];
  int reads[longint unsigned];
  int writes_seen[longint unsigned];
  longint unsigned finished = 0;
  int lock = lock_index(order[0].raddr);
  foreach (order[k]) begin
    longint unsigned line = line_of(order[k]);
    int read, data, written, response;
    check(lock_index(order[k].raddr) == lock, $sformatf(
          "%s: atomic %0d of the lock %0d order is on the lock", label, k, lock));
    if (!reads.exists(line)) begin
      reads[line] = 0;
      writes_seen[line] = 0;
      last_read[line] = -1;
    end
    reads[line]++;
    if (writes[k]) writes_seen[line]++;
    read = find_access(node, MEM_AR, line, last_read[line] + 1);
    if (read < 0) begin
      check(0, $sformatf("%s: lock %0d atomic %0d on word %h was never read", label, lock, k,
                         order[k].raddr));
      return;
    end
    last_read[line] = read;
    data = find_access(node, MEM_R, line, read + 1);
    written = writes[k] ? find_access(node, MEM_W, line, read + 1) : -1;
    response = written >= 0 ? find_access(node, MEM_B, line, written + 1) : -1;
    if (k > 0)
      check(mem_log[node][read].cycle > finished, $sformatf(
            "%s: lock %0d atomic %0d on word %h read at cycle %0d, before atomic %0d finished at %0d",
            label,
            lock,
            k,
            order[k].raddr,
            mem_log[node][read].cycle,
            k - 1,
            finished
            ));
    check(data >= 0 && (!writes[k] || response >= 0), $sformatf(
          "%s: lock %0d atomic %0d on word %h has its read data%s", label, lock, k, order[k].raddr,
          writes[k] ? ", write and B response" : ""));
    if (data < 0 || (writes[k] && response < 0)) return;
    finished = writes[k] ? mem_log[node][response].cycle : mem_log[node][data].cycle;
  end

  // No other access to the words
  foreach (reads[line]) begin
    check(count_accesses(node, MEM_AR, line) == reads[line] &&
          count_accesses(node, MEM_AW, line) == writes_seen[line], $sformatf(
          "%s: word line %h read %0d and written %0d times, expected %0d and %0d",
          label,
          line * 64,
          count_accesses(
              node, MEM_AR, line
          ),
          count_accesses(
              node, MEM_AW, line
          ),
          reads[line],
          writes_seen[line]
          ));
  end
endfunction

function automatic void print_accesses(int node, longint unsigned lines[$]);
  bit shown[longint unsigned];
  foreach (lines[j]) shown[lines[j]] = 1;
  foreach (mem_log[node][i])
  if (shown.exists(mem_log[node][i].line))
    $display("  cycle %0d: %s of line %h", mem_log[node][i].cycle, access_name(mem_log[node][i].kind
             ), mem_log[node][i].line * 64);
endfunction

// The order and pass checks must refuse a lock order reversed and a release before any access
function automatic void check_lock_checks(string label, int node, wqe order[$], bit writes[$],
                                          wqe passing);
  wqe reversed[$];
  bit reversed_writes[$];
  int provoked = failures_provoked;
  foreach (order[k]) begin
    reversed.push_front(order[k]);
    reversed_writes.push_front(writes[k]);
  end
  expect_failures = 1;
  check_lock_order(label, node, reversed, reversed_writes);
  check(failures_provoked > provoked, $sformatf(
        "%s: the order check refuses the lock order reversed", label));
  provoked = failures_provoked;
  check_passed(label, node, passing, mem_log[node][0].cycle);
  check(failures_provoked > provoked, $sformatf(
        "%s: the pass check refuses a release before the first access", label));
  expect_failures = 0;
endfunction

function automatic void start_log(int node);
  mem_log[node].delete();
  mem_hold_b_line[node].delete();
  mem_hold_r_line[node].delete();
  mem_log_on[node] = 1;
endfunction

// One source: the B response of the first atomic on lock L is held, and the atomics queued
// behind it on other locks go ahead
task automatic pass_lock_one_source(int src, int responder);
  string label = "atomic_pass_lock one source";
  int locks[$];
  longint unsigned words[6];
  longint unsigned start[6];
  longint unsigned add[8];
  longint unsigned swap = random_word();
  longint unsigned released;
  wqe list[$];
  wqe lock_l[$];
  wqe lock_m[$];
  bit writes[$];
  int passed;

  // Words: 0 and 1 on lock L, 2 on P, 3 on Q, 4 and 5 on M
  pick_locks(4, locks);
  words[0] = word_on_lock(locks[0], 0);
  words[1] = word_on_lock(locks[0], 1);
  words[2] = word_on_lock(locks[1], 2);
  words[3] = word_on_lock(locks[2], 3);
  words[4] = word_on_lock(locks[3], 4);
  words[5] = word_on_lock(locks[3], 5);
  foreach (words[i]) start[i] = add_word(responder, words[i], random_word()).start_value;
  foreach (add[i]) add[i] = 64'($urandom_range(1000, 1));
  $display("[%0t] %s: lock L %0d, P %0d, Q %0d, M %0d, words %p", $time, label, locks[0],
           locks[1], locks[2], locks[3], words);

  // Ring order, with the results of lock order L: 0, 2, 4, 7 and M: 5, 6
  list.push_back(expect_result(make_fadd(src, responder, words[0], add[0]), start[0]));
  list.push_back(expect_result(make_fadd(src, responder, words[2], add[1]), start[2]));
  list.push_back(expect_result(make_cas(src, responder, words[0], start[0], swap),
                               start[0] + add[0]));
  list.push_back(expect_result(make_cas(src, responder, words[3], start[3], swap), start[3]));
  list.push_back(expect_result(make_fadd(src, responder, words[1], add[4]), start[1]));
  list.push_back(expect_result(make_fadd(src, responder, words[4], add[5]), start[4]));
  list.push_back(expect_result(make_fadd(src, responder, words[5], add[6]), start[5]));
  list.push_back(expect_result(make_cas(src, responder, words[0], start[0] + add[0], swap),
                               start[0] + add[0]));

  start_log(responder);
  mem_hold_b_line[responder][line_of(list[0])] = HOLD_FOREVER;
  post_all(src, list);

  // Atomics 1, 3 and 5 arrive with fewer than 8 held and are first on their locks
  wait_access(responder, MEM_W, line_of(list[1]), 1, PASS_WAIT);
  wait_access(responder, MEM_W, line_of(list[3]), 1, PASS_WAIT);
  wait_access(responder, MEM_W, line_of(list[5]), 1, PASS_WAIT);
  hosts[src].cycles(2000);
  passed = 0;
  foreach (list[i]) if (i % 2 == 1 && i < 7 && count_accesses(responder, MEM_W, line_of(list[i])) > 0)
      passed++;
  $display("[%0t] %s: %0d of 3 atomics on other locks written with the B response of lock L held",
           $time, label, passed);
  released = net.cycle;
  mem_hold_b_line[responder].delete();
  finish_atomic_episode(label);

  check_passed(label, responder, list[1], released);
  check_passed(label, responder, list[3], released);
  check_passed(label, responder, list[5], released);
  lock_l = '{list[0], list[2], list[4], list[7]};
  writes = '{1, 0, 1, 1};
  check_lock_order(label, responder, lock_l, writes);
  check_lock_checks(label, responder, lock_l, writes, list[1]);
  lock_m = '{list[5], list[6]};
  writes = '{1, 1};
  check_lock_order(label, responder, lock_m, writes);
  lock_m = '{list[1]};
  writes = '{1};
  check_lock_order(label, responder, lock_m, writes);
  lock_m = '{list[3]};
  check_lock_order(label, responder, lock_m, writes);
  if (errors_seen > 0) begin
    longint unsigned lines[$];
    foreach (list[i]) lines.push_back(line_of(list[i]));
    print_accesses(responder, lines);
  end
endtask

// Two sources: a held atomic from the first, then atomics of both on its lock and on others
task automatic pass_lock_two_sources(int first, int second, int responder);
  string label = "atomic_pass_lock two sources";
  int locks[$];
  longint unsigned words[4];
  longint unsigned start[4];
  longint unsigned add[6];
  longint unsigned swap = random_word();
  longint unsigned released;
  wqe batch[$];
  wqe slow;
  wqe from_second[$];
  wqe from_first[$];
  wqe lock_l[$];
  wqe single[$];
  bit writes[$];

  // Words: 0 and 1 on lock L, 2 on P, 3 on Q
  pick_locks(3, locks);
  words[0] = word_on_lock(locks[0], 8);
  words[1] = word_on_lock(locks[0], 9);
  words[2] = word_on_lock(locks[1], 10);
  words[3] = word_on_lock(locks[2], 11);
  foreach (words[i]) start[i] = add_word(responder, words[i], random_word()).start_value;
  foreach (add[i]) add[i] = 64'($urandom_range(1000, 1));
  $display("[%0t] %s: lock L %0d, P %0d, Q %0d, words %p", $time, label, locks[0], locks[1],
           locks[2], words);
  start_log(responder);
  mem_hold_b_line[responder][words[0]>>6] = HOLD_FOREVER;

  // Lock L serves, in arrival order: slow, second's 0 and 1, first's 0 and 1
  slow = expect_result(make_fadd(first, responder, words[0], add[0]), start[0]);
  batch.push_back(slow);
  post_all(first, batch);
  wait_access(responder, MEM_W, words[0] >> 6, 1, PASS_WAIT);

  from_second.push_back(expect_result(make_fadd(second, responder, words[0], add[1]),
                                      start[0] + add[0]));
  from_second.push_back(expect_result(make_fadd(second, responder, words[1], add[2]), start[1]));
  from_second.push_back(expect_result(make_fadd(second, responder, words[2], add[3]), start[2]));
  post_all(second, from_second);
  wait_access(responder, MEM_W, words[2] >> 6, 1, PASS_WAIT);

  from_first.push_back(expect_result(make_fadd(first, responder, words[1], add[4]),
                                     start[1] + add[2]));
  from_first.push_back(expect_result(make_cas(first, responder, words[0], start[0] + add[0] + add[1
                                              ], swap), start[0] + add[0] + add[1]));
  from_first.push_back(expect_result(make_fadd(first, responder, words[3], add[5]), start[3]));
  post_all(first, from_first);
  wait_access(responder, MEM_W, words[3] >> 6, 1, PASS_WAIT);
  hosts[first].cycles(2000);
  $display("[%0t] %s: %0d of 2 atomics on other locks written with the B response of lock L held",
           $time, label, int'(count_accesses(responder, MEM_W, words[2] >> 6) > 0) +
           int'(count_accesses(responder, MEM_W, words[3] >> 6) > 0));
  released = net.cycle;
  mem_hold_b_line[responder].delete();
  finish_atomic_episode(label);

  check_passed(label, responder, from_second[2], released);
  check_passed(label, responder, from_first[2], released);
  lock_l = '{slow, from_second[0], from_second[1], from_first[0], from_first[1]};
  writes = '{1, 1, 1, 1, 1};
  check_lock_order(label, responder, lock_l, writes);
  writes = '{1};
  single = '{from_second[2]};
  check_lock_order(label, responder, single, writes);
  single = '{from_first[2]};
  check_lock_order(label, responder, single, writes);
  if (errors_seen > 0) begin
    longint unsigned lines[$];
    foreach (words[i]) lines.push_back(words[i] >> 6);
    print_accesses(responder, lines);
  end
endtask

// Eight atomics held on one lock: a ninth on another lock waits until one of them finishes
task automatic pass_lock_held_limit(int src, int responder);
  string label = "atomic_pass_lock eight held";
  int locks[$];
  longint unsigned words[3];
  longint unsigned start[3];
  longint unsigned total[2];
  longint unsigned released_first;
  longint unsigned released_second;
  longint unsigned ninth_read;
  wqe list[$];
  wqe lock_l[$];
  wqe single[$];
  bit writes[$];

  // Words: 0 and 1 on lock L, 2 on P
  pick_locks(2, locks);
  words[0] = word_on_lock(locks[0], 16);
  words[1] = word_on_lock(locks[0], 17);
  words[2] = word_on_lock(locks[1], 18);
  foreach (words[i]) start[i] = add_word(responder, words[i], random_word()).start_value;
  $display("[%0t] %s: lock L %0d, P %0d, words %p", $time, label, locks[0], locks[1], words);

  // Eight FADDs on lock L alternate between its words, then one on lock P
  total[0] = start[0];
  total[1] = start[1];
  for (int i = 0; i < ATOMICS_HELD; i++) begin
    longint unsigned add = 64'($urandom_range(1000, 1));
    list.push_back(expect_result(make_fadd(src, responder, words[i%2], add), total[i%2]));
    total[i%2] += add;
  end
  list.push_back(expect_result(make_fadd(src, responder, words[2], 64'($urandom_range(1000, 1))),
                               start[2]));
  start_log(responder);
  mem_hold_b_line[responder][words[0]>>6] = HOLD_FOREVER;
  post_all(src, list);

  // The ninth waits while the first FADD's B response is held
  wait_access(responder, MEM_W, words[0] >> 6, 1, PASS_WAIT);
  hosts[src].cycles(3000);
  $display("[%0t] %s: the ninth atomic read %0d times with eight held", $time, label,
           count_accesses(responder, MEM_AR, words[2] >> 6));
  check(count_accesses(responder, MEM_AR, words[2] >> 6) == 0, $sformatf(
        "%s: the ninth atomic waits while %0d are held", label, ATOMICS_HELD));

  // Hold the second FADD's B response and release the first: the ninth goes ahead
  mem_hold_b_line[responder][words[1]>>6] = HOLD_FOREVER;
  released_first = net.cycle;
  mem_hold_b_line[responder].delete(words[0] >> 6);
  wait_access(responder, MEM_W, words[2] >> 6, 1, PASS_WAIT);
  $display("[%0t] %s: the ninth atomic written %0d times once the first finished", $time, label,
           count_accesses(responder, MEM_W, words[2] >> 6));
  hosts[src].cycles(500);
  released_second = net.cycle;
  mem_hold_b_line[responder].delete();
  finish_atomic_episode(label);

  check_passed(label, responder, list[ATOMICS_HELD], released_second);
  if (count_accesses(responder, MEM_AR, words[2] >> 6) > 0) begin
    int first_response = find_access(responder, MEM_B, words[0] >> 6, 0);
    ninth_read = mem_log[responder][find_access(responder, MEM_AR, words[2]>>6, 0)].cycle;
    check(first_response >= 0 && ninth_read > mem_log[responder][first_response].cycle,
          $sformatf("%s: the ninth atomic read at cycle %0d, after the first finished at %0d",
                    label, ninth_read, first_response >= 0 ?
                    longint'(mem_log[responder][first_response].cycle) : -1));
  end
  for (int i = 0; i < ATOMICS_HELD; i++) begin
    lock_l.push_back(list[i]);
    writes.push_back(1);
  end
  check_lock_order(label, responder, lock_l, writes);
  single = '{list[ATOMICS_HELD]};
  writes = '{1};
  check_lock_order(label, responder, single, writes);
  if (errors_seen > 0) begin
    longint unsigned lines[$];
    foreach (words[i]) lines.push_back(words[i] >> 6);
    print_accesses(responder, lines);
  end
endtask

// Atomics queued behind a slow atomic pass it when they map to other locks
task automatic test_atomic_pass_lock();
  int responder = 1;
  if (NODES < 3) $fatal(1, "atomic_pass_lock needs three engines");
  check_lock_index();
  atomic_bring_up();
  pass_lock_one_source(0, responder);
  pass_lock_two_sources(0, 2, responder);
  pass_lock_held_limit(2, responder);
  mem_log_on[responder] = 0;
  check_counters("atomic_pass_lock");
endtask

// Random atomic on the lock words, with CAS compares drawn from values the word may hold
function automatic wqe random_lock_atomic(int node, int dest, int fence_pct);
  int index = $urandom_range(lock_words.size() - 1);
  longint unsigned addr = lock_words[index];
  longint unsigned guess;
  wqe w;
  if ($urandom_range(1)) w = make_fadd(node, dest, addr, 64'($urandom_range(7)));
  else begin
    if (cas_tokens[index].size() == 0 || $urandom_range(3) == 0) guess = 64'(index);
    else guess = cas_tokens[index][$urandom_range(cas_tokens[index].size()-1)];
    token_count++;
    w = make_cas(node, dest, addr, guess, {16'(index), 16'(node), 32'(token_count)});
    cas_tokens[index].push_back(w.operand_b);
  end
  w.fence = ($urandom_range(99) < fence_pct);
  return w;
endfunction

// Atomics, GETs of the lock words, and PUTs and GETs of the target window
function automatic wqe lock_mix_request(int node, int dest, int index);
  int pick = $urandom_range(99);
  wqe w;
  if (pick < 45) return random_lock_atomic(node, dest, 10);
  if (pick < 55) begin
    w = make_get(node, dest, 8, 0, 64'h3000 + 64 * (index % 64), $urandom_range(99) < 10);
    return at_address(w, lock_words[$urandom_range(lock_words.size()-1)]);
  end
  return random_request(node, dest, WINDOW, 1024, 10);
endfunction

task automatic post_lock_mix(int node, int dest, int count, int burst, int gap);
  for (int i = 0; i < count; i++) begin
    if (node == dest) hosts[node].post(random_request(node, (node + 1 + $urandom_range(1)) % NODES,
                                                      WINDOW, 1024, 10));
    else hosts[node].post(lock_mix_request(node, dest, i));
    if (i % burst == burst - 1) begin
      hosts[node].doorbell();
      hosts[node].cycles(gap);
    end
  end
  hosts[node].doorbell();
endtask

// Hold the B responses or read data of a random lock word for a while
function automatic void random_line_hold(int node);
  longint unsigned line = lock_words[$urandom_range(lock_words.size()-1)] >> 6;
  longint unsigned hold_end = net.cycle + 64'($urandom_range(3000, 200));
  if ($urandom_range(1)) mem_hold_b_line[node][line] = hold_end;
  else mem_hold_r_line[node][line] = hold_end;
endfunction

// FADD and CAS from two sources on words that share locks, with PUTs, GETs and fences, and
// random memory delays at the responder
task automatic test_atomic_lock_mix();
  int rounds;
  int posting;
  int responder = 1;
  int locks[$];
  if (NODES < 3) $fatal(1, "atomic_lock_mix needs three engines");
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  atomic_bring_up();
  atomic_words.delete();

  // Words 0 to 3 on lock A, 4 and 5 on lock B, 6 beside word 0 and 7 beside word 4
  pick_locks(2, locks);
  lock_words.delete();
  for (int i = 0; i < 4; i++) lock_words.push_back(word_on_lock(locks[0], 32 + i));
  for (int i = 0; i < 2; i++) lock_words.push_back(word_on_lock(locks[1], 40 + i));
  lock_words.push_back(lock_words[0] ^ 64'h8);
  lock_words.push_back(lock_words[4] ^ 64'h10);
  foreach (lock_words[i]) begin
    void'(add_word(responder, lock_words[i], 64'(i)));
    cas_tokens[i].delete();
    $display("[%0t] atomic_lock_mix: word %0d at %h on lock %0d", $time, i, lock_words[i],
             lock_index(lock_words[i]));
  end
  for (int n = 0; n < NODES; n++) mem_jitter[n] = (n == responder) ? 400 : 100;

  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("atomic_lock_mix round %0d", r);
    $display("[%0t] %s", $time, label);
    posting = NODES;
    for (int n = 0; n < NODES; n++) begin
      automatic int k = n;
      fork
        begin
          post_lock_mix(k, responder, (k == responder) ? 32 : 96, 1 + $urandom_range(5), 150);
          posting--;
        end
      join_none
    end
    while (posting != 0) begin
      hosts[responder].cycles(64);
      if ($urandom_range(3) == 0) random_line_hold(responder);
    end
    finish_atomic_episode(label);
  end
  mem_hold_b_line[responder].delete();
  mem_hold_r_line[responder].delete();
  for (int n = 0; n < NODES; n++) mem_jitter[n] = 0;
  $display("[%0t] atomic_lock_mix: %0d CAS succeeded, %0d failed", $time, cas_succeeded,
           cas_failed);
  check(cas_succeeded > 0 && cas_failed > 0, "atomic_lock_mix: CAS both succeeded and failed");
  check_counters("atomic_lock_mix");
endtask
