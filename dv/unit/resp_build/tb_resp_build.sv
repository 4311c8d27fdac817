// RESP builder unit testbench

module tb_resp_build;

  localparam int DATA_W = 512;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int SLOT_W = 10;
  localparam int NUM_PEERS = 32;
  localparam int RESP_CREDIT = 32;
  localparam int POOL_ENTRIES = 64;
  localparam int MTU = 4096;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam bit [3:0] OP_GET = 4'd2;
  localparam bit [3:0] OP_FADD = 4'd3;
  localparam bit [3:0] OP_CAS = 4'd4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic                 peer_open_valid;
  logic [          7:0] peer_open_index;
  logic                 s_desc_valid;
  logic                 s_desc_ready;
  logic [          7:0] s_desc_src;
  logic                 s_desc_dup;
  logic [          3:0] s_desc_opcode;
  logic [   SLOT_W-1:0] s_desc_slot;
  logic [         15:0] s_desc_aseq;
  logic [         63:0] s_desc_raddr;
  logic [         12:0] s_desc_length;
  logic [         15:0] s_desc_rkey;
  logic                 s_job_valid;
  logic                 s_job_ready;
  logic [          7:0] s_job_peer;
  logic [         23:0] s_job_psn;
  logic [          6:0] s_job_records;
  logic                 s_job_dup;
  logic                 m_rd_arvalid;
  logic                 m_rd_arready;
  logic [         63:0] m_rd_araddr;
  logic [          7:0] m_rd_arlen;
  logic [          7:0] m_rd_arid;
  logic                 m_rd_rvalid;
  logic                 m_rd_rready;
  logic [   DATA_W-1:0] m_rd_rdata;
  logic [          7:0] m_rd_rid;
  logic                 m_rd_rlast;
  logic [          1:0] m_rd_rresp;
  logic                 m_frame_valid;
  logic                 m_frame_ready;
  logic [          7:0] m_frame_peer;
  logic [         23:0] m_frame_psn;
  logic [          6:0] m_frame_records;
  logic [         12:0] m_frame_bytes;
  logic                 m_body_valid;
  logic                 m_body_ready;
  logic [   DATA_W-1:0] m_body_data;
  logic                 m_body_last;
  logic [NUM_PEERS-1:0] peer_resp_busy;
  logic                 resp_idle;
  logic                 cache_rd_en;
  logic [          4:0] cache_rd_peer;
  logic [          4:0] cache_rd_index;
  logic [         15:0] cache_rd_aseq;
  logic [         63:0] cache_rd_value;

  mr_resp_build #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .RESP_CREDIT(RESP_CREDIT)
  ) dut (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .s_desc_valid(s_desc_valid),
      .s_desc_ready(s_desc_ready),
      .s_desc_src(s_desc_src),
      .s_desc_dup(s_desc_dup),
      .s_desc_opcode(s_desc_opcode),
      .s_desc_slot(s_desc_slot),
      .s_desc_aseq(s_desc_aseq),
      .s_desc_raddr(s_desc_raddr),
      .s_desc_length(s_desc_length),
      .s_desc_rkey(s_desc_rkey),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_peer(s_job_peer),
      .s_job_psn(s_job_psn),
      .s_job_records(s_job_records),
      .s_job_dup(s_job_dup),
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
      .cache_rd_en(cache_rd_en),
      .cache_rd_peer(cache_rd_peer),
      .cache_rd_index(cache_rd_index),
      .cache_rd_aseq(cache_rd_aseq),
      .cache_rd_value(cache_rd_value),
      .m_frame_valid(m_frame_valid),
      .m_frame_ready(m_frame_ready),
      .m_frame_peer(m_frame_peer),
      .m_frame_psn(m_frame_psn),
      .m_frame_records(m_frame_records),
      .m_frame_bytes(m_frame_bytes),
      .m_body_valid(m_body_valid),
      .m_body_ready(m_body_ready),
      .m_body_data(m_body_data),
      .m_body_last(m_body_last),
      .peer_resp_busy(peer_resp_busy),
      .resp_idle(resp_idle)
  );

  // ------------------------------------------------------------------
  // Memory contents are a function of the address
  // ------------------------------------------------------------------
  function automatic byte mem_byte(longint addr);
    bit [63:0] a = 64'(addr);
    bit [31:0] h = a[31:0] * 32'h9E37_79B1 ^ a[63:32] * 32'h85EB_CA6B;
    return byte'(h[31:24] ^ h[15:8] ^ a[7:0]);
  endfunction

  // Replay cache contents are a function of the source and index
  function automatic bit [15:0] cache_aseq(int peer, int index);
    bit [31:0] h = 32'(peer * 131 + index) * 32'h9E37_79B1;
    return {h[31:21], 5'(index)};
  endfunction

  function automatic bit [63:0] cache_value(int peer, int index);
    bit [31:0] h = 32'(peer * 977 + index * 7 + 1) * 32'h85EB_CA6B;
    bit [31:0] l = 32'(peer * 31 + index * 1013 + 5) * 32'h9E37_79B1;
    return {h, l};
  endfunction

  // Data two cycles after the read, held until the next one, as the atomic unit does
  logic       cache_rd_en_reg;
  logic [4:0] cache_rd_peer_reg;
  logic [4:0] cache_rd_index_reg;

  always @(posedge clk) begin
    cache_rd_en_reg <= cache_rd_en;
    cache_rd_peer_reg <= cache_rd_peer;
    cache_rd_index_reg <= cache_rd_index;
    if (cache_rd_en_reg) begin
      cache_rd_aseq  <= cache_aseq(int'(cache_rd_peer_reg), int'(cache_rd_index_reg));
      cache_rd_value <= cache_value(int'(cache_rd_peer_reg), int'(cache_rd_index_reg));
    end
  end

  // ------------------------------------------------------------------
  // Reference model
  // ------------------------------------------------------------------
  class Get;
    bit [3:0] opcode = OP_GET;
    int length;
    bit [63:0] raddr;
    bit [15:0] rkey;
    bit [15:0] slot;
    bit [15:0] aseq;
    bit [63:0] result;
  endclass

  class Job;
    int peer;
    int psn;
    bit dup;
    Get gets [$];

    function void expected_body(ref byte body[$]);
      body.delete();
      foreach (gets[i]) begin
        automatic Get g = gets[i];
        automatic bit [15:0] oplen = {g.opcode, 12'(g.length - 1)};
        body.push_back(oplen[15:8]);
        body.push_back(oplen[7:0]);
        body.push_back(g.rkey[15:8]);
        body.push_back(g.rkey[7:0]);
        body.push_back(g.slot[15:8]);
        body.push_back(g.slot[7:0]);
        body.push_back(g.aseq[15:8]);
        body.push_back(g.aseq[7:0]);
        for (int b = 7; b >= 0; b--) body.push_back(g.raddr[b*8+:8]);
        if (g.opcode == OP_GET) begin
          for (int k = 0; k < g.length; k++) body.push_back(mem_byte(longint'(g.raddr + 64'(k))));
        end else begin
          for (int k = 7; k >= 0; k--) body.push_back(g.result[k*8+:8]);
        end
        while (body.size() % 16 != 0) body.push_back(8'h00);
      end
    endfunction
  endclass

  Job exp_frames[$];
  int outstanding[NUM_PEERS];
  int dup_outstanding = 0;
  int psn_of_peer[NUM_PEERS];
  int checks = 0;
  int errors = 0;
  int frames_received = 0;
  int drops_seen = 0;
  bit stress = 1'b1;
  bit frame_hold = 1'b0;
  bit body_hold = 1'b0;
  int space_waits = 0;
  longint cycle = 0;
  int job_wait = 0;
  int records_received = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  function automatic int pick_length();
    int sel = $urandom_range(0, 7);
    case (sel)
      0: return $urandom_range(1, 16);
      1: return $urandom_range(60, 68);
      2: return $urandom_range(4090, 4096);
      3: return $urandom_range(1, 200);
      default: return $urandom_range(1, 4096);
    endcase
  endfunction

  function automatic bit [63:0] pick_address(int length);
    int sel = $urandom_range(0, 7);
    bit [63:0] base = {20'($urandom), 32'($urandom), 12'h000};
    if (sel == 0) return base + 64'h1000 - 64'($urandom_range(1, length));
    if (sel == 1) return {20'($urandom), 32'hFFFF_FFFF, 12'h000} + 64'($urandom_range(0, 4095));
    return base + 64'($urandom_range(0, 4095));
  endfunction

  function automatic Job make_job(int peer, int max_records);
    Job j = new();
    int budget = MTU;
    int want = $urandom_range(1, max_records);
    j.peer = peer;
    j.psn = psn_of_peer[peer];
    psn_of_peer[peer] = (psn_of_peer[peer] + 1) % (1 << 24);
    while (j.gets.size() < want) begin
      Get g = new();
      g.opcode = OP_GET;
      g.aseq   = 16'd0;
      g.length = pick_length();
      // Atomic records answered from the replay cache, one in eight with a stale entry
      if ($urandom_range(0, 4) == 0) begin
        automatic int index = $urandom_range(0, 31);
        g.opcode = $urandom_range(0, 1) ? OP_FADD : OP_CAS;
        g.length = 8;
        g.aseq   = cache_aseq(peer, index);
        g.result = cache_value(peer, index);
        if ($urandom_range(0, 7) == 0) begin
          g.aseq   = g.aseq ^ 16'h0400;
          g.result = 64'd0;
        end
      end
      if (((g.length + 15) / 16) * 16 > budget) begin
        if (j.gets.size() > 0) break;
        g.length = budget;
      end
      budget -= ((g.length + 15) / 16) * 16;
      g.raddr = pick_address(g.length);
      if (g.opcode != OP_GET) g.raddr[2:0] = 3'd0;
      g.rkey = 16'($urandom);
      g.slot = 16'($urandom_range(0, (1 << SLOT_W) - 1));
      j.gets.push_back(g);
    end
    return j;
  endfunction

  // ------------------------------------------------------------------
  // Descriptor and job driver, as the responder presents them
  // ------------------------------------------------------------------
  task automatic send_job(Job j, bit expect_sent);
    foreach (j.gets[i]) begin
      s_desc_valid <= 1'b1;
      s_desc_src <= 8'(j.peer);
      s_desc_dup <= j.dup;
      s_desc_opcode <= j.gets[i].opcode;
      s_desc_slot <= SLOT_W'(j.gets[i].slot);
      s_desc_aseq <= j.gets[i].aseq;
      s_desc_raddr <= j.gets[i].raddr;
      s_desc_length <= 13'(j.gets[i].length);
      s_desc_rkey <= j.gets[i].rkey;
      do @(posedge clk); while (!s_desc_ready);
      // Drop valid only for an idle cycle, never just before raising it again
      if (stress && $urandom_range(0, 2) == 0) begin
        s_desc_valid <= 1'b0;
        do @(posedge clk); while ($urandom_range(0, 2) == 0);
      end
    end
    s_desc_valid <= 1'b0;
    if (expect_sent) exp_frames.push_back(j);
    s_job_valid <= 1'b1;
    s_job_peer <= 8'(j.peer);
    s_job_psn <= 24'(j.psn);
    s_job_records <= 7'(j.gets.size());
    s_job_dup <= j.dup;
    job_wait = 0;
    do begin
      @(posedge clk);
      job_wait++;
    end while (!s_job_ready);
    s_job_valid <= 1'b0;
  endtask

  task automatic send_original(int peer, int max_records);
    Job j;
    int guard = 0;
    j = make_job(peer, max_records);
    while (outstanding[peer] + j.gets.size() > RESP_CREDIT && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    outstanding[peer] += j.gets.size();
    send_job(j, 1'b1);
  endtask

  // ------------------------------------------------------------------
  // AXI read slave: random latency, out of order between IDs
  // ------------------------------------------------------------------
  typedef struct {
    longint addr;
    int len;
    int id;
    int beat;
    longint ready_at;
  } burst_t;

  burst_t pending[$];
  int read_latency_max = 80;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    m_rd_arready <= !stress || ($urandom_range(0, 3) != 0);
    if (rst) begin
      m_rd_rvalid <= 1'b0;
      pending.delete();
    end else begin
      if (m_rd_arvalid && m_rd_arready) begin
        automatic burst_t b;
        b.addr = longint'(m_rd_araddr);
        b.len = int'(m_rd_arlen);
        b.id = int'(m_rd_arid);
        b.beat = 0;
        b.ready_at = cycle + $urandom_range(2, read_latency_max);
        check(m_rd_araddr[5:0] == 0, "AR address is beat aligned");
        check(m_rd_arlen <= 63, "AR length at most 64 beats");
        check(int'(m_rd_araddr[11:0]) + (b.len + 1) * BEAT_BYTES <= 4096,
              "AR burst stays within 4 KB");
        foreach (pending[k]) check(pending[k].id != b.id, "AR ID not in use");
        pending.push_back(b);
      end
      if (!m_rd_rvalid || m_rd_rready) begin
        automatic int found = -1;
        automatic int start = (pending.size() > 0) ? $urandom_range(0, pending.size() - 1) : 0;
        m_rd_rvalid <= 1'b0;
        for (int n = 0; n < pending.size() && found < 0; n++) begin
          automatic int k = (start + n) % pending.size();
          if (pending[k].ready_at <= cycle && (!stress || $urandom_range(0, 3) != 0)) found = k;
        end
        if (found >= 0) begin
          automatic logic [DATA_W-1:0] data;
          automatic
          longint
          beat_addr = pending[found].addr + longint'(pending[found].beat * BEAT_BYTES);
          for (int k = 0; k < BEAT_BYTES; k++) data[k*8+:8] = mem_byte(beat_addr + k);
          m_rd_rvalid <= 1'b1;
          m_rd_rdata <= data;
          m_rd_rid <= 8'(pending[found].id);
          m_rd_rlast <= (pending[found].beat == pending[found].len);
          m_rd_rresp <= 2'b00;
          if (pending[found].beat == pending[found].len) pending.delete(found);
          else pending[found].beat++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Frame receiver and decoder
  // ------------------------------------------------------------------
  int got_peer;
  int got_psn;
  int got_records;
  int got_bytes;
  bit in_body = 1'b0;
  bit body_streaming = 1'b0;
  longint taken_cycle;
  byte got_body[$];

  always @(posedge clk) begin
    m_frame_ready <= !frame_hold && (!stress || $urandom_range(0, 2) != 0);
    m_body_ready  <= !body_hold && (!stress || $urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (rst) begin
      in_body = 1'b0;
    end else begin
      if (dut.drop_pulse_reg) drops_seen++;
      if (!dut.u_setup.space_ok) space_waits++;
      // With the MAC always ready, a body streams without a gap and starts
      // at most three cycles after its frame is taken
      if (!stress && in_body) begin
        if (body_streaming) check(m_body_valid, "RESP body streams without a gap");
        else if (cycle - taken_cycle > 3) check(m_body_valid, "RESP body starts in time");
      end
      if (s_desc_valid && !s_desc_dup) check(s_desc_ready, "original descriptor always fits");
      if (s_job_valid && !s_job_dup) check(s_job_ready, "original job always taken");
      if (m_frame_valid && m_frame_ready) begin
        check(!in_body, "frame offered while a body is streaming");
        got_peer = m_frame_peer;
        got_psn = m_frame_psn;
        got_records = m_frame_records;
        got_bytes = m_frame_bytes;
        got_body.delete();
        in_body = 1'b1;
        body_streaming = 1'b0;
        taken_cycle = cycle;
      end
      if (m_body_valid && m_body_ready) begin
        check(in_body, "body beat belongs to an offered frame");
        for (int k = 0; k < BEAT_BYTES; k++) got_body.push_back(m_body_data[k*8+:8]);
        body_streaming = 1'b1;
        if (m_body_last) begin
          in_body = 1'b0;
          body_streaming = 1'b0;
          decode_frame();
        end
      end
    end
  end

  task automatic decode_frame();
    Job j;
    byte want[$];
    int bad = 0;
    int first_bad = 0;
    frames_received++;
    check(got_body.size() == ((got_bytes + BEAT_BYTES - 1) / BEAT_BYTES) * BEAT_BYTES, $sformatf(
          "body of %0d bytes in %0d beats", got_bytes, got_body.size() / BEAT_BYTES));
    if (exp_frames.size() == 0) begin
      check(1'b0, "RESP frame with no job expected");
      return;
    end
    j = exp_frames.pop_front();
    records_received += j.gets.size();
    j.expected_body(want);
    check(got_peer == j.peer && got_psn == j.psn && got_records == j.gets.size(), $sformatf(
          "frame fields: got peer %0d psn %0d records %0d, want %0d %0d %0d",
          got_peer,
          got_psn,
          got_records,
          j.peer,
          j.psn,
          j.gets.size()
          ));
    check(got_bytes == want.size(), $sformatf("frame bytes %0d, want %0d", got_bytes, want.size()));
    for (int k = 0; k < want.size() && k < got_body.size(); k++) begin
      if (got_body[k] != want[k]) begin
        if (bad == 0) first_bad = k;
        bad++;
      end
    end
    check(bad == 0, $sformatf(
          "frame psn %0d: %0d body bytes differ, the first at byte %0d", j.psn, bad, first_bad));
    if (bad != 0) begin
      int offset = 0;
      foreach (j.gets[i]) begin
        $display("  record %0d at body byte %0d: raddr %h length %0d", i, offset, j.gets[i].raddr,
                 j.gets[i].length);
        offset += 16 + ((j.gets[i].length + 15) / 16) * 16;
      end
    end
    if (j.dup) dup_outstanding -= j.gets.size();
    else outstanding[j.peer] -= j.gets.size();
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic wait_drained();
    int guard = 0;
    while ((exp_frames.size() != 0 || !resp_idle) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    repeat (2) @(posedge clk);
    check(guard < 200000, "builder drains");
    check(peer_resp_busy == '0, "no peer busy when drained");
  endtask

  // ------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------
  initial begin
    int jobs;
    int peers[6];
    jobs = 120;
    void'($value$plusargs("jobs=%d", jobs));
    peer_open_valid = 1'b0;
    peer_open_index = '0;
    s_desc_valid = 1'b0;
    s_desc_src = '0;
    s_desc_dup = 1'b0;
    s_desc_opcode = '0;
    s_desc_slot = '0;
    s_desc_aseq = '0;
    s_desc_raddr = '0;
    s_desc_length = '0;
    s_desc_rkey = '0;
    s_job_valid = 1'b0;
    s_job_peer = '0;
    s_job_psn = '0;
    s_job_records = '0;
    s_job_dup = 1'b0;
    m_rd_rvalid = 1'b0;
    m_rd_rdata = '0;
    m_rd_rid = '0;
    m_rd_rlast = 1'b0;
    m_rd_rresp = '0;
    foreach (peers[p]) peers[p] = $urandom_range(0, NUM_PEERS - 1);
    foreach (psn_of_peer[p]) psn_of_peer[p] = $urandom_range(0, (1 << 24) - 1);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    // Originals from several sources within their credit
    $display("phase 1: %0d GET jobs from 6 sources", jobs);
    for (int n = 0; n < jobs; n++) begin
      send_original(peers[$urandom_range(0, 5)], $urandom_range(0, 3) == 0 ? 32 : 6);
      if (n % 20 == 19) $display("  sent %0d jobs, %0d frames received", n + 1, frames_received);
    end
    wait_drained();
    $display("phase 1 done: %0d frames received", frames_received);

    // Duplicates mixed in while the pool has room
    $display("phase 2: originals and duplicates");
    for (int n = 0; n < jobs / 2; n++) begin
      if ($urandom_range(0, 2) == 0) begin
        automatic Job j = make_job(peers[$urandom_range(0, 5)], 8);
        j.dup = 1'b1;
        while (dup_outstanding + j.gets.size() > POOL_ENTRIES) @(posedge clk);
        dup_outstanding += j.gets.size();
        send_job(j, 1'b1);
      end else begin
        send_original(peers[$urandom_range(0, 5)], 6);
      end
    end
    wait_drained();
    check(drops_seen == 0, $sformatf(
          "no duplicate dropped while the pool had room (%0d)", drops_seen));
    $display("phase 2 done: %0d frames received", frames_received);

    // Pool full: frames held so that nothing is freed
    $display("phase 3: duplicate pool overflow");
    frame_hold = 1'b1;
    for (int n = 0; n < 8; n++) begin
      automatic Job j = make_job(peers[n%6], 10);
      while (j.gets.size() < 10) begin
        automatic Get g = new();
        g.length = $urandom_range(1, 64);
        g.raddr  = pick_address(g.length);
        g.rkey   = 16'($urandom);
        g.slot   = 16'($urandom_range(0, (1 << SLOT_W) - 1));
        j.gets.push_back(g);
      end
      while (j.gets.size() > 10) void'(j.gets.pop_back());
      if (n == 7) while (j.gets.size() > 5) void'(j.gets.pop_back());
      j.dup = 1'b1;
      if (n < 6) dup_outstanding += j.gets.size();
      send_job(j, n < 6);
    end
    repeat (200) @(posedge clk);
    frame_hold = 1'b0;
    wait_drained();
    check(drops_seen == 2, $sformatf("two duplicate jobs dropped, saw %0d", drops_seen));

    // Pool usable again
    for (int n = 0; n < 6; n++) begin
      automatic Job j = make_job(peers[n], 8);
      j.dup = 1'b1;
      dup_outstanding += j.gets.size();
      send_job(j, 1'b1);
    end
    wait_drained();
    check(drops_seen == 2, "no drop after the pool drained");
    $display("phase 3 done: %0d frames received, %0d jobs dropped", frames_received, drops_seen);

    // A duplicate whose records all find the pool full waits in the job queue
    // behind frames held from TX. Its peer must stay busy until it leaves.
    $display("phase 3d: dropped duplicate queued behind held frames");
    begin
      automatic int quiet_peer;
      automatic int drops_before = drops_seen;
      automatic int idle_cycles = 0;
      automatic Job d;
      quiet_peer = -1;
      for (int c = 0; c < NUM_PEERS && quiet_peer < 0; c++) begin
        automatic bit used = 1'b0;
        foreach (peers[k]) if (peers[k] == c) used = 1'b1;
        if (!used) quiet_peer = c;
      end
      frame_hold = 1'b1;
      for (int n = 0; n < 8; n++) begin
        automatic Job j = make_job(peers[n%6], 8);
        while (j.gets.size() < 8) begin
          automatic Get g = new();
          g.length = $urandom_range(1, 64);
          g.raddr  = pick_address(g.length);
          g.rkey   = 16'($urandom);
          g.slot   = 16'($urandom_range(0, (1 << SLOT_W) - 1));
          j.gets.push_back(g);
        end
        j.dup = 1'b1;
        dup_outstanding += j.gets.size();
        send_job(j, 1'b1);
      end
      send_original(peers[0], 1);
      d = make_job(quiet_peer, 3);
      d.dup = 1'b1;
      send_job(d, 1'b0);
      repeat (2) @(posedge clk);
      for (int n = 0; n < 200; n++) begin
        if (!peer_resp_busy[quiet_peer]) idle_cycles++;
        @(posedge clk);
      end
      check(idle_cycles == 0, $sformatf(
            "peer %0d with a dropped duplicate in the job queue was idle %0d of 200 cycles",
            quiet_peer,
            idle_cycles
            ));
      check(drops_seen == drops_before, "the queued duplicate waits behind the held frames");
      frame_hold = 1'b0;
      wait_drained();
      check(drops_seen == drops_before + 1, $sformatf(
            "the duplicate dropped once the frames left (%0d drops)", drops_seen - drops_before));
      $display("phase 3d done: peer %0d idle %0d of 200 cycles with its job queued", quiet_peer,
               idle_cycles);
    end

    // TX held while every source uses its whole credit in one-record jobs
    $display("phase 3b: TX held, %0d one-record jobs from 8 sources", 8 * RESP_CREDIT);
    frame_hold = 1'b1;
    for (int n = 0; n < 8 * RESP_CREDIT; n++) begin
      automatic int peer = (n % 8) * 4 + 1;
      automatic Job j = make_job(peer, 1);
      j.gets[0].opcode = OP_GET;
      j.gets[0].aseq   = 16'd0;
      j.gets[0].length = $urandom_range(1, 256);
      outstanding[peer] += 1;
      send_job(j, 1'b1);
    end
    repeat (100) @(posedge clk);
    frame_hold = 1'b0;
    wait_drained();
    $display("phase 3b done: %0d frames received", frames_received);

    // MAC stalled for long stretches, so that the body FIFO and then the
    // buffer fill while frames keep arriving
    $display("phase 3c: MAC stalls with the buffer full");
    begin
      automatic int waits_before = space_waits;
      fork
        begin
          for (int n = 0; n < 60; n++) send_original(peers[$urandom_range(0, 5)], 6);
        end
        begin
          repeat (12) begin
            body_hold = 1'b1;
            repeat ($urandom_range(100, 400)) @(posedge clk);
            body_hold = 1'b0;
            repeat ($urandom_range(1, 20)) @(posedge clk);
          end
        end
      join
      body_hold = 1'b0;
      wait_drained();
      check(space_waits > waits_before, $sformatf(
            "the setup waited for buffer space (%0d cycles)", space_waits - waits_before));
      $display("  the setup waited %0d cycles for buffer space", space_waits - waits_before);
    end
    $display("phase 3c done: %0d frames received", frames_received);

    // Response rate of 64-byte GETs without backpressure
    $display("phase 4: 48 jobs of 8 unaligned 64-byte GETs, no backpressure");
    stress = 1'b0;
    read_latency_max = 115;
    begin
      automatic longint start_cycle = cycle;
      automatic int start_records = records_received;
      real rate;
      for (int n = 0; n < 48; n++) begin
        automatic Job j = make_job(peers[n%6], 1);
        automatic int guard = 0;
        j.gets.delete();
        for (int k = 0; k < 8; k++) begin
          automatic Get g = new();
          g.length = 64;
          g.raddr  = pick_address(64) | 64'h1;
          g.rkey   = 16'($urandom);
          g.slot   = 16'($urandom_range(0, (1 << SLOT_W) - 1));
          j.gets.push_back(g);
        end
        while (outstanding[j.peer] + 8 > RESP_CREDIT && guard < 100000) begin
          @(posedge clk);
          guard++;
        end
        outstanding[j.peer] += 8;
        send_job(j, 1'b1);
      end
      wait_drained();
      rate = real'(records_received - start_records) / real'(cycle - start_cycle);
      $display("phase 4 done: %0d records in %0d cycles, %.3f records a cycle",
               records_received - start_records, cycle - start_cycle, rate);
      check(rate >= 0.28, "64-byte GET responses at 0.28 records a cycle or more");
    end

    // Reset in mid-traffic, then a job in the first cycle after it
    $display("phase 5: reset with jobs in flight");
    stress = 1'b1;
    read_latency_max = 80;
    fork
      begin
        for (int n = 0; n < 1000; n++) send_original(peers[$urandom_range(0, 5)], 6);
      end
    join_none
    repeat ($urandom_range(200, 600)) @(posedge clk);
    disable fork;
    rst <= 1'b1;
    s_desc_valid <= 1'b0;
    s_job_valid <= 1'b0;
    $display("  reset asserted after %0d frames received", frames_received);
    repeat (3) @(posedge clk);
    check(!s_desc_ready && !s_job_ready && !m_rd_rready, "inputs closed in reset");
    exp_frames.delete();
    foreach (outstanding[p]) outstanding[p] = 0;
    dup_outstanding = 0;
    rst <= 1'b0;
    begin
      automatic Job j = make_job(peers[0], 1);
      j.gets[0].opcode = OP_GET;
      j.gets[0].aseq   = 16'd0;
      j.gets[0].length = 40;
      s_job_valid <= 1'b0;
      outstanding[j.peer] += 1;
      send_job(j, 1'b1);
      check(job_wait == 1, "job taken at once after reset");
    end
    for (int n = 0; n < 30; n++) send_original(peers[$urandom_range(0, 5)], 6);
    wait_drained();
    $display("phase 5 done: %0d frames received", frames_received);

    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
