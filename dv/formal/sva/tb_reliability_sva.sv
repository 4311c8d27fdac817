// Reliability engine property testbench
`timescale 1ns / 1ps

module tb_reliability_sva;

  localparam integer NUM_PEERS = 2;
  localparam integer SLOT_W = 6;
  localparam [23:0] OPEN_PSN = 24'hFFFF00;
  localparam integer CYCLES = 60000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                  m_retx_valid;
  logic                  m_retx_ready = 1'b1;
  logic [           7:0] m_retx_peer;
  logic [          23:0] m_retx_psn;
  logic [    SLOT_W-1:0] m_retx_head_slot;
  logic [           6:0] m_retx_count;
  logic                  s_sent_valid = 1'b0;
  logic [           7:0] s_sent_peer = 8'd0;
  logic [          23:0] s_sent_psn = 24'd0;
  logic                  s_sent_retx = 1'b0;
  int                    sent_pct;
  logic [          23:0] cfg_rto;
  logic [          23:0] cfg_probe;
  logic [           3:0] cfg_retry_limit;
  logic [           8:0] cfg_credit_max;
  logic [          15:0] cfg_credit_period;
  logic                  peer_open_valid;
  logic [           7:0] peer_open_index;
  logic                  peer_down_valid;
  logic [           7:0] peer_down_index;
  logic                  hw_down_valid;
  logic [           7:0] hw_down_index;
  logic                  s_frm_valid;
  logic                  s_frm_ready;
  logic [           7:0] s_frm_peer;
  logic [    SLOT_W-1:0] s_frm_head_slot;
  logic [           6:0] s_frm_count;
  logic [           6:0] s_frm_resp_records;
  logic [           1:0] s_frm_epoch;
  logic                  s_frm_flush;
  logic [          23:0] s_frm_psn;
  logic [ NUM_PEERS-1:0] rel_window_open;
  logic                  credit_ret_valid;
  logic [           7:0] credit_ret_peer;
  logic [           6:0] credit_ret_records;
  logic                  s_ack_valid;
  logic                  s_ack_ready;
  logic [           7:0] s_ack_peer;
  logic [          23:0] s_ack_psn;
  logic [          63:0] s_ack_sack;
  logic                  s_ack_throttle;
  logic [           7:0] s_ack_nak;
  logic [          23:0] s_ack_nak_psn;
  logic                  s_rchk_valid;
  logic                  s_rchk_ready;
  logic [           7:0] s_rchk_peer;
  logic [          23:0] s_rchk_psn;
  logic                  rchk_rvalid;
  logic                  rchk_ok;
  logic                  land_done_valid;
  logic [           7:0] land_done_peer;
  logic [          23:0] land_done_psn;
  logic                  m_walk_valid;
  logic                  m_walk_ready;
  logic [    SLOT_W-1:0] m_walk_slot;
  logic [           6:0] m_walk_count;
  logic                  s_walk_valid;
  logic                  s_walk_ready;
  logic [    SLOT_W-1:0] s_walk_slot;
  logic                  s_walk_last;
  logic                  m_done_valid;
  logic                  m_done_ready;
  logic [    SLOT_W-1:0] m_done_slot;
  logic [           7:0] m_done_status;
  logic                  retired_valid;
  logic [           1:0] retired_epoch;
  logic [           6:0] retired_count;
  logic [           1:0] epoch_cur = 2'd0;
  logic                  resp_held;
  logic [ NUM_PEERS-1:0] peer_answered_busy;
  logic                  rel_idle;
  logic                  cnt_bad_ack;
  logic                  cnt_dup_resp;
  logic                  cnt_stray_resp;
  logic                  cnt_retransmit;
  logic                  cnt_timeout;
  logic                  cnt_ack_unsent;
  logic                  cnt_ack_retired;
  logic                  cnt_retx_timeout;
  logic                  cnt_retx_sack;

  // The packer reports a taken frame fetched some cycles later
  logic retx_fetched = 1'b0;
  int retx_build = 0;
  always @(posedge clk) begin
    retx_fetched <= 1'b0;
    if (rst) begin
      retx_build <= 0;
    end else if (m_retx_valid && m_retx_ready) begin
      retx_build <= $urandom_range(1, 24);
    end else if (retx_build == 1) begin
      retx_build  <= 0;
      retx_fetched <= 1'b1;
    end else if (retx_build > 1) begin
      retx_build <= retx_build - 1;
    end
  end

  mr_reliability #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .OPEN_PSN(OPEN_PSN)
  ) dut (
      .*
  );

  int frm_pct;
  int ack_pct;
  int rchk_pct;
  int land_pct;
  int down_pct;
  int frames;
  int rchk_oks;
  int window_closed;
  int walk_left;
  logic [SLOT_W-1:0] walk_slot;
  logic [23:0] landable[$];
  logic [7:0] landable_peer[$];

  // Sample handshakes on the rising edge
  logic frm_took, ack_took, rchk_took, walk_took, beat_took;
  logic [6:0] walk_count_taken;
  logic [SLOT_W-1:0] walk_slot_taken;

  always @(posedge clk) begin
    frm_took  <= s_frm_valid && s_frm_ready;
    ack_took  <= s_ack_valid && s_ack_ready;
    rchk_took <= s_rchk_valid && s_rchk_ready;
    walk_took <= m_walk_valid && m_walk_ready;
    beat_took <= s_walk_valid && s_walk_ready;
    walk_count_taken <= m_walk_count;
    walk_slot_taken <= m_walk_slot;
    if (!rst && dut.u_ring.rchk_answer) begin
      landable.push_back(dut.u_ring.dq_psn);
      landable_peer.push_back(8'(dut.u_ring.dq_peer));
    end
    if (!rst && rchk_ok) rchk_oks++;
    if (!rst && rel_window_open != '1) window_closed++;
  end

  // Offer frames inside the window, acknowledgments and RESP checks near it
  task automatic frames_and_acks();
    int p;
    if (frm_took) frames++;
    if (!s_frm_valid || frm_took) begin
      p = $urandom_range(NUM_PEERS - 1);
      s_frm_valid = 1'b0;
      if ($urandom_range(99) < frm_pct && rel_window_open[p]) begin
        s_frm_valid = 1'b1;
        s_frm_peer = 8'(p);
        s_frm_head_slot = $urandom;
        s_frm_count = 7'($urandom_range(1, 8));
        s_frm_resp_records = ($urandom_range(1) == 0) ? 7'd0 : 7'($urandom_range(1, s_frm_count));
        s_frm_epoch = $urandom;
        s_frm_flush = ($urandom_range(49) == 0);
      end
    end
    if (!s_ack_valid || ack_took) begin
      p = $urandom_range(NUM_PEERS - 1);
      s_ack_valid = ($urandom_range(99) < ack_pct);
      s_ack_peer = 8'(p);
      s_ack_psn = dut.u_ring.base_psn[p] + $urandom_range(0, 12) - 2;
      s_ack_sack = {$urandom, $urandom} & {$urandom, $urandom};
    end
    if (!s_rchk_valid || rchk_took) begin
      p = $urandom_range(NUM_PEERS - 1);
      s_rchk_valid = ($urandom_range(99) < rchk_pct);
      s_rchk_peer = 8'(p);
      s_rchk_psn = dut.u_ring.base_psn[p] + $urandom_range(0, 20) - 2;
    end
  endtask

  // Send the oldest formed frame of a peer now and then. A report may repeat
  // while the sent PSN is still on its way, which moves it to the same value.
  task automatic sends();
    int p;
    p = $urandom_range(NUM_PEERS - 1);
    s_sent_valid = 1'b0;
    if ($urandom_range(99) < sent_pct &&
        dut.u_ring.sent_psn_reg[p] != dut.u_ring.next_psn[p]) begin
      s_sent_valid = 1'b1;
      s_sent_peer = 8'(p);
      s_sent_psn = dut.u_ring.sent_psn_reg[p];
      s_sent_retx = 1'b0;
    end
  endtask

  // Land answered frames, answer walks, change peer state now and then
  task automatic lands_walks_peers();
    int pick;
    land_done_valid = 1'b0;
    if (landable.size() > 0 && $urandom_range(99) < land_pct) begin
      pick = $urandom_range(landable.size() - 1);
      land_done_valid = 1'b1;
      land_done_peer = landable_peer[pick];
      land_done_psn = landable[pick];
      landable.delete(pick);
      landable_peer.delete(pick);
    end
    if (walk_took) begin
      walk_left = walk_count_taken;
      walk_slot = walk_slot_taken;
    end
    if (beat_took) begin
      walk_left--;
      walk_slot++;
    end
    s_walk_valid = (walk_left > 0) && ($urandom_range(99) < 80);
    s_walk_slot = walk_slot;
    s_walk_last = (walk_left == 1);
    m_walk_ready = ($urandom_range(99) < 70);
    m_done_ready = ($urandom_range(99) < 80);
    peer_open_valid = 1'b0;
    peer_down_valid = 1'b0;
    if ($urandom_range(9999) < down_pct) begin
      peer_down_valid = 1'b1;
      peer_down_index = 8'($urandom_range(NUM_PEERS - 1));
    end else if ($urandom_range(9999) < down_pct && rel_idle) begin
      peer_open_valid = 1'b1;
      peer_open_index = 8'($urandom_range(NUM_PEERS - 1));
      landable.delete();
      landable_peer.delete();
    end
  endtask

  // Drive on the falling edge
  always @(negedge clk) begin
    if (!rst) begin
      frames_and_acks();
      sends();
      lands_walks_peers();
    end
  end

  task automatic run(string name, int frm_rate, int ack_rate, int rchk_rate, int land_rate,
                     int down_rate, int cycles);
    frm_pct  = frm_rate;
    ack_pct  = ack_rate;
    rchk_pct = rchk_rate;
    land_pct = land_rate;
    down_pct = down_rate;
    $display("phase %s: frames %0d%%, acks %0d%%, checks %0d%%", name, frm_rate, ack_rate,
             rchk_rate);
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d frames, %0d RESPs accepted, %0d cycles with a window closed", name,
             frames, rchk_oks, window_closed);
  endtask

  initial begin
    cfg_rto = 24'd1000;
    cfg_probe = 24'd400;
    sent_pct = 60;
    cfg_retry_limit = 4'd3;
    cfg_credit_max = 9'd64;
    cfg_credit_period = 16'd100;
    s_ack_throttle = 1'b0;
    s_ack_nak = 8'd0;
    s_ack_nak_psn = 24'd0;
    s_frm_valid = 1'b0;
    s_ack_valid = 1'b0;
    s_rchk_valid = 1'b0;
    land_done_valid = 1'b0;
    s_walk_valid = 1'b0;
    m_walk_ready = 1'b0;
    m_done_ready = 1'b0;
    peer_open_valid = 1'b0;
    peer_down_valid = 1'b0;
    walk_left = 0;
    frames = 0;
    rchk_oks = 0;
    window_closed = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Mixed traffic, a full window, then peers going down
    run("mixed", 50, 30, 20, 30, 0, CYCLES / 3);
    run("window", 90, 1, 2, 5, 0, CYCLES / 3);
    run("peer down", 50, 30, 20, 30, 20, CYCLES / 3);

    $display("checks: %0d, failures: %0d", dut.u_reliability_sva.checks,
             dut.u_reliability_sva.failures);
    if (dut.u_reliability_sva.failures == 0 && dut.u_reliability_sva.checks > 0 &&
        rchk_oks > 0 && window_closed > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
