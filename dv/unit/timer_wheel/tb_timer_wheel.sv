// Timing wheel unit test
module tb_timer_wheel;

  localparam int NUM_PEERS = 32;
  localparam int PEER_W = 5;
  localparam int LATE_MAX = 128;
  localparam int SPAN = 65536;
  localparam int SLOW_PEER = 24;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [23:0] cfg_rto = 24'd40;
  logic arm_valid = 1'b0;
  logic [PEER_W-1:0] arm_peer = '0;
  logic disarm_valid = 1'b0;
  logic [PEER_W-1:0] disarm_peer = '0;
  logic m_exp_valid;
  logic m_exp_ready = 1'b1;
  logic [PEER_W-1:0] m_exp_peer;
  logic wheel_idle;

  mr_timer_wheel #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_rto(cfg_rto),
      .arm_valid(arm_valid),
      .arm_peer(arm_peer),
      .disarm_valid(disarm_valid),
      .disarm_peer(disarm_peer),
      .m_exp_valid(m_exp_valid),
      .m_exp_ready(m_exp_ready),
      .m_exp_peer(m_exp_peer),
      .wheel_idle(wheel_idle)
  );

  always #1 clk = ~clk;

  // Expected deadlines: the last arm of each peer, its RTO and the stalled cycles since
  bit live[NUM_PEERS];
  longint unsigned armed_at[NUM_PEERS];
  longint unsigned rto_of[NUM_PEERS];
  longint unsigned stalled[NUM_PEERS];
  bit late_seen[NUM_PEERS];
  longint unsigned cycle = 0;
  bit held = 1'b0;
  int checks = 0;
  int errors = 0;
  int expiries = 0;
  int expiries_far = 0;
  int cancels = 0;
  longint unsigned late_worst = 0;
  int expired_q[$];

  function automatic int live_count();
    int n = 0;
    foreach (live[p]) n += live[p];
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      // Idle exactly when nothing is armed, pending or presented
      checks++;
      if (wheel_idle !== (live_count() == 0 && !m_exp_valid)) begin
        $error("cycle %0d: wheel_idle %0b with %0d deadlines live", cycle, wheel_idle,
               live_count());
        errors++;
      end

      // A new expiry falls in [RTO, RTO + 128 + stalled cycles] after its last arm
      if (m_exp_valid && !held) begin
        int p;
        longint unsigned age;
        p   = m_exp_peer;
        age = cycle - armed_at[p];
        checks++;
        if (!live[p]) begin
          $error("cycle %0d: expiry of peer %0d, which has no deadline", cycle, p);
          errors++;
        end else if (age < rto_of[p]) begin
          $error("cycle %0d: peer %0d expired %0d cycles after its arm, RTO %0d", cycle, p, age,
                 rto_of[p]);
          errors++;
        end else if (age > rto_of[p] + LATE_MAX + stalled[p]) begin
          $error("cycle %0d: peer %0d expired %0d cycles after its arm, RTO %0d, %0d stalled",
                 cycle, p, age, rto_of[p], stalled[p]);
          errors++;
        end else begin
          if (age - rto_of[p] - stalled[p] > late_worst && age >= rto_of[p] + stalled[p])
            late_worst = age - rto_of[p] - stalled[p];
          expiries++;
          if (rto_of[p] >= SPAN) expiries_far++;
        end
        live[p] = 1'b0;
        expired_q.push_back(p);
      end
      held = m_exp_valid && !m_exp_ready;

      // Arm wins over a disarm of the same peer
      if (disarm_valid) begin
        if (live[disarm_peer] && cycle - armed_at[disarm_peer] >= rto_of[disarm_peer]) cancels++;
        live[disarm_peer] = 1'b0;
      end
      if (arm_valid) begin
        if (live[arm_peer] && cycle - armed_at[arm_peer] >= rto_of[arm_peer]) cancels++;
        live[arm_peer] = 1'b1;
        armed_at[arm_peer] = cycle;
        rto_of[arm_peer] = cfg_rto;
        stalled[arm_peer] = 0;
        late_seen[arm_peer] = 1'b0;
      end

      // A deadline past its bound is lost
      for (int p = 0; p < NUM_PEERS; p++) begin
        if (live[p] && !m_exp_ready) stalled[p]++;
        if (live[p] && !late_seen[p] && cycle - armed_at[p] > rto_of[p] + LATE_MAX + stalled[p])
        begin
          $error("cycle %0d: peer %0d armed at %0d with RTO %0d not expired", cycle, p,
                 armed_at[p], rto_of[p]);
          errors++;
          late_seen[p] = 1'b1;
        end
      end
      cycle++;
    end
  end

  // Expiry port backpressure
  int ready_mode = 0;
  int ready_low_left = 0;

  always @(negedge clk) begin
    case (ready_mode)
      0: m_exp_ready <= 1'b1;
      1: m_exp_ready <= ($urandom_range(0, 1) == 0);
      2: m_exp_ready <= 1'b0;
      default: begin
        if (ready_low_left > 0) begin
          ready_low_left--;
          m_exp_ready <= 1'b0;
        end else begin
          m_exp_ready <= 1'b1;
          if ($urandom_range(0, 199) == 0) ready_low_left = $urandom_range(1, 300);
        end
      end
    endcase
  end

  // One cycle of port activity; a negative peer leaves that port idle
  task automatic step(int arm_p, int rto, int disarm_p);
    @(negedge clk);
    arm_valid = (arm_p >= 0);
    arm_peer  = (arm_p >= 0) ? arm_p[PEER_W-1:0] : '0;
    if (arm_p >= 0) cfg_rto = rto[23:0];
    disarm_valid = (disarm_p >= 0);
    disarm_peer  = (disarm_p >= 0) ? disarm_p[PEER_W-1:0] : '0;
    @(negedge clk);
    arm_valid = 1'b0;
    disarm_valid = 1'b0;
  endtask

  // Wait until no deadline is left, at most the given cycles
  task automatic drain(longint unsigned limit);
    longint unsigned start = cycle;
    while ((live_count() != 0 || m_exp_valid) && cycle - start < limit) @(negedge clk);
    repeat (4) @(negedge clk);
    checks++;
    if (live_count() != 0 || !wheel_idle) begin
      $error("%0d deadlines left after %0d cycles, wheel_idle %0b", live_count(), limit,
             wheel_idle);
      errors++;
    end
    expired_q.delete();
  endtask

  function automatic int pick_rto();
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2: return 40;
      3, 4: return 1000;
      5: return SPAN;
      6: return 200000;
      7, 8, 9: return $urandom_range(0, 100);
      10, 11, 12, 13: return $urandom_range(100, 2100);
      14, 15: return $urandom_range(2000, 6000);
      16: return $urandom_range(60000, 70000);
      default: return $urandom_range(0, 400);
    endcase
  endfunction

  function automatic int pick_far_rto();
    case ($urandom_range(
        0, 3
    ))
      0: return SPAN;
      1: return 200000;
      2: return 2 * SPAN;
      default: return $urandom_range(60000, 70000);
    endcase
  endfunction

  // Many deadlines in one step: peer k armed k cycles late with k cycles less RTO
  task automatic same_deadline(int rto);
    for (int k = 0; k < NUM_PEERS; k++) step(k, rto - 2 * k, -1);
  endtask

  initial begin
    int list[$];
    int rto;
    int p;

    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);
    checks++;
    if (!wheel_idle || m_exp_valid) begin
      $error("wheel not idle after reset");
      errors++;
    end

    $display("wheel: one deadline for each RTO band");
    list = '{
        0,
        1,
        15,
        16,
        17,
        40,
        1000,
        1023,
        1024,
        2047,
        2048,
        2049,
        4096,
        30000,
        65535,
        65536,
        65600,
        131072,
        200000
    };
    foreach (list[i]) step(i, list[i], -1);
    drain(200000 + 2 * LATE_MAX);
    $display("wheel: %0d expiries, worst %0d cycles past the RTO", expiries, late_worst);

    $display("wheel: 32 deadlines in one step, near, second level and beyond the span");
    list = '{1000, 3000, 5000, 70000};
    foreach (list[i]) begin
      for (int r = 0; r < 4; r++) begin
        same_deadline(list[i] + $urandom_range(0, 1023));
        drain(list[i] + 1024 + 2 * LATE_MAX);
        if (i == list.size() - 1) break;
      end
    end
    $display("wheel: %0d expiries, worst %0d cycles past the RTO", expiries, late_worst);

    $display("wheel: 32 deadlines in one step under backpressure");
    ready_mode = 1;
    same_deadline(1500);
    drain(1500 + 4 * LATE_MAX + 2000);
    ready_mode = 3;
    same_deadline(2500);
    drain(2500 + 4 * LATE_MAX + 20000);
    ready_mode = 0;

    $display("wheel: re-arm and disarm of pending expiries");
    for (int k = 0; k < 8; k++) step(k, 40, -1);
    ready_mode = 2;
    repeat (200) @(negedge clk);
    step(1, 300, -1);
    step(-1, 0, 2);
    step(3, 500, 3);
    step(-1, 0, 4);
    step(4, 50, -1);
    ready_mode = 0;
    drain(2000);
    ready_mode = 0;

    $display("wheel: re-arm before the deadline moves it later");
    for (int r = 0; r < 20; r++) begin
      p = $urandom_range(0, NUM_PEERS - 1);
      step(p, 3000, -1);
      repeat ($urandom_range(100, 2800)) @(negedge clk);
      step(p, $urandom_range(10, 5000), -1);
      if (r % 4 == 0) step(-1, 0, p);
    end
    drain(5000 + 2 * LATE_MAX);

    $display("wheel: random arms, disarms and re-arms with backpressure");
    // Peers below SLOW_PEER are re-armed and disarmed often, the others only after an expiry
    for (int phase = 0; phase < 3; phase++) begin
      ready_mode = (phase == 2) ? 3 : phase;
      for (int i = 0; i < 60000; i++) begin
        int a;
        int d;
        a = -1;
        d = -1;
        if (expired_q.size() > 0 && $urandom_range(0, 3) != 0) a = expired_q.pop_front();
        else if ($urandom_range(0, 15) == 0) a = $urandom_range(0, SLOW_PEER - 1);
        if ($urandom_range(0, 40) == 0) d = $urandom_range(0, SLOW_PEER - 1);
        if ($urandom_range(0, 200) == 0) d = a;
        if ($urandom_range(0, 20000) == 0) d = $urandom_range(SLOW_PEER, NUM_PEERS - 1);
        rto = (a >= SLOW_PEER) ? pick_far_rto() : pick_rto();
        step(a, rto, d);
      end
      $display("wheel: random phase %0d, %0d expiries, %0d cancelled, worst %0d past the RTO",
               phase, expiries, cancels, late_worst);
    end
    ready_mode = 0;
    drain(200000 + 2 * LATE_MAX);

    $display("wheel: %0d expiries (%0d beyond the span), %0d cancelled, %0d checks", expiries,
             expiries_far, cancels, checks);
    $display("wheel: worst expiry %0d cycles past the RTO, bound %0d", late_worst, LATE_MAX);
    checks++;
    if (expiries < 1000 || expiries_far < 10 || cancels < 10) begin
      $error("too little traffic: %0d expiries, %0d beyond the span, %0d cancelled", expiries,
             expiries_far, cancels);
      errors++;
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
