// Memory port testbench
module tb_axi_port;

  localparam integer DATA_W = 512;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer NUM_RD = 4;
  localparam integer NUM_WR = 4;
  localparam integer BURSTS = 80;
  localparam integer MAX_LEN = 7;
  localparam integer WATCHDOG = 200000;
  localparam longint WRITE_BASE = 64'h0000_0100_0000_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Client side
  logic [       NUM_RD-1:0] s_rd_arvalid;
  logic [       NUM_RD-1:0] s_rd_arready;
  logic [    NUM_RD*64-1:0] s_rd_araddr;
  logic [     NUM_RD*8-1:0] s_rd_arlen;
  logic [     NUM_RD*8-1:0] s_rd_arid;
  logic [       NUM_RD-1:0] s_rd_rvalid;
  logic [       NUM_RD-1:0] s_rd_rready;
  logic [       DATA_W-1:0] s_rd_rdata;
  logic [              7:0] s_rd_rid;
  logic                     s_rd_rlast;
  logic [              1:0] s_rd_rresp;

  logic [       NUM_WR-1:0] s_wr_awvalid;
  logic [       NUM_WR-1:0] s_wr_awready;
  logic [    NUM_WR*64-1:0] s_wr_awaddr;
  logic [     NUM_WR*8-1:0] s_wr_awlen;
  logic [     NUM_WR*8-1:0] s_wr_awid;
  logic [       NUM_WR-1:0] s_wr_wvalid;
  logic [       NUM_WR-1:0] s_wr_wready;
  logic [NUM_WR*DATA_W-1:0] s_wr_wdata;
  logic [NUM_WR*STRB_W-1:0] s_wr_wstrb;
  logic [       NUM_WR-1:0] s_wr_wlast;
  logic [       NUM_WR-1:0] s_wr_bvalid;
  logic [       NUM_WR-1:0] s_wr_bready;
  logic [              7:0] s_wr_bid;
  logic [              1:0] s_wr_bresp;

  // Memory side
  logic [              9:0] m_axi_awid;
  logic [             63:0] m_axi_awaddr;
  logic [              7:0] m_axi_awlen;
  logic [              2:0] m_axi_awsize;
  logic [              1:0] m_axi_awburst;
  logic                     m_axi_awvalid;
  logic                     m_axi_awready;
  logic [       DATA_W-1:0] m_axi_wdata;
  logic [       STRB_W-1:0] m_axi_wstrb;
  logic                     m_axi_wlast;
  logic                     m_axi_wvalid;
  logic                     m_axi_wready;
  logic [              9:0] m_axi_bid;
  logic [              1:0] m_axi_bresp;
  logic                     m_axi_bvalid;
  logic                     m_axi_bready;
  logic [              9:0] m_axi_arid;
  logic [             63:0] m_axi_araddr;
  logic [              7:0] m_axi_arlen;
  logic [              2:0] m_axi_arsize;
  logic [              1:0] m_axi_arburst;
  logic                     m_axi_arvalid;
  logic                     m_axi_arready;
  logic [              9:0] m_axi_rid;
  logic [       DATA_W-1:0] m_axi_rdata;
  logic [              1:0] m_axi_rresp;
  logic                     m_axi_rlast;
  logic                     m_axi_rvalid;
  logic                     m_axi_rready;
  logic                     port_idle;
  logic [              1:0] cnt_mem_errors;

  mr_axi_port #(
      .DATA_W(DATA_W),
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_rd_arvalid(s_rd_arvalid),
      .s_rd_arready(s_rd_arready),
      .s_rd_araddr(s_rd_araddr),
      .s_rd_arlen(s_rd_arlen),
      .s_rd_arid(s_rd_arid),
      .s_rd_rvalid(s_rd_rvalid),
      .s_rd_rready(s_rd_rready),
      .s_rd_rdata(s_rd_rdata),
      .s_rd_rid(s_rd_rid),
      .s_rd_rlast(s_rd_rlast),
      .s_rd_rresp(s_rd_rresp),
      .s_wr_awvalid(s_wr_awvalid),
      .s_wr_awready(s_wr_awready),
      .s_wr_awaddr(s_wr_awaddr),
      .s_wr_awlen(s_wr_awlen),
      .s_wr_awid(s_wr_awid),
      .s_wr_wvalid(s_wr_wvalid),
      .s_wr_wready(s_wr_wready),
      .s_wr_wdata(s_wr_wdata),
      .s_wr_wstrb(s_wr_wstrb),
      .s_wr_wlast(s_wr_wlast),
      .s_wr_bvalid(s_wr_bvalid),
      .s_wr_bready(s_wr_bready),
      .s_wr_bid(s_wr_bid),
      .s_wr_bresp(s_wr_bresp),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .port_idle(port_idle),
      .cnt_mem_errors(cnt_mem_errors)
  );

  typedef struct {
    int unsigned id;
    longint      addr;
    int unsigned len;
    int unsigned beat;
    longint      due;
  } burst_t;

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Read-only memory contents, a function of the beat address
  function automatic logic [DATA_W-1:0] pattern(input longint addr);
    logic [DATA_W-1:0] v;
    for (int j = 0; j < DATA_W / 32; j++) begin
      v[j*32+:32] = 32'(addr * 64'd2654435761 + 64'(j) * 64'd40503) ^ 32'(addr >> 9);
    end
    return v;
  endfunction

  // Responses other than OKAY, a function of the beat or burst address, so
  // that a client can check the response it is passed
  function automatic logic [1:0] resp_of(input longint addr, input int percent);
    int unsigned h;
    h = 32'(addr * 64'd2246822519) ^ 32'(addr >> 13);
    h = h ^ (h >> 15);
    if (h % 100 >= percent) return 2'b00;
    return 2'(1 + (h >> 8) % 3);
  endfunction

  function automatic logic [1:0] read_resp(input longint addr);
    return resp_of(addr, 20);
  endfunction

  function automatic logic [1:0] write_resp(input longint addr);
    return resp_of(addr ^ 64'h5A5A_0000, 40);
  endfunction

  function automatic logic [DATA_W-1:0] random_beat();
    logic [DATA_W-1:0] v;
    for (int j = 0; j < DATA_W / 32; j++) v[j*32+:32] = $urandom;
    return v;
  endfunction

  // Client models
  burst_t rd_expect[NUM_RD][$];
  burst_t wr_data_left[NUM_WR][$];
  burst_t wr_expect_b[NUM_WR][$];
  logic [DATA_W-1:0] wr_beats[NUM_WR][$];
  logic [STRB_W-1:0] wr_strbs[NUM_WR][$];
  int unsigned rd_issued[NUM_RD];
  int unsigned wr_issued[NUM_WR];
  int unsigned rd_done_bursts = 0;
  int unsigned wr_done_bursts = 0;
  int unsigned ooo_reads = 0;
  logic [DATA_W-1:0] expect_mem[longint];

  // Memory model state
  burst_t mem_rd[$];
  burst_t mem_aw[$];
  burst_t mem_b[$];
  logic [DATA_W-1:0] mem[longint];
  bit r_presenting = 0;
  int r_index = 0;
  bit b_presenting = 0;
  int b_index = 0;
  int unsigned w_burst = 0;

  function automatic burst_t new_read(int k);
    burst_t b;
    b.id   = (k == 1) ? $urandom_range(0, 255) : $urandom_range(0, 3);
    b.addr = (64'(k) << 24) + 64'($urandom_range(0, 4095)) * 64;
    b.len  = $urandom_range(0, MAX_LEN);
    b.beat = 0;
    b.due  = 0;
    return b;
  endfunction

  // Oldest burst with the given ID in a list
  function automatic int oldest_of(ref burst_t q[$], input int unsigned id);
    foreach (q[i]) if (q[i].id == id) return i;
    return -1;
  endfunction

  function automatic bit is_oldest(ref burst_t q[$], input int idx);
    for (int i = 0; i < idx; i++) if (q[i].id == q[idx].id) return 0;
    return 1;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
  end

  // Read clients
  always @(posedge clk) begin
    if (rst) begin
      s_rd_arvalid <= '0;
      s_rd_rready  <= '0;
    end else begin
      for (int k = 0; k < NUM_RD; k++) begin
        // Check read data
        if (s_rd_rvalid[k] && s_rd_rready[k]) begin
          int idx;
          idx = oldest_of(rd_expect[k], s_rd_rid);
          check(idx >= 0, $sformatf("read client %0d got unknown id %0d", k, s_rd_rid));
          if (idx >= 0) begin
            burst_t e;
            e = rd_expect[k][idx];
            if (idx != 0) ooo_reads++;
            check(s_rd_rdata == pattern(e.addr + 64'(e.beat) * 64), $sformatf(
                  "read client %0d id %0d beat %0d data", k, e.id, e.beat));
            check(s_rd_rlast == (e.beat == e.len), $sformatf(
                  "read client %0d id %0d rlast at beat %0d", k, e.id, e.beat));
            check(s_rd_rresp == read_resp(e.addr + 64'(e.beat) * 64), $sformatf(
                  "read client %0d id %0d beat %0d rresp", k, e.id, e.beat));
            if (e.beat == e.len) begin
              rd_expect[k].delete(idx);
              rd_done_bursts++;
            end else begin
              rd_expect[k][idx].beat++;
            end
          end
        end
        for (int other = 0; other < NUM_RD; other++) begin
          if (other != k && s_rd_rvalid[other] && s_rd_rvalid[k])
            check(0, "read data to two clients");
        end

        // Issue reads
        if (s_rd_arvalid[k] && s_rd_arready[k]) begin
          burst_t b;
          b.id   = s_rd_arid[k*8+:8];
          b.addr = s_rd_araddr[k*64+:64];
          b.len  = s_rd_arlen[k*8+:8];
          b.beat = 0;
          rd_expect[k].push_back(b);
          rd_issued[k]++;
          s_rd_arvalid[k] <= 1'b0;
        end
        if (!(s_rd_arvalid[k] && !s_rd_arready[k]) && rd_issued[k] < BURSTS && $urandom_range(
                0, 99
            ) < 40) begin
          burst_t b;
          b = new_read(k);
          s_rd_arvalid[k] <= 1'b1;
          s_rd_araddr[k*64+:64] <= b.addr;
          s_rd_arlen[k*8+:8] <= 8'(b.len);
          s_rd_arid[k*8+:8] <= 8'(b.id);
        end
        s_rd_rready[k] <= ($urandom_range(0, 99) < 75);
      end
    end
  end

  // Write clients
  always @(posedge clk) begin
    if (rst) begin
      s_wr_awvalid <= '0;
      s_wr_wvalid  <= '0;
      s_wr_bready  <= '0;
    end else begin
      for (int k = 0; k < NUM_WR; k++) begin
        // Check write responses
        if (s_wr_bvalid[k] && s_wr_bready[k]) begin
          int idx;
          idx = oldest_of(wr_expect_b[k], s_wr_bid);
          check(idx >= 0, $sformatf("write client %0d got B for unknown id %0d", k, s_wr_bid));
          if (idx >= 0) begin
            check(s_wr_bresp == write_resp(wr_expect_b[k][idx].addr), $sformatf(
                  "write client %0d id %0d bresp", k, s_wr_bid));
            check(wr_expect_b[k][idx].beat == wr_expect_b[k][idx].len + 1, $sformatf(
                  "write client %0d B before its data", k));
            wr_expect_b[k].delete(idx);
            wr_done_bursts++;
          end
        end

        // Write beats
        if (s_wr_wvalid[k] && s_wr_wready[k]) begin
          wr_data_left[k][0].beat++;
          void'(wr_beats[k].pop_front());
          void'(wr_strbs[k].pop_front());
          for (int i = 0; i < wr_expect_b[k].size(); i++) begin
            if (wr_expect_b[k][i].addr == wr_data_left[k][0].addr) wr_expect_b[k][i].beat++;
          end
          if (wr_data_left[k][0].beat > wr_data_left[k][0].len) void'(wr_data_left[k].pop_front());
          s_wr_wvalid[k] <= 1'b0;
        end
        if (!(s_wr_wvalid[k] && !s_wr_wready[k])) begin
          if (wr_beats[k].size() != 0 && wr_data_left[k].size() != 0 && $urandom_range(
                  0, 99
              ) < 80) begin
            s_wr_wvalid[k] <= 1'b1;
            s_wr_wdata[k*DATA_W+:DATA_W] <= wr_beats[k][0];
            s_wr_wstrb[k*STRB_W+:STRB_W] <= wr_strbs[k][0];
            s_wr_wlast[k] <= (wr_data_left[k][0].beat == wr_data_left[k][0].len);
          end
        end

        // Issue writes to fresh addresses and record the expected image
        if (s_wr_awvalid[k] && s_wr_awready[k]) begin
          burst_t b;
          b.id   = s_wr_awid[k*8+:8];
          b.addr = s_wr_awaddr[k*64+:64];
          b.len  = s_wr_awlen[k*8+:8];
          b.beat = 0;
          wr_data_left[k].push_back(b);
          wr_expect_b[k].push_back(b);
          for (int beat = 0; beat <= b.len; beat++) begin
            logic [DATA_W-1:0] d;
            logic [STRB_W-1:0] s;
            logic [DATA_W-1:0] e;
            d = random_beat();
            s = {$urandom, $urandom};
            if ($urandom_range(0, 3) == 0) s = '1;
            e = '0;
            for (int y = 0; y < STRB_W; y++) if (s[y]) e[y*8+:8] = d[y*8+:8];
            wr_beats[k].push_back(d);
            wr_strbs[k].push_back(s);
            expect_mem[b.addr+64'(beat)*64] = e;
          end
          wr_issued[k]++;
          s_wr_awvalid[k] <= 1'b0;
        end
        if (!(s_wr_awvalid[k] && !s_wr_awready[k]) && wr_issued[k] < BURSTS && $urandom_range(
                0, 99
            ) < 30) begin
          s_wr_awvalid[k] <= 1'b1;
          s_wr_awaddr[k*64+:64] <= WRITE_BASE + (64'(k) << 32) +
              64'(wr_issued[k]) * 64 * (MAX_LEN + 1);
          s_wr_awlen[k*8+:8] <= 8'($urandom_range(0, MAX_LEN));
          s_wr_awid[k*8+:8] <= 8'($urandom_range(0, 3));
        end
        s_wr_bready[k] <= ($urandom_range(0, 99) < 70);
      end
    end
  end

  // Memory model: reads out of order between IDs, in order within one
  always @(posedge clk) begin
    if (rst) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      r_presenting = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t b;
        check(m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01, "AR size and burst");
        b.id   = m_axi_arid;
        b.addr = m_axi_araddr;
        b.len  = m_axi_arlen;
        b.beat = 0;
        mem_rd.push_back(b);
      end
      if (r_presenting && m_axi_rready) begin
        if (mem_rd[r_index].beat == mem_rd[r_index].len) mem_rd.delete(r_index);
        else mem_rd[r_index].beat++;
        r_presenting = 0;
      end
      if (!r_presenting && mem_rd.size() != 0 && $urandom_range(0, 99) < 85) begin
        int pick;
        pick = $urandom_range(0, mem_rd.size() - 1);
        while (!is_oldest(mem_rd, pick)) pick--;
        r_index = pick;
        r_presenting = 1;
        m_axi_rid   <= 10'(mem_rd[pick].id);
        m_axi_rdata <= pattern(mem_rd[pick].addr + 64'(mem_rd[pick].beat) * 64);
        m_axi_rlast <= (mem_rd[pick].beat == mem_rd[pick].len);
        m_axi_rresp <= read_resp(mem_rd[pick].addr + 64'(mem_rd[pick].beat) * 64);
      end
      m_axi_rvalid  <= r_presenting;
      m_axi_arready <= ($urandom_range(0, 99) < 60);
    end
  end

  // Memory model: writes in AW order, responses after random delays
  always @(posedge clk) begin
    if (rst) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      b_presenting = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t b;
        check(m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01, "AW size and burst");
        b.id   = m_axi_awid;
        b.addr = m_axi_awaddr;
        b.len  = m_axi_awlen;
        b.beat = 0;
        mem_aw.push_back(b);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        burst_t b;
        longint a;
        logic [DATA_W-1:0] old;
        b   = mem_aw[0];
        a   = b.addr + 64'(b.beat) * 64;
        old = mem.exists(a) ? mem[a] : '0;
        for (int y = 0; y < STRB_W; y++) if (m_axi_wstrb[y]) old[y*8+:8] = m_axi_wdata[y*8+:8];
        mem[a] = old;
        check(m_axi_wlast == (b.beat == b.len), $sformatf("wlast at beat %0d of %0d", b.beat, b.len
              ));
        if (b.beat == b.len) begin
          b.due = cycle + $urandom_range(0, 20);
          mem_b.push_back(b);
          void'(mem_aw.pop_front());
        end else begin
          mem_aw[0].beat++;
        end
      end
      if (b_presenting && m_axi_bready) begin
        mem_b.delete(b_index);
        b_presenting = 0;
      end
      if (!b_presenting && mem_b.size() != 0) begin
        int pick;
        pick = $urandom_range(0, mem_b.size() - 1);
        while (!is_oldest(mem_b, pick)) pick--;
        if (mem_b[pick].due <= cycle) begin
          b_index = pick;
          b_presenting = 1;
          m_axi_bid   <= 10'(mem_b[pick].id);
          m_axi_bresp <= write_resp(mem_b[pick].addr);
        end
      end
      m_axi_bvalid  <= b_presenting;
      m_axi_awready <= ($urandom_range(0, 99) < 60);
      m_axi_wready  <= (mem_aw.size() != 0) && ($urandom_range(0, 99) < 75);
    end
  end

  // Count responses other than OKAY at the master, and check that each cycle's
  // count leaves the port a cycle later
  int unsigned errors_returned = 0;
  int unsigned errors_counted = 0;
  int unsigned error_pairs = 0;
  int unsigned errors_last = 0;

  always @(posedge clk) begin
    int unsigned now;
    now = int'(m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00) +
        int'(m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);
    if (rst) begin
      now = 0;
    end else begin
      check(int'(cnt_mem_errors) == errors_last, $sformatf(
            "%0d memory errors counted, %0d returned a cycle earlier", cnt_mem_errors, errors_last));
      errors_counted += cnt_mem_errors;
    end
    errors_returned += now;
    if (now == 2) error_pairs++;
    errors_last = now;
  end

  // Reset, run to completion and compare the memory image
  int unsigned total;
  initial begin
    s_rd_araddr = '0;
    s_rd_arlen  = '0;
    s_rd_arid   = '0;
    s_wr_awaddr = '0;
    s_wr_awlen  = '0;
    s_wr_awid   = '0;
    s_wr_wdata  = '0;
    s_wr_wstrb  = '0;
    s_wr_wlast  = '0;
    m_axi_rid   = '0;
    m_axi_rdata = '0;
    m_axi_rlast = 1'b0;
    m_axi_rresp = '0;
    m_axi_bid   = '0;
    m_axi_bresp = '0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    $display("axi_port: reset released, %0d bursts per client each way", BURSTS);
    total = BURSTS * (NUM_RD + NUM_WR);
    while (rd_done_bursts + wr_done_bursts < total) begin
      repeat (500) @(posedge clk);
      $display("axi_port: cycle %0d, %0d reads and %0d writes complete", cycle, rd_done_bursts,
               wr_done_bursts);
    end
    repeat (5) @(posedge clk);
    check(port_idle === 1'b1, "port_idle after all responses");
    foreach (expect_mem[a]) begin
      check(mem.exists(a) && mem[a] == expect_mem[a], $sformatf("memory beat at %h", a));
    end
    $display("axi_port: %0d memory beats compared, %0d read beats returned out of order",
             expect_mem.size(), ooo_reads);
    if (ooo_reads == 0) check(0, "no read returned out of order");
    $display("axi_port: %0d responses other than OKAY, %0d counted, %0d cycles with two",
             errors_returned, errors_counted, error_pairs);
    check(errors_counted == errors_returned, "every memory error counted");
    check(error_pairs != 0, "an R and a B error in one cycle");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
