// Local key tests, included in tb_tests

// Read one counter of one engine
task automatic read_counter(int node, int index, output int value);
  bit [31:0] data;
  hosts[node].read_reg(REG_COUNTERS + 4 * index, data);
  value = int'(data);
endtask

// WQEs failing check 10 between fences, in the middle of an episode of good requests
task automatic test_bad_lkey();
  localparam int CNT_WQE_BAD_LKEY = 40;
  localparam bit [63:0] TOP_BASE = 64'hFFFF_FFFF_FFFF_F000;
  int failing[NODES];
  bring_up();
  fill_all();

  // Windows 2 to 4: the top of the address space, local write only, local read only
  for (int n = 0; n < NODES; n++) begin
    hosts[n].write_key(2, TOP_BASE, 32'h1000, 'h002, ACC_LOCAL_READ | ACC_LOCAL_WRITE);
    hosts[n].write_key(3, LOCAL_BASE, 32'h0001_0000, 'h003, ACC_LOCAL_WRITE | ACC_REMOTE_READ);
    hosts[n].write_key(4, LOCAL_BASE, 32'h0001_0000, 'h004, ACC_LOCAL_READ | ACC_REMOTE_WRITE);
  end

  for (int n = 0; n < NODES; n++) begin
    int d = (n + 1) % NODES;
    wqe list[$];
    wqe w;

    // Good requests, then a fence
    for (int i = 0; i < 6; i++) list.push_back(random_request(n, d));
    list.push_back(make_put(n, d, 256, 8192, 8192, 0, 1));

    // Wrong tag and a window that was never made valid
    w = make_put(n, d, 64, 0, 0);
    w.lkey = LOCAL_KEY ^ 'h0010;
    list.push_back(w);
    w = make_get(n, d, 64, 64, 64);
    w.lkey = 'h0051;
    list.push_back(w);

    // One byte past the window, and the last bytes of it
    w = make_get(n, d, 128, 128, LOCAL_WINDOW_BYTES - 127);
    list.push_back(w);
    w = make_put(n, d, 128, 256, LOCAL_WINDOW_BYTES - 128);
    list.push_back(w);

    // LADDR + LENGTH wrapping past 2^64 inside the top window
    w = make_put(n, d, 64, 512, 0);
    w.laddr = 64'hFFFF_FFFF_FFFF_FFE0;
    w.lkey = 'h0022;
    list.push_back(w);
    w = make_get(n, d, 4096, 1024, 0);
    w.laddr = TOP_BASE + 1;
    w.lkey = 'h0022;
    list.push_back(w);

    // A PUT without local read and a GET without local write, each beside one that passes
    w = make_put(n, d, 100, 2048, 300);
    w.lkey = 'h0033;
    list.push_back(w);
    w = make_get(n, d, 100, 2200, 300);
    w.lkey = 'h0033;
    list.push_back(w);
    w = make_get(n, d, 100, 2400, 600);
    w.lkey = 'h0044;
    list.push_back(w);
    w = make_put(n, d, 100, 2600, 600);
    w.lkey = 'h0044;
    list.push_back(w);

    // Keys are not checked for an inline PUT or an atomic
    w = make_put(n, d, 40, 3000, 0, 1);
    w.lkey = 'h0051;
    list.push_back(w);

    // A fence after them, and the rest of the episode
    w = make_get(n, d, 512, 8192, 12288, 1);
    list.push_back(w);
    for (int i = 0; i < 6; i++) list.push_back(random_request(n, d));

    post_all(n, list);
    failing[n] = 0;
    foreach (hosts[n].posted[i]) if (hosts[n].posted[i].predicted == ST_BAD_LKEY) failing[n]++;
    $display("[%0t] node %0d posted %0d WQEs, %0d expected to fail the key check", $time, n,
             hosts[n].posted.size(), failing[n]);
    check(failing[n] == 7, $sformatf(
          "node %0d: the model predicts %0d key failures, 7 posted", n, failing[n]));
  end

  // Statuses in ring order, nothing sent for the failing WQEs, memories as the model says
  finish_episode("bad_lkey");
  for (int n = 0; n < NODES; n++) begin
    int value;
    read_counter(n, CNT_WQE_BAD_LKEY, value);
    check(value == failing[n], $sformatf(
          "node %0d: WQE_BAD_LKEY is %0d, expected %0d", n, value, failing[n]));
    for (int c = 32; c < 40; c++) begin
      read_counter(n, c, value);
      check(value == 0, $sformatf("node %0d: counter %0d is %0d, expected 0", n, c, value));
    end
  end
  check_counters("bad_lkey");
endtask
