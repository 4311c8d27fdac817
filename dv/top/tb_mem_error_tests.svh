// Memory error tests, included in tb_tests

localparam int MEM_ERROR_REQUESTS = 96;

// Wait until no frame, AXI channel or memory burst has been busy for a while
task automatic wait_bench_quiet(int quiet = 200, int limit = 100000);
  longint unsigned deadline = net.cycle + limit;
  while (quiet_cycles < quiet && net.cycle < deadline) @(posedge clk);
  check(quiet_cycles >= quiet, $sformatf("bench quiet for %0d cycles", quiet));
endtask

// Print the error responses each memory model sent, and check that the run provoked R and B
// errors in one cycle, errors of two clients in consecutive cycles and errors on both rings
task automatic report_mem_errors(string label);
  for (int n = 0; n < NODES; n++) begin
    string clients = "";
    string paired = "";
    for (int c = 0; c < MEM_CLIENTS; c++) begin
      if (mem_client_errors[n][c] != 0)
        clients = {clients, $sformatf(", %s %0d", mem_client_name(c), mem_client_errors[n][c])};
      if (mem_pair_client_errors[n][c] != 0)
        paired = {paired, $sformatf(", %s %0d", mem_client_name(c), mem_pair_client_errors[n][c])};
    end
    $display(
        "[%0t] %s: node %0d answered %0d of %0d R beats and B responses with an error (%0.1f%%), %0d R beats and %0d B responses%s",
        $time, label, n, mem_r_errors[n] + mem_b_errors[n], mem_responses[n],
        100.0 * real'(mem_r_errors[n] + mem_b_errors[n]) / real'(mem_responses[n] > 0 ? mem_responses[n] : 1),
        mem_r_errors[n], mem_b_errors[n], clients);
    $display(
        "[%0t] %s: node %0d had %0d cycles with an R and a B error%s, and %0d cycles with an error of another client than the cycle before",
        $time, label, n, mem_error_pair_cycles[n], paired, mem_error_switch_cycles[n]);
    check(mem_error_pair_cycles[n] > 0, $sformatf(
          "%s: node %0d took an R and a B error in one cycle", label, n));
    check(mem_error_switch_cycles[n] > 0, $sformatf(
          "%s: node %0d took errors of two clients in consecutive cycles", label, n));
    check(mem_client_errors[n][mem_client(SQ_BASE, 0)] > 0, $sformatf(
          "%s: node %0d took errors on SQ ring reads", label, n));
    check(mem_client_errors[n][mem_client(CQ_BASE, 1)] > 0, $sformatf(
          "%s: node %0d took errors on CQE writes", label, n));
  end
endtask

// One request of the error test: atomics, GETs of atomic words, and PUTs and GETs of up to
// 1 KB, few of them fenced, so that reads and writes of every client overlap
function automatic wqe mem_error_request(int node, int dest, int index);
  wqe w;
  int pick = $urandom_range(99);
  if (pick < 25) return random_atomic(node, dest, 9, 2);
  if (pick < 32) begin
    w = make_get(node, dest, 8 * (1 + $urandom_range(2)), 0, 64'h3000 + 64 * index);
    return at_address(w, atomic_addr($urandom_range(8)));
  end
  return random_request(node, dest, WINDOW, 1024, 2);
endfunction

// PUT, GET, FADD and CAS both ways with a share of the R beats and B responses answered SLVERR
// or DECERR. The data of an error response is what memory holds, and each write lands whatever
// its response, so every CQE, atomic result and memory image is checked as without errors.
// MEM_ERRORS of each engine must equal the errors its memory model sent in each round.
task automatic test_mem_errors();
  int rounds;
  int pct;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  if (!$value$plusargs("MEM_ERROR_PCT=%d", pct)) pct = 12;
  atomic_bring_up();
  reset_words(9);
  for (int n = 0; n < NODES; n++) begin
    mem_jitter[n] = 40;
    mem_error_pct[n] = pct;
  end
  $display("[%0t] mem_errors: %0d%% of R beats and B responses answered with an error", $time, pct);

  for (int r = 0; r < rounds; r++) begin
    string label = $sformatf("mem_errors round %0d", r);
    int sent[NODES];
    $display("[%0t] %s", $time, label);

    // Post every request of the round with one doorbell on each engine
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      for (int i = 0; i < MEM_ERROR_REQUESTS; i++)
      list.push_back(mem_error_request(n, (n + 1) % NODES, i));
      post_all(n, list);
    end
    finish_atomic_episode(label);

    // Compare MEM_ERRORS once every response of the round is taken
    wait_bench_quiet();
    for (int n = 0; n < NODES; n++) sent[n] = mem_errors[n] - mem_errors_base[n];
    $display("[%0t] %s: error responses sent %p", $time, label, sent);
    check_counters(label);
  end

  for (int n = 0; n < NODES; n++) mem_error_pct[n] = 0;
  report_mem_errors("mem_errors");
endtask
