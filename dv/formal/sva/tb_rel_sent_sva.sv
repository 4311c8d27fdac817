// Sent PSN property testbench
`timescale 1ns / 1ps

module tb_rel_sent_sva;

  localparam integer NUM_PEERS = 2;
  localparam integer SLOT_W = 6;
  localparam [23:0] OPEN_PSN = 24'hFFFF00;
  localparam integer CYCLES = 60000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                 m_retx_valid;
  logic                 m_retx_ready;
  logic [          7:0] m_retx_peer;
  logic [         23:0] m_retx_psn;
  logic [   SLOT_W-1:0] m_retx_head_slot;
  logic [          6:0] m_retx_count;
  logic                 s_sent_valid;
  logic [          7:0] s_sent_peer;
  logic [         23:0] s_sent_psn;
  logic                 s_sent_retx;
  logic [         23:0] cfg_rto;
  logic [         23:0] cfg_probe;
  logic [          3:0] cfg_retry_limit;
  logic [          8:0] cfg_credit_max;
  logic [         15:0] cfg_credit_period;
  logic                 peer_open_valid;
  logic [          7:0] peer_open_index;
  logic                 peer_down_valid;
  logic [          7:0] peer_down_index;
  logic                 hw_down_valid;
  logic [          7:0] hw_down_index;
  logic                 s_frm_valid;
  logic                 s_frm_ready;
  logic [          7:0] s_frm_peer;
  logic [   SLOT_W-1:0] s_frm_head_slot;
  logic [          6:0] s_frm_count;
  logic [          6:0] s_frm_resp_records;
  logic [          1:0] s_frm_epoch;
  logic                 s_frm_flush;
  logic [         23:0] s_frm_psn;
  logic [NUM_PEERS-1:0] rel_window_open;
  logic                 credit_ret_valid;
  logic [          7:0] credit_ret_peer;
  logic [          6:0] credit_ret_records;
  logic                 s_ack_valid;
  logic                 s_ack_ready;
  logic [          7:0] s_ack_peer;
  logic [         23:0] s_ack_psn;
  logic [         63:0] s_ack_sack;
  logic                 s_ack_throttle;
  logic [          7:0] s_ack_nak;
  logic [         23:0] s_ack_nak_psn;
  logic                 s_rchk_valid;
  logic                 s_rchk_ready;
  logic [          7:0] s_rchk_peer;
  logic [         23:0] s_rchk_psn;
  logic                 rchk_rvalid;
  logic                 rchk_ok;
  logic                 land_done_valid;
  logic [          7:0] land_done_peer;
  logic [         23:0] land_done_psn;
  logic                 m_walk_valid;
  logic                 m_walk_ready;
  logic [   SLOT_W-1:0] m_walk_slot;
  logic [          6:0] m_walk_count;
  logic                 s_walk_valid;
  logic                 s_walk_ready;
  logic [   SLOT_W-1:0] s_walk_slot;
  logic                 s_walk_last;
  logic                 m_done_valid;
  logic                 m_done_ready;
  logic [   SLOT_W-1:0] m_done_slot;
  logic [          7:0] m_done_status;
  logic                 retired_valid;
  logic [          1:0] retired_epoch;
  logic [          6:0] retired_count;
  logic [          1:0] epoch_cur = 2'd0;
  logic                 resp_held;
  logic [NUM_PEERS-1:0] peer_answered_busy;
  logic                 rel_idle;
  logic                 cnt_bad_ack;
  logic                 cnt_dup_resp;
  logic                 cnt_stray_resp;
  logic                 cnt_retransmit;
  logic                 cnt_timeout;
  logic                 cnt_ack_unsent;
  logic                 cnt_ack_retired;
  logic                 cnt_retx_timeout;
  logic                 cnt_retx_sack;

  // The packer reports a taken frame fetched some cycles later
  logic                 retx_fetched = 1'b0;
  int                   retx_build = 0;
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
  int sent_pct;
  int down_pct;
  int frames;
  int bad_acks;
  int retransmits;
  int timeouts;
  int hw_downs;
  int fast_rounds;
  int walk_left;
  logic [SLOT_W-1:0] walk_slot;
  logic [23:0] landable[$];
  logic [7:0] landable_peer[$];
  logic [23:0] retx_psn[$];
  logic [7:0] retx_peer[$];
  logic [23:0] next_sent[NUM_PEERS];
  bit down[NUM_PEERS];
  int down_wait;
  int down_peer;
  bit started = 1'b0;

  // Sample handshakes on the rising edge
  logic frm_took, ack_took, rchk_took, walk_took, beat_took;
  logic [6:0] walk_count_taken;
  logic [SLOT_W-1:0] walk_slot_taken;

  always @(posedge clk) begin
    frm_took <= s_frm_valid && s_frm_ready;
    ack_took <= s_ack_valid && s_ack_ready;
    rchk_took <= s_rchk_valid && s_rchk_ready;
    walk_took <= m_walk_valid && m_walk_ready;
    beat_took <= s_walk_valid && s_walk_ready;
    walk_count_taken <= m_walk_count;
    walk_slot_taken <= m_walk_slot;
    if (!rst && dut.u_ring.rchk_answer) begin
      landable.push_back(dut.u_ring.dq_psn);
      landable_peer.push_back(8'(dut.u_ring.dq_peer));
    end
    if (!rst && m_retx_valid && m_retx_ready) begin
      retx_psn.push_back(m_retx_psn);
      retx_peer.push_back(m_retx_peer);
    end
    if (!rst && cnt_bad_ack) bad_acks++;
    if (!rst && cnt_retransmit) retransmits++;
    if (!rst && cnt_timeout) timeouts++;
    if (!rst && dut.fast_valid && dut.fast_ready) fast_rounds++;
    if (!rst && hw_down_valid) begin
      hw_downs++;
      down_wait = 3;
      down_peer = hw_down_index;
    end
  end

  // Offer frames inside the window, acknowledgments up to beyond the sent PSN and RESP checks
  task automatic frames_and_acks();
    int p;
    if (frm_took) frames++;
    if (!s_frm_valid || frm_took) begin
      p = $urandom_range(NUM_PEERS - 1);
      s_frm_valid = 1'b0;
      if ($urandom_range(99) < frm_pct && rel_window_open[p] && !down[p]) begin
        s_frm_valid = 1'b1;
        s_frm_peer = 8'(p);
        s_frm_head_slot = $urandom;
        s_frm_count = 7'($urandom_range(1, 8));
        s_frm_resp_records = ($urandom_range(1) == 0) ? 7'd0 : 7'($urandom_range(1, s_frm_count));
        s_frm_epoch = $urandom;
        s_frm_flush = 1'b0;
      end
    end
    if (!s_ack_valid || ack_took) begin
      p = $urandom_range(NUM_PEERS - 1);
      s_ack_valid = ($urandom_range(99) < ack_pct);
      s_ack_peer = 8'(p);
      s_ack_psn = dut.u_ring.base_psn[p] + $urandom_range(0, 12) - 2;
      s_ack_sack = {$urandom, $urandom} & {$urandom, $urandom};
      s_ack_throttle = ($urandom_range(49) == 0);
    end
    if (!s_rchk_valid || rchk_took) begin
      p = $urandom_range(NUM_PEERS - 1);
      s_rchk_valid = ($urandom_range(99) < rchk_pct);
      s_rchk_peer = 8'(p);
      s_rchk_psn = dut.u_ring.base_psn[p] + $urandom_range(0, 20) - 2;
    end
  endtask

  // Report frames sent again first, then the next formed frame of a peer
  task automatic sends();
    int p;
    s_sent_valid = 1'b0;
    p = $urandom_range(NUM_PEERS - 1);
    if (retx_psn.size() > 0 && $urandom_range(99) < 50) begin
      s_sent_valid = 1'b1;
      s_sent_retx  = 1'b1;
      s_sent_peer  = retx_peer.pop_front();
      s_sent_psn   = retx_psn.pop_front();
    end else if ($urandom_range(
            99
        ) < sent_pct && !down[p] && next_sent[p] != dut.u_ring.next_psn[p]) begin
      s_sent_valid = 1'b1;
      s_sent_retx  = 1'b0;
      s_sent_peer  = 8'(p);
      s_sent_psn   = next_sent[p];
      next_sent[p] = next_sent[p] + 24'd1;
    end
  endtask

  // Land answered frames, answer walks, take peers down and open them again
  task automatic lands_walks_peers();
    int pick;
    int p;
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
    m_retx_ready = ($urandom_range(99) < 60);
    peer_open_valid = 1'b0;
    peer_down_valid = 1'b0;
    p = $urandom_range(NUM_PEERS - 1);
    if (down_wait > 0 && --down_wait == 0) begin
      peer_down_valid = 1'b1;
      peer_down_index = 8'(down_peer);
      down[down_peer] = 1'b1;
    end else if ($urandom_range(9999) < down_pct && !down[p]) begin
      peer_down_valid = 1'b1;
      peer_down_index = 8'(p);
      down[p] = 1'b1;
    end else if (down[p] && rel_idle && $urandom_range(99) < 10) begin
      peer_open_valid = 1'b1;
      peer_open_index = 8'(p);
      down[p] = 1'b0;
      next_sent[p] = OPEN_PSN;
      landable.delete();
      landable_peer.delete();
      retx_psn.delete();
      retx_peer.delete();
    end
  endtask

  // Drive on the falling edge
  always @(negedge clk) begin
    if (!rst && started) begin
      frames_and_acks();
      sends();
      lands_walks_peers();
    end
  end

  task automatic run(string name, int frm_rate, int ack_rate, int sent_rate, int down_rate,
                     int cycles);
    frm_pct  = frm_rate;
    ack_pct  = ack_rate;
    sent_pct = sent_rate;
    down_pct = down_rate;
    $display("phase %s: frames %0d%%, acks %0d%%, sends %0d%%", name, frm_rate, ack_rate,
             sent_rate);
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d frames, %0d normal retirements, %0d bad ACKs, %0d timeouts,", name,
             frames, dut.u_rel_sent_sva.normal_retires, bad_acks, timeouts);
    $display("phase %s: %0d retransmits, %0d fast rounds, %0d peers down at the retry limit", name,
             retransmits, fast_rounds, hw_downs);
  endtask

  initial begin
    cfg_rto = 24'd48;
    cfg_probe = 24'd20;
    cfg_retry_limit = 4'd2;
    cfg_credit_max = 9'd16;
    cfg_credit_period = 16'd64;
    s_ack_throttle = 1'b0;
    s_ack_nak = 8'd0;
    s_ack_nak_psn = 24'd0;
    s_frm_valid = 1'b0;
    s_ack_valid = 1'b0;
    s_rchk_valid = 1'b0;
    s_sent_valid = 1'b0;
    s_sent_retx = 1'b0;
    land_done_valid = 1'b0;
    s_walk_valid = 1'b0;
    m_walk_ready = 1'b0;
    m_done_ready = 1'b0;
    m_retx_ready = 1'b0;
    peer_open_valid = 1'b0;
    peer_down_valid = 1'b0;
    rchk_pct = 20;
    land_pct = 30;
    walk_left = 0;
    frames = 0;
    fast_rounds = 0;
    down_wait = 0;
    foreach (next_sent[p]) next_sent[p] = OPEN_PSN;
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Take every peer UP
    for (int p = 0; p < NUM_PEERS; p++) begin
      peer_open_valid = 1'b1;
      peer_open_index = 8'(p);
      @(negedge clk);
    end
    peer_open_valid = 1'b0;
    started = 1'b1;

    // Prompt sends, slow sends that leave formed frames unsent, lost ACKs, then peers going down
    run("mixed", 50, 30, 60, 0, CYCLES / 4);
    run("slow sends", 60, 40, 5, 0, CYCLES / 4);
    run("lost acks", 30, 1, 60, 0, CYCLES / 4);
    run("peer down", 50, 30, 40, 20, CYCLES / 4);

    $display("checks: %0d, failures: %0d", dut.u_rel_sent_sva.checks, dut.u_rel_sent_sva.failures);
    if (dut.u_rel_sent_sva.failures == 0 && dut.u_rel_sent_sva.checks > 0 &&
        dut.u_rel_sent_sva.normal_retires > 0 && bad_acks > 0 && timeouts > 0 &&
        retransmits > 0 && fast_rounds > 0 && hw_downs > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
