// Receive window unit test
module tb_rx_window;

  localparam int NUM_PEERS = 32;
  localparam int WIN = 256;
  localparam int PSN_MOD = 1 << 24;
  localparam int WATCHDOG = 200000;

  localparam bit [1:0] ACCEPT = 2'd0;
  localparam bit [1:0] EXECUTING = 2'd1;
  localparam bit [1:0] DUPLICATE = 2'd2;
  localparam bit [1:0] OUT_OF_WINDOW = 2'd3;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic peer_open_valid = 1'b0;
  logic [7:0] peer_open_index = '0;
  logic s_cls_valid = 1'b0;
  logic s_cls_ready;
  logic [7:0] s_cls_src = '0;
  logic [23:0] s_cls_psn = '0;
  logic s_cls_key_fail = 1'b0;
  logic [6:0] s_cls_key_index = '0;
  logic cls_rvalid;
  logic [1:0] cls_result;
  logic cmp_valid = 1'b0;
  logic [7:0] cmp_src = '0;
  logic [23:0] cmp_psn = '0;
  logic [7:0] ack_rd_peer = '0;
  logic [23:0] ack_rd_psn;
  logic [63:0] ack_rd_sack;
  logic [NUM_PEERS-1:0] src_busy;
  logic s_ackreq_valid = 1'b0;
  logic [7:0] s_ackreq_peer = '0;
  logic m_ackreq_valid;
  logic [7:0] m_ackreq_peer;

  mr_rx_window #(
      .NUM_PEERS(NUM_PEERS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .s_ackreq_valid(s_ackreq_valid),
      .s_ackreq_peer(s_ackreq_peer),
      .m_ackreq_valid(m_ackreq_valid),
      .m_ackreq_peer(m_ackreq_peer),
      .peer_open_index(peer_open_index),
      .s_cls_valid(s_cls_valid),
      .s_cls_ready(s_cls_ready),
      .s_cls_src(s_cls_src),
      .s_cls_psn(s_cls_psn),
      .s_cls_key_fail(s_cls_key_fail),
      .s_cls_key_index(s_cls_key_index),
      .cls_rvalid(cls_rvalid),
      .cls_result(cls_result),
      .cmp_valid(cmp_valid),
      .cmp_src(cmp_src),
      .cmp_psn(cmp_psn),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .ack_rd_sack(ack_rd_sack),
      .src_busy(src_busy)
  );

  always #1 clk = ~clk;

  // Reference model of the window
  int unsigned m_ack[NUM_PEERS];
  bit m_rcv[NUM_PEERS][WIN];
  bit m_cpl[NUM_PEERS][WIN];
  bit m_owed[NUM_PEERS];
  int extra[256];

  int checks = 0;
  int errors = 0;
  int cycles = 0;
  bit [1:0] expect_q[$];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycles);
  end

  // A new frame refused by a key check is classified as new and left unmarked
  function automatic bit [1:0] model_classify(int src, int unsigned psn, bit key_fail = 1'b0);
    int unsigned d = (psn - m_ack[src]) % PSN_MOD;
    int unsigned back = (m_ack[src] - psn) % PSN_MOD;
    int idx = psn % WIN;
    if (d < WIN && m_cpl[src][idx]) return DUPLICATE;
    if (d < WIN && m_rcv[src][idx]) return EXECUTING;
    if (d < WIN) begin
      if (!key_fail) m_rcv[src][idx] = 1'b1;
      note_left_out(src);
      return ACCEPT;
    end
    if (back >= 1 && back <= WIN) return DUPLICATE;
    return OUT_OF_WINDOW;
  endfunction

  // An advance may raise one ACK request of its own when the source's state left a completed
  // PSN out of the SACK bits since its last advance
  function automatic void model_complete(int src, int unsigned psn);
    m_cpl[src][psn%WIN] = 1'b1;
    if (m_cpl[src][m_ack[src]%WIN] && m_owed[src]) begin
      extra[src]++;
      m_owed[src] = 1'b0;
    end
    while (m_cpl[src][m_ack[src]%WIN]) begin
      m_rcv[src][m_ack[src]%WIN] = 1'b0;
      m_cpl[src][m_ack[src]%WIN] = 1'b0;
      m_ack[src] = (m_ack[src] + 1) % PSN_MOD;
    end
    note_left_out(src);
  endfunction

  function automatic void model_open(int src);
    m_owed[src] = 1'b0;
    m_ack[src] = 0;
    for (int i = 0; i < WIN; i++) begin
      m_rcv[src][i] = 1'b0;
      m_cpl[src][i] = 1'b0;
    end
  endfunction

  // Completed bits above the ACK PSN, up to the first received, uncompleted
  // PSN, and none while the frame at the ACK PSN is received
  function automatic bit [63:0] model_sack(int src);
    bit [63:0] sack = '0;
    int unsigned a = m_ack[src];
    int idx;
    if (m_rcv[src][a%WIN]) return sack;
    for (int i = 0; i < 64; i++) begin
      idx = (a + 1 + i) % WIN;
      if (m_rcv[src][idx] && !m_cpl[src][idx]) return sack;
      sack[i] = m_cpl[src][idx];
    end
    return sack;
  endfunction

  // Note a completed PSN that the SACK bits leave out, past them or behind a received frame
  function automatic void note_left_out(int src);
    bit [63:0] sack = model_sack(src);
    for (int i = 1; i < WIN; i++) begin
      if (m_cpl[src][(m_ack[src]+i)%WIN] && (i > 64 || !sack[i-1])) m_owed[src] = 1'b1;
    end
  endfunction

  function automatic bit model_busy(int src);
    for (int i = 0; i < WIN; i++) if (m_rcv[src][i] && !m_cpl[src][i]) return 1'b1;
    return 1'b0;
  endfunction

  // Compare results in request order
  always @(posedge clk) begin
    if (!rst && cls_rvalid) begin
      if (expect_q.size() == 0) begin
        $error("unexpected classification result %0d", cls_result);
        errors++;
      end else begin
        bit [1:0] want;
        want = expect_q.pop_front();
        checks++;
        if (cls_result !== want) begin
          $error("classification %0d, expected %0d", cls_result, want);
          errors++;
        end
      end
    end
  end

  // Count ACK requests taken and released, by peer, and the releases seen by the cycle after
  // the last request was taken, which cannot stand for that request
  int requested[256];
  int released [256];
  int mark     [256];

  always @(posedge clk) begin
    if (!rst && m_ackreq_valid) released[m_ackreq_peer]++;
  end

  task automatic ack_request(int src);
    @(negedge clk);
    s_ackreq_valid = 1'b1;
    s_ackreq_peer  = src[7:0];
    requested[src]++;
    @(negedge clk);
    s_ackreq_valid = 1'b0;
    mark_request(src);
  endtask

  // Call at the negedge after the cycle that took a request
  task automatic mark_request(int src);
    @(negedge clk);
    mark[src] = released[src];
  endtask

  // Wait for a release after the last request of a peer, or after the last mark, and check the
  // ACK state that TX reads in the release cycle against the model
  task automatic expect_release(int src);
    bit [63:0] want_sack;
    int unsigned a;
    int waited = 0;
    a = m_ack[src];
    want_sack = model_sack(src);
    @(negedge clk);
    ack_rd_peer = src[7:0];
    do begin
      @(negedge clk);
      waited++;
    end while (released[src] <= mark[src] && waited < 200);
    checks++;
    if (released[src] <= mark[src]) begin
      $error("src %0d: no ACK request released within %0d cycles", src, waited);
      errors++;
    end else if (ack_rd_psn !== a[23:0] || ack_rd_sack !== want_sack) begin
      $error("src %0d ACK request released with ack %06h sack %016h, expected %06h %016h", src,
             ack_rd_psn, ack_rd_sack, a[23:0], want_sack);
      errors++;
    end
  endtask

  task automatic open_peer(int src);
    @(negedge clk);
    peer_open_valid = 1'b1;
    peer_open_index = src[7:0];
    model_open(src);
    @(negedge clk);
    peer_open_valid = 1'b0;
  endtask

  // Back-to-back classification requests, each refused by a key check when
  // its bit of the fail list is set
  task automatic classify_burst(int src[$], int unsigned psn[$], bit fail[$] = '{});
    for (int i = 0; i < src.size(); i++) begin
      bit key_fail = (i < fail.size()) ? fail[i] : 1'b0;
      @(negedge clk);
      s_cls_valid = 1'b1;
      s_cls_src   = src[i][7:0];
      s_cls_psn   = psn[i][23:0];
      s_cls_key_fail = key_fail;
      s_cls_key_index = 7'($urandom_range(0, 63));
      expect_q.push_back(model_classify(src[i], psn[i], key_fail));
    end
    @(negedge clk);
    s_cls_valid = 1'b0;
    s_cls_key_fail = 1'b0;
    repeat (4) @(negedge clk);
    if (expect_q.size() != 0) begin
      $error("%0d classification results missing", expect_q.size());
      errors++;
      expect_q.delete();
    end
  endtask

  task automatic classify_one(int src, int unsigned psn, bit [1:0] want, bit key_fail = 1'b0);
    int s[$];
    int unsigned p[$];
    bit f[$];
    bit [1:0] got;
    s.push_back(src);
    p.push_back(psn);
    f.push_back(key_fail);
    got = model_classify_peek(src, psn);
    checks++;
    if (got !== want) begin
      $error("model gives %0d for src %0d psn %06h, spec table gives %0d", got, src, psn, want);
      errors++;
    end
    classify_burst(s, p, f);
  endtask

  function automatic bit [1:0] model_classify_peek(int src, int unsigned psn);
    int unsigned d = (psn - m_ack[src]) % PSN_MOD;
    int unsigned back = (m_ack[src] - psn) % PSN_MOD;
    int idx = psn % WIN;
    if (d < WIN && m_cpl[src][idx]) return DUPLICATE;
    if (d < WIN && m_rcv[src][idx]) return EXECUTING;
    if (d < WIN) return ACCEPT;
    if (back >= 1 && back <= WIN) return DUPLICATE;
    return OUT_OF_WINDOW;
  endfunction

  task automatic complete(int src, int unsigned psn, int gap);
    @(negedge clk);
    cmp_valid = 1'b1;
    cmp_src   = src[7:0];
    cmp_psn   = psn[23:0];
    model_complete(src, psn);
    @(negedge clk);
    cmp_valid = 1'b0;
    repeat (gap) @(negedge clk);
  endtask

  // Wait for the advance and the report to catch up, then compare ACK state
  task automatic check_ack(int src);
    bit [63:0] want_sack;
    int unsigned a;
    int tries = 0;
    a = m_ack[src];
    want_sack = model_sack(src);
    do begin
      @(negedge clk);
      ack_rd_peer = src[7:0];
      @(negedge clk);
      tries++;
    end while ((ack_rd_psn !== a[23:0] || ack_rd_sack !== want_sack) && tries < 200);

    // Read again once a refresh in flight has landed, so that a late write of
    // older state is seen
    repeat (8) @(negedge clk);
    checks++;
    if (ack_rd_psn !== a[23:0] || ack_rd_sack !== want_sack) begin
      $error("src %0d ack %06h sack %016h, expected %06h %016h", src, ack_rd_psn, ack_rd_sack,
             a[23:0], want_sack);
      errors++;
    end
    checks++;
    if (src_busy[src] !== model_busy(src)) begin
      $error("src %0d busy %0b, expected %0b", src, src_busy[src], model_busy(src));
      errors++;
    end
  endtask

  // Compare the SACK bitmap with a value worked out by hand as well as with the
  // model, so that the model's rule is checked too
  task automatic check_sack(int src, bit [63:0] want);
    checks++;
    if (model_sack(src) !== want) begin
      $error("src %0d: model SACK %016h, expected %016h", src, model_sack(src), want);
      errors++;
    end
    check_ack(src);
  endtask

  initial begin
    int s[$];
    int unsigned p[$];
    int unsigned pending[$];
    int src;
    int unsigned psn;

    repeat (4) @(negedge clk);
    rst = 1'b0;
    for (int i = 0; i < NUM_PEERS; i++) model_open(i);
    for (int i = 0; i < NUM_PEERS; i++) open_peer(i);

    $display("window: directed classification");
    classify_one(3, 0, ACCEPT);
    classify_one(3, 0, EXECUTING);
    classify_one(3, 255, ACCEPT);
    classify_one(3, 256, OUT_OF_WINDOW);
    classify_one(3, 24'hFFFFFF, DUPLICATE);
    classify_one(3, 24'hFFFF00, DUPLICATE);
    classify_one(3, 24'hFFFEFF, OUT_OF_WINDOW);
    classify_one(3, 24'h800000, OUT_OF_WINDOW);

    $display("window: back-to-back requests of one source");
    s.delete();
    p.delete();
    for (int i = 1; i < 12; i++) begin
      s.push_back(5);
      p.push_back(i / 2);
    end
    s.push_back(6);
    p.push_back(0);
    s.push_back(5);
    p.push_back(5);
    classify_burst(s, p);

    $display("window: completion out of order");
    complete(5, 3, 0);
    complete(5, 1, 2);
    check_ack(5);
    complete(5, 0, 0);
    check_ack(5);
    complete(5, 2, 1);
    complete(5, 5, 0);
    check_ack(5);
    complete(5, 4, 0);
    check_ack(5);
    classify_one(5, 2, DUPLICATE);
    classify_one(5, 6, ACCEPT);
    check_ack(5);

    $display("window: runs longer than one advance step");
    s.delete();
    p.delete();
    for (int i = 0; i < 40; i++) begin
      s.push_back(9);
      p.push_back(i);
    end
    classify_burst(s, p);
    for (int i = 39; i >= 1; i--) complete(9, i, 0);
    check_ack(9);
    complete(9, 0, 0);
    check_ack(9);
    classify_one(9, 40 + 255, ACCEPT);
    classify_one(9, 40 + 256, OUT_OF_WINDOW);
    classify_one(9, 0, DUPLICATE);

    $display("window: peer open clears the source");
    open_peer(5);
    check_ack(5);
    classify_one(5, 2, ACCEPT);
    classify_one(5, 24'hFFFFFE, DUPLICATE);

    $display("window: peer open while its report is refreshed");
    // Open the source at each cycle of the advance and refresh that follow a
    // completion, so that a refresh in flight must be dropped
    for (int delay = 0; delay < 10; delay++) begin
      s.delete();
      p.delete();
      for (int i = 0; i < 4; i++) begin
        s.push_back(29);
        p.push_back(i);
      end
      classify_burst(s, p);
      complete(29, 0, 0);
      complete(29, 2, 0);
      complete(29, 1, delay);
      open_peer(29);
      check_ack(29);
    end

    $display("window: window across the PSN wrap");
    // Preload the ACK PSN, because walking 2**24 PSNs is too long for a unit test
    @(negedge clk);
    $assertoff(0, dut.u_mr_rx_window_chk.g_src[7].a_ack_moves);
    dut.ack_psn_reg[7*24+:24] = 24'hFFFFF0;
    m_ack[7] = 24'hFFFFF0;
    @(negedge clk);
    @(negedge clk);
    $asserton(0, dut.u_mr_rx_window_chk.g_src[7].a_ack_moves);
    s.delete();
    p.delete();
    for (int i = 0; i < 32; i++) begin
      s.push_back(7);
      p.push_back((24'hFFFFF0 + i) % PSN_MOD);
    end
    classify_burst(s, p);
    for (int i = 0; i < 32; i++) complete(7, (24'hFFFFF0 + i) % PSN_MOD, 0);
    check_ack(7);
    classify_one(7, 24'hFFFFF5, DUPLICATE);
    classify_one(7, 16 + 255, ACCEPT);
    classify_one(7, 16 + 256, OUT_OF_WINDOW);
    classify_one(7, 24'hFFFF10, DUPLICATE);
    classify_one(7, 24'hFFFF0F, OUT_OF_WINDOW);

    $display("window: random bursts");
    for (int round = 0; round < 40; round++) begin
      bit f[$];
      s.delete();
      p.delete();
      for (int i = 0; i < 24; i++) begin
        f.push_back($urandom_range(0, 4) == 0);
        src = 10 + $urandom_range(0, 3);
        psn = (m_ack[src] + PSN_MOD - 300 + $urandom_range(0, 600)) % PSN_MOD;
        if ($urandom_range(0, 3) == 0 && p.size() > 0) begin
          src = s[p.size()-1];
          psn = p[p.size()-1];
        end
        s.push_back(src);
        p.push_back(psn);
      end
      classify_burst(s, p, f);
      pending.delete();
      for (int q = 10; q < 14; q++) begin
        for (int i = 0; i < WIN; i++) begin
          if (m_rcv[q][i] && !m_cpl[q][i] && $urandom_range(0, 2) != 0)
            pending.push_back(q * WIN + i);
        end
      end
      pending.shuffle();
      foreach (pending[i]) begin
        src = pending[i] / WIN;
        psn = m_ack[src] + ((pending[i] % WIN) - m_ack[src] % WIN + WIN) % WIN;
        complete(src, psn % PSN_MOD, $urandom_range(0, 1));
      end
      for (int q = 10; q < 14; q++) check_ack(q);
      if (round % 10 == 9) $display("window: %0d random rounds, %0d checks", round + 1, checks);
    end

    $display("window: frames refused by a key check");
    classify_one(29, 0, ACCEPT, 1'b1);
    check_ack(29);
    classify_one(29, 0, ACCEPT, 1'b1);
    classify_one(29, 1, ACCEPT);
    classify_one(29, 0, ACCEPT);
    classify_one(29, 0, EXECUTING, 1'b1);
    complete(29, 0, 0);
    classify_one(29, 2, ACCEPT, 1'b1);
    complete(29, 1, 0);
    classify_one(29, 3, ACCEPT);
    complete(29, 3, 0);
    check_ack(29);
    classify_one(29, 0, DUPLICATE, 1'b1);
    classify_one(29, 2, ACCEPT, 1'b1);
    classify_one(29, 300, OUT_OF_WINDOW, 1'b1);
    check_ack(29);
    classify_one(29, 2, ACCEPT);
    complete(29, 2, 0);
    check_ack(29);
    checks++;
    if (m_ack[29] != 4) begin
      $error("model ACK PSN of src 29 is %0d, expected 4", m_ack[29]);
      errors++;
    end

    $display("window: SACK bits stop at the oldest frame still executing");
    // Frames complete while the frame at the ACK PSN executes, so no bit may be set
    s.delete();
    p.delete();
    for (int i = 0; i < 10; i++) begin
      s.push_back(15);
      p.push_back(i);
    end
    classify_burst(s, p);
    complete(15, 1, 0);
    complete(15, 2, 0);
    complete(15, 5, 0);
    check_sack(15, 64'h0);
    ack_request(15);
    expect_release(15);
    complete(15, 0, 0);
    complete(15, 3, 0);
    complete(15, 4, 0);
    complete(15, 7, 0);
    complete(15, 8, 0);
    complete(15, 9, 0);
    check_sack(15, 64'h0);
    complete(15, 6, 0);
    check_sack(15, 64'h0);

    $display("window: SACK holes are frames not received");
    // PSN 10 is lost, 11 and 12 complete, 13 executes and 14 completes
    s.delete();
    p.delete();
    for (int i = 11; i < 16; i++) begin
      s.push_back(15);
      p.push_back(i);
    end
    classify_burst(s, p);
    complete(15, 11, 0);
    complete(15, 12, 1);
    complete(15, 14, 0);
    check_sack(15, 64'h3);
    ack_request(15);
    expect_release(15);
    // The lost frame arrives and blocks every bit while it executes
    classify_one(15, 10, ACCEPT);
    check_sack(15, 64'h0);
    complete(15, 10, 0);
    check_sack(15, 64'h0);
    // PSN 16 is lost, 17 completes and 18 executes
    s.delete();
    p.delete();
    s.push_back(15);
    p.push_back(17);
    s.push_back(15);
    p.push_back(18);
    classify_burst(s, p);
    complete(15, 13, 0);
    complete(15, 17, 0);
    check_sack(15, 64'h0);
    complete(15, 15, 0);
    check_sack(15, 64'h1);
    classify_one(15, 16, ACCEPT);
    check_sack(15, 64'h0);
    complete(15, 18, 0);
    check_sack(15, 64'h0);
    complete(15, 16, 0);
    check_sack(15, 64'h0);

    $display("window: ACK requests wait for the ACK state");
    ack_request(20);
    expect_release(20);
    s.delete();
    p.delete();
    for (int i = 0; i < 40; i++) begin
      s.push_back(21);
      p.push_back(i);
    end
    classify_burst(s, p);
    for (int i = 39; i >= 1; i--) complete(21, i, 0);
    check_ack(21);
    // Request in the cycle of the completion that starts a 40-frame advance
    @(negedge clk);
    cmp_valid = 1'b1;
    cmp_src   = 8'd21;
    cmp_psn   = 24'd0;
    model_complete(21, 0);
    s_ackreq_valid = 1'b1;
    s_ackreq_peer  = 8'd21;
    requested[21]++;
    @(negedge clk);
    cmp_valid = 1'b0;
    s_ackreq_valid = 1'b0;
    mark_request(21);
    expect_release(21);

    $display("window: ACK requests after an advance of less than one step");
    // Request at each cycle after a completion that moves the ACK PSN by
    // three, so that some requests meet the refresh of that advance
    for (int delay = 0; delay < 10; delay++) begin
      s.delete();
      p.delete();
      for (int i = 0; i < 3; i++) begin
        s.push_back(30);
        p.push_back(3 * delay + i);
      end
      classify_burst(s, p);
      complete(30, 3 * delay + 1, 0);
      complete(30, 3 * delay + 2, 0);
      check_ack(30);
      @(negedge clk);
      cmp_valid = 1'b1;
      cmp_src   = 8'd30;
      cmp_psn   = 24'(3 * delay);
      model_complete(30, 3 * delay);
      @(negedge clk);
      cmp_valid = 1'b0;
      repeat (delay) @(negedge clk);
      s_ackreq_valid = 1'b1;
      s_ackreq_peer  = 8'd30;
      requested[30]++;
      @(negedge clk);
      s_ackreq_valid = 1'b0;
      mark_request(30);
      expect_release(30);
    end

    $display("window: ACK requests of several peers and repeated requests");
    for (int q = 22; q < 26; q++) ack_request(q);
    for (int q = 22; q < 26; q++) expect_release(q);
    classify_one(21, 40, ACCEPT);
    complete(21, 40, 0);
    repeat (20) @(negedge clk);
    src = released[21];
    ack_request(21);
    ack_request(21);
    repeat (20) @(negedge clk);
    checks++;
    if (released[21] - src < 1 || released[21] - src > 2) begin
      $error("src 21: %0d ACK requests released after 2 requests", released[21] - src);
      errors++;
    end
    classify_one(21, 41, ACCEPT);
    complete(21, 41, 0);
    check_ack(21);

    $display("window: an advance over PSNs that a released ACK left out");
    // PSN 0 is lost and 1 to 100 complete, so 65 to 100 lie past the SACK bits. The advance
    // when 0 completes without a request of its own must raise one.
    s.delete();
    p.delete();
    for (int i = 1; i <= 100; i++) begin
      s.push_back(17);
      p.push_back(i);
    end
    classify_burst(s, p);
    for (int i = 1; i <= 100; i++) complete(17, i, 0);
    check_sack(17, 64'hFFFF_FFFF_FFFF_FFFF);
    ack_request(17);
    expect_release(17);
    classify_one(17, 0, ACCEPT);
    check_sack(17, 64'h0);
    mark[17] = released[17];
    complete(17, 0, 0);
    expect_release(17);
    checks++;
    if (m_ack[17] != 101 || released[17] != 2 || extra[17] != 1) begin
      $error("src 17: ACK PSN %0d, %0d releases, %0d raised by advances, expected 101, 2, 1",
             m_ack[17], released[17], extra[17]);
      errors++;
    end

    // Frames that complete in order leave nothing out, so their advances raise no request
    s.delete();
    p.delete();
    for (int i = 0; i < 12; i++) begin
      s.push_back(18);
      p.push_back(i);
    end
    classify_burst(s, p);
    for (int i = 0; i < 12; i++) complete(18, i, i % 3);
    check_ack(18);
    repeat (20) @(negedge clk);
    checks++;
    if (released[18] != 0 || extra[18] != 0) begin
      $error("src 18: %0d ACK requests released for frames completed in order", released[18]);
      errors++;
    end

    $display("window: ACK requests released while peers open");
    // Release a request in cycles where another peer opens
    @(negedge clk);
    peer_open_valid = 1'b1;
    peer_open_index = 8'd27;
    model_open(27);
    s_ackreq_valid = 1'b1;
    s_ackreq_peer  = 8'd26;
    requested[26]++;
    @(negedge clk);
    s_ackreq_valid = 1'b0;
    mark_request(26);
    repeat (2) @(negedge clk);
    peer_open_valid = 1'b0;
    expect_release(26);

    // Drop a request whose own peer opens in its release cycle
    @(negedge clk);
    s_ackreq_valid = 1'b1;
    s_ackreq_peer  = 8'd28;
    requested[28]++;
    @(negedge clk);
    s_ackreq_valid  = 1'b0;
    peer_open_valid = 1'b1;
    peer_open_index = 8'd28;
    model_open(28);
    @(negedge clk);
    peer_open_valid = 1'b0;
    repeat (10) @(negedge clk);
    checks++;
    if (released[28] != 0) begin
      $error("src 28: ACK request released in the cycle its peer opened");
      errors++;
    end

    $display("window: ACK requests of sources out of range");
    ack_request(NUM_PEERS);
    ack_request(255);
    repeat (20) @(negedge clk);
    for (int q = 0; q < 256; q++) begin
      checks++;
      if (released[q] > requested[q] + extra[q] || (q >= NUM_PEERS && released[q] != 0)) begin
        $error("src %0d: %0d ACK requests released, %0d requested and %0d raised by advances", q,
               released[q], requested[q], extra[q]);
        errors++;
      end
    end

    repeat (10) @(negedge clk);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
