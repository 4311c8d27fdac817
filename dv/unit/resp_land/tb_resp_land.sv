// RESP landing unit test
`timescale 1ns / 1ps
module tb_resp_land;

  localparam int DATA_W = 512;
  localparam int BEAT = DATA_W / 8;
  localparam int SLOT_W = 10;
  localparam int NUM_SLOTS = 1 << SLOT_W;
  localparam int WATCHDOG = 2000000;
  localparam int RANDOM_FRAMES = 150;
  localparam int RATE_FRAMES = 20;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  logic s_resp_valid = 0;
  logic s_resp_ready;
  logic [7:0] s_resp_src = 0;
  logic [23:0] s_resp_psn = 0;
  logic [6:0] s_resp_records = 0;
  logic [12:0] s_resp_bytes = 0;
  logic s_resp_body_valid = 0;
  logic s_resp_body_ready;
  logic [DATA_W-1:0] s_resp_body_data = 0;
  logic s_resp_body_last = 0;
  logic m_img_valid;
  logic m_img_ready;
  logic [SLOT_W-1:0] m_img_slot;
  logic img_rvalid;
  logic [255:0] img_rdata;
  logic m_wr_awvalid;
  logic m_wr_awready;
  logic [63:0] m_wr_awaddr;
  logic [7:0] m_wr_awlen;
  logic [7:0] m_wr_awid;
  logic m_wr_wvalid;
  logic m_wr_wready;
  logic [DATA_W-1:0] m_wr_wdata;
  logic [DATA_W/8-1:0] m_wr_wstrb;
  logic m_wr_wlast;
  logic m_wr_bvalid = 0;
  logic m_wr_bready;
  logic [7:0] m_wr_bid = 0;
  logic [1:0] m_wr_bresp = 0;
  logic land_done_valid;
  logic [7:0] land_done_peer;
  logic [23:0] land_done_psn;
  logic result_valid;
  logic [4:0] result_index;
  logic [63:0] result_value;
  logic land_idle;

  mr_resp_land #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_resp_valid(s_resp_valid),
      .s_resp_ready(s_resp_ready),
      .s_resp_src(s_resp_src),
      .s_resp_psn(s_resp_psn),
      .s_resp_records(s_resp_records),
      .s_resp_bytes(s_resp_bytes),
      .s_resp_body_valid(s_resp_body_valid),
      .s_resp_body_ready(s_resp_body_ready),
      .s_resp_body_data(s_resp_body_data),
      .s_resp_body_last(s_resp_body_last),
      .m_img_valid(m_img_valid),
      .m_img_ready(m_img_ready),
      .m_img_slot(m_img_slot),
      .img_rvalid(img_rvalid),
      .img_rdata(img_rdata),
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
      .land_done_valid(land_done_valid),
      .land_done_peer(land_done_peer),
      .land_done_psn(land_done_psn),
      .result_valid(result_valid),
      .result_index(result_index),
      .result_value(result_value),
      .land_idle(land_idle)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bit fast = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
  end

  // Random ready signals, all high in the rate phase
  logic img_accept = 0;
  logic aw_accept = 0;
  logic w_accept = 0;
  always @(posedge clk) begin
    img_accept <= fast || ($urandom_range(0, 3) != 0);
    aw_accept  <= fast || ($urandom_range(0, 2) != 0);
    w_accept   <= fast || ($urandom_range(0, 4) != 0);
  end

  // WQE image model, two-cycle read
  logic [63:0] laddr_of_slot[NUM_SLOTS];
  logic [1:0] img_pipe_valid = 0;
  logic [SLOT_W-1:0] img_pipe_slot[2];
  assign m_img_ready = img_accept;
  always @(posedge clk) begin
    img_pipe_valid   <= {img_pipe_valid[0], m_img_valid && m_img_ready};
    img_pipe_slot[0] <= m_img_slot;
    img_pipe_slot[1] <= img_pipe_slot[0];
  end
  assign img_rvalid = img_pipe_valid[1];
  assign img_rdata = {
    64'hA5A5_0000_0000_5A5A,
    laddr_of_slot[img_pipe_slot[1]],
    64'h0123_4567_89AB_CDEF,
    64'h0000_1000_0000_0002
  };

  // Memory model
  logic [7:0] mem[longint];
  bit acked[longint];
  logic [7:0] exp_mem[longint];

  typedef struct {
    longint addr;
    int len;
    int beats;
    int id;
  } burst_t;
  typedef struct {
    longint addr[$];
    int id;
    int due;
  } bresp_t;
  burst_t aw_queue[$];
  bresp_t b_pending[$];
  longint cur_bytes[$];
  int w_beat = 0;
  int bursts = 0;
  int max_outstanding_ids = 0;

  assign m_wr_awready = aw_accept;
  // Count held bursts with a non-blocking write, so that the engine and this
  // model see the same W ready at an edge
  int aw_held = 0;
  assign m_wr_wready = w_accept && (aw_held != 0 || (m_wr_awvalid && m_wr_awready));

  always @(posedge clk) begin
    automatic bit burst_done;
    burst_done = 0;
    if (m_wr_awvalid && m_wr_awready) begin
      automatic burst_t b;
      b.addr = m_wr_awaddr;
      b.len  = m_wr_awlen + 1;
      b.id   = m_wr_awid;
      check(m_wr_awaddr[5:0] == 0, "AW address aligned to the beat");
      check(m_wr_awlen <= 63, $sformatf("awlen %0d above 63", m_wr_awlen));
      check((m_wr_awaddr >> 12) == ((m_wr_awaddr + 64 * b.len - 1) >> 12), $sformatf(
            "burst at %h of %0d beats crosses 4 KB", m_wr_awaddr, b.len));
      aw_queue.push_back(b);
      bursts++;
    end
    if (m_wr_wvalid && m_wr_wready) begin
      automatic burst_t b = aw_queue[0];
      automatic longint base = b.addr + 64 * w_beat;
      for (int i = 0; i < BEAT; i++) begin
        if (m_wr_wstrb[i]) begin
          check(exp_mem.exists(base + i), $sformatf("write outside a GET buffer at %h", base + i));
          mem[base+i] = m_wr_wdata[i*8+:8];
          cur_bytes.push_back(base + i);
        end
      end
      check(m_wr_wlast == (w_beat == b.len - 1), $sformatf("wlast at beat %0d of %0d", w_beat, b.len
            ));
      if (w_beat == b.len - 1) begin
        automatic bresp_t r;
        r.addr = cur_bytes;
        r.id   = b.id;
        r.due  = cycle + (fast ? 0 : $urandom_range(0, 40));
        b_pending.push_back(r);
        cur_bytes.delete();
        void'(aw_queue.pop_front());
        burst_done = 1;
        w_beat <= 0;
      end else begin
        w_beat <= w_beat + 1;
      end
    end
    aw_held <= aw_held + int'(m_wr_awvalid && m_wr_awready) - int'(burst_done);
  end

  // B responses, in order within an ID and random across IDs
  always @(posedge clk) begin
    m_wr_bvalid <= 0;
    if (b_pending.size() != 0) begin
      automatic int pick = -1;
      automatic int start = $urandom_range(0, b_pending.size() - 1);
      for (int k = 0; k < b_pending.size(); k++) begin
        automatic int j = (start + k) % b_pending.size();
        automatic bit oldest = 1;
        for (int m = 0; m < j; m++) if (b_pending[m].id == b_pending[j].id) oldest = 0;
        if (oldest && b_pending[j].due <= cycle) begin
          pick = j;
          break;
        end
      end
      if (pick >= 0) begin
        m_wr_bvalid <= 1;
        m_wr_bid <= b_pending[pick].id[7:0];
        foreach (b_pending[pick].addr[k]) acked[b_pending[pick].addr[k]] = 1;
        b_pending.delete(pick);
      end
    end
  end

  // Expected frames
  typedef struct {
    logic [7:0] src;
    logic [23:0] psn;
    longint addr[$];
    int results[$];
  } frame_t;
  frame_t frames[$];
  logic [63:0] exp_result_value[$];
  int exp_result_index[$];
  int exp_result_frame[$];
  int landed = 0;
  int land_cycle[$];
  int results_seen = 0;
  int next_slot = 0;
  longint cursor = 64'h0000_0010_0000_0000;

  function automatic bit frame_acked(input int f);
    foreach (frames[f].addr[k]) if (!acked.exists(frames[f].addr[k])) return 0;
    return 1;
  endfunction

  // Landed frames and results
  always @(posedge clk) begin
    if (result_valid) begin
      check(results_seen < exp_result_value.size(), "result without an atomic record");
      if (results_seen < exp_result_value.size()) begin
        check(result_index == exp_result_index[results_seen][4:0], $sformatf(
              "result index %0d expected %0d", result_index, exp_result_index[results_seen]));
        check(result_value == exp_result_value[results_seen], $sformatf(
              "result value %h expected %h", result_value, exp_result_value[results_seen]));
        check(exp_result_frame[results_seen] == landed, "result belongs to the next frame");
        check(frame_acked(landed), "result before the frame's B responses");
      end
      results_seen++;
    end
    if (land_done_valid) begin
      check(landed < frames.size(), "land_done without a frame");
      if (landed < frames.size()) begin
        check(land_done_peer == frames[landed].src && land_done_psn == frames[landed].psn,
              $sformatf(
              "land_done %0d/%06x expected %0d/%06x",
              land_done_peer,
              land_done_psn,
              frames[landed].src,
              frames[landed].psn
              ));
        check(frame_acked(landed), $sformatf("frame %0d landed before its B responses", landed));
        check(results_seen == frames[landed].results.size() + count_results_before(landed),
              "every result of the frame came first");
      end
      landed++;
      land_cycle.push_back(cycle);
    end
  end

  function automatic int count_results_before(input int f);
    int n = 0;
    for (int k = 0; k < f; k++) n += frames[k].results.size();
    return n;
  endfunction

  // Drive the RESP stream with blocking writes at the falling edge. Verilator
  // can commit two non-blocking writes of one signal in one time step out of
  // order when a waiting task makes them, which drops the beat that follows
  // an accepted one.
  task automatic falling_edge();
    if (clk) @(negedge clk);
  endtask

  // Build and send one RESP frame
  task automatic send_frame(input int records, input bit big);
    logic [7:0] body[$];
    frame_t fr;
    int nrec = 0;
    fr.src = 8'($urandom_range(0, 31));
    fr.psn = 24'($urandom);
    for (int r = 0; r < records; r++) begin
      int kind = big ? 0 : $urandom_range(0, 4);
      int slot = next_slot;
      int len;
      logic [15:0] aseq = 16'($urandom);
      next_slot = (next_slot + 1) % NUM_SLOTS;
      if (kind >= 3) begin
        logic [63:0] value = {$urandom, $urandom};
        len = 8;
        if (body.size() + 32 > 5120) break;
        body.push_back({(kind == 3) ? 4'd3 : 4'd4, 4'd0});
        body.push_back(8'd7);
        body.push_back(8'h12);
        body.push_back(8'h34);
        body.push_back(8'(slot >> 8));
        body.push_back(8'(slot));
        body.push_back(aseq[15:8]);
        body.push_back(aseq[7:0]);
        for (int k = 0; k < 8; k++) body.push_back(8'($urandom));
        for (int k = 0; k < 8; k++) body.push_back(value[63-8*k-:8]);
        for (int k = 0; k < 8; k++) body.push_back(8'd0);
        exp_result_value.push_back(value);
        exp_result_index.push_back(aseq % 32);
        exp_result_frame.push_back(frames.size());
        fr.results.push_back(1);
      end else begin
        longint laddr;
        if (big) len = 4096;
        else if ($urandom_range(0, 3) == 0) len = $urandom_range(1, 64);
        else len = $urandom_range(1, 4096);
        if (body.size() + 16 + ((len + 15) / 16) * 16 > 5120) break;
        // Place some buffers just below a 4 KB boundary
        if ($urandom_range(0, 2) == 0)
          cursor = ((cursor >> 12) + 1) * 4096 - $urandom_range(1, 200);
        laddr = cursor + $urandom_range(0, 63);
        cursor = laddr + len + $urandom_range(0, 100);
        laddr_of_slot[slot] = laddr;
        body.push_back({4'd2, 4'((len - 1) >> 8)});
        body.push_back(8'(len - 1));
        body.push_back(8'h56);
        body.push_back(8'h78);
        body.push_back(8'(slot >> 8));
        body.push_back(8'(slot));
        body.push_back(8'd0);
        body.push_back(8'd0);
        for (int k = 0; k < 8; k++) body.push_back(8'($urandom));
        for (int k = 0; k < len; k++) begin
          logic [7:0] v = 8'($urandom);
          body.push_back(v);
          exp_mem[laddr+k] = v;
          fr.addr.push_back(laddr + k);
        end
        while (body.size() % 16 != 0) body.push_back(8'd0);
      end
      nrec++;
    end
    frames.push_back(fr);

    // Descriptor, then the body beats
    falling_edge();
    s_resp_valid = 1;
    s_resp_src = fr.src;
    s_resp_psn = fr.psn;
    s_resp_records = 7'(nrec);
    s_resp_bytes = 13'(body.size());
    @(posedge clk);
    while (!s_resp_ready) @(posedge clk);
    falling_edge();
    s_resp_valid = 0;
    for (int b = 0; b < (body.size() + BEAT - 1) / BEAT; b++) begin
      logic [DATA_W-1:0] data = '0;
      for (int i = 0; i < BEAT; i++) if (b * BEAT + i < body.size()) data[i*8+:8] = body[b*BEAT+i];
      if (!fast) while ($urandom_range(0, 4) == 0) @(posedge clk);
      falling_edge();
      s_resp_body_valid = 1;
      s_resp_body_data  = data;
      s_resp_body_last  = (b == (body.size() + BEAT - 1) / BEAT - 1);
      @(posedge clk);
      while (!s_resp_body_ready) @(posedge clk);
      falling_edge();
      s_resp_body_valid = 0;
    end
  endtask

  task automatic wait_landed();
    while (landed < frames.size()) @(posedge clk);
  endtask

  initial begin
    int rate_start;
    int rate_first;
    int rate_cycles;
    repeat (5) @(posedge clk);
    rst <= 0;
    repeat (3) @(posedge clk);

    // Random frames of GET and atomic records
    $display("tb_resp_land: %0d random frames", RANDOM_FRAMES);
    for (int f = 0; f < RANDOM_FRAMES; f++) begin
      send_frame($urandom_range(1, 6), 0);
      if (f % 25 == 24) $display("tb_resp_land: %0d frames sent, %0d landed", f + 1, landed);
    end
    wait_landed();

    // Back-to-back 4 KB GET responses at full rate
    $display("tb_resp_land: %0d back-to-back 4 KB responses", RATE_FRAMES);
    fast = 1;
    repeat (4) @(posedge clk);
    rate_start = cycle;
    rate_first = frames.size();
    for (int f = 0; f < RATE_FRAMES; f++) send_frame(1, 1);
    wait_landed();
    // Measure between the first and last land_done, so latency drops out
    rate_cycles = land_cycle[frames.size()-1] - land_cycle[rate_first];
    $display("tb_resp_land: %0d cycles between land_done of frames 1 and %0d, first after %0d",
             rate_cycles, RATE_FRAMES, land_cycle[rate_first] - rate_start);
    check(rate_cycles <= (RATE_FRAMES - 1) * 66 + 2, "4 KB responses land at line rate");
    fast = 0;

    // Compare memory with the expected image
    repeat (50) @(posedge clk);
    foreach (exp_mem[a]) begin
      check(mem.exists(a) && mem[a] == exp_mem[a], $sformatf("memory byte %h", a));
    end
    check(mem.size() == exp_mem.size(), "no bytes beyond the GET buffers");
    check(results_seen == exp_result_value.size(), "every atomic result reported");
    check(landed == frames.size(), "every frame landed");
    check(b_pending.size() == 0 && aw_queue.size() == 0, "no write left open");
    check(land_idle, "idle at the end");
    $display("tb_resp_land: %0d frames, %0d bursts, %0d bytes, %0d results, %0d checks", landed,
             bursts, exp_mem.size(), results_seen, checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
