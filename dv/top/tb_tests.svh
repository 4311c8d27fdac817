// Top-level tests, included in tb_top

localparam int WINDOW = 16384;

int counter_expect[NODES][NUM_COUNTER_INDEXES];
int base_tx[NODES][4];
int base_rx[NODES];
longint unsigned base_tx_bytes[NODES][4];
int base_tx_throttled[NODES];
int base_rx_typed[NODES][4];
longint unsigned base_rx_bytes[NODES][4];
int base_rx_throttled[NODES];
int base_peer_downs[NODES];
bit frame_counters_clean[NODES] = '{default: 1};

// Frames a test delivers knowing that the receive checks drop them
bit rx_rejects_known[NODES];
int rx_rejected_typed[NODES][4];
longint unsigned rx_rejected_bytes[NODES][4];
int rx_rejected_throttled[NODES];

function automatic void note_rejected(int node, frame f);
  int rx_type = f.frame_type();
  rx_rejects_known[node] = 1;
  if (f.b.size() < 64 || rx_type < FT_REQ || rx_type > FT_ACK) return;
  rx_rejected_typed[node][rx_type]++;
  rx_rejected_bytes[node][rx_type] += f.b.size();
  if (f.b[43] & 1) rx_rejected_throttled[node]++;
endfunction
int base_wqe_errors[NODES];
int wqe_errors[NODES];

// Request lengths and their weights in percent. Requests are drawn by hand, because Verilator's
// randomize() fails on these constraints and manages only about 100 calls a second.
localparam int LENGTH_BINS = 8;
localparam int BIN_FIRST[LENGTH_BINS] = '{1, 65, 513, 4096, 1, 16, 17, 96};
localparam int BIN_LAST[LENGTH_BINS] = '{64, 512, 4095, 4096, 1, 16, 17, 96};
localparam int BIN_WEIGHT[LENGTH_BINS] = '{40, 20, 25, 5, 3, 3, 2, 2};

// Draw a length from the bins, redrawing any over the limit
function automatic int draw_length(int max_length);
  int length, pick, bin;
  do begin
    pick = $urandom_range(99);
    bin  = 0;
    while (pick >= BIN_WEIGHT[bin]) begin
      pick -= BIN_WEIGHT[bin];
      bin++;
    end
    length = $urandom_range(BIN_LAST[bin], BIN_FIRST[bin]);
  end while (length > max_length);
  return length;
endfunction

//----------------------------------------------------------------------------
// Helpers
//----------------------------------------------------------------------------
task automatic start_services();
  for (int n = 0; n < NODES; n++) begin
    automatic int k = n;
    if (!hosts[k].cq_running)
      fork
        hosts[k].cq_service();
      join_none
  end
  @(posedge clk);
endtask

task automatic bring_up(int sq_log2 = 10, int cq_log2 = 10, int mtu = 4096, int hold = 64,
                        int peer_epoch = 1);
  for (int n = 0; n < NODES; n++) begin
    hosts[n].configure(mtu, hold);
    hosts[n].setup_rings(sq_log2, cq_log2);
  end
  for (int n = 0; n < NODES; n++)
    for (int d = 0; d < NODES; d++) if (d != n) hosts[n].write_peer(d, PEER_UP, peer_epoch);
  start_services();
  clear_all_counters();
endtask

