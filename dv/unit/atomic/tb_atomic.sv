// Atomic unit testbench

module tb_atomic;

  localparam int DATA_W = 512;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int WORDS = DATA_W / 64;
  localparam int SOURCES = 4;
  localparam int TAGS = 32;
  localparam int GATE = 32;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic                s_atom_valid;
  logic                s_atom_ready;
  logic [         4:0] s_atom_tag;
  logic [         7:0] s_atom_src;
  logic                s_atom_cas;
  logic [        15:0] s_atom_aseq;
  logic [        63:0] s_atom_raddr;
  logic [        63:0] s_atom_operand_a;
  logic [        63:0] s_atom_operand_b;
  logic [        31:0] frame_busy;
  logic                m_rd_arvalid;
  logic                m_rd_arready;
  logic [        63:0] m_rd_araddr;
  logic [         7:0] m_rd_arlen;
  logic [         7:0] m_rd_arid;
  logic                m_rd_rvalid;
  logic                m_rd_rready;
  logic [  DATA_W-1:0] m_rd_rdata;
  logic [         7:0] m_rd_rid;
  logic                m_rd_rlast;
  logic [         1:0] m_rd_rresp;
  logic                m_wr_awvalid;
  logic                m_wr_awready;
  logic [        63:0] m_wr_awaddr;
  logic [         7:0] m_wr_awlen;
  logic [         7:0] m_wr_awid;
  logic                m_wr_wvalid;
  logic                m_wr_wready;
  logic [  DATA_W-1:0] m_wr_wdata;
  logic [DATA_W/8-1:0] m_wr_wstrb;
  logic                m_wr_wlast;
  logic                m_wr_bvalid;
  logic                m_wr_bready;
  logic [         7:0] m_wr_bid;
  logic [         1:0] m_wr_bresp;
  logic                cache_rd_en;
  logic [         4:0] cache_rd_peer;
  logic [         4:0] cache_rd_index;
  logic [        15:0] cache_rd_aseq;
  logic [        63:0] cache_rd_value;
  logic                atomic_idle;

  mr_atomic #(
      .DATA_W(DATA_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_atom_valid(s_atom_valid),
      .s_atom_ready(s_atom_ready),
      .s_atom_tag(s_atom_tag),
      .s_atom_src(s_atom_src),
      .s_atom_cas(s_atom_cas),
      .s_atom_aseq(s_atom_aseq),
      .s_atom_raddr(s_atom_raddr),
      .s_atom_operand_a(s_atom_operand_a),
      .s_atom_operand_b(s_atom_operand_b),
      .frame_busy(frame_busy),
      .m_rd_arvalid(m_rd_arvalid),
      .m_rd_arready(m_rd_arready),
      .m_rd_araddr(m_rd_araddr),
      .m_rd_arlen(m_rd_arlen),
      .m_rd_arid(m_rd_arid),
      .m_rd_rvalid(m_rd_rvalid),
      .m_rd_rready(m_rd_rready),
      .m_rd_rdata(m_rd_rdata),
      .m_rd_rid(m_rd_rid),
      .m_rd_rlast(m_rd_rlast),
      .m_rd_rresp(m_rd_rresp),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr(m_wr_awaddr),
      .m_wr_awlen(m_wr_awlen),
      .m_wr_awid(m_wr_awid),
      .m_wr_wvalid(m_wr_wvalid),
      .m_wr_wready(m_wr_wready),
      .m_wr_wdata(m_wr_wdata),
      .m_wr_wstrb(m_wr_wstrb),
      .m_wr_wlast(m_wr_wlast),
      .m_wr_bvalid(m_wr_bvalid),
      .m_wr_bready(m_wr_bready),
      .m_wr_bid(m_wr_bid),
      .m_wr_bresp(m_wr_bresp),
      .cache_rd_en(cache_rd_en),
      .cache_rd_peer(cache_rd_peer),
      .cache_rd_index(cache_rd_index),
      .cache_rd_aseq(cache_rd_aseq),
      .cache_rd_value(cache_rd_value),
      .atomic_idle(atomic_idle)
  );

  // ------------------------------------------------------------------
  // Reference: atomics and their results
  // ------------------------------------------------------------------
  class Atomic;
    int src;
    int aseq_full;
    bit [15:0] aseq;
    bit cas;
    bit [63:0] raddr;
    bit [63:0] operand_a;
    bit [63:0] operand_b;
    bit [63:0] result;
    bit seen;
  endclass

  class Frame;
    int tag;
    bit closed;
    Atomic atoms[$];
  endclass

  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  bit stress = 1'b1;
  int r_latency_max = 40;
  int b_latency_max = 40;

  bit [63:0] mem[longint];
  bit [63:0] initial_value[longint];
  Atomic by_word[longint][$];
  Frame open_frames[TAGS];
  bit tag_used[TAGS];
  int next_aseq[SOURCES];
  int outstanding[SOURCES];
  int executed = 0;
  int cache_checked = 0;
  int max_reads_open = 0;
  longint words[$];

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  function automatic bit [63:0] read_word(longint addr);
    if (!mem.exists(addr)) begin
      mem[addr] = {$urandom, $urandom};
      initial_value[addr] = mem[addr];
    end
    return mem[addr];
  endfunction

  // ------------------------------------------------------------------
  // Memory model: reads and writes of whole beats, B with random delay
  // ------------------------------------------------------------------
  typedef struct {
    int id;
    longint addr;
    longint ready_at;
  } pend_t;

  pend_t r_pending[$];
  pend_t aw_q[$];
  pend_t b_pending[$];
  int aw_count = 0;
  bit hold_on = 1'b0;
  longint hold_beat = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      r_pending.delete();
      aw_q.delete();
      aw_count = 0;
      m_wr_wready <= 1'b0;
      b_pending.delete();
      m_rd_rvalid <= 1'b0;
      m_wr_bvalid <= 1'b0;
    end else begin
      // Accept reads
      if (m_rd_arvalid && m_rd_arready) begin
        pend_t p;
        check(m_rd_arlen == 8'd0 && m_rd_araddr[5:0] == 6'd0, "one aligned beat a read");
        p.id = int'(m_rd_arid);
        p.addr = longint'(m_rd_araddr);
        p.ready_at = cycle + $urandom_range(1, r_latency_max);
        r_pending.push_back(p);
        if (r_pending.size() > max_reads_open) max_reads_open = r_pending.size();
      end

      // Return read data in any order once due
      m_rd_rvalid <= 1'b0;
      if (r_pending.size() != 0 && (!stress || $urandom_range(0, 3) != 0)) begin
        automatic int pick = $urandom_range(0, r_pending.size() - 1);
        if (r_pending[pick].ready_at <= cycle &&
            !(hold_on && r_pending[pick].addr == hold_beat)) begin
          automatic logic [DATA_W-1:0] beat;
          for (int w = 0; w < WORDS; w++) beat[w*64+:64] = read_word(r_pending[pick].addr + 8 * w);
          m_rd_rvalid <= 1'b1;
          m_rd_rdata  <= beat;
          m_rd_rid    <= 8'(r_pending[pick].id);
          m_rd_rlast  <= 1'b1;
          m_rd_rresp  <= 2'b00;
          r_pending.delete(pick);
        end
      end

      // Apply writes at the W beat, answer B later
      if (m_wr_awvalid && m_wr_awready) begin
        pend_t p;
        check(m_wr_awlen == 8'd0 && m_wr_awaddr[5:0] == 6'd0, "one aligned beat a write");
        p.id   = int'(m_wr_awid);
        p.addr = longint'(m_wr_awaddr);
        aw_q.push_back(p);
        aw_count++;
      end
      if (m_wr_wvalid && m_wr_wready) begin
        if (aw_q.size() == 0) begin
          check(1'b0, "W beat with its AW accepted");
        end else begin
          automatic pend_t p = aw_q.pop_front();
          automatic int words_written = 0;
          aw_count--;
          check(m_wr_wlast, "WLAST on the only beat");
          for (int w = 0; w < WORDS; w++) begin
            if (m_wr_wstrb[w*8+:8] == 8'hFF) begin
              void'(read_word(p.addr + 8 * w));
              mem[p.addr+8*w] = m_wr_wdata[w*64+:64];
              words_written++;
            end else begin
              check(m_wr_wstrb[w*8+:8] == 8'h00, "strobe covers whole words");
            end
          end
          check(words_written == 1, "one word a write");
          p.ready_at = cycle + $urandom_range(1, b_latency_max);
          b_pending.push_back(p);
        end
      end
      // W beats follow their AW, as the memory port orders them
      m_wr_wready <= (aw_count > 0) && (!stress || ($urandom_range(0, 3) != 0));

      if (m_wr_bvalid && m_wr_bready) m_wr_bvalid <= 1'b0;
      if ((!m_wr_bvalid || m_wr_bready) && b_pending.size() != 0) begin
        automatic int pick = $urandom_range(0, b_pending.size() - 1);
        if (b_pending[pick].ready_at <= cycle) begin
          m_wr_bvalid <= 1'b1;
          m_wr_bid <= 8'(b_pending[pick].id);
          m_wr_bresp <= 2'b00;
          b_pending.delete(pick);
        end
      end
    end
  end

  always @(posedge clk) begin
    m_rd_arready <= !stress || ($urandom_range(0, 3) != 0);
    m_wr_awready <= !stress || ($urandom_range(0, 3) != 0);
  end

  // ------------------------------------------------------------------
  // Lock monitor: the atomics of one lock start one at a time, in arrival
  // order. It tells atomics apart by their beat, so it runs only while every
  // word in use has a beat of its own.
  // ------------------------------------------------------------------
  typedef struct {
    longint raddr;
    bit cas;
    bit [63:0] operand_a;
  } arrival_t;

  bit lock_watch = 1'b0;
  arrival_t lock_q[64][$];
  bit lock_open[64];
  int ctx_lock[256];
  int lock_starts = 0;

  // Lock index as specified: XOR of the 6-bit groups of RADDR[63:3]
  function automatic int lock_of(longint addr);
    bit [5:0] folded = '0;
    for (int b = 3; b < 64; b++) folded[(b-3)%6] ^= addr[b];
    return int'(folded);
  endfunction

  task automatic lock_close(int lock, string how);
    check(lock_open[lock] && lock_q[lock].size() != 0, $sformatf(
          "%s ends an atomic of lock %0d that has started", how, lock));
    lock_open[lock] = 1'b0;
    if (lock_q[lock].size() != 0) void'(lock_q[lock].pop_front());
  endtask

  function automatic bit locks_drained();
    foreach (lock_q[l]) if (lock_q[l].size() != 0 || lock_open[l]) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst || !lock_watch) begin
      foreach (lock_q[l]) lock_q[l].delete();
      foreach (lock_open[l]) lock_open[l] = 1'b0;
    end else begin
      // End an atomic at its B, or at the read of a CAS that writes nothing
      if (m_rd_rvalid && m_rd_rready) begin
        automatic int lock = ctx_lock[m_rd_rid];
        if (lock_q[lock].size() != 0) begin
          automatic arrival_t a = lock_q[lock][0];
          if (a.cas && m_rd_rdata[a.raddr[5:3]*64+:64] != a.operand_a) lock_close(lock, "CAS read");
        end
      end
      if (m_wr_bvalid && m_wr_bready) lock_close(ctx_lock[m_wr_bid], "B response");

      // A read starts the oldest atomic of a lock that no atomic holds
      if (m_rd_arvalid && m_rd_arready) begin
        automatic int found = -1;
        for (int l = 0; l < 64; l++) begin
          if (found < 0 && lock_q[l].size() != 0 && !lock_open[l] &&
              lock_q[l][0].raddr[63:6] == m_rd_araddr[63:6])
            found = l;
        end
        check(found >= 0, $sformatf(
              "read of beat %h starts the oldest atomic of a free lock", m_rd_araddr));
        if (found >= 0) begin
          lock_open[found] = 1'b1;
          ctx_lock[m_rd_arid] = found;
          lock_starts++;
        end
      end

      // Record arrivals in order
      if (s_atom_valid && s_atom_ready) begin
        automatic arrival_t a;
        a.raddr = longint'(s_atom_raddr);
        a.cas = s_atom_cas;
        a.operand_a = s_atom_operand_a;
        lock_q[lock_of(a.raddr)].push_back(a);
      end
    end
  end

  // Atomics started on a beat
  int beat_starts[longint];
  always @(posedge clk) begin
    if (!rst && m_rd_arvalid && m_rd_arready) begin
      if (beat_starts.exists(longint'(m_rd_araddr))) beat_starts[longint'(m_rd_araddr)]++;
      else beat_starts[longint'(m_rd_araddr)] = 1;
    end
  end

  function automatic int starts_on(longint word);
    longint beat = word & ~longint'(BEAT_BYTES - 1);
    return beat_starts.exists(beat) ? beat_starts[beat] : 0;
  endfunction

  // ------------------------------------------------------------------
  // Frame completion: read back every result from the replay cache
  // ------------------------------------------------------------------
  Frame done_q[$];

  always @(posedge clk) begin
    if (!rst) begin
      for (int t = 0; t < TAGS; t++) begin
        if (tag_used[t] && open_frames[t].closed && !frame_busy[t]) begin
          done_q.push_back(open_frames[t]);
          open_frames[t] = null;
          tag_used[t] = 1'b0;
        end
      end
    end
  end

  // One cache read a cycle, data two cycles later
  Atomic cache_q[$];
  Atomic cache_wait;
  Atomic cache_flight;
  Atomic cache_sent;
  Atomic history[SOURCES][32];
  int dup_answers = 0;

  always @(posedge clk) begin
    if (rst) begin
      cache_rd_en <= 1'b0;
      cache_wait   = null;
      cache_flight = null;
      cache_sent   = null;
      cache_q.delete();
    end else begin
      if (cache_wait != null && cache_wait.seen) begin
        // A duplicate is answered with the stored sequence and the same result
        check(cache_rd_aseq == cache_wait.aseq && cache_rd_value == cache_wait.result, $sformatf(
              "duplicate of source %0d sequence %h answered with %h/%h, want %h",
              cache_wait.src,
              cache_wait.aseq,
              cache_rd_aseq,
              cache_rd_value,
              cache_wait.result
              ));
        dup_answers++;
      end else if (cache_wait != null) begin
        check(cache_rd_aseq == cache_wait.aseq, $sformatf(
              "cache entry of source %0d holds sequence %h, want %h",
              cache_wait.src,
              cache_rd_aseq,
              cache_wait.aseq
              ));
        cache_wait.result = cache_rd_value;
        cache_wait.seen   = 1'b1;
        by_word[longint'(cache_wait.raddr)].push_back(cache_wait);
        outstanding[cache_wait.src]--;
        cache_checked++;
        history[cache_wait.src][cache_wait.aseq[4:0]] = cache_wait;
      end
      cache_wait   = cache_flight;
      cache_flight = cache_sent;
      cache_sent   = null;
      while (done_q.size() != 0) begin
        automatic Frame f = done_q.pop_front();
        foreach (f.atoms[i]) cache_q.push_back(f.atoms[i]);
        executed += f.atoms.size();
      end
      cache_rd_en <= 1'b0;
      if (cache_q.size() != 0) begin
        cache_sent = cache_q.pop_front();
        cache_rd_en <= 1'b1;
        cache_rd_peer <= 5'(cache_sent.src);
        cache_rd_index <= cache_sent.aseq[4:0];
      end else if ($urandom_range(0, 2) == 0) begin
        // Read again an entry that no later atomic of its source can have replaced
        automatic int s = $urandom_range(0, SOURCES - 1);
        automatic Atomic h = history[s][$urandom_range(0, 31)];
        if (h != null && next_aseq[s] - h.aseq_full <= GATE) begin
          cache_sent = h;
          cache_rd_en <= 1'b1;
          cache_rd_peer <= 5'(h.src);
          cache_rd_index <= h.aseq[4:0];
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Driver
  // ------------------------------------------------------------------
  bit fadd_only = 1'b0;
  bit others_sent = 1'b0;
  Atomic sent_log[$];

  function automatic Atomic make_atomic(int src, longint word_pick);
    Atomic  a = new();
    longint word = (word_pick >= 0) ? word_pick : words[$urandom_range(0, words.size()-1)];
    a.src = src;
    a.aseq_full = next_aseq[src];
    a.aseq = 16'(next_aseq[src]);
    next_aseq[src]++;
    a.raddr = 64'(word);
    a.cas   = !fadd_only && ($urandom_range(0, 2) == 0);
    if (a.cas) begin
      // Compare with the value now in memory, which often still holds at execution
      a.operand_a = ($urandom_range(0, 3) != 0) ? read_word(word) : {$urandom, $urandom};
      a.operand_b = {$urandom, $urandom};
    end else begin
      a.operand_a = {$urandom, $urandom} | 64'd1;
      a.operand_b = 64'd0;
    end
    return a;
  endfunction

  task automatic send_frame(int atoms, longint word_pick = -1);
    Frame f = new();
    int   tag;
    int   src = $urandom_range(0, SOURCES - 1);
    // Wait for a free tag and for the source to stay under the atomic gate
    forever begin
      tag = $urandom_range(0, TAGS - 1);
      if (!tag_used[tag] && outstanding[src] + atoms <= GATE) break;
      @(posedge clk);
    end
    f.tag = tag;
    tag_used[tag] = 1'b1;
    open_frames[tag] = f;
    for (int i = 0; i < atoms; i++) begin
      automatic Atomic a = make_atomic(src, word_pick);
      f.atoms.push_back(a);
      sent_log.push_back(a);
      outstanding[src]++;
      s_atom_valid <= 1'b1;
      s_atom_tag <= 5'(tag);
      s_atom_src <= 8'(src);
      s_atom_cas <= a.cas;
      s_atom_aseq <= a.aseq;
      s_atom_raddr <= a.raddr;
      s_atom_operand_a <= a.operand_a;
      s_atom_operand_b <= a.operand_b;
      do @(posedge clk); while (!s_atom_ready);
      if (stress && $urandom_range(0, 2) == 0) begin
        s_atom_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    s_atom_valid <= 1'b0;
    // Close the frame once the last push shows in its busy bit
    @(posedge clk);
    f.closed = 1'b1;
  endtask

  task automatic wait_drained();
    int guard = 0;
    while ((cache_checked < executed || done_q.size() != 0 || cache_q.size() != 0 ||
            cache_wait != null || cache_sent != null || !atomic_idle || tag_busy()) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200000, "atomic unit drains");
  endtask

  function automatic bit tag_busy();
    foreach (tag_used[t]) if (tag_used[t]) return 1'b1;
    return 1'b0;
  endfunction

  // Every word: the results chain from its first value to its last
  task automatic check_serialization();
    int words_checked = 0;
    foreach (by_word[w]) begin
      automatic Atomic left[$] = by_word[w];
      automatic bit [63:0] value = initial_value[w];
      automatic bit stuck = 1'b0;
      while (left.size() != 0 && !stuck) begin
        automatic int pick = -1;
        // Take atomics that leave the word unchanged first, then the one that moves it
        foreach (left[i]) begin
          if (pick < 0 && left[i].result == value && left[i].cas && left[i].operand_a != value)
            pick = i;
        end
        if (pick < 0) begin
          foreach (left[i]) if (pick < 0 && left[i].result == value) pick = i;
        end
        if (pick < 0) begin
          stuck = 1'b1;
        end else begin
          automatic Atomic a = left[pick];
          if (a.cas) value = (a.operand_a == value) ? a.operand_b : value;
          else value = value + a.operand_a;
          left.delete(pick);
        end
      end
      check(!stuck, $sformatf(
            "word %h: %0d atomics do not follow from value %h", w, left.size(), value));
      check(mem[w] == value, $sformatf(
            "word %h holds %h, the serialization ends at %h", w, mem[w], value));
      initial_value[w] = mem[w];
      words_checked++;
    end
    $display("  %0d words serialized, %0d atomics", words_checked, executed);
    by_word.delete();
  endtask

  // Wait for the read of an atomic on a word
  task automatic wait_started(longint word, int starts_seen);
    int guard = 0;
    while (starts_on(
        word
    ) == starts_seen && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 5000, $sformatf("atomic on word %h starts", word));
  endtask

  // Wait for a number of atomics to finish with their frames
  task automatic wait_executed(int count);
    int guard = 0;
    while (executed < count && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  // FADDs on one word: each result is the one before plus its operand
  task automatic check_arrival_chain(longint word, int first);
    Atomic prev = null;
    int chained = 0;
    for (int n = first; n < sent_log.size(); n++) begin
      if (longint'(sent_log[n].raddr) == word) begin
        if (prev != null) begin
          check(!prev.cas && sent_log[n].result == prev.result + prev.operand_a, $sformatf(
                "word %h: atomic %0d read %h, the one before it read %h and added %h",
                word,
                n,
                sent_log[n].result,
                prev.result,
                prev.operand_a
                ));
          chained++;
        end
        prev = sent_log[n];
      end
    end
    $display("  %0d atomics on word %h executed in arrival order", chained + 1, word);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // ------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------
  initial begin
    int frames;
    longint base;
    longint start_cycle;
    frames = 300;
    void'($value$plusargs("frames=%d", frames));
    s_atom_valid = 1'b0;
    s_atom_tag = '0;
    s_atom_src = '0;
    s_atom_cas = 1'b0;
    s_atom_aseq = '0;
    s_atom_raddr = '0;
    s_atom_operand_a = '0;
    s_atom_operand_b = '0;
    m_rd_rvalid = 1'b0;
    m_wr_bvalid = 1'b0;
    cache_rd_en = 1'b0;
    foreach (next_aseq[s]) next_aseq[s] = $urandom_range(0, 65535);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    // Few words: two in one beat, one in another beat and one of the same hash
    base  = 64'h0000_0040_0000_0000 + 64'($urandom_range(0, 1023)) * 64;
    words = '{base, base + 8, base + 64'h1000, base ^ 64'h208};
    $display("phase 1: %0d frames of atomics on %0d words from %0d sources", frames, words.size(),
             SOURCES);
    for (int n = 0; n < frames; n++) begin
      send_frame($urandom_range(1, 4));
      if (n % 50 == 49) $display("  sent %0d frames, %0d atomics checked", n + 1, cache_checked);
    end
    wait_drained();
    check_serialization();

    // Long and varied B latency
    $display("phase 2: B latency up to 300 cycles");
    b_latency_max = 300;
    r_latency_max = 120;
    for (int n = 0; n < frames / 3; n++) send_frame($urandom_range(1, 6));
    wait_drained();
    check_serialization();

    // Many words at memory latency: several atomics must be in flight at once
    $display("phase 3: 64 words, no backpressure, 115-cycle reads");
    stress = 1'b0;
    r_latency_max = 115;
    b_latency_max = 115;
    words.delete();
    for (int w = 0; w < 64; w++) words.push_back(64'h0000_0050_0000_0000 + 64'(w) * 72);
    max_reads_open = 0;
    start_cycle = cycle;
    for (int n = 0; n < 64; n++) send_frame(2);
    wait_drained();
    check_serialization();
    $display("  %0d reads open at most, 128 atomics in %0d cycles", max_reads_open,
             cycle - start_cycle);
    check(max_reads_open >= 4, "at least four atomics in flight");

    // Reset with atomics in flight, then an atomic in the first cycle after it
    $display("phase 4: reset in mid-traffic");
    stress = 1'b1;
    words  = '{base, base + 8};
    fork
      begin
        for (int n = 0; n < 100; n++) send_frame($urandom_range(1, 3));
      end
    join_none
    repeat ($urandom_range(100, 300)) @(posedge clk);
    disable fork;
    rst <= 1'b1;
    s_atom_valid <= 1'b0;
    repeat (3) @(posedge clk);
    check(!s_atom_ready && !m_rd_arvalid && !m_wr_awvalid && !m_wr_wvalid, "ports closed in reset");
    foreach (tag_used[t]) begin
      tag_used[t] = 1'b0;
      open_frames[t] = null;
    end
    foreach (outstanding[s]) outstanding[s] = 0;
    foreach (history[s, x]) history[s][x] = null;
    done_q.delete();
    by_word.delete();
    mem.delete();
    initial_value.delete();
    executed = 0;
    cache_checked = 0;
    rst <= 1'b0;
    @(posedge clk);
    #1;
    check(frame_busy == '0 && atomic_idle, "idle after reset");
    check(s_atom_ready, "atomics taken from the first cycle after reset");
    for (int n = 0; n < 40; n++) send_frame($urandom_range(1, 3));
    wait_drained();
    check_serialization();

    // Held locks, with the lock monitor on and a beat for each word
    begin
      longint word_a;
      longint word_y;
      longint word_z;
      int executed_start;
      int first;
      int starts_y;
      int starts_z;
      int starts_d;

      stress = 1'b0;
      r_latency_max = 20;
      b_latency_max = 20;
      lock_watch = 1'b1;
      base = 64'h0000_0060_0000_0000 + 64'($urandom_range(0, 255)) * 4096;
      word_a = base;
      word_y = base ^ 64'h208;
      word_z = base ^ 64'h1040;
      check(lock_of(word_y) == lock_of(word_a) && lock_of(word_z) == lock_of(word_a),
            "colliding words share a lock");

      $display("phase 5: a held lock while atomics of other locks pass");
      words = '{base + 64, base + 128, base + 192, base + 256, base + 320, base + 384};
      hold_beat = word_a;
      hold_on = 1'b1;
      executed_start = executed;
      send_frame(1, word_a);
      wait_started(word_a, 0);
      send_frame(1, word_a);
      send_frame(1, word_a);
      // Send from a thread of its own, so that a unit that stops them at its queue fails here
      others_sent = 1'b0;
      fork
        begin
          for (int n = 0; n < 16; n++) send_frame(1);
          others_sent = 1'b1;
        end
      join_none
      wait_executed(executed_start + 16);
      check(executed == executed_start + 16, $sformatf(
            "atomics of other locks finish past a held lock (%0d of 16)", executed - executed_start
            ));
      check(starts_on(word_a) == 1, "waiters of the held lock have not started");
      hold_on = 1'b0;
      while (!others_sent) @(posedge clk);
      wait_drained();
      check_serialization();
      check(locks_drained(), "every atomic of phase 5 ran under its lock");

      $display("phase 6: waiters on one lock execute in arrival order");
      fadd_only = 1'b1;
      first = sent_log.size();
      hold_beat = word_a;
      hold_on = 1'b1;
      send_frame(1, word_a);
      wait_started(word_a, 1);
      for (int n = 0; n < 5; n++) send_frame($urandom_range(1, 2), word_a);
      repeat (200) @(posedge clk);
      hold_on = 1'b0;
      wait_drained();
      check_serialization();
      check_arrival_chain(word_a, first);

      $display("phase 7: eight contexts held, seven of them waiting");
      first = sent_log.size();
      hold_on = 1'b1;
      executed_start = executed;
      send_frame(1, word_a);
      wait_started(word_a, starts_on(word_a));
      for (int n = 0; n < 6; n++) send_frame(1, word_a);
      send_frame(1, base + 64);
      wait_executed(executed_start + 1);
      check(executed == executed_start + 1, "with seven atomics held, one of another lock passes");
      send_frame(1, word_a);
      starts_d = starts_on(base + 128);
      send_frame(1, base + 128);
      repeat (300) @(posedge clk);
      check(starts_on(base + 128) == starts_d, "with eight atomics held, a ninth waits");
      check(executed == executed_start + 1,
            "nothing of the held lock finishes while its read is held");
      hold_on = 1'b0;
      wait_drained();
      check_serialization();
      check_arrival_chain(word_a, first);
      check(locks_drained(), "every atomic of phase 7 ran under its lock");

      $display("phase 8: different words of one lock");
      fadd_only = 1'b0;
      hold_on = 1'b1;
      executed_start = executed;
      starts_y = starts_on(word_y);
      starts_z = starts_on(word_z);
      send_frame(1, word_a);
      wait_started(word_a, starts_on(word_a));
      send_frame(1, word_y);
      send_frame(1, word_z);
      send_frame(1, word_a);
      send_frame(2, word_y);
      send_frame(1, word_z);
      for (int n = 0; n < 4; n++) send_frame(1, base + 192);
      wait_executed(executed_start + 4);
      check(executed == executed_start + 4, "atomics of another lock pass colliding waiters");
      check(starts_on(word_y) == starts_y && starts_on(word_z) == starts_z,
            "words that share the held lock wait for it");
      hold_on = 1'b0;
      wait_drained();
      check_serialization();

      words  = '{word_a, word_y, word_z, base + 64, base + 128};
      stress = 1'b1;
      for (int n = 0; n < 80; n++) send_frame($urandom_range(1, 4));
      wait_drained();
      check_serialization();
      check(locks_drained(), "every atomic of phase 8 ran under its lock");
      $display("  %0d atomics started under the lock monitor", lock_starts);
      check(lock_starts > 100, "lock monitor saw the atomics start");
      lock_watch = 1'b0;
    end

    $display("%0d duplicates answered from the replay cache", dup_answers);
    check(dup_answers > 0, "duplicates answered from the replay cache");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
