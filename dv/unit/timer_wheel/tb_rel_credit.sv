// Credit window unit test
module tb_rel_credit;

  localparam int NUM_PEERS = 32;
  localparam int PEER_W = 5;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [8:0] cfg_credit_max = 9'd256;
  logic [15:0] cfg_credit_period = 16'd16;
  logic peer_open_valid = 1'b0;
  logic [PEER_W-1:0] peer_open_index = '0;
  logic throttle_valid = 1'b0;
  logic [PEER_W-1:0] throttle_peer = '0;
  logic [9*NUM_PEERS-1:0] credit_window;

  mr_rel_credit #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_credit_max(cfg_credit_max),
      .cfg_credit_period(cfg_credit_period),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .throttle_valid(throttle_valid),
      .throttle_peer(throttle_peer),
      .credit_window(credit_window)
  );

  always #1 clk = ~clk;

  function automatic int window_of(int p);
    return credit_window[9*p+:9];
  endfunction

  function automatic int clamp_max(int value);
    if (value == 0) return 1;
    if (value > 256) return 256;
    return value;
  endfunction

  // Expected windows. The tick phase is learnt from the first growth after each period change.
  int periods[4] = '{1, 3, 16, 300};
  int model_window[NUM_PEERS];
  bit known[NUM_PEERS];
  bit quiet[NUM_PEERS];
  bit model_on = 1'b0;
  int period = 0;
  longint unsigned tick_base = 0;
  longint unsigned cycle = 0;
  int checks = 0;
  int errors = 0;
  int grown = 0;
  int halved = 0;
  int ignored = 0;
  int clamped = 0;
  int floored = 0;

  function automatic bit tick_at(longint unsigned c);
    return model_on && period != 0 && c >= tick_base && ((c - tick_base) % period) == 0;
  endfunction

  always @(posedge clk) begin
    if (!rst && model_on) begin
      bit tick;
      int limit;
      tick  = tick_at(cycle);
      limit = clamp_max(cfg_credit_max);
      for (int p = 0; p < NUM_PEERS; p++) begin
        bit open_hit;
        bit throttle_hit;
        open_hit = peer_open_valid && peer_open_index == p;
        throttle_hit = throttle_valid && throttle_peer == p;
        if (open_hit) begin
          model_window[p] = limit;
          known[p] = 1'b1;
        end else if (throttle_hit && !quiet[p]) begin
          ignored++;
        end else if (throttle_hit) begin
          if (model_window[p] == 1) floored++;
          model_window[p] = (model_window[p] / 2 == 0) ? 1 : model_window[p] / 2;
          halved++;
        end else if (tick && quiet[p] && model_window[p] < limit) begin
          model_window[p]++;
          grown++;
        end
        if (tick && model_window[p] > limit) begin
          model_window[p] = limit;
          clamped++;
        end
        if (tick || open_hit) quiet[p] = 1'b1;
        else if (throttle_hit) quiet[p] = 1'b0;
      end
    end
    if (!rst) cycle++;
  end

  // Compare every known window after each clock edge
  always @(negedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NUM_PEERS; p++) begin
        if (window_of(p) < 1 || window_of(p) > 256) begin
          $error("peer %0d window %0d out of 1..256", p, window_of(p));
          errors++;
        end
        if (model_on && known[p]) begin
          checks++;
          if (window_of(p) != model_window[p]) begin
            $error("cycle %0d: peer %0d window %0d, expected %0d", cycle, p, window_of(p),
                   model_window[p]);
            errors++;
          end
        end
      end
    end
  end

  // Wait for the clock edge of the next tick
  task automatic after_tick();
    do @(negedge clk); while (!tick_at(cycle - 1));
  endtask

  task automatic check_window(int p, int expected, string where);
    checks++;
    if (window_of(p) != expected) begin
      $error("peer %0d window %0d %s, expected %0d", p, window_of(p), where, expected);
      errors++;
    end
  endtask

  task automatic drive(int open_p, int throttle_p);
    peer_open_valid = (open_p >= 0);
    peer_open_index = (open_p >= 0) ? open_p[PEER_W-1:0] : '0;
    throttle_valid  = (throttle_p >= 0);
    throttle_peer   = (throttle_p >= 0) ? throttle_p[PEER_W-1:0] : '0;
    @(negedge clk);
    peer_open_valid = 1'b0;
    throttle_valid  = 1'b0;
  endtask

  // Learn the tick phase after a period change: open peer 0 at 256, halve it and wait for
  // its growth, then open every peer
  task automatic set_period(int value);
    int start_window;
    int waited = 0;
    model_on = 1'b0;
    cfg_credit_period = value[15:0];
    cfg_credit_max = 9'd256;
    period = value;
    repeat (2) @(negedge clk);
    drive(0, -1);
    drive(-1, 0);
    start_window = window_of(0);
    while (window_of(
        0
    ) == start_window && waited < 4 * value + 8) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (window_of(0) != start_window + 1) begin
      $error("period %0d: window %0d did not grow from %0d in %0d cycles", value, window_of(0),
             start_window, waited);
      errors++;
    end
    tick_base = cycle - 1;
    model_restart();
  endtask

  // Start the model with every peer opened again
  task automatic model_restart();
    for (int p = 0; p < NUM_PEERS; p++) begin
      known[p] = 1'b0;
      quiet[p] = 1'b1;
    end
    model_on = 1'b1;
    for (int p = 0; p < NUM_PEERS; p++) drive(p, -1);
  endtask

  // Change the maximum away from a tick, so that the change and the tick are not one cycle
  task automatic set_max(int value);
    while (tick_at(cycle) || tick_at(cycle + 1)) @(negedge clk);
    cfg_credit_max = value[8:0];
    @(negedge clk);
  endtask

  function automatic int pick_max();
    case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 256;
      4: return 257;
      5: return 511;
      6: return $urandom_range(3, 40);
      default: return $urandom_range(41, 300);
    endcase
  endfunction

  task automatic random_traffic(int cycles, int throttle_rate);
    for (int i = 0; i < cycles; i++) begin
      int o;
      int t;
      o = -1;
      t = -1;
      if ($urandom_range(0, 299) == 0) o = $urandom_range(0, NUM_PEERS - 1);
      if ($urandom_range(0, throttle_rate - 1) == 0)
        t = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(0, NUM_PEERS - 1);
      // With a tick every cycle the maximum stays fixed
      if (o < 0 && period > 2 && $urandom_range(0, 1999) == 0) set_max(pick_max());
      else drive(o, t);
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);

    $display("credit: open sets the clamped maximum");
    set_period(16);
    foreach (known[p]) begin
      checks++;
      if (window_of(p) != 256) begin
        $error("peer %0d opened at %0d", p, window_of(p));
        errors++;
      end
    end
    set_max(0);
    drive(3, -1);
    set_max(511);
    drive(4, -1);
    set_max(100);
    drive(5, -1);
    repeat (40) @(negedge clk);

    $display("credit: a burst of throttles inside one period halves once");
    set_max(256);
    drive(6, -1);
    after_tick();
    for (int i = 0; i < 12; i++) drive(-1, 6);
    check_window(6, 128, "after a burst of 12 in one period");
    after_tick();
    check_window(6, 128, "at the tick that ends the burst's period");
    after_tick();
    check_window(6, 129, "one quiet period after the burst");

    $display("credit: one throttle a period halves down to 1, then regrowth after quiet periods");
    for (int i = 0; i < 9; i++) begin
      after_tick();
      repeat (4) drive(-1, 6);
    end
    check_window(6, 1, "after nine periods with throttles");
    repeat (4 * 16) @(negedge clk);
    checks++;
    if (window_of(6) < 2 || window_of(6) > 4) begin
      $error("peer 6 window %0d after three periods from 1", window_of(6));
      errors++;
    end

    $display("credit: a burst across a tick halves once on each side");
    drive(8, -1);
    while (!tick_at(cycle + 4)) @(negedge clk);
    for (int i = 0; i < 8; i++) drive(-1, 8);
    check_window(8, 64, "after a burst across one tick");

    $display("credit: a lower maximum clamps at the next tick");
    drive(7, -1);
    set_max(50);
    repeat (20) @(negedge clk);
    checks++;
    if (window_of(7) != 50) begin
      $error("peer 7 window %0d, maximum 50", window_of(7));
      errors++;
    end

    $display("credit: period 0 stops regrowth and halves once a session");
    model_on = 1'b0;
    set_max(256);
    cfg_credit_period = 16'd0;
    period = 0;
    repeat (2) @(negedge clk);
    model_restart();
    for (int p = 0; p < NUM_PEERS; p++) drive(-1, p);
    repeat (1000) @(negedge clk);
    for (int i = 0; i < 20; i++) drive(-1, 9);
    repeat (2000) @(negedge clk);
    check_window(9, 128, "with period 0 after 21 throttles");
    drive(9, -1);
    drive(-1, 9);
    drive(-1, 9);
    check_window(9, 128, "opened again with period 0, after two throttles");

    for (int i = 0; i < 4; i++) begin
      $display("credit: random traffic, period %0d", periods[i]);
      set_period(periods[i]);
      random_traffic(periods[i] == 300 ? 60000 : 15000, periods[i] == 1 ? 2 : 8);
    end

    $display("credit: %0d checks, %0d grown, %0d halved (%0d at 1), %0d ignored, %0d clamped",
             checks, grown, halved, floored, ignored, clamped);
    checks++;
    if (grown < 100 || halved < 100 || floored < 10 || ignored < 100 || clamped < 10) begin
      $error("too little traffic");
      errors++;
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