function automatic void fill_region(int node, longint unsigned base, int bytes);
  for (int i = 0; i < bytes; i++) model.backdoor(node, base + i, 8'($urandom));
endfunction

// Give every node fresh local data and fresh target windows
function automatic void fill_all(int bytes = WINDOW);
  for (int n = 0; n < NODES; n++) begin
    fill_region(n, LOCAL_BASE, bytes);
    for (int r = 0; r < NODES; r++) if (r != n) fill_region(n, target_base(r), bytes);
  end
endfunction

function automatic wqe make_put(int node, int dest, int length, longint unsigned roff,
                                longint unsigned loff, bit use_inline = 0, bit fence = 0);
  wqe w = new(node);
  w.opcode = OP_PUT;
  w.dest   = dest;
  w.length = length;
  w.raddr  = target_base(node) + roff;
  w.laddr  = LOCAL_BASE + loff;
  w.fence  = fence;
  if (use_inline) begin
    w.inline_data = 1;
    w.blocks = 1 + (length + 31) / 32;
    w.data = new[length];
    foreach (w.data[i]) w.data[i] = 8'($urandom);
  end
  return w;
endfunction

function automatic wqe make_get(int node, int dest, int length, longint unsigned roff,
                                longint unsigned loff, bit fence = 0);
  wqe w = new(node);
  w.opcode = OP_GET;
  w.dest   = dest;
  w.length = length;
  w.raddr  = target_base(node) + roff;
  w.laddr  = LOCAL_BASE + loff;
  w.fence  = fence;
  return w;
endfunction

function automatic wqe make_nop(int node, bit fence = 0);
  wqe w = new(node);
  w.opcode = OP_NOP;
  w.fence  = fence;
  return w;
endfunction

function automatic wqe random_request(int node, int dest, int window = WINDOW,
                                      int max_length = 4096, int fence_pct = 0, int put_pct = 55);
  bit is_put = $urandom_range(99) < put_pct;
  int length = draw_length(max_length);
  bit use_inline = is_put && length <= 96 && $urandom_range(1);
  int remote_offset = $urandom_range(window - length);
  int local_offset = $urandom_range(window - length);
  wqe w;
  if (is_put) w = make_put(node, dest, length, remote_offset, local_offset, use_inline);
  else w = make_get(node, dest, length, remote_offset, local_offset);
  w.fence = ($urandom_range(99) < fence_pct);
  return w;
endfunction

task automatic post_all(int node, wqe list[$]);
  foreach (list[i]) hosts[node].post(list[i]);
  hosts[node].doorbell();
endtask

// Wait for every CQE, check the pointers and compare the memory images
task automatic finish_episode(string label, int limit = 300000);
  for (int n = 0; n < NODES; n++) hosts[n].wait_done(limit, label);
  for (int n = 0; n < NODES; n++) hosts[n].check_idle(label);
  for (int n = 0; n < NODES; n++) hosts[n].resolve();
  void'(model.check_memories(NODES, label));
endtask

task automatic clear_all_counters();
  for (int n = 0; n < NODES; n++) begin
    hosts[n].clear_counters();
    if (!frame_counters_clean[n]) hosts[n].clear_frame_counters();
    frame_counters_clean[n] = 0;
    for (int t = 0; t < 4; t++) begin
      base_tx[n][t] = net.tx_frames[n][t];
      base_tx_bytes[n][t] = net.tx_bytes[n][t];
      base_rx_typed[n][t] = net.rx_typed[n][t];
      base_rx_bytes[n][t] = net.rx_bytes[n][t];
    end
    base_tx_throttled[n] = net.tx_throttled[n];
    base_rx_throttled[n] = net.rx_throttled[n];
    base_peer_downs[n] = net.peer_downs[n];
    rx_rejects_known[n] = 0;
    rx_rejected_throttled[n] = 0;
    for (int t = 0; t < 4; t++) begin
      rx_rejected_typed[n][t] = 0;
      rx_rejected_bytes[n][t] = 0;
    end
    base_rx[n] = net.rx_delivered[n];
    base_wqe_errors[n] = count_wqe_errors(n);
    net.retx_counted[n] = net.retx_frames[n];
    for (int c = 0; c < NUM_COUNTER_INDEXES; c++) counter_expect[n][c] = -2;
  end
endtask

function automatic int count_wqe_errors(int node);
  int count = 0;
  foreach (hosts[node].posted[i]) begin
    wqe w = hosts[node].posted[i];
    if (w.done ? (w.status_seen >= ST_BAD_OPCODE && w.status_seen <= ST_BAD_LKEY) : w.predicted != ST_OK)
      count++;
  end
  return count + wqe_errors[node];
endfunction

// Compare every counter with the bench's own count; -1 skips a counter
task automatic check_counters(string label);
  for (int n = 0; n < NODES; n++) begin
    int values[NUM_COUNTERS];
    int expected[NUM_COUNTERS];
    int receive_drops = 0;
    hosts[n].read_counters(values);
    for (int c = 0; c < NUM_COUNTERS; c++) expected[c] = 0;
    expected[CNT_TX_REQ] = net.tx_frames[n][FT_REQ] - base_tx[n][FT_REQ];
    expected[CNT_TX_RESP] = net.tx_frames[n][FT_RESP] - base_tx[n][FT_RESP];
    expected[CNT_TX_ACK] = net.tx_frames[n][FT_ACK] - base_tx[n][FT_ACK];
    expected[CNT_WQE_ERRORS] = count_wqe_errors(n) - base_wqe_errors[n];
    expected[CNT_RETRANSMITS] = net.retx_frames[n] - net.retx_counted[n];
    expected[CNT_CQ_FULL_STALLS] = -1;
    expected[CNT_MEM_ERRORS] = mem_errors[n] - mem_errors_base[n];
    for (int c = 0; c < NUM_COUNTERS; c++)
    if (counter_expect[n][c] != -2) expected[c] = counter_expect[n][c];
    for (int c = 0; c <= CNT_RX_BAD_LENGTH; c++) receive_drops += values[c];
    receive_drops += values[CNT_RX_PEER_DOWN];
    if (counter_expect[n][CNT_RX_FRAMES] == -2)
      expected[CNT_RX_FRAMES] = net.rx_delivered[n] - base_rx[n] - receive_drops;
    for (int c = 0; c < NUM_COUNTERS; c++)
    if (expected[c] >= 0)
      check(values[c] == expected[c], $sformatf(
            "%s: node %0d counter %0d is %0d, expected %0d", label, n, c, values[c], expected[c]));
    $display("[%0t] %s: node %0d counters %p", $time, label, n, values);
    check_frame_counters(label, n, values, rx_rejects_known[n] ||
                         (receive_drops == 0 && counter_expect[n][CNT_RX_FRAMES] == -2));
  end
  clear_all_counters();
endtask

// Compare or bound one counter
function automatic void check_count(string label, int node, string name, longint unsigned value,
                                    longint unsigned bench, bit exact);
  if (exact)
    check(value == bench, $sformatf(
          "%s: node %0d %s is %0d, the bench counts %0d", label, node, name, value, bench));
  else
    check(value <= bench, $sformatf(
          "%s: node %0d %s is %0d, above the bench's %0d", label, node, name, value, bench));
endfunction

// Check the counters from index 30 against the frames seen at the ports. The receive counts are
// exact only when no frame was dropped by the receive checks or the test names every frame
// dropped, and bounds otherwise.
task automatic check_frame_counters(string label, int node, int values[NUM_COUNTERS],
                                    bit rx_exact);
  bit [31:0] word[NUM_COUNTER_INDEXES];
  bit [31:0] retry_limit;
  longint unsigned bytes[6];
  int typed[4];
  longint unsigned rx_sum;
  bit tx_exact = 1;
  bit retx_exact;
  string names[4] = '{"", "REQ", "RESP", "ACK"};

  // Read the low word of each byte counter ahead of its high word, and clear them all after
  foreach (FRAME_COUNTERS[i]) hosts[node].read_reg(REG_COUNTERS + 4 * FRAME_COUNTERS[i], word[FRAME_COUNTERS[i]]);
  hosts[node].read_reg(REG_RETRY_LIMIT, retry_limit);
  for (int k = 0; k < 6; k++)
    bytes[k] = {word[CNT_TX_REQ_BYTES+2*k+1], word[CNT_TX_REQ_BYTES+2*k]};
  for (int t = FT_REQ; t <= FT_ACK; t++) typed[t] = word[CNT_RX_REQ+t-FT_REQ];

  // Frames sent, by type, in bytes and with THROTTLE
  for (int t = FT_REQ; t <= FT_ACK; t++) if (counter_expect[node][CNT_TX_REQ+t-FT_REQ] != -2) tx_exact = 0;
  for (int t = FT_REQ; t <= FT_ACK; t++)
    check_count(label, node, {"TX_", names[t], "_BYTES"}, bytes[t-FT_REQ],
                net.tx_bytes[node][t] - base_tx_bytes[node][t], tx_exact);
  check_count(label, node, "TX_THROTTLE", word[CNT_TX_THROTTLE],
              net.tx_throttled[node] - base_tx_throttled[node], tx_exact);

  // Frames accepted, by type, in bytes and with THROTTLE
  for (int t = FT_REQ; t <= FT_ACK; t++) begin
    check_count(label, node, {"RX_", names[t]}, typed[t],
                net.rx_typed[node][t] - base_rx_typed[node][t] - rx_rejected_typed[node][t],
                rx_exact);
    check_count(label, node, {"RX_", names[t], "_BYTES"}, bytes[t-FT_REQ+3],
                net.rx_bytes[node][t] - base_rx_bytes[node][t] - rx_rejected_bytes[node][t],
                rx_exact);
    check(bytes[t-FT_REQ+3] >= 64 * typed[t] && bytes[t-FT_REQ+3] <= MAX_FRAME * typed[t],
          $sformatf("%s: node %0d RX_%s_BYTES %0d fits %0d frames", label, node, names[t],
                    bytes[t-FT_REQ+3], typed[t]));
  end
  check_count(label, node, "RX_THROTTLE", word[CNT_RX_THROTTLE],
              net.rx_throttled[node] - base_rx_throttled[node] - rx_rejected_throttled[node],
              rx_exact);

  // Identities
  rx_sum = typed[FT_REQ] + typed[FT_RESP] + typed[FT_ACK];
  check(values[CNT_RX_FRAMES] == rx_sum, $sformatf(
        "%s: node %0d RX_FRAMES %0d equals RX_REQ + RX_RESP + RX_ACK %0d", label, node,
        values[CNT_RX_FRAMES], rx_sum));
  check(word[CNT_RX_ACK_UNSENT] + word[CNT_RX_ACK_RETIRED] <= values[CNT_RX_BAD_ACK], $sformatf(
        "%s: node %0d RX_ACK_UNSENT %0d + RX_ACK_RETIRED %0d within RX_BAD_ACK %0d", label, node,
        word[CNT_RX_ACK_UNSENT], word[CNT_RX_ACK_RETIRED], values[CNT_RX_BAD_ACK]));

  // A frame handed on for retransmission is dropped only if its destination leaves UP first
  retx_exact = (net.peer_downs[node] == base_peer_downs[node]) && (word[CNT_RETRY_LIMIT] == 0);
  check_count(label, node, "RETRANSMITS", values[CNT_RETRANSMITS],
              word[CNT_RETX_TIMEOUT] + word[CNT_RETX_SACK], retx_exact);
  check(word[CNT_RETX_TIMEOUT] <= values[CNT_TIMEOUTS], $sformatf(
        "%s: node %0d RETX_TIMEOUT %0d within TIMEOUTS %0d", label, node, word[CNT_RETX_TIMEOUT],
        values[CNT_TIMEOUTS]));

  // Each DOWN at the retry limit follows RETRY_LIMIT + 1 expiries of its destination
  if (counter_expect[node][CNT_RETRY_LIMIT] >= 0)
    check_count(label, node, "RETRY_LIMIT", word[CNT_RETRY_LIMIT],
                counter_expect[node][CNT_RETRY_LIMIT], 1);
  check(word[CNT_RETRY_LIMIT] * (retry_limit[3:0] + 1) <= values[CNT_TIMEOUTS], $sformatf(
        "%s: node %0d RETRY_LIMIT %0d fits TIMEOUTS %0d", label, node, word[CNT_RETRY_LIMIT],
        values[CNT_TIMEOUTS]));

  $display(
      "[%0t] %s: node %0d RX REQ %0d RESP %0d ACK %0d, bytes TX %0d %0d %0d RX %0d %0d %0d, THROTTLE TX %0d RX %0d, RETX TIMEOUT %0d SACK %0d, bad ACK UNSENT %0d RETIRED %0d, RETRY_LIMIT %0d (%s receive counts)",
      $time, label, node, typed[FT_REQ], typed[FT_RESP], typed[FT_ACK], bytes[0], bytes[1],
      bytes[2], bytes[3], bytes[4], bytes[5], word[CNT_TX_THROTTLE], word[CNT_RX_THROTTLE],
      word[CNT_RETX_TIMEOUT], word[CNT_RETX_SACK], word[CNT_RX_ACK_UNSENT],
      word[CNT_RX_ACK_RETIRED], word[CNT_RETRY_LIMIT], rx_exact ? "exact" : "bounded");
  hosts[node].clear_frame_counters();
  frame_counters_clean[node] = 1;
endtask

function automatic void drive_reset(int node, bit value);
  virtual mr_node_if port = vifs[node];
  port.drive_rst(value);
endfunction

// Edges a node reset is held after the one that raises it
int reset_hold_cycles = 16;

// Drive reset on one engine; the memory model and MAC follow it
task automatic hold_reset(int node, int length);
  virtual mr_node_if port = vifs[node];
  @(posedge clk);
  port.drive_rst(1);
  repeat (length) @(posedge clk);
endtask

// End reset and present a register read in the first cycle after it
task automatic release_reset_with_read(int node, output bit [31:0] data);
  virtual mr_node_if port = vifs[node];
  int waited = 0;
  bit accepted;
  hosts[node].lock.get();
  @(posedge clk);
  port.drive_rst(0);
  port.drive_araddr(REG_ID);
  port.drive_arvalid(1);
  do begin
    @(negedge clk);
    accepted = port.arvalid && port.arready;
    @(posedge clk);
    if (++waited > 1000) $fatal(1, "node %0d read after reset not accepted", node);
  end while (!accepted);
  check(waited >= 2, $sformatf(
        "node %0d read held at least through the first cycle after reset", node));
  port.drive_arvalid(0);
  port.drive_rready(1);
  do begin
    @(negedge clk);
    accepted = port.rvalid && port.rready;
    data = port.rdata;
    @(posedge clk);
  end while (!accepted);
  port.drive_rready(0);
  hosts[node].lock.put();
endtask

// Assert reset for one cycle while a HOLD write is presented, which must land after it. The
// write is driven here rather than by the host, so that a write lost in reset ends the wait.
task automatic pulse_reset_with_write(int node, bit [31:0] value);
  virtual mr_node_if port = vifs[node];
  bit aw_done = 0;
  bit w_done = 0;
  bit b_done = 0;
  hosts[node].lock.get();
  @(posedge clk);
  port.drive_rst(1);
  port.drive_awaddr(REG_HOLD);
  port.drive_awvalid(1);
  port.drive_wdata(value);
  port.drive_wstrb(4'hF);
  port.drive_wvalid(1);
  @(posedge clk);
  port.drive_rst(0);
  port.drive_bready(1);
  for (int i = 0; i < 200 && !b_done; i++) begin
    @(negedge clk);
    b_done = aw_done && w_done && port.bvalid;
    if (port.awvalid && port.awready) aw_done = 1;
    if (port.wvalid && port.wready) w_done = 1;
    @(posedge clk);
    if (aw_done) port.drive_awvalid(0);
    if (w_done) port.drive_wvalid(0);
  end
  port.drive_awvalid(0);
  port.drive_wvalid(0);
  port.drive_bready(0);
  hosts[node].lock.put();
  $display("[%0t] reset_node: write presented in a one-cycle reset of node %0d, response %0d",
           $time, node, b_done);
  hosts[node].expect_reg(REG_HOLD, value, 32'hFFFF, "written across a one-cycle reset");
endtask

// Mark the WQEs of a reset engine that never got a CQE
function automatic void lose_unfinished(int node);
  for (int i = hosts[node].cq_count; i < hosts[node].posted.size(); i++) begin
    hosts[node].posted[i].lost = 1;
    hosts[node].finished.push_back(hosts[node].posted[i]);
  end
  hosts[node].cq_count = hosts[node].posted.size();
endfunction

function automatic void allow_down(int node, int dest);
  foreach (hosts[node].posted[i]) begin
    wqe w = hosts[node].posted[i];
    if (!w.done && w.dest == dest && w.sends()) begin
      w.allowed.delete();
      w.allowed.push_back(ST_OK);
      w.allowed.push_back(ST_PEER_DOWN);
    end
  end
endfunction

task automatic random_round(string label, int count, int fence_pct = 10, int max_length = 4096);
  for (int n = 0; n < NODES; n++) begin
    wqe list[$];
    for (int i = 0; i < count; i++)
    list.push_back(random_request(
                   n, (n + 1 + $urandom_range(NODES - 2)) % NODES, WINDOW, max_length, fence_pct));
    post_all(n, list);
  end
  finish_episode(label);
endtask

task automatic check_captures(string dir, string test);
  int rc;
  rc = $system($sformatf("sh ${MR_ROOT}/dv/pcap_check.sh %s/%s_node*.pcap", dir, test));
  check(rc == 0, $sformatf("captured frames decode (exit %0d)", rc));
endtask

//----------------------------------------------------------------------------
// Tests
//----------------------------------------------------------------------------
task automatic test_put_get();
  wqe list[$];
  // Check reset values and register access rules
  hosts[0].expect_reg(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
  hosts[0].expect_reg(REG_CAPS, 32'h0020_0A01, 32'hFFFF_FFFF, "CAPS");
  hosts[0].expect_reg(REG_CTRL, 0, 32'h1, "CTRL");
  hosts[0].expect_reg(REG_STATUS, 1, 32'h1, "STATUS");
  hosts[0].expect_reg(REG_UDP_PORT, 4791, 32'hFFFF, "UDP_PORT");
  hosts[0].expect_reg(REG_MTU, 4096, 32'h1FFF, "MTU");
  hosts[0].expect_reg(REG_HOLD, 64, 32'hFFFF, "HOLD");
  hosts[0].expect_reg(REG_DRR_QUANTUM, 4096, 32'hFFFF, "DRR_QUANTUM");
  hosts[0].expect_reg(REG_RTO, 65536, 32'hFF_FFFF, "RTO");
  hosts[0].expect_reg(REG_RETRY_LIMIT, 7, 32'hF, "RETRY_LIMIT");
  hosts[0].expect_reg(REG_CREDIT_MAX, 256, 32'h1FF, "CREDIT_MAX");
  hosts[0].expect_reg(REG_CREDIT_PERIOD, 1024, 32'hFFFF, "CREDIT_PERIOD");
  hosts[0].expect_reg(REG_RX_THROTTLE, 12288, 32'hFFFF, "RX_THROTTLE");
  hosts[0].expect_reg(REG_IRQ_COUNT, 1, 32'hFFFF, "IRQ_COUNT");
  hosts[0].expect_reg(REG_IRQ_TIME, 0, 32'hFFFF, "IRQ_TIME");
  hosts[0].expect_reg(REG_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS");
  hosts[0].expect_reg(REG_SQ_SIZE, RING_LOG2, 32'hF, "SQ_SIZE");
  hosts[0].expect_reg(REG_CQ_SIZE, RING_LOG2, 32'hF, "CQ_SIZE");
  hosts[0].expect_reg(REG_SQ_TAIL, 0, 32'hFFFF, "SQ_TAIL");
  hosts[0].expect_reg(REG_CQ_TAIL, 0, 32'hFFFF, "CQ_TAIL");
  hosts[0].expect_reg(REG_PEERS + 16, PEER_DISABLED, 32'h3, "peer 1 STATE");
  hosts[0].expect_reg('h0F00, 0, 32'hFFFF_FFFF, "unmapped");
  hosts[0].write_reg('h0F00, 32'hDEAD_BEEF);
  hosts[0].expect_reg('h0F00, 0, 32'hFFFF_FFFF, "unmapped after a write");
  hosts[0].write_reg(REG_HOLD, 32'h0000_1234, 4'b0001);
  hosts[0].expect_reg(REG_HOLD, 32'h0000_0034, 32'hFFFF, "HOLD after a byte write");

  $display("[%0t] put_get: bring up", $time);
  bring_up();
  fill_all();

  // One of each request in both directions
  for (int n = 0; n < NODES; n++) begin
    int d = (n + 1) % NODES;
    list.delete();
    list.push_back(make_put(n, d, 64, 0, 0));
    list.push_back(make_get(n, d, 64, 4096, 8192));
    list.push_back(make_put(n, d, 4096, 8192, 4096));
    list.push_back(make_get(n, d, 4096, 0, 12288, 1));
    list.push_back(make_put(n, d, 40, 300, 0, 1));
    list.push_back(make_put(n, d, 1, 7, 2, 0, 1));
    list.push_back(make_get(n, d, 3, 5, 10000));
    post_all(n, list);
  end
  finish_episode("put_get");
  check_counters("put_get");
endtask

task automatic test_random_mix();
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
  bring_up();
  fill_all();
  for (int r = 0; r < rounds; r++) begin
    $display("[%0t] random_mix: round %0d", $time, r);
    random_round($sformatf("random_mix round %0d", r), 40, 8);
  end
  check_counters("random_mix");
endtask

task automatic test_fences();
  wqe list[$];
  bring_up();
  fill_all();
  for (int n = 0; n < NODES; n++) begin
    int d = (n + 1) % NODES;
    list.delete();
    // PUT then fenced GET of the same bytes returns the PUT's data
    list.push_back(make_put(n, d, 4096, 0, 0));
    list.push_back(make_get(n, d, 4096, 0, 8192, 1));
    // Overlapping PUTs across a fence, and fences back to back
    list.push_back(make_put(n, d, 200, 100, 300));
    list.push_back(make_put(n, d, 200, 150, 5000, 0, 1));
    list.push_back(make_nop(n, 1));
    list.push_back(make_put(n, d, 64, 120, 700, 0, 1));
    list.push_back(make_get(n, d, 512, 0, 12000));
    list.push_back(make_nop(n, 1));
    list.push_back(make_get(n, d, 256, 64, 13000, 1));
    // Inline PUT behind a fence over data just read
    list.push_back(make_put(n, d, 96, 0, 0, 1, 1));
    list.push_back(make_get(n, d, 96, 0, 14000, 1));
    post_all(n, list);
  end
  finish_episode("fences directed");
  for (int r = 0; r < 3; r++) begin
    $display("[%0t] fences: random round %0d", $time, r);
    random_round($sformatf("fences round %0d", r), 32, 30, 1024);
  end
  check_counters("fences");
endtask

task automatic test_nops();
  wqe list[$];
  bring_up();
  fill_all();
  // NOPs alone
  for (int i = 0; i < 8; i++) list.push_back(make_nop(0));
  post_all(0, list);
  finish_episode("nops alone");
  // NOPs first, between and after long requests
  for (int n = 0; n < NODES; n++) begin
    int d = (n + 1) % NODES;
    list.delete();
    list.push_back(make_nop(n));
    list.push_back(make_get(n, d, 4096, 0, 0));
    list.push_back(make_nop(n));
    list.push_back(make_put(n, d, 4096, 4096, 4096));
    list.push_back(make_nop(n));
    list.push_back(make_nop(n));
    list.push_back(make_put(n, d, 17, 9000, 9000, 1));
    list.push_back(make_nop(n));
    post_all(n, list);
  end
  finish_episode("nops mixed");
  check_counters("nops");
endtask

// Every validation status between good requests
task automatic test_bad_wqe();
  wqe list[$];
  wqe w;
  bring_up(10, 10, 1024);
  fill_all();
  for (int n = 0; n < NODES; n++) begin
    int d = (n + 1) % NODES;
    list.delete();
    list.push_back(make_put(n, d, 100, 0, 0));
    w = make_put(n, d, 8, 0, 0);
    w.opcode = 5;
    list.push_back(w);
    w = make_get(n, d, 8, 0, 0);
    w.opcode_high = 3;
    list.push_back(w);
    w = make_get(n, d, 8, 0, 0);
    w.flag_reserved = 1;
    list.push_back(w);
    w = make_get(n, d, 8, 0, 0);
    w.inline_data = 1;
    list.push_back(w);
    w = make_nop(n);
    w.inline_data = 1;
    list.push_back(w);
    list.push_back(make_get(n, d, 64, 512, 1024));
    w = make_get(n, d, 8, 0, 0);
    w.blocks = 0;
    list.push_back(w);
    w = make_put(n, d, 8, 0, 0);
    w.blocks = 5;
    list.push_back(w);
    w = make_put(n, d, 8, 0, 0);
    w.blocks = 2;
    list.push_back(w);
    w = make_put(n, d, 40, 0, 0, 1);
    w.blocks = 2;
    list.push_back(w);
    w = make_put(n, d, 100, 0, 0, 1);
    w.blocks = 4;
    list.push_back(w);
    w = make_nop(n);
    w.blocks = 2;
    list.push_back(w);
    w = make_nop(n);
    w.dest = 200;
    list.push_back(w);
    w = make_put(n, d, 0, 0, 0, 1);
    w.blocks = 1;
    list.push_back(w);
    list.push_back(make_put(n, d, 0, 0, 0));
    list.push_back(make_get(n, d, 4097, 0, 0));
    w = make_get(n, d, 4, 0, 0);
    w.opcode = OP_FADD;
    list.push_back(w);
    w = make_get(n, d, 8, 4, 0);
    w.opcode = OP_FADD;
    list.push_back(w);
    w = make_get(n, d, 8, 12, 0);
    w.opcode = OP_CAS;
    list.push_back(w);
    w = make_get(n, d, 8, 0, 0);
    w.dest = 32;
    list.push_back(w);
    w = make_put(n, d, 8, 0, 0);
    w.dest = 255;
    list.push_back(w);
    w = make_put(n, d, 8, 0, 0);
    w.dest = 7;
    list.push_back(w);
    list.push_back(make_put(n, d, 1025, 0, 0));
    list.push_back(make_get(n, d, 1040, 0, 0));
    list.push_back(make_get(n, d, 1024, 2048, 2048));
    // A failing WQE with FENCE still opens an epoch
    list.push_back(make_put(n, d, 300, 6000, 6000));
    w = make_put(n, d, 0, 0, 0, 0, 1);
    list.push_back(w);
    list.push_back(make_get(n, d, 300, 6000, 7000));
    post_all(n, list);
  end
  foreach (hosts[0].posted[i])
    $display(
        "  node 0 expects %h for %s", hosts[0].posted[i].predicted, hosts[0].posted[i].describe()
    );
  finish_episode("bad_wqe");
  check_counters("bad_wqe");
endtask

task automatic test_ring_wrap();
  bring_up(4, 4);
  fill_all();
  for (int r = 0; r < 3; r++) begin
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      int d = (n + 1) % NODES;
      for (int i = 0; i < 40; i++) begin
        if (i % 3 == 0)
          list.push_back(make_put(
                         n, d, 1 + $urandom_range(95), $urandom_range(4000), $urandom_range(4000), 1
                         ));
        else list.push_back(random_request(n, d, WINDOW, 600, 5));
      end
      foreach (list[i]) begin
        hosts[n].post(list[i]);
        if (i % 5 == 4) hosts[n].doorbell();
      end
      hosts[n].doorbell();
    end
    finish_episode($sformatf("ring_wrap round %0d", r));
  end
  check_counters("ring_wrap");
endtask

task automatic test_cq_full();
  bring_up(6, 4);
  fill_all();
  for (int n = 0; n < NODES; n++) begin
    hosts[n].cq_head_delay = 2000;
    hosts[n].cq_poll_gap   = 300;
  end
  for (int n = 0; n < NODES; n++) begin
    wqe list[$];
    int d = (n + 1) % NODES;
    for (int i = 0; i < 80; i++) begin
      if (i % 4 == 0) list.push_back(make_nop(n));
      else list.push_back(random_request(n, d, WINDOW, 256, 0));
    end
    post_all(n, list);
  end
  finish_episode("cq_full", 600000);
  for (int n = 0; n < NODES; n++) begin
    bit [31:0] stalls;
    hosts[n].read_reg(REG_COUNTERS + 4 * CNT_CQ_FULL_STALLS, stalls);
    check(stalls > 0, $sformatf("node %0d counted %0d full-ring stall cycles", n, stalls));
  end
  check_counters("cq_full");
endtask

task automatic test_backpressure();
  for (int n = 0; n < NODES; n++) begin
    mem_ready_pct[n] = 40;
    mem_valid_pct[n] = 50;
    mac_tx_ready_pct[n] = 50;
    mac_rx_valid_pct[n] = 50;
    hosts[n].ready_delay_pct = 50;
  end
  bring_up();
  fill_all();
  for (int r = 0; r < 2; r++) begin
    for (int n = 0; n < NODES; n++) mem_latency[n] = 30 + $urandom_range(300);
    random_round($sformatf("backpressure round %0d", r), 32, 10, 2048);
  end
  check_counters("backpressure");
endtask

// Requests to a DOWN peer, queued ones, and a new session afterwards
task automatic test_peer_down();
  wqe list[$];
  int held_frames;
  bring_up();
  fill_all();
  net.hold_pair[0][1] = 1;
  for (int i = 0; i < 20; i++) list.push_back(random_request(0, 1, WINDOW, 2048));
  post_all(0, list);
  wait (net.held.size() > 0);
  hosts[0].cycles(400);
  $display("[%0t] peer_down: %0d frames held, peer 1 goes DOWN", $time, net.held.size());
  foreach (hosts[0].posted[i]) begin
    hosts[0].posted[i].allowed.delete();
    hosts[0].posted[i].allowed.push_back(ST_PEER_DOWN);
  end
  hosts[0].write_peer(1, PEER_DOWN, 1);
  list.delete();
  for (int i = 0; i < 4; i++) list.push_back(random_request(0, 1, WINDOW, 2048));
  post_all(0, list);
  finish_episode("peer_down requests");

  // Re-enable both ends with epoch 2; the held frames of epoch 1 arrive late
  $display("[%0t] peer_down: re-enable with epoch 2", $time);
  hosts[0].write_peer(1, PEER_UP, 2);
  hosts[0].wait_peer(1, PEER_UP, 2);
  hosts[1].write_peer(0, PEER_DOWN, 1);
  hosts[1].write_peer(0, PEER_UP, 2);
  hosts[1].wait_peer(0, PEER_UP, 2);
  held_frames = 0;
  foreach (net.held[i]) held_frames++;
  net.release_held(0, 1);
  hosts[1].cycles(3000);
  counter_expect[1][CNT_RX_BAD_EPOCH] = held_frames;
  check_counters("peer_down");
  random_round("peer_down new session", 24);
  check_counters("peer_down new session");
endtask

// Reset each engine alone in mid-traffic, then bring both ends up again
task automatic test_reset_node();
  int peer_epoch = 1;
  pulse_reset_with_write(0, 200);
  bring_up();
  fill_all();
  for (int victim = 1; victim >= 0; victim--) begin
    int other = 1 - victim;
    bit [31:0] id_value;
    int delivered_before;
    frame stale;
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      for (int i = 0; i < 40; i++) list.push_back(random_request(n, 1 - n, WINDOW, 4096));
      post_all(n, list);
    end
    net.capture_mask[other] = 1 << FT_REQ;
    while (!(hosts[victim].cq_count >= 4 && net.captured.size() > 0)) @(posedge clk);
    stale = net.captured.pop_front();
    $display("[%0t] reset_node: reset node %0d with %0d of %0d CQEs", $time, victim,
             hosts[victim].cq_count, hosts[victim].posted.size());

    // Reset the victim while frames to it wait at the switch
    net.hold_pair[other][victim] = 1;
    hosts[victim].stop_service();
    hold_reset(victim, reset_hold_cycles);
    lose_unfinished(victim);
    net.node_reset(victim);
    for (int d = 0; d < NUM_PEERS; d++) hosts[victim].peer_state[d] = PEER_DISABLED;
    net.rx_queue[victim].push_back(stale.copy());

    // Count deliveries from mid-cycle, after any frame the MAC finished at the reset edge
    @(negedge clk);
    delivered_before = net.rx_delivered[victim];
    release_reset_with_read(victim, id_value);
    check(id_value == ID_VALUE, $sformatf(
          "node %0d ID read in the first cycle after reset: %h", victim, id_value));
    hosts[victim].cycles(200);
    check(net.rx_delivered[victim] > delivered_before, $sformatf(
          "node %0d took the frame waiting at reset", victim));

    // The other end gives up on the victim
    allow_down(other, victim);
    hosts[other].write_peer(victim, PEER_DOWN, peer_epoch);
    hosts[other].wait_done(200000, "reset_node survivor");
    for (int n = 0; n < NODES; n++) hosts[n].resolve();
    void'(model.check_memories(NODES, "reset_node after reset"));

    // Frames delivered after reset miss the MAC address, which reset cleared
    counter_expect[victim][CNT_RX_BAD_ETH] = net.rx_delivered[victim] - delivered_before;
    counter_expect[victim][CNT_RX_FRAMES] = -1;
    counter_expect[victim][CNT_TX_REQ] = -1;
    counter_expect[victim][CNT_TX_RESP] = -1;
    counter_expect[victim][CNT_TX_ACK] = -1;
    counter_expect[victim][CNT_WQE_ERRORS] = -1;
    counter_expect[other][CNT_RX_FRAMES] = -1;
    counter_expect[other][CNT_RX_PEER_DOWN] = -1;
    counter_expect[other][CNT_RX_STRAY_RESP] = -1;
    counter_expect[other][CNT_RX_BAD_ACK] = -1;
    // Let the survivor finish sending before its counters are read
    begin
      int last_sent;
      do begin
        last_sent = net.tx_frames[other][FT_REQ] + net.tx_frames[other][FT_RESP] +
            net.tx_frames[other][FT_ACK];
        hosts[other].cycles(500);
      end while (net.tx_frames[other][FT_REQ] + net.tx_frames[other][FT_RESP] +
                 net.tx_frames[other][FT_ACK] != last_sent);
    end
    check_counters($sformatf("reset_node %0d dropped", victim));
    void'(net.drop_held(other, victim));

    // Reconfigure both ends with a new session epoch
    peer_epoch++;
    $display("[%0t] reset_node: reconfigure with epoch %0d", $time, peer_epoch);
    hosts[victim].configure();
    hosts[victim].setup_rings(10, 10);
    hosts[victim].write_peer(other, PEER_UP, peer_epoch);
    hosts[other].write_peer(victim, PEER_UP, peer_epoch);
    hosts[other].wait_peer(victim, PEER_UP, peer_epoch);
    start_services();
    clear_all_counters();
    random_round($sformatf("reset_node %0d new session", victim), 24);
    check_counters($sformatf("reset_node %0d new session", victim));
  end
endtask

task automatic test_random_init();
  test_put_get();
  random_round("random_init round", 24);
  check_counters("random_init");
endtask

// Duplicated RESP and ACK frames with fences behind them
task automatic test_duplicate_answers();
  bring_up();
  fill_all();
  net.duplicate_mask[1] = (1 << FT_RESP) | (1 << FT_ACK);
  for (int r = 0; r < 3; r++) begin
    wqe list[$];
    list.push_back(make_get(0, 1, 2048, 0, 0));
    list.push_back(make_put(0, 1, 512, 4096, 4096));
    list.push_back(make_get(0, 1, 64, 8192, 2048));
    list.push_back(make_put(0, 1, 1024, 0, 8192, 0, 1));
    list.push_back(make_get(0, 1, 1024, 4096, 12000, 1));
    for (int i = 0; i < 12; i++) list.push_back(random_request(0, 1, WINDOW, 1024, 25));
    post_all(0, list);
    finish_episode($sformatf("duplicate_answers round %0d", r));
  end
  $display("[%0t] duplicate_answers: %0d frames duplicated", $time, net.duplicates_made[1]);
  check(net.duplicates_made[1] > 0, "frames were duplicated");
  counter_expect[0][CNT_RX_DUP_RESP]   = -1;
  counter_expect[0][CNT_RX_STRAY_RESP] = -1;
  begin
    bit [31:0] dup_resp, stray_resp;
    hosts[0].read_reg(REG_COUNTERS + 4 * CNT_RX_DUP_RESP, dup_resp);
    hosts[0].read_reg(REG_COUNTERS + 4 * CNT_RX_STRAY_RESP, stray_resp);
    check(dup_resp + stray_resp == net.tx_frames[1][FT_RESP] - base_tx[1][FT_RESP], $sformatf(
          "duplicate RESPs counted: %0d + %0d of %0d",
          dup_resp,
          stray_resp,
          net.tx_frames[1][FT_RESP] - base_tx[1][FT_RESP]
          ));
  end
  check_counters("duplicate_answers");
endtask

// A frame of an old session arrives after both ends moved to a new epoch
task automatic test_session_epoch();
  wqe list[$];
  frame stale;
  bit [31:0] id_value;
  bring_up();
  fill_all();
  net.capture_mask[0] = 1 << FT_REQ;
  list.push_back(make_put(0, 1, 2000, 0, 0));
  for (int i = 0; i < 30; i++) list.push_back(random_request(0, 1, WINDOW, 2048));
  post_all(0, list);
  wait (net.captured.size() > 0);
  stale = net.captured.pop_front();
  hosts[0].cycles(300);

  // Reset node 1 in mid-traffic
  $display("[%0t] session_epoch: reset node 1", $time);
  net.hold_pair[0][1] = 1;
  hosts[1].stop_service();
  hold_reset(1, 16);
  lose_unfinished(1);
  net.node_reset(1);
  for (int d = 0; d < NUM_PEERS; d++) hosts[1].peer_state[d] = PEER_DISABLED;
  release_reset_with_read(1, id_value);
  allow_down(0, 1);
  hosts[0].write_peer(1, PEER_DOWN, 1);
  hosts[0].wait_done(200000, "session_epoch survivor");
  for (int n = 0; n < NODES; n++) hosts[n].resolve();
  void'(model.check_memories(NODES, "session_epoch after reset"));
  void'(net.drop_held(0, 1));

  // New session, then the stale frame, then new traffic over the same bytes
  hosts[1].configure();
  hosts[1].setup_rings(10, 10);
  hosts[1].write_peer(0, PEER_UP, 2);
  hosts[0].write_peer(1, PEER_UP, 2);
  hosts[0].wait_peer(1, PEER_UP, 2);
  start_services();
  clear_all_counters();
  fill_all();
  net.rx_queue[1].push_back(stale.copy());
  hosts[1].cycles(500);
  counter_expect[1][CNT_RX_BAD_EPOCH] = 1;
  check_counters("session_epoch stale frame");
  void'(model.check_memories(NODES, "session_epoch stale frame"));
  list.delete();
  list.push_back(make_put(0, 1, 2000, 0, 100));
  for (int i = 0; i < 16; i++) list.push_back(random_request(0, 1, WINDOW, 2048));
  post_all(0, list);
  finish_episode("session_epoch new session");
  check_counters("session_epoch new session");
endtask

// DOWN and back UP while the responder still writes a large PUT from that peer
task automatic test_reenable_during_write();
  wqe list[$];
  wqe big;
  bit [31:0] state;
  bring_up();
  fill_all();
  mem_hold_b[1] = 1;
  big = make_put(0, 1, 4096, 0, 0);
  list.push_back(big);
  post_all(0, list);
  while (!(memories[1].last_write.exists(target_base(0) >> 6))) @(posedge clk);
  $display("[%0t] reenable_during_write: write started, DOWN and UP at node 1", $time);
  hosts[1].write_peer(0, PEER_DOWN, 1);
  // Node 1 may send epoch 2 as soon as its pending UP takes effect, before its poll sees it
  net.epoch_opening[1][0] = 2;
  hosts[1].write_reg(REG_PEERS + 16 * 0, PEER_UP | (2 << 8));
  for (int i = 0; i < 4; i++) begin
    hosts[1].cycles(300);
    hosts[1].read_reg(REG_PEERS, state);
    check(state[1:0] == PEER_DOWN, $sformatf(
          "peer 0 stays DOWN while its write is open (reads %h)", state));
  end
  allow_down(0, 1);
  hosts[0].write_peer(1, PEER_DOWN, 1);
  hosts[0].wait_done(100000, "reenable_during_write old PUT");
  hosts[0].write_peer(1, PEER_UP, 2);
  hosts[0].wait_peer(1, PEER_UP, 2);
  mem_hold_b[1] = 0;
  hosts[1].wait_peer(0, PEER_UP, 2);
  net.epoch_opening[1][0] = -1;
  hosts[1].cycles(500);
  begin
    int wrong = 0;
    for (int i = 0; i < 4096; i++)
    if (memories[1].read_byte(big.raddr + i) != memories[0].read_byte(big.laddr + i)) wrong++;
    check(wrong == 0, $sformatf("the old PUT finished its write (%0d bytes differ)", wrong));
  end
  for (int n = 0; n < NODES; n++) hosts[n].resolve();
  void'(model.check_memories(NODES, "reenable_during_write old session"));

  // New session over the same bytes must be written
  fill_all();
  list.delete();
  list.push_back(make_put(0, 1, 4096, 0, 4096));
  for (int i = 0; i < 12; i++) list.push_back(random_request(0, 1, WINDOW, 2048));
  post_all(0, list);
  list.delete();
  for (int i = 0; i < 12; i++) list.push_back(random_request(1, 0, WINDOW, 2048));
  post_all(1, list);
  finish_episode("reenable_during_write new session");
  counter_expect[0][CNT_RX_PEER_DOWN] = -1;
  counter_expect[0][CNT_RX_BAD_EPOCH] = -1;
  counter_expect[1][CNT_TX_ACK] = -1;
  counter_expect[0][CNT_RX_FRAMES] = -1;
  check_counters("reenable_during_write");
endtask

// DOWN between a RESP's first data beat and its last B response
task automatic test_down_during_landing();
  wqe list[$];
  wqe landing, queued;
  longint unsigned cqe_cycle;
  bring_up();
  fill_all(32768);
  mem_hold_b[0] = 1;
  landing = make_get(0, 1, 4096, 0, 16384);
  list.push_back(landing);
  post_all(0, list);
  while (!(memories[0].last_write.exists(landing.laddr >> 6))) @(posedge clk);
  $display("[%0t] down_during_landing: landing started", $time);
  queued = make_get(0, 1, 2048, 8192, 24576);
  hosts[0].post(queued);
  hosts[0].doorbell();
  queued.allowed.delete();
  queued.allowed.push_back(ST_PEER_DOWN);
  queued.allowed.push_back(ST_DEST_NOT_UP);
  hosts[0].write_peer(1, PEER_DOWN, 1);
  hosts[0].cycles(600);
  check(!landing.done, "the landing GET waits for its B responses");
  mem_hold_b[0] = 0;
  hosts[0].wait_done(100000, "down_during_landing");
  cqe_cycle = net.cycle;
  hosts[0].cycles(2000);
  foreach (memories[0].last_write[line])
    if (line >= landing.laddr >> 6 && line < (landing.laddr + 4096) >> 6)
      check(memories[0].last_write[line] <= landing.t_cqe, $sformatf(
            "landing line %h written at %0d, after its CQE was read at %0d",
            line * 64,
            memories[0].last_write[line],
            landing.t_cqe
            ));
  for (int n = 0; n < NODES; n++) hosts[n].resolve();
  void'(model.check_memories(NODES, "down_during_landing"));
  counter_expect[0][CNT_RX_PEER_DOWN] = -1;
  counter_expect[1][CNT_TX_RESP] = -1;
  counter_expect[0][CNT_RX_FRAMES] = -1;
  check_counters("down_during_landing");

  // Both ends back UP with a new epoch
  hosts[0].write_peer(1, PEER_UP, 2);
  hosts[0].wait_peer(1, PEER_UP, 2);
  hosts[1].write_peer(0, PEER_DOWN, 1);
  hosts[1].write_peer(0, PEER_UP, 2);
  hosts[1].wait_peer(0, PEER_UP, 2);
  clear_all_counters();
  random_round("down_during_landing new session", 16);
  check_counters("down_during_landing new session");
endtask

task automatic test_get_flood();
  int count;
  wqe list  [$];
  if (!$value$plusargs("FLOOD=%d", count)) count = 256;
  bring_up();
  fill_all(32768);
  for (int i = 0; i < count; i++)
    list.push_back(make_get(0, 1, 4096, $urandom_range(28672), 4096 * (i % 8)));
  post_all(0, list);
  finish_episode("get_flood one peer", 800000);
  check_counters("get_flood one peer");
  for (int n = 0; n < NODES; n++) begin
    list.delete();
    for (int i = 0; i < count / 4; i++)
    list.push_back(make_get(n, 1 - n, 4096, $urandom_range(28672), 4096 * (i % 8)));
    post_all(n, list);
  end
  finish_episode("get_flood both peers", 800000);
  check_counters("get_flood both peers");
endtask

// Lengths around the MTU register for PUT and GET
task automatic test_mtu_edges();
  int mtus[4] = '{1024, 1000, 16, 4096};
  bring_up();
  fill_all();
  foreach (mtus[m]) begin
    int lengths[$];
    int mtu = mtus[m];
    for (int n = 0; n < NODES; n++) hosts[n].set_mtu(mtu);
    lengths = '{mtu - 17, mtu - 16, mtu - 15, mtu - 1, mtu, mtu + 1, mtu + 16, mtu + 17};
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      int d = 1 - n;
      foreach (lengths[i]) begin
        if (lengths[i] < 1) continue;
        list.push_back(make_put(n, d, lengths[i], $urandom_range(63), $urandom_range(63)));
        list.push_back(make_get(
                       n, d, lengths[i], 6000 + $urandom_range(63), 6000 + $urandom_range(63)));
      end
      list.push_back(make_put(n, d, 64, 12000, 12000));
      post_all(n, list);
    end
    $display("[%0t] mtu_edges: MTU %0d", $time, mtu);
    finish_episode($sformatf("mtu_edges MTU %0d", mtu));
  end
  check_counters("mtu_edges");
endtask

// Back-to-back episodes with and without a fence per episode
task automatic test_fence_per_episode();
  longint unsigned elapsed[2];
  bring_up();
  fill_all();
  for (int mode = 0; mode < 2; mode++) begin
    wqe list[$];
    longint unsigned start;
    for (int e = 0; e < 4; e++)
    for (int i = 0; i < 128; i++) begin
      wqe w = make_put(0, 1, 64, 64 * i + 8192 * (e % 2), 64 * i);
      w.fence = (mode == 1 && i == 0);
      list.push_back(w);
    end
    start = net.cycle;
    post_all(0, list);
    finish_episode($sformatf("fence_per_episode mode %0d", mode));
    elapsed[mode] = net.cycle - start;
  end
  $display(
      "[%0t] fence_per_episode: 512 PUTs in %0d cycles without fences, %0d with a fence per episode",
      $time, elapsed[0], elapsed[1]);
  check(net.fence_violations == 0, "no fence violation");
  check_counters("fence_per_episode");
endtask

// A ring of single-block WQEs is in flight all at once
task automatic test_ring_in_flight();
  wqe list[$];
  int slots = 1 << RING_LOG2;
  bring_up();
  fill_all(65536);
  net.hold_pair[0][1] = 1;
  for (int i = 0; i < slots; i++)
    list.push_back(make_put(0, 1, 64, 64 * (i % 1024), 64 * (i % 1024)));
  post_all(0, list);
  begin
    longint unsigned start = net.cycle;
    while (net.tx_records[0] < slots && net.cycle - start < 100000) hosts[0].cycles(64);
  end
  $display("[%0t] ring_in_flight: %0d requests on the wire, %0d CQEs", $time, net.tx_records[0],
           hosts[0].cq_count);
  check(net.tx_records[0] == slots, $sformatf(
        "%0d of %0d requests in flight", net.tx_records[0], slots));
  check(hosts[0].cq_count == 0, "no completion before any ACK");
  net.release_held(0, 1);
  finish_episode("ring_in_flight");
  check_counters("ring_in_flight");
endtask

// A PUT behind a fence reads bytes that a GET before the fence landed
task automatic test_fence_landing_read();
  bring_up();
  fill_all();
  for (int r = 0; r < 4; r++) begin
    for (int n = 0; n < NODES; n++) begin
      wqe list[$];
      int d = 1 - n;
      list.push_back(make_get(n, d, 2048, 64 * r, 0));
      list.push_back(make_put(n, d, 2048, 8192, 0, 0, 1));
      list.push_back(make_get(n, d, 100, 4000, 5000));
      list.push_back(make_put(n, d, 100, 9000 + 7 * r, 5000, 0, 1));
      post_all(n, list);
    end
    finish_episode($sformatf("fence_landing_read round %0d", r));
  end
  check_counters("fence_landing_read");
endtask

// One engine sends 64-byte PUTs to every other engine at line rate
task automatic test_rate();
  int episodes;
  int peers = NODES - 1;
  wqe list[$];
  longint unsigned first_cycle, last_cycle, bytes;
  real rate;
  if (!$value$plusargs("EPISODES=%d", episodes)) episodes = 4;
  check(peers >= 1, "the rate bench has peers");
  for (int n = 0; n < NODES; n++) begin
    hosts[n].configure(4096, 64);
    hosts[n].setup_rings(10, 10);
  end
  for (int d = 1; d < NODES; d++) begin
    hosts[0].write_peer(d, PEER_UP, 1);
    hosts[d].write_peer(0, PEER_UP, 1);
  end
  start_services();
  clear_all_counters();
  fill_region(0, LOCAL_BASE, 4096);
  for (int e = 0; e < episodes; e++)
    for (int i = 0; i < 512; i++) begin
      wqe w = make_put(0, 1 + i % peers, 64, 64 * ((i / peers) % 64), 64 * (i % 64));
      w.fence = $test$plusargs("FENCED") && i == 0;
      list.push_back(w);
    end
  $display("[%0t] rate: %0d PUTs of 64 bytes to %0d peers", $time, list.size(), peers);
  bytes = net.wire_bytes[0];
  foreach (list[i]) begin
    hosts[0].post(list[i]);
    if (i % 32 == 31) hosts[0].doorbell();
  end
  hosts[0].doorbell();
  finish_episode("rate", 400000);
  first_cycle = net.first_tx_cycle[0];
  last_cycle = net.last_tx_cycle[0];
  bytes = net.wire_bytes[0] - bytes;
  rate = real'(bytes) * 8.0 / (real'(last_cycle - first_cycle + 1) * 1.739);
  $display("[%0t] rate: %0d wire bytes in %0d cycles, %0.1f Gb/s, %0.1f%% of 200 Gb/s", $time,
           bytes, last_cycle - first_cycle + 1, rate, rate / 2.0);
  check(rate >= 180.0, $sformatf("wire rate %0.1f Gb/s reaches 90%% of 200 Gb/s", rate));
  check_counters("rate");
endtask

`include "tb_rate_tests.svh"

`include "tb_fault_tests.svh"

`include "tb_atomic_tests.svh"

`include "tb_review_tests.svh"

`include "tb_credit_tests.svh"

`include "tb_retx_tests.svh"

`include "tb_reopen_tests.svh"

`include "tb_reopen_held_tests.svh"

`include "tb_reopen_dup_tests.svh"
`include "tb_reconfig_tests.svh"

`include "tb_key_tests.svh"
`include "tb_rx_corpus_tests.svh"
`include "tb_remote_key_tests.svh"
`include "tb_down_tx_tests.svh"
`include "tb_reset_port_tests.svh"
`include "tb_ack_hole_tests.svh"
`include "tb_dispatch_tests.svh"
`include "tb_mem_error_tests.svh"
`include "tb_bad_ack_tests.svh"
`include "tb_retx_retired_tests.svh"
`include "tb_retx_hold_tests.svh"
`include "tb_retx_drop_tests.svh"
`include "tb_retx_stress_tests.svh"

task automatic run_test(string name);
  case (name)
    "put_get": test_put_get();
    "random_mix": test_random_mix();
    "fences": test_fences();
    "nops": test_nops();
    "bad_wqe": test_bad_wqe();
    "ring_wrap": test_ring_wrap();
    "cq_full": test_cq_full();
    "backpressure": test_backpressure();
    "peer_down": test_peer_down();
    "reset_node": test_reset_node();
    "random_init": test_random_init();
    "duplicate_answers": test_duplicate_answers();
    "session_epoch": test_session_epoch();
    "reenable_during_write": test_reenable_during_write();
    "down_during_landing": test_down_during_landing();
    "get_flood": test_get_flood();
    "mtu_edges": test_mtu_edges();
    "fence_per_episode": test_fence_per_episode();
    "ring_in_flight": test_ring_in_flight();
    "fence_landing_read": test_fence_landing_read();
    "rate": test_rate();
    "rate_steady": test_rate_steady();
    "latency": test_latency();
    "fence_two_peers": test_fence_two_peers();
    "psn_span": test_psn_span();
    "fence_resp_buffer": test_fence_resp_buffer();
    "old_session_tx": test_old_session_tx();
    "dup_get_credit": test_dup_get_credit();
    "late_dup_put": test_late_dup_put();
    "dup_back_to_back": test_dup_back_to_back();
    "late_dup_wrap": test_late_dup_wrap();
    "ack_priority": test_ack_priority();
    "fault_dup": test_fault_dup();
    "fault_reorder": test_fault_reorder();
    "fault_delay": test_fault_delay();
    "fault_mix": test_fault_mix();
    "fault_drop": test_fault_drop();
    "atomic_basic": test_atomic_basic();
    "atomic_contend": test_atomic_contend();
    "atomic_window": test_atomic_window();
    "atomic_dup": test_atomic_dup();
    "atomic_mix": test_atomic_mix();
    "atomic_pass_lock": test_atomic_pass_lock();
    "atomic_lock_mix": test_atomic_lock_mix();
    "retx_timeout": test_retx_timeout();
    "retx_fast": test_retx_fast();
    "retx_bad_ack": test_retx_bad_ack();
    "retx_wrap_ack": test_retx_wrap_ack();
    "retx_head_full": test_retx_head_full();
    "retx_head_credit": test_retx_head_credit();
    "retx_atomic_ack": test_retx_atomic_ack();
    "retx_fence_pred": test_retx_fence_pred();
    "retx_fence_full": test_retx_fence_full();
    "retx_limit": test_retx_limit();
    "retx_wrap_psn": test_retx_wrap_psn();
    "rate_loss": test_rate_loss();
    "bad_lkey": test_bad_lkey();
    "remote_key": test_remote_key();
    "ooo_complete": test_ooo_complete();
    "down_tx_queued": test_down_tx_queued();
    "ack_hole": test_ack_hole();
    "reconfig_mix": test_reconfig_mix();
    "mem_errors": test_mem_errors();
    default: begin
      bit found;
      run_review_test(name, found);
      if (!found) run_credit_test(name, found);
      if (!found) run_reopen_test(name, found);
      if (!found) run_reopen_held_test(name, found);
      if (!found) run_reopen_dup_test(name, found);
      if (!found) run_rx_corpus_test(name, found);
      if (!found) run_reset_port_test(name, found);
      if (!found) run_dispatch_test(name, found);
      if (!found) run_bad_ack_test(name, found);
      if (!found) run_retx_retired_test(name, found);
      if (!found) run_retx_hold_test(name, found);
      if (!found) run_retx_drop_test(name, found);
      if (!found) run_retx_stress_test(name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
endtask
