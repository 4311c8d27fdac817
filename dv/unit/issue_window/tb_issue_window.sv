// Issue window testbench
`timescale 1ns / 1ps

module tb_issue_window;

  localparam integer SLOT_W = 10;
  localparam integer WATCHDOG_CYCLES = 100000;
  localparam integer ATOMIC_LIMIT = 32;

  localparam logic [3:0] OP_NOP = 4'd0;
  localparam logic [3:0] OP_PUT = 4'd1;
  localparam logic [3:0] OP_GET = 4'd2;
  localparam logic [3:0] OP_FADD = 4'd3;
  localparam logic [3:0] OP_CAS = 4'd4;
  localparam logic [7:0] ST_OK = 8'h00;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic s_dec_valid;
  logic s_dec_ready;
  logic [SLOT_W-1:0] s_dec_slot;
  logic [3:0] s_dec_opcode;
  logic s_dec_fence;
  logic [2:0] s_dec_blocks;
  logic [7:0] s_dec_dest;
  logic [12:0] s_dec_length;
  logic [7:0] s_dec_status;
  logic trk_valid;
  logic [SLOT_W-1:0] trk_slot;
  logic [3:0] trk_opcode;
  logic [2:0] trk_blocks;
  logic trk_done;
  logic [7:0] trk_status;
  logic m_app_valid;
  logic m_app_ready;
  logic [SLOT_W-1:0] m_app_slot;
  logic [7:0] m_app_peer;
  logic [3:0] m_app_opcode;
  logic [12:0] m_app_length;
  logic [1:0] m_app_epoch;
  logic [15:0] m_app_aseq;
  logic [1:0] epoch_cur;
  logic form_next_ok;
  logic fence_waiting;
  logic formed_valid;
  logic [1:0] formed_epoch;
  logic [6:0] formed_count;
  logic retired_valid;
  logic [1:0] retired_epoch;
  logic [6:0] retired_count;
  logic atomic_commit;
  logic s_dec_held;
  logic peer_hold_valid;
  logic [7:0] peer_hold_index;
  logic [31:0] peer_held;
  logic window_idle;

  mr_issue_window #(
      .NUM_PEERS(32),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_dec_valid(s_dec_valid),
      .s_dec_ready(s_dec_ready),
      .s_dec_slot(s_dec_slot),
      .s_dec_opcode(s_dec_opcode),
      .s_dec_fence(s_dec_fence),
      .s_dec_blocks(s_dec_blocks),
      .s_dec_dest(s_dec_dest),
      .s_dec_length(s_dec_length),
      .s_dec_status(s_dec_status),
      .s_dec_held(s_dec_held),
      .trk_valid(trk_valid),
      .trk_slot(trk_slot),
      .trk_opcode(trk_opcode),
      .trk_blocks(trk_blocks),
      .trk_done(trk_done),
      .trk_status(trk_status),
      .m_app_valid(m_app_valid),
      .m_app_ready(m_app_ready),
      .m_app_slot(m_app_slot),
      .m_app_peer(m_app_peer),
      .m_app_opcode(m_app_opcode),
      .m_app_length(m_app_length),
      .m_app_epoch(m_app_epoch),
      .m_app_aseq(m_app_aseq),
      .epoch_cur(epoch_cur),
      .form_next_ok(form_next_ok),
      .fence_waiting(fence_waiting),
      .formed_valid(formed_valid),
      .formed_epoch(formed_epoch),
      .formed_count(formed_count),
      .retired_valid(retired_valid),
      .retired_epoch(retired_epoch),
      .retired_count(retired_count),
      .atomic_commit(atomic_commit),
      .peer_hold_valid(peer_hold_valid),
      .peer_hold_index(peer_hold_index),
      .peer_held(peer_held),
      .window_idle(window_idle)
  );

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [3:0] opcode;
    logic fence;
    logic [2:0] blocks;
    logic [7:0] dest;
    logic [12:0] length;
    logic [7:0] status;
    logic [1:0] epoch;
    logic [15:0] aseq;
    bit dispatched;
    bit atomic;
    bit held;
  } wqe_t;

  typedef struct {
    logic [1:0] epoch;
    int count;
    int aseqs[$];
  } frame_t;

  // Phase settings
  int phase_wqes;
  int fence_pct;
  int nop_pct;
  int fail_pct;
  int atomic_pct;
  int valid_pct;
  int app_ready_pct;
  int form_pct;
  int retire_pct;
  int flush_pct;
  bit retire_hold;
  bit commit_hold;
  bit phase_running;

  // Model state
  wqe_t offered;
  bit offer_valid;
  int generated;
  int accepted;
  int ring_ptr;
  wqe_t trk_expect[$];
  wqe_t app_expect[$];
  wqe_t appended[$];
  frame_t frames[$];
  int retired_aseq[int];
  int commit_aseq;
  int aseq_next;
  int model_epoch_cur;
  int model_epoch_last;
  int unformed[4];
  int unretired[4];
  int atomic_open;
  int fence_stalls;
  int atomic_stalls;
  int epochs_advanced;
  wqe_t held_live[$];
  logic [31:0] left_last;
  logic [31:0] left_now;
  int busy_cycles;
  int bypassed;
  int checks;
  int errors;
  longint cycle;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // Take a WQE out of the held set as it leaves
  function automatic void forget_held(wqe_t w);
    if (!w.held) return;
    left_now[w.dest[4:0]] = 1'b1;
    foreach (held_live[i]) begin
      if (held_live[i].slot == w.slot) begin
        held_live.delete(i);
        return;
      end
    end
    fail($sformatf("slot %0d left twice", w.slot));
  endfunction

  // Peers with a held WQE, or one that left in the cycle before
  function automatic logic [31:0] held_mask();
    held_mask = left_last;
    foreach (held_live[i]) held_mask[held_live[i].dest[4:0]] = 1'b1;
  endfunction

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Next decoded WQE of the phase
  function automatic wqe_t make_wqe();
    wqe_t w;
    int   kind;
    w.fence = chance(fence_pct);
    w.blocks = 3'd1;
    w.dest = 8'($urandom_range(31));
    w.length = 13'($urandom_range(4096, 1));
    w.status = ST_OK;
    kind = $urandom_range(99);
    if (kind < nop_pct) begin
      w.opcode = OP_NOP;
    end else if (kind < nop_pct + fail_pct) begin
      w.opcode = 4'($urandom_range(15));
      w.status = 8'($urandom_range(9, 1));
      w.blocks = 3'($urandom_range(4, 1));
    end else if (kind < nop_pct + fail_pct + atomic_pct) begin
      w.opcode = ($urandom_range(1) != 0) ? OP_FADD : OP_CAS;
      w.length = 13'd8;
    end else begin
      w.opcode = ($urandom_range(1) != 0) ? OP_PUT : OP_GET;
      if (w.opcode == OP_PUT && chance(20)) w.blocks = 3'($urandom_range(4, 2));
    end
    w.dispatched = (w.status == ST_OK) && (w.opcode != OP_NOP);
    w.atomic = w.dispatched && (w.opcode == OP_FADD || w.opcode == OP_CAS);
    w.held = w.dispatched || (w.status != ST_OK && chance(50));
    w.slot = SLOT_W'(ring_ptr);
    w.epoch = 2'd0;
    w.aseq = 16'd0;
    return w;
  endfunction

  always @(posedge clk) begin
    bit advance;
    bit accept;
    int epoch_of_offer;
    wqe_t w;
    frame_t f;

    cycle++;
    if (rst) begin
      s_dec_valid   <= 1'b0;
      peer_hold_valid <= 1'b0;
      formed_valid  <= 1'b0;
      retired_valid <= 1'b0;
      atomic_commit <= 1'b0;
      m_app_ready   <= 1'b0;
    end else begin

      // Epoch outputs against the model
      check(epoch_cur == 2'(model_epoch_cur), $sformatf(
            "epoch_cur %0d, expected %0d", epoch_cur, model_epoch_cur % 4));
      check(fence_waiting == (model_epoch_last != model_epoch_cur), $sformatf(
            "fence_waiting %0b, expected %0b", fence_waiting, model_epoch_last != model_epoch_cur));
      check(form_next_ok == (unformed[model_epoch_cur%4] == 0), $sformatf(
            "form_next_ok %0b with %0d unformed in the current epoch",
            form_next_ok,
            unformed[model_epoch_cur%4]
            ));
      check(
          window_idle == (unretired[0] + unretired[1] + unretired[2] + unretired[3] == 0 &&
                            app_expect.size() == 0 && trk_expect.size() == 0),
          $sformatf("window_idle %0b", window_idle));

      // Busy exactly the peers of held WQEs, and a cycle more after one leaves
      check(peer_held == held_mask(), $sformatf(
            "peer_held %h, expected %h", peer_held, held_mask()));
      left_now = '0;

      // Every accepted WQE reported once, in order
      if (trk_valid) begin
        if (trk_expect.size() == 0) begin
          fail("trk with no accepted WQE");
        end else begin
          w = trk_expect.pop_front();
          check(
              trk_slot == w.slot && trk_opcode == w.opcode && trk_blocks == w.blocks &&
                trk_done == !w.dispatched && (!trk_done || trk_status == w.status),
              $sformatf(
              "trk slot %0d op %0d blocks %0d done %0b status %h, expected slot %0d",
              trk_slot,
              trk_opcode,
              trk_blocks,
              trk_done,
              trk_status,
              w.slot
              ));
        end
      end

      // Decoder stalls by the fence and atomic rules
      advance = (model_epoch_last != model_epoch_cur) && unretired[model_epoch_cur%4] == 0;
      accept  = s_dec_valid && s_dec_ready;
      if (s_dec_valid) begin
        epoch_of_offer = model_epoch_last + (offered.fence ? 1 : 0);
        if (epoch_of_offer == model_epoch_cur + 2) begin
          fence_stalls++;
          check(!s_dec_ready, "WQE of epoch_cur + 2 not stalled");
        end
        if (offered.atomic && atomic_open >= ATOMIC_LIMIT) begin
          atomic_stalls++;
          check(!s_dec_ready, "33rd open atomic not stalled");
        end
      end

      // Apply this edge's events to the model
      if (accept) begin
        bit bypass_due;
        w = offered;
        bypass_due = w.dispatched && app_expect.size() == 0 && m_app_ready;
        w.epoch = 2'(epoch_of_offer);
        if (w.atomic) begin
          w.aseq = 16'(aseq_next);
          aseq_next++;
          atomic_open++;
        end
        model_epoch_last = epoch_of_offer;
        if (w.dispatched) begin
          unformed[epoch_of_offer%4]++;
          unretired[epoch_of_offer%4]++;
          app_expect.push_back(w);
        end
        trk_expect.push_back(w);
        accepted++;
        offer_valid = 1'b0;
        if (!w.dispatched) forget_held(w);
        if (bypass_due) begin
          bypassed++;
          check(m_app_valid && m_app_slot == w.slot, $sformatf(
                "slot %0d waited in the empty append FIFO", w.slot));
        end
      end

      // Appends in ring order, a dispatched WQE can pass in its own accept cycle
      if (m_app_valid && m_app_ready) begin
        if (app_expect.size() == 0) begin
          fail("append with no dispatched WQE");
        end else begin
          w = app_expect.pop_front();
          check(
              m_app_slot == w.slot && m_app_peer == w.dest && m_app_opcode == w.opcode &&
                m_app_length == w.length && m_app_epoch == w.epoch &&
                (!w.atomic || m_app_aseq == w.aseq),
              $sformatf(
              "append slot %0d epoch %0d aseq %0d, expected slot %0d epoch %0d aseq %0d",
              m_app_slot,
              m_app_epoch,
              m_app_aseq,
              w.slot,
              w.epoch,
              w.aseq
              ));
          appended.push_back(w);
          forget_held(w);
        end
      end
      if (formed_valid) unformed[formed_epoch] -= formed_count;
      if (retired_valid) unretired[retired_epoch] -= retired_count;
      if (atomic_commit) atomic_open--;
      if (advance) begin
        model_epoch_cur++;
        epochs_advanced++;
      end

      left_last = left_now;

      // Offer the next WQE, reporting a held one as the decoder does
      peer_hold_valid <= 1'b0;
      if (!offer_valid && phase_running && generated < phase_wqes && chance(valid_pct)) begin
        offered = make_wqe();
        ring_ptr += offered.blocks;
        generated++;
        offer_valid = 1'b1;
        peer_hold_valid <= offered.held;
        peer_hold_index <= offered.dest;
        if (offered.held) held_live.push_back(offered);
      end
      s_dec_valid  <= offer_valid;
      s_dec_slot   <= offered.slot;
      s_dec_opcode <= offered.opcode;
      s_dec_fence  <= offered.fence;
      s_dec_blocks <= offered.blocks;
      s_dec_dest   <= offered.dest;
      s_dec_length <= offered.length;
      s_dec_status <= offered.status;
      s_dec_held   <= offered.held;
      m_app_ready  <= chance(app_ready_pct);

      // Formation takes queued records of the current epoch, or of the next one once allowed
      formed_valid <= 1'b0;
      if (appended.size() > 0 && chance(
              form_pct
          ) && (appended[0].epoch == 2'(model_epoch_cur) ||
                (appended[0].epoch == 2'(model_epoch_cur + 1) && form_next_ok))) begin
        int limit;
        limit   = $urandom_range(8, 1);
        f.epoch = appended[0].epoch;
        f.count = 0;
        f.aseqs.delete();
        while (appended.size() > 0 && appended[0].epoch == f.epoch && f.count < limit) begin
          w = appended.pop_front();
          if (w.atomic) f.aseqs.push_back(w.aseq);
          f.count++;
        end
        frames.push_back(f);
        formed_valid <= 1'b1;
        formed_epoch <= f.epoch;
        formed_count <= 7'(f.count);
      end

      // Frames retire once their epoch is released, flush frames at any time
      retired_valid <= 1'b0;
      if (frames.size() > 0 && !retire_hold && chance(retire_pct)) begin
        int pick;
        pick = $urandom_range(frames.size() - 1);
        if (frames[pick].epoch == 2'(model_epoch_cur) || chance(flush_pct)) begin
          f = frames[pick];
          frames.delete(pick);
          foreach (f.aseqs[i]) retired_aseq[f.aseqs[i]] = 1;
          retired_valid <= 1'b1;
          retired_epoch <= f.epoch;
          retired_count <= 7'(f.count);
        end
      end

      // Commit releases atomics in sequence order
      atomic_commit <= 1'b0;
      if (!commit_hold && retired_aseq.exists(commit_aseq) && chance(80)) begin
        retired_aseq.delete(commit_aseq);
        commit_aseq++;
        atomic_commit <= 1'b1;
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic drain(string name);
    int waited;
    waited = 0;
    while (generated < phase_wqes || offer_valid || app_expect.size() > 0 ||
           appended.size() > 0 || frames.size() > 0 || commit_aseq < aseq_next ||
           trk_expect.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited % 2000 == 0)
        $display(
            "phase %s: %0d accepted, %0d frames open, epoch %0d",
            name,
            accepted,
            frames.size(),
            model_epoch_cur
        );
    end
    phase_running = 1'b0;
    repeat (4) @(posedge clk);
    check(window_idle, $sformatf("phase %s: window not idle after draining", name));
    check(model_epoch_cur == model_epoch_last, $sformatf(
          "phase %s: epoch %0d not released up to %0d", name, model_epoch_cur, model_epoch_last));
    $display(
        "phase %s: done, %0d accepted, %0d epochs released, %0d fence stalls, %0d atomic stalls",
        name, accepted, epochs_advanced, fence_stalls, atomic_stalls);
  endtask

  // Count the cycles in which exactly the peers of held WQEs are busy, and some are not
  task automatic count_busy(int cycles);
    busy_cycles = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (peer_held == held_mask() && peer_held != '0 && peer_held != '1) busy_cycles++;
    end
  endtask

  task automatic start(string name, int wqe_count);
    phase_wqes = wqe_count;
    generated = 0;
    accepted = 0;
    fence_stalls = 0;
    atomic_stalls = 0;
    epochs_advanced = 0;
    $display("phase %s: %0d WQEs", name, wqe_count);
    phase_running = 1'b1;
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    ring_ptr = 0;
    aseq_next = 0;
    commit_aseq = 0;
    model_epoch_cur = 0;
    model_epoch_last = 0;
    atomic_open = 0;
    offer_valid = 1'b0;
    foreach (unformed[i]) begin
      unformed[i]  = 0;
      unretired[i] = 0;
    end
    phase_running = 1'b0;
    left_last     = '0;
    left_now      = '0;
    bypassed      = 0;
    retire_hold   = 1'b0;
    commit_hold   = 1'b0;
    s_dec_valid   = 1'b0;
    formed_valid  = 1'b0;
    retired_valid = 1'b0;
    atomic_commit = 1'b0;
    m_app_ready   = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    // Random mix with fences, failures and atomics
    fence_pct = 12;
    nop_pct = 10;
    fail_pct = 10;
    atomic_pct = 15;
    valid_pct = 80;
    app_ready_pct = 70;
    form_pct = 60;
    retire_pct = 50;
    flush_pct = 5;
    start("random", 800);
    drain("random");

    // Fences back to back, many epochs hold no dispatched request
    fence_pct = 100;
    nop_pct = 35;
    fail_pct = 35;
    atomic_pct = 5;
    valid_pct = 100;
    app_ready_pct = 100;
    form_pct = 90;
    retire_pct = 90;
    flush_pct = 0;
    start("fences", 200);
    drain("fences");
    check(fence_stalls > 0, "fences: no WQE of epoch_cur + 2 was offered");

    // A second pending fence stalls while the current epoch is held
    fence_pct = 30;
    nop_pct = 0;
    fail_pct = 0;
    atomic_pct = 0;
    retire_hold = 1'b1;
    start("held", 60);
    repeat (300) @(posedge clk);
    check(fence_stalls > 200, $sformatf(
          "held: %0d fence stall cycles while retire was held", fence_stalls));
    check(accepted < 60, "held: every WQE accepted while the epoch was held");
    retire_hold = 1'b0;
    drain("held");

    // The 33rd atomic waits for a commit
    fence_pct   = 0;
    atomic_pct  = 100;
    commit_hold = 1'b1;
    start("atomics", 48);
    repeat (400) @(posedge clk);
    check(atomic_open == ATOMIC_LIMIT, $sformatf("atomics: %0d open while commit held", atomic_open
          ));
    check(accepted == ATOMIC_LIMIT, $sformatf("atomics: %0d accepted while commit held", accepted));
    check(atomic_stalls > 0, "atomics: the gate never stalled");
    commit_hold = 1'b0;
    drain("atomics");

    // WQEs waiting for the lane queues keep their own peers busy and no others
    fence_pct = 0;
    nop_pct = 0;
    fail_pct = 0;
    atomic_pct = 0;
    valid_pct = 100;
    app_ready_pct = 0;
    form_pct = 90;
    retire_pct = 90;
    start("waiting", 20);
    repeat (20) @(posedge clk);
    check(app_expect.size() == 2 && offer_valid, $sformatf(
          "waiting: %0d WQEs in the append FIFO", app_expect.size()));
    count_busy(100);
    check(busy_cycles == 100, $sformatf(
          "waiting: own peers alone busy in %0d of 100 cycles", busy_cycles));
    app_ready_pct = 100;
    drain("waiting");
    check(peer_held == '0, "waiting: peers still busy after the WQEs left");

    // Failed WQEs pass a waiting one, which keeps its peer busy
    app_ready_pct = 0;
    start("failed_first", 1);
    repeat (10) @(posedge clk);
    fail_pct = 100;
    start("failed_first", 30);
    count_busy(100);
    check(accepted > 20, $sformatf("failed_first: %0d failed WQEs passed the held one", accepted));
    check(peer_held[app_expect[0].dest[4:0]], "failed_first: the waiting WQE's peer not busy");
    app_ready_pct = 100;
    drain("failed_first");
    check(peer_held == '0, "failed_first: peers still busy after the WQEs left");
    check(bypassed > 0, "no dispatched WQE met an empty append FIFO");

    $display("checks: %0d, errors: %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
