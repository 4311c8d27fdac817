// Commit unit testbench
`timescale 1ns / 1ps

module tb_commit;

  localparam integer DATA_W = 512;
  localparam integer SLOT_W = 10;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer LANES = DATA_W / 128;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer LATENCY_LIMIT = 4;

  localparam logic [3:0] OP_NOP = 4'd0;
  localparam logic [3:0] OP_PUT = 4'd1;
  localparam logic [3:0] OP_GET = 4'd2;
  localparam logic [3:0] OP_FADD = 4'd3;
  localparam logic [3:0] OP_CAS = 4'd4;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_PEER_DOWN = 8'h10;
  localparam logic [7:0] ST_RETRY_EXCEEDED = 8'h11;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DUT inputs
  logic cfg_enable;
  logic [63:0] cfg_cq_base;
  logic [3:0] cfg_cq_size_log2;
  logic [3:0] cfg_sq_size_log2;
  logic [15:0] cq_head;
  logic sq_ring_reset;
  logic cq_ring_reset;
  logic [15:0] cfg_irq_count;
  logic [15:0] cfg_irq_time;
  logic trk_valid;
  logic [SLOT_W-1:0] trk_slot;
  logic [3:0] trk_opcode;
  logic [2:0] trk_blocks;
  logic trk_done;
  logic [7:0] trk_status;
  logic s_done_valid;
  logic s_done_ready;
  logic [SLOT_W-1:0] s_done_slot;
  logic [7:0] s_done_status;
  logic result_valid;
  logic [4:0] result_index;
  logic [63:0] result_value;
  logic m_wr_awvalid;
  logic m_wr_awready;
  logic [63:0] m_wr_awaddr;
  logic [7:0] m_wr_awlen;
  logic [7:0] m_wr_awid;
  logic m_wr_wvalid;
  logic m_wr_wready;
  logic [DATA_W-1:0] m_wr_wdata;
  logic [STRB_W-1:0] m_wr_wstrb;
  logic m_wr_wlast;
  logic m_wr_bvalid;
  logic m_wr_bready;
  logic [7:0] m_wr_bid;
  logic [1:0] m_wr_bresp;
  logic [15:0] sq_head;
  logic [15:0] cq_tail;
  logic irq_event;
  logic atomic_commit;
  logic cnt_cq_full_stall;
  logic commit_idle;

  mr_commit #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .cfg_cq_base(cfg_cq_base),
      .cfg_cq_size_log2(cfg_cq_size_log2),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .cq_head(cq_head),
      .sq_ring_reset(sq_ring_reset),
      .cq_ring_reset(cq_ring_reset),
      .cfg_irq_count(cfg_irq_count),
      .cfg_irq_time(cfg_irq_time),
      .trk_valid(trk_valid),
      .trk_slot(trk_slot),
      .trk_opcode(trk_opcode),
      .trk_blocks(trk_blocks),
      .trk_done(trk_done),
      .trk_status(trk_status),
      .s_done_valid(s_done_valid),
      .s_done_ready(s_done_ready),
      .s_done_slot(s_done_slot),
      .s_done_status(s_done_status),
      .result_valid(result_valid),
      .result_index(result_index),
      .result_value(result_value),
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
      .sq_head(sq_head),
      .cq_tail(cq_tail),
      .irq_event(irq_event),
      .atomic_commit(atomic_commit),
      .cnt_cq_full_stall(cnt_cq_full_stall),
      .commit_idle(commit_idle)
  );

  // Reference WQE and its expected CQE
  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [3:0] opcode;
    logic [2:0] blocks;
    logic done_at_trk;
    logic atomic;
    logic [7:0] status;
    logic [63:0] result;
    logic [4:0] result_index;
    longint done_cycle;
  } wqe_t;

  typedef struct {
    int first;
    int count;
    int blocks;
    int atomics;
    longint due;
  } write_t;

  // Phase settings
  int phase_wqes;
  int trk_rate;
  int done_pct;
  int aw_rate;
  int w_rate;
  int b_delay_max;
  int consume_rate;
  bit lone_mode;
  bit phase_running;

  // Model state
  wqe_t wqes[$];
  int registering[$];
  int pending_done[$];
  int issued;
  int trk_ptr;
  int gap_left;
  int write_index;
  int sw_head;
  int model_cq_tail;
  int model_sq_head;
  longint cycle;
  int aseq;
  int atomics_dispatched;
  int atomics_committed;
  int atomics_written;
  int stall_cycles;
  int beats;
  int irq_seen;
  int checks;
  int errors;
  logic [63:0] aw_queue[$];
  logic [DATA_W+STRB_W-1:0] w_queue[$];
  write_t writes[$];
  write_t b_queue[$];
  logic [127:0] cq_memory[int];
  bit done_held;
  bit result_late;
  int result_late_index;
  int done_held_index;

  // Interrupt model
  int irq_count_acc;
  bit irq_timing;
  longint irq_first_cycle;
  bit irq_expected;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int cq_size();
    return 1 << cfg_cq_size_log2;
  endfunction

  function automatic int sq_size();
    return 1 << cfg_sq_size_log2;
  endfunction

  // Pick the next WQE of the phase
  function automatic wqe_t make_wqe();
    wqe_t w;
    int   kind;
    kind = $urandom_range(99);
    w.blocks = 3'd1;
    w.done_at_trk = 1'b0;
    w.atomic = 1'b0;
    w.status = ST_OK;
    w.result = 64'd0;
    w.result_index = 5'd0;
    w.done_cycle = -1;
    if (kind < 15) begin
      w.opcode = OP_NOP;
      w.done_at_trk = 1'b1;
    end else if (kind < 27) begin
      w.opcode = 4'($urandom_range(15));
      w.done_at_trk = 1'b1;
      w.status = 8'($urandom_range(9, 1));
      w.blocks = 3'($urandom_range(4, 1));
    end else if (kind < 47) begin
      w.opcode = ($urandom_range(1) != 0) ? OP_FADD : OP_CAS;
      w.atomic = 1'b1;
    end else begin
      w.opcode = ($urandom_range(1) != 0) ? OP_PUT : OP_GET;
      if (w.opcode == OP_PUT && chance(25)) w.blocks = 3'($urandom_range(4, 2));
    end
    if (!w.done_at_trk) begin
      if (chance(10)) w.status = ST_PEER_DOWN;
      else if (chance(4)) w.status = ST_RETRY_EXCEEDED;
    end
    return w;
  endfunction

  // Expected CQE of a WQE at a CQ index
  function automatic logic [127:0] expected_cqe(int index);
    logic [127:0] cqe;
    wqe_t w;
    w = wqes[index];
    cqe = '0;
    cqe[63:0] = (w.atomic && w.status == ST_OK) ? w.result : 64'd0;
    cqe[79:64] = 16'(w.slot);
    cqe[83:80] = w.opcode;
    cqe[95:88] = w.status;
    cqe[96] = (((index >> cfg_cq_size_log2) & 1) == 0);
    return cqe;
  endfunction

  wqe_t next_wqe;
  bit   next_ready;

  // One clock of every model: sample, check, then drive
  always @(posedge clk) begin
    int n;
    int lanes_seen;
    int first_lane;
    logic [63:0] address;
    logic [DATA_W+STRB_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    write_t wr;
    bit irq_fire;

    cycle++;
    if (rst) begin
      trk_valid <= 1'b0;
      s_done_valid <= 1'b0;
      result_valid <= 1'b0;
      m_wr_bvalid <= 1'b0;
    end else begin

      // Compare pointers with the model before this edge's B
      if (!cq_ring_reset)
        check(cq_tail == 16'(model_cq_tail), $sformatf(
              "CQ_TAIL %0d, expected %0d", cq_tail, model_cq_tail));
      if (!sq_ring_reset)
        check(sq_head == 16'(model_sq_head), $sformatf(
              "SQ_HEAD %0d, expected %0d", sq_head, model_sq_head));
      check(irq_event == irq_expected, $sformatf(
            "irq_event %0b, expected %0b", irq_event, irq_expected));
      if (irq_event) irq_seen++;
      if (cnt_cq_full_stall) stall_cycles++;

      // Atomic commits never lead the B responses
      if (atomic_commit) begin
        atomics_committed++;
        check(
            atomics_committed <= atomics_written, $sformatf(
            "atomic_commit %0d ahead of %0d atomic CQEs written", atomics_committed, atomics_written
            ));
      end

      // Move trk slots into the done pool one cycle after the DUT took them
      foreach (registering[i]) pending_done.push_back(registering[i]);
      registering.delete();

      // AXI write address and data
      if (m_wr_awvalid && m_wr_awready) aw_queue.push_back(m_wr_awaddr);
      if (m_wr_wvalid && m_wr_wready) begin
        check(m_wr_wlast, "W beat without wlast");
        w_queue.push_back({m_wr_wdata, m_wr_wstrb});
      end

      // Check each written beat against the expected CQEs
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        address = aw_queue.pop_front();
        beat = w_queue.pop_front();
        data = beat[DATA_W+STRB_W-1:STRB_W];
        strb = beat[STRB_W-1:0];
        check(address[5:0] == 6'd0, $sformatf("AW address %h not beat aligned", address));
        wr.first   = write_index;
        wr.count   = 0;
        wr.blocks  = 0;
        wr.atomics = 0;
        lanes_seen = 0;
        first_lane = -1;
        for (int lane = 0; lane < LANES; lane++) begin
          logic [15:0] lane_strb;
          lane_strb = strb[lane*16+:16];
          if (lane_strb == 16'hFFFF) begin
            int position;
            int expect_position;
            longint byte_offset;
            if (first_lane < 0) first_lane = lane;
            check(lane == first_lane + lanes_seen, "CQE lanes of a beat are not contiguous");
            lanes_seen++;
            byte_offset = longint'(address) + 16 * lane - longint'(cfg_cq_base);
            position = int'(byte_offset / 16);
            expect_position = write_index % cq_size();
            check(byte_offset >= 0 && position < cq_size(), $sformatf(
                  "CQE write at %h outside the ring", address + 16 * lane));
            check(position == expect_position, $sformatf(
                  "CQE %0d written at ring position %0d, expected %0d",
                  write_index,
                  position,
                  expect_position
                  ));
            check(write_index < wqes.size(), $sformatf("CQE %0d written for no WQE", write_index));
            check(write_index - sw_head < cq_size(), $sformatf(
                  "CQE %0d overwrites an unconsumed entry (head %0d)", write_index, sw_head));
            if (write_index < wqes.size()) begin
              check(data[lane*128+:128] == expected_cqe(write_index), $sformatf(
                    "CQE %0d is %h, expected %h",
                    write_index,
                    data[lane*128+:128],
                    expected_cqe(
                        write_index
                    )
                    ));
              if (lone_mode && !wqes[write_index].done_at_trk)
                check(cycle - wqes[write_index].done_cycle <= LATENCY_LIMIT, $sformatf(
                      "CQE %0d written %0d cycles after its done",
                      write_index,
                      cycle - wqes[write_index].done_cycle
                      ));
              wr.blocks += wqes[write_index].blocks;
              if (wqes[write_index].atomic) wr.atomics++;
            end
            cq_memory[position] = data[lane*128+:128];
            write_index++;
            wr.count++;
          end else begin
            check(lane_strb == 16'h0000, $sformatf("partial CQE strobes %h", lane_strb));
          end
        end
        check(wr.count > 0, "W beat with no CQE");
        beats++;
        wr.due = cycle + $urandom_range(b_delay_max);
        b_queue.push_back(wr);
      end

      // B responses in order, after a delay
      if (m_wr_bvalid && m_wr_bready) begin
        wr = b_queue.pop_front();
        n  = wr.count;
        model_cq_tail += wr.count;
        model_sq_head += wr.blocks;
        atomics_written += wr.atomics;
      end else begin
        n = 0;
      end
      if (m_wr_bvalid && !m_wr_bready) begin
        m_wr_bvalid <= 1'b1;
      end else if (b_queue.size() > 0 && b_queue[0].due <= cycle && chance(70)) begin
        m_wr_bvalid <= 1'b1;
      end else begin
        m_wr_bvalid <= 1'b0;
      end

      // Interrupt rule: IRQ_COUNT CQEs, or IRQ_TIME cycles after the first CQE
      irq_count_acc = (cfg_irq_count != 0) ? irq_count_acc + n : 0;
      irq_fire = (cfg_irq_count != 0 && irq_count_acc >= cfg_irq_count) ||
          (irq_timing && cfg_irq_time != 0 &&
           ((cycle - irq_first_cycle > 65535) ? 65535 : cycle - irq_first_cycle) >= cfg_irq_time);
      irq_expected = irq_fire;
      if (irq_fire) begin
        irq_count_acc = 0;
        irq_timing = 1'b0;
      end else if (!irq_timing && n > 0) begin
        irq_timing = 1'b1;
        irq_first_cycle = cycle;
      end

      // Software consumes CQEs and moves CQ_HEAD
      if (sw_head < model_cq_tail && chance(consume_rate)) begin
        int position;
        position = sw_head % cq_size();
        check(cq_memory.exists(position) && cq_memory[position] == expected_cqe(sw_head), $sformatf(
              "consumed CQE %0d does not match", sw_head));
        check(cq_memory[position][96] == (((sw_head >> cfg_cq_size_log2) & 1) == 0), $sformatf(
              "phase of CQE %0d", sw_head));
        sw_head++;
      end
      cq_head <= 16'(sw_head);

      // Random ready on AW and W
      m_wr_awready <= chance(aw_rate);
      m_wr_wready <= chance(w_rate);

      // Done marks in random order
      result_valid <= 1'b0;
      if (s_done_valid && s_done_ready) begin
        wqes[done_held_index].done_cycle = cycle;
        done_held = 1'b0;
      end
      // A result may also arrive in the cycle after its done mark
      if (result_late) begin
        result_valid <= 1'b1;
        result_index <= wqes[result_late_index].result_index;
        result_value <= wqes[result_late_index].result;
        result_late = 1'b0;
        s_done_valid <= done_held;
      end else if (done_held) begin
        s_done_valid <= 1'b1;
      end else if (phase_running && pending_done.size() > 0 && chance(done_pct)) begin
        int pick;
        int index;
        pick  = lone_mode ? 0 : $urandom_range(pending_done.size() - 1);
        index = pending_done[pick];
        pending_done.delete(pick);
        done_held = 1'b1;
        done_held_index = index;
        s_done_valid  <= 1'b1;
        s_done_slot   <= wqes[index].slot;
        s_done_status <= wqes[index].status;
        if (wqes[index].atomic && chance(30)) begin
          result_late = 1'b1;
          result_late_index = index;
        end else if (wqes[index].atomic) begin
          result_valid <= 1'b1;
          result_index <= wqes[index].result_index;
          result_value <= wqes[index].result;
        end
      end else begin
        s_done_valid <= 1'b0;
      end

      // Register WQEs in ring order within the fetch limit
      trk_valid <= 1'b0;
      if (gap_left > 0) gap_left--;
      if (phase_running && issued < phase_wqes) begin
        if (!next_ready) begin
          next_wqe   = make_wqe();
          next_ready = 1'b1;
        end
        if (gap_left == 0 && chance(
                trk_rate
            ) && (done_held == 0 || !lone_mode) &&
                (!lone_mode || (pending_done.size() == 0 && model_cq_tail == issued)) &&
                (16'(trk_ptr + next_wqe.blocks - sq_head) <= 16'(sq_size())) &&
                (!next_wqe.atomic || atomics_dispatched - atomics_committed < 32)) begin
          next_wqe.slot = SLOT_W'(trk_ptr % sq_size());
          if (next_wqe.atomic) begin
            next_wqe.result = {$urandom, $urandom};
            next_wqe.result_index = 5'(aseq);
            aseq++;
            atomics_dispatched++;
          end
          if (next_wqe.done_at_trk) next_wqe.done_cycle = cycle;
          wqes.push_back(next_wqe);
          if (!next_wqe.done_at_trk) registering.push_back(wqes.size() - 1);
          trk_valid  <= 1'b1;
          trk_slot   <= next_wqe.slot;
          trk_opcode <= next_wqe.opcode;
          trk_blocks <= next_wqe.blocks;
          trk_done   <= next_wqe.done_at_trk;
          trk_status <= next_wqe.done_at_trk ? next_wqe.status : 8'hEE;
          trk_ptr += next_wqe.blocks;
          issued++;
          next_ready = 1'b0;
          if (lone_mode) gap_left = 10;
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // Run one phase and drain it
  task automatic run_phase(string name, int sq_log2, int cq_log2, int wqe_count, int irq_count,
                           int irq_time);
    int wait_cycles;
    $display("phase %s: %0d WQEs, SQ %0d blocks, CQ %0d entries, irq count %0d time %0d", name,
             wqe_count, 1 << sq_log2, 1 << cq_log2, irq_count, irq_time);
    @(posedge clk);
    cfg_sq_size_log2 <= 4'(sq_log2);
    cfg_cq_size_log2 <= 4'(cq_log2);
    cfg_irq_count <= 16'(irq_count);
    cfg_irq_time <= 16'(irq_time);
    sq_ring_reset <= 1'b1;
    cq_ring_reset <= 1'b1;
    @(posedge clk);
    sq_ring_reset <= 1'b0;
    cq_ring_reset <= 1'b0;
    wqes.delete();
    cq_memory.delete();
    issued = 0;
    trk_ptr = 0;
    write_index = 0;
    sw_head = 0;
    model_cq_tail = 0;
    model_sq_head = 0;
    stall_cycles = 0;
    beats = 0;
    irq_seen = 0;
    phase_wqes = wqe_count;
    @(posedge clk);
    phase_running = 1'b1;
    wait_cycles   = 0;
    while (sw_head < wqe_count || atomics_committed < atomics_written) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles % 2000 == 0)
        $display(
            "phase %s: %0d issued, %0d CQEs written, %0d consumed",
            name,
            issued,
            model_cq_tail,
            sw_head
        );
    end
    phase_running = 1'b0;
    repeat (4) @(posedge clk);
    check(commit_idle, $sformatf("phase %s: commit not idle after the last CQE", name));
    check(
        atomics_committed == atomics_dispatched, $sformatf(
        "phase %s: %0d atomic commits for %0d atomics", name, atomics_committed, atomics_dispatched
        ));
    $display("phase %s: done, %0d CQEs in %0d beats, %0d full-ring stall cycles, %0d interrupts",
             name, model_cq_tail, beats, stall_cycles, irq_seen);
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    aseq = 0;
    atomics_dispatched = 0;
    atomics_committed = 0;
    atomics_written = 0;
    irq_count_acc = 0;
    irq_timing = 1'b0;
    irq_expected = 1'b0;
    done_held = 1'b0;
    result_late = 1'b0;
    next_ready = 1'b0;
    gap_left = 0;
    phase_running = 1'b0;
    lone_mode = 1'b0;
    cfg_enable = 1'b1;
    cfg_cq_base = 64'h0000_0001_FFFF_E000;
    cfg_cq_size_log2 = 4'd4;
    cfg_sq_size_log2 = 4'd4;
    cfg_irq_count = 16'd1;
    cfg_irq_time = 16'd0;
    cq_head = 16'd0;
    sq_ring_reset = 1'b0;
    cq_ring_reset = 1'b0;
    trk_valid = 1'b0;
    trk_slot = '0;
    trk_opcode = '0;
    trk_blocks = '0;
    trk_done = 1'b0;
    trk_status = '0;
    s_done_valid = 1'b0;
    s_done_slot = '0;
    s_done_status = '0;
    result_valid = 1'b0;
    result_index = '0;
    result_value = '0;
    m_wr_awready = 1'b0;
    m_wr_wready = 1'b0;
    m_wr_bvalid = 1'b0;
    m_wr_bid = 8'd0;
    m_wr_bresp = 2'd0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Small rings: wraps, phase bit and moderation by count
    trk_rate = 70;
    done_pct = 40;
    aw_rate = 80;
    w_rate = 80;
    b_delay_max = 6;
    consume_rate = 60;
    run_phase("wraps", 4, 4, 300, 4, 0);

    // Slow CQ_HEAD fills the completion ring, interrupt by time
    trk_rate = 90;
    done_pct = 70;
    consume_rate = 4;
    run_phase("cq_full", 6, 4, 200, 0, 30);
    check(stall_cycles > 0, "cq_full: the full ring never stalled commit");

    // AXI backpressure and long B delays, ring large enough never to fill
    trk_rate = 95;
    done_pct = 80;
    aw_rate = 30;
    w_rate = 35;
    b_delay_max = 40;
    consume_rate = 90;
    run_phase("backpressure", 10, 10, 600, 7, 50);
    check(stall_cycles == 0, "backpressure: stall pulses on a ring that cannot fill");

    // Many immediate completions merge into beats
    trk_rate = 100;
    done_pct = 95;
    aw_rate = 100;
    w_rate = 100;
    b_delay_max = 3;
    consume_rate = 100;
    run_phase("stream", 8, 6, 600, 16, 20);
    check(beats < 600 / 2, "stream: ready CQEs were not merged into beats");

    // Lone WQEs: CQE latency from the done mark
    trk_rate = 100;
    done_pct = 100;
    lone_mode = 1'b1;
    b_delay_max = 0;
    run_phase("latency", 4, 4, 40, 1, 0);
    lone_mode = 1'b0;

    // Run the interrupt timer to its limit with IRQ_TIME off, then turn it on
    run_phase("timer", 4, 4, 20, 0, 0);
    repeat (66000) @(posedge clk);
    run_phase("timer limit", 4, 4, 20, 0, 40000);
    check(irq_seen == 1, "timer limit: one interrupt from the saturated timer");

    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
