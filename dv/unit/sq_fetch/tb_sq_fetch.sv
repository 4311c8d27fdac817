// Fetcher and WQE image testbench
`timescale 1ns / 1ps

module tb_sq_fetch #(
    parameter int DATA_W = 512,
    parameter int SLOT_W = 10
);

  localparam int BPB = DATA_W / 256;
  // Image read latency in cycles
  localparam int IMG_LATENCY = 3;
  int WATCHDOG_CYCLES = 2_000_000;
  localparam longint RING_BASE = 64'h0000_0001_FFFF_C000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DUT ports
  logic                  cfg_enable;
  logic [          63:0] cfg_sq_base;
  logic [           3:0] cfg_sq_size_log2;
  logic [          15:0] sq_tail;
  logic [          15:0] sq_head;
  logic                  sq_ring_reset;
  logic                  arvalid;
  logic                  arready;
  logic [          63:0] araddr;
  logic [           7:0] arlen;
  logic [           7:0] arid;
  logic                  rvalid;
  logic                  rready;
  logic [    DATA_W-1:0] rdata;
  logic                  rlast;
  logic                  img_wr_valid;
  logic [    SLOT_W-1:0] img_wr_slot;
  logic [    DATA_W-1:0] img_wr_data;
  logic [DATA_W/256-1:0] img_wr_block_en;
  logic                  wqe_valid;
  logic                  wqe_ready;
  logic [    SLOT_W-1:0] wqe_slot;
  logic [         255:0] wqe_header;
  logic                  fetch_idle;
  logic                  rd0_valid;
  logic                  rd0_ready;
  logic [    SLOT_W-1:0] rd0_slot;
  logic                  rd0_rvalid;
  logic [        1023:0] rd0_rdata;
  logic                  rd1_valid;
  logic                  rd1_ready;
  logic [    SLOT_W-1:0] rd1_slot;
  logic                  rd1_rvalid;
  logic [         255:0] rd1_rdata;

  mr_sq_fetch #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .cfg_sq_base(cfg_sq_base),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .sq_tail(sq_tail),
      .sq_head(sq_head),
      .sq_ring_reset(sq_ring_reset),
      .m_rd_arvalid(arvalid),
      .m_rd_arready(arready),
      .m_rd_araddr(araddr),
      .m_rd_arlen(arlen),
      .m_rd_arid(arid),
      .m_rd_rvalid(rvalid),
      .m_rd_rready(rready),
      .m_rd_rdata(rdata),
      .m_rd_rid(8'd0),
      .m_rd_rlast(rlast),
      .m_rd_rresp(2'b00),
      .img_wr_valid(img_wr_valid),
      .img_wr_slot(img_wr_slot),
      .img_wr_data(img_wr_data),
      .img_wr_block_en(img_wr_block_en),
      .m_wqe_valid(wqe_valid),
      .m_wqe_ready(wqe_ready),
      .m_wqe_slot(wqe_slot),
      .m_wqe_header(wqe_header),
      .fetch_idle(fetch_idle)
  );

  mr_wqe_store #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) store (
      .clk(clk),
      .rst(rst),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .img_wr_valid(img_wr_valid),
      .img_wr_slot(img_wr_slot),
      .img_wr_data(img_wr_data),
      .img_wr_block_en(img_wr_block_en),
      .s_rd0_valid(rd0_valid),
      .s_rd0_ready(rd0_ready),
      .s_rd0_slot(rd0_slot),
      .rd0_rvalid(rd0_rvalid),
      .rd0_rdata(rd0_rdata),
      .s_rd1_valid(rd1_valid),
      .s_rd1_ready(rd1_ready),
      .s_rd1_slot(rd1_slot),
      .rd1_rvalid(rd1_rvalid),
      .rd1_rdata(rd1_rdata)
  );

  // Test settings
  int latency_min;
  int latency_max;
  int ar_ready_pct;
  int r_gap_pct;
  int wqe_ready_pct;
  int wqes_per_phase;
  bit rate_mode;

  // Counters and status
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  // Ring model, by unbounded block count
  logic [255:0] content[longint];
  logic [255:0] mem_pos[0:(1<<SLOT_W)-1];
  longint exp_count_q[$];
  int exp_blocks_q[$];
  longint posted;
  longint tail;
  longint head;
  int ring_size;
  longint next_write;
  int delivered;

  // Completions waiting for their image reads
  longint done_count_q[$];
  int done_blocks_q[$];
  longint done_due_q[$];
  int done_reads_q[$];

  // Store reads waiting for issue and for data
  longint rd0_req_q[$];
  int rd0_req_blocks_q[$];
  int rd0_req_index_q[$];
  longint rd1_req_q[$];
  int rd1_req_index_q[$];
  longint rd0_pend_count_q[$];
  int rd0_pend_blocks_q[$];
  int rd0_pend_index_q[$];
  longint rd0_pend_due_q[$];
  longint rd1_pend_count_q[$];
  int rd1_pend_index_q[$];
  longint rd1_pend_due_q[$];
  int wqe_serial;
  int done_serial_base;

  assign sq_tail = tail[15:0];
  assign sq_head = head[15:0];
  assign cfg_sq_base = RING_BASE;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Cycle counter and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: tail %0d head %0d posted %0d written %0d delivered %0d expected %0d",
               tail, head, posted, next_write, delivered, exp_count_q.size());
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // AXI read model, in order on one ID
  longint ar_addr_q[$];
  int ar_beats_q[$];
  longint ar_due_q[$];
  int r_beat;

  always @(posedge clk) begin
    if (rst) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      r_beat = 0;
      ar_addr_q.delete();
      ar_beats_q.delete();
      ar_due_q.delete();
    end else begin
      if (arvalid && arready) begin
        longint offset;
        longint first_page;
        longint last_page;
        checks++;
        offset = araddr - RING_BASE;
        first_page = araddr >> 12;
        last_page = (araddr + (arlen + 1) * (DATA_W / 8) - 1) >> 12;
        if (arid != 8'd0) fail($sformatf("AR id %0d is not 0", arid));
        if (araddr % (DATA_W / 8) != 0)
          fail($sformatf("AR address %h is not beat aligned", araddr));
        if (first_page != last_page) fail($sformatf("AR %h len %0d crosses 4 KB", araddr, arlen));
        if (offset < 0 || offset + (arlen + 1) * (DATA_W / 8) > ring_size * 32)
          fail($sformatf("AR %h len %0d leaves the ring", araddr, arlen));
        ar_addr_q.push_back(araddr);
        ar_beats_q.push_back(arlen + 1);
        ar_due_q.push_back(cycle + $urandom_range(latency_max, latency_min));
      end
      arready <= ($urandom_range(99, 0) < ar_ready_pct);

      if (rvalid && rready) begin
        r_beat++;
        if (r_beat == ar_beats_q[0]) begin
          r_beat = 0;
          void'(ar_addr_q.pop_front());
          void'(ar_beats_q.pop_front());
          void'(ar_due_q.pop_front());
        end
      end
      if (ar_addr_q.size() > 0 && ar_due_q[0] <= cycle && (!rvalid || rready) && ($urandom_range(
              99, 0
          ) >= r_gap_pct)) begin
        int pos;
        pos = int'((ar_addr_q[0] - RING_BASE) / 32) + r_beat * BPB;
        for (int j = 0; j < BPB; j++) rdata[j*256+:256] <= mem_pos[(pos+j)%ring_size];
        rlast  <= (r_beat == ar_beats_q[0] - 1);
        rvalid <= 1'b1;
      end else if (rready) begin
        rvalid <= 1'b0;
      end
    end
  end

  // Image writes against the ring model
  always @(posedge clk) begin
    if (!rst && img_wr_valid) begin
      for (int j = 0; j < BPB; j++) begin
        if (img_wr_block_en[j]) begin
          checks++;
          if ((next_write % ring_size) != (img_wr_slot + j))
            fail($sformatf(
                 "image write slot %0d lane %0d, expected block %0d", img_wr_slot, j, next_write));
          else if (img_wr_data[j*256+:256] !== content[next_write])
            fail($sformatf("image write data of block %0d differs", next_write));
          if (next_write >= head + ring_size)
            fail($sformatf("block %0d written beyond head %0d plus size", next_write, head));
          next_write++;
        end
      end
    end
  end

  // Headers only after their last block write, checked between edges
  always @(negedge clk) begin
    if (!rst && wqe_valid) begin
      if (exp_count_q.size() == 0) begin
        fail("header presented with none expected");
      end else if (next_write < exp_count_q[0] + exp_blocks_q[0]) begin
        fail($sformatf(
             "header of block %0d presented before its blocks were written", exp_count_q[0]));
      end
    end
  end

  // Header stream against the ring model
  always @(posedge clk) begin
    if (rst) begin
      wqe_ready <= 1'b0;
    end else begin
      if (wqe_valid && wqe_ready && exp_count_q.size() > 0) begin
        longint count;
        int blocks;
        count  = exp_count_q.pop_front();
        blocks = exp_blocks_q.pop_front();
        checks++;
        if (wqe_slot != count % ring_size)
          fail($sformatf("header slot %0d, expected %0d", wqe_slot, count % ring_size));
        if (wqe_header !== content[count]) fail($sformatf("header of block %0d differs", count));
        delivered++;
        // Read the WQE back from the image, except when measuring the rate
        if (!rate_mode) begin
          rd0_req_q.push_back(count);
          rd0_req_blocks_q.push_back(blocks);
          rd0_req_index_q.push_back(wqe_serial);
          rd1_req_q.push_back(count);
          rd1_req_index_q.push_back(wqe_serial);
        end
        done_count_q.push_back(count);
        done_blocks_q.push_back(blocks);
        done_due_q.push_back(cycle + (rate_mode ? 4 : $urandom_range(60, 4)));
        done_reads_q.push_back(rate_mode ? 2 : 0);
        wqe_serial++;
      end
      wqe_ready <= ($urandom_range(99, 0) < wqe_ready_pct);
    end
  end

  // Image reads of delivered WQEs, port 1 requested at random
  always @(posedge clk) begin
    if (rst) begin
      rd0_valid <= 1'b0;
      rd1_valid <= 1'b0;
    end else begin
      if (rd0_valid && rd0_ready) begin
        rd0_pend_count_q.push_back(rd0_req_q.pop_front());
        rd0_pend_blocks_q.push_back(rd0_req_blocks_q.pop_front());
        rd0_pend_index_q.push_back(rd0_req_index_q.pop_front());
        rd0_pend_due_q.push_back(cycle + IMG_LATENCY);
      end
      if (rd1_valid && rd1_ready) begin
        rd1_pend_count_q.push_back(rd1_req_q.pop_front());
        rd1_pend_index_q.push_back(rd1_req_index_q.pop_front());
        rd1_pend_due_q.push_back(cycle + IMG_LATENCY);
      end

      // Check returned data on its exact cycle
      if (rd0_rvalid) begin
        if (rd0_pend_due_q.size() == 0 || rd0_pend_due_q[0] != cycle) begin
          fail("port 0 data returned on the wrong cycle");
        end else begin
          longint count;
          int blocks;
          int index;
          count  = rd0_pend_count_q.pop_front();
          blocks = rd0_pend_blocks_q.pop_front();
          index  = rd0_pend_index_q.pop_front();
          void'(rd0_pend_due_q.pop_front());
          for (int k = 0; k < blocks; k++) begin
            checks++;
            if (rd0_rdata[k*256+:256] !== content[count+k])
              fail($sformatf("port 0 block %0d of slot %0d differs", k, count % ring_size));
          end
          done_reads_q[index-done_serial_base]++;
        end
      end else if (rd0_pend_due_q.size() > 0 && rd0_pend_due_q[0] <= cycle) begin
        fail("port 0 data missing");
      end
      if (rd1_rvalid) begin
        if (rd1_pend_due_q.size() == 0 || rd1_pend_due_q[0] != cycle) begin
          fail("port 1 data returned on the wrong cycle");
        end else begin
          longint count;
          int index;
          count = rd1_pend_count_q.pop_front();
          index = rd1_pend_index_q.pop_front();
          void'(rd1_pend_due_q.pop_front());
          checks++;
          if (rd1_rdata !== content[count])
            fail($sformatf("port 1 header of slot %0d differs", count % ring_size));
          done_reads_q[index-done_serial_base]++;
        end
      end else if (rd1_pend_due_q.size() > 0 && rd1_pend_due_q[0] <= cycle) begin
        fail("port 1 data missing");
      end

      // Present the next requests, holding each until accepted
      if (!rd0_valid || rd0_ready) begin
        if (rd0_req_q.size() > 0 && $urandom_range(99, 0) < 70) begin
          rd0_valid <= 1'b1;
          rd0_slot  <= rd0_req_q[0] % ring_size;
        end else begin
          rd0_valid <= 1'b0;
        end
      end
      if (!rd1_valid || rd1_ready) begin
        if (rd1_req_q.size() > 0 && $urandom_range(99, 0) < 40) begin
          rd1_valid <= 1'b1;
          rd1_slot  <= rd1_req_q[0] % ring_size;
        end else begin
          rd1_valid <= 1'b0;
        end
      end
    end
  end

  // Completion: head moves in ring order once both image reads are checked
  always @(posedge clk) begin
    if (!rst && done_count_q.size() > 0 && done_due_q[0] <= cycle && done_reads_q[0] == 2) begin
      head <= head + done_blocks_q[0];
      void'(done_count_q.pop_front());
      void'(done_blocks_q.pop_front());
      void'(done_due_q.pop_front());
      void'(done_reads_q.pop_front());
      done_serial_base++;
    end
  end

  // Drive the doorbell and ring controls with blocking writes at the falling
  // edge. Verilator can commit two non-blocking writes of one signal in one
  // time step out of order when a waiting task makes them, which left an
  // older doorbell value in place.
  task automatic falling_edge();
    if (clk) @(negedge clk);
  endtask

  // Software: write one WQE into the ring model
  task automatic post_wqe(input int field, input int blocks);
    if (posted + blocks > head + ring_size) begin
      falling_edge();
      tail = posted;
      while (posted + blocks > head + ring_size) @(posedge clk);
    end
    for (int k = 0; k < blocks; k++) begin
      logic [255:0] block;
      block = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (k == 0) block[23:16] = field[7:0];
      content[posted+k] = block;
      mem_pos[(posted+k)%ring_size] = block;
    end
    exp_count_q.push_back(posted);
    exp_blocks_q.push_back(blocks);
    posted += blocks;
  endtask

  task automatic ring_doorbell(input longint value);
    @(posedge clk);
    falling_edge();
    tail = value;
  endtask

  // Software: one phase on a ring of 2**size_log2 blocks
  task automatic run_phase(input int size_log2, input int wqes, input bit resize = 1'b1);
    longint start_cycle;
    int start_delivered;
    $display("phase: ring of %0d blocks, %0d WQEs", 1 << size_log2, wqes);

    // Resize the ring, which clears the pointers
    if (resize) begin
      @(posedge clk);
      falling_edge();
      cfg_sq_size_log2 = size_log2[3:0];
      sq_ring_reset = 1'b1;
      tail = 0;
      head <= 0;
      @(posedge clk);
      falling_edge();
      sq_ring_reset = 1'b0;
    end
    ring_size = 1 << size_log2;
    posted = 0;
    next_write = 0;
    content.delete();
    start_cycle = cycle;
    start_delivered = delivered;

    for (int n = 0; n < wqes; n++) begin
      int field;
      int blocks;
      int pick;
      pick = $urandom_range(99, 0);
      if (rate_mode || pick < 55) begin
        field  = 1;
        blocks = 1;
      end else if (pick < 85) begin
        field  = $urandom_range(4, 2);
        blocks = field;
      end else if (pick < 92) begin
        field  = 0;
        blocks = 1;
      end else begin
        field  = $urandom_range(255, 5);
        blocks = 1;
      end
      post_wqe(field, blocks);

      // Ring the doorbell now and then, sometimes cutting a WQE
      if (rate_mode) begin
        if (posted - tail >= 32) ring_doorbell(posted);
      end else begin
        pick = $urandom_range(99, 0);
        if (pick < 20) ring_doorbell(posted);
        else if (pick < 30) ring_doorbell(tail + $urandom_range(int'(posted - tail), 0));
      end

      // Pause fetching now and then
      if (!rate_mode && $urandom_range(999, 0) < 5) begin
        @(posedge clk);
        cfg_enable <= 1'b0;
        repeat ($urandom_range(40, 1)) @(posedge clk);
        cfg_enable <= 1'b1;
      end
    end
    ring_doorbell(posted);

    // Drain and check the idle flag
    while (delivered - start_delivered < wqes || done_count_q.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    checks++;
    if (!fetch_idle) fail("fetch_idle low after the ring drained");
    if (exp_count_q.size() != 0) fail("headers left undelivered");
    $display("phase: done, %0d WQEs in %0d cycles (%0.3f WQE a cycle)", wqes, cycle - start_cycle,
             real'(wqes) / real'(cycle - start_cycle));
    if (rate_mode && real'(wqes) / real'(cycle - start_cycle) < 0.5)
      fail("header rate below 0.5 WQE a cycle");
  endtask

  // Reset in the middle of fetching, then run without a ring resize
  task automatic reset_in_traffic(input int size_log2);
    int wait_cycles;
    wait_cycles = $urandom_range(800, 100);
    $display("reset: after %0d cycles of traffic", wait_cycles);
    fork
      run_phase(size_log2, 100000);
      repeat (wait_cycles) @(posedge clk);
    join_any
    disable fork;
    rst <= 1'b1;
    @(posedge clk);
    falling_edge();
    tail = 0;
    head <= 0;
    posted = 0;
    next_write = 0;
    content.delete();
    exp_count_q.delete();
    exp_blocks_q.delete();
    done_count_q.delete();
    done_blocks_q.delete();
    done_due_q.delete();
    done_reads_q.delete();
    rd0_req_q.delete();
    rd0_req_blocks_q.delete();
    rd0_req_index_q.delete();
    rd1_req_q.delete();
    rd1_req_index_q.delete();
    rd0_pend_count_q.delete();
    rd0_pend_blocks_q.delete();
    rd0_pend_index_q.delete();
    rd0_pend_due_q.delete();
    rd1_pend_count_q.delete();
    rd1_pend_index_q.delete();
    rd1_pend_due_q.delete();
    done_serial_base = wqe_serial;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    checks++;
    if (wqe_valid || img_wr_valid || arvalid) fail("fetcher active right after reset");
  endtask

  initial begin
    if (!$value$plusargs("latency_min=%d", latency_min)) latency_min = 4;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 60;
    if (!$value$plusargs("wqes=%d", wqes_per_phase)) wqes_per_phase = 1500;
    void'($value$plusargs("watchdog=%d", WATCHDOG_CYCLES));
    rate_mode = $test$plusargs("rate");
    ar_ready_pct = rate_mode ? 100 : 60;
    r_gap_pct = rate_mode ? 0 : 30;
    wqe_ready_pct = rate_mode ? 100 : 50;
    if (rate_mode) begin
      latency_min = 115;
      latency_max = 115;
    end
    $display("start: latency %0d to %0d cycles, %s", latency_min, latency_max,
             rate_mode ? "rate mode" : "random mode");

    cfg_enable = 1'b0;
    cfg_sq_size_log2 = 4'(SLOT_W);
    sq_ring_reset = 1'b0;
    tail = 0;
    head = 0;
    ring_size = 1 << SLOT_W;
    posted = 0;
    next_write = 0;
    delivered = 0;
    wqe_serial = 0;
    done_serial_base = 0;
    for (int i = 0; i < (1 << SLOT_W); i++) mem_pos[i] = '0;

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    cfg_enable <= 1'b1;

    if (rate_mode) begin
      run_phase(SLOT_W, wqes_per_phase);
    end else begin
      run_phase(4, wqes_per_phase / 3);
      run_phase(SLOT_W, wqes_per_phase);
      run_phase(6, wqes_per_phase / 2);
      run_phase(7, wqes_per_phase / 3);
      reset_in_traffic(7);
      run_phase(7, wqes_per_phase / 3, 1'b0);
      reset_in_traffic(5);
      run_phase(5, wqes_per_phase / 3, 1'b0);
    end

    $display("end: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
