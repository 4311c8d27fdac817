// Issue window property testbench
`timescale 1ns / 1ps

module tb_issue_window_sva;

  localparam integer SLOT_W = 6;
  localparam integer RING = 1 << SLOT_W;
  localparam integer CYCLES = 40000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic              s_dec_valid;
  logic              s_dec_ready;
  logic [SLOT_W-1:0] s_dec_slot;
  logic [       3:0] s_dec_opcode;
  logic              s_dec_fence;
  logic [       2:0] s_dec_blocks;
  logic [       7:0] s_dec_dest;
  logic [      12:0] s_dec_length;
  logic [       7:0] s_dec_status;
  logic              trk_valid;
  logic [SLOT_W-1:0] trk_slot;
  logic [       3:0] trk_opcode;
  logic [       2:0] trk_blocks;
  logic              trk_done;
  logic [       7:0] trk_status;
  logic              m_app_valid;
  logic              m_app_ready;
  logic [SLOT_W-1:0] m_app_slot;
  logic [       7:0] m_app_peer;
  logic [       3:0] m_app_opcode;
  logic [      12:0] m_app_length;
  logic [       1:0] m_app_epoch;
  logic [      15:0] m_app_aseq;
  logic [       1:0] epoch_cur;
  logic              form_next_ok;
  logic              fence_waiting;
  logic              formed_valid;
  logic [       1:0] formed_epoch;
  logic [       6:0] formed_count;
  logic              retired_valid;
  logic [       1:0] retired_epoch;
  logic [       6:0] retired_count;
  logic              atomic_commit;
  logic              s_dec_held;
  logic              peer_hold_valid;
  logic [       7:0] peer_hold_index;
  logic [       1:0] peer_held;

  // Report each held WQE in the cycle it is taken
  assign peer_hold_valid = s_dec_valid && s_dec_ready && s_dec_held;
  assign peer_hold_index = s_dec_dest;
  logic              window_idle;

  mr_issue_window #(
      .NUM_PEERS(2),
      .SLOT_W(SLOT_W)
  ) dut (
      .*
  );

  int fence_pct;
  int form_pct;
  int retire_pct;
  int commit_pct;
  int accepted;
  int advances;
  int peak_atomics;
  int peak_in_flight;
  logic [1:0] epoch_seen;

  // Offer random WQEs while the ring has room
  task automatic offer();
    int kind;
    kind = $urandom_range(99);
    s_dec_valid  = (dut.u_issue_window_sva.in_flight < RING) && ($urandom_range(99) < 80);
    s_dec_slot   = $urandom;
    s_dec_fence  = ($urandom_range(99) < fence_pct);
    s_dec_blocks = 3'($urandom_range(1, 4));
    s_dec_dest   = 8'($urandom_range(1));
    s_dec_length = 13'($urandom_range(1, 4096));
    s_dec_status = (kind < 8) ? 8'h04 : 8'h00;
    s_dec_held   = (kind >= 18) || ((kind < 8) && ($urandom_range(1) != 0));
    if (kind < 18) s_dec_opcode = 4'd0;
    else if (kind < 45) s_dec_opcode = 4'($urandom_range(3, 4));
    else s_dec_opcode = 4'($urandom_range(1, 2));
  endtask

  // Report formed and retired requests within the model's counts
  task automatic report();
    int e;
    int room;
    formed_valid  = 1'b0;
    retired_valid = 1'b0;
    atomic_commit = 1'b0;
    e = epoch_cur + $urandom_range(1);
    room = dut.u_issue_window_sva.unformed[e];
    if (room > 64) room = 64;
    if (room > 0 && $urandom_range(99) < form_pct) begin
      formed_valid = 1'b1;
      formed_epoch = 2'(e);
      formed_count = 7'($urandom_range(1, room));
    end
    e = epoch_cur + $urandom_range(1);
    room = dut.u_issue_window_sva.unretired[e] - dut.u_issue_window_sva.unformed[e];
    if (room > 64) room = 64;
    if (room > 0 && $urandom_range(99) < retire_pct) begin
      retired_valid = 1'b1;
      retired_epoch = 2'(e);
      retired_count = 7'($urandom_range(1, room));
    end
    atomic_commit = (dut.u_issue_window_sva.atomics_open > 0) && ($urandom_range(99) < commit_pct);
    m_app_ready = ($urandom_range(99) < 70);
  endtask

  // Drive on the falling edge, after the model has settled
  always @(negedge clk) begin
    if (!rst) begin
      if (epoch_cur != epoch_seen) advances++;
      epoch_seen = epoch_cur;
      if (dut.u_issue_window_sva.atomics_open > peak_atomics)
        peak_atomics = dut.u_issue_window_sva.atomics_open;
      if (dut.u_issue_window_sva.in_flight > peak_in_flight)
        peak_in_flight = dut.u_issue_window_sva.in_flight;
      offer();
      report();
    end
  end

  always @(posedge clk) if (!rst && s_dec_valid && s_dec_ready) accepted++;

  task automatic run(string name, int fence_rate, int form_rate, int retire_rate,
                     int commit_rate, int cycles);
    fence_pct  = fence_rate;
    form_pct   = form_rate;
    retire_pct = retire_rate;
    commit_pct = commit_rate;
    $display("phase %s: fence %0d%%, form %0d%%, retire %0d%%, commit %0d%%", name, fence_rate,
             form_rate, retire_rate, commit_rate);
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d accepted, %0d epochs released, peak %0d in flight, %0d atomics open",
             name, accepted, advances, peak_in_flight, peak_atomics);
  endtask

  initial begin
    s_dec_valid = 1'b0;
    formed_valid = 1'b0;
    retired_valid = 1'b0;
    atomic_commit = 1'b0;
    m_app_ready = 1'b0;
    s_dec_held = 1'b0;
    accepted = 0;
    advances = 0;
    peak_atomics = 0;
    peak_in_flight = 0;
    epoch_seen = 2'd0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Mixed traffic, then a full ring, then a held atomic gate
    run("mixed", 15, 60, 50, 50, CYCLES / 2);
    run("ring full", 5, 20, 5, 50, CYCLES / 4);
    run("atomics held", 10, 60, 50, 2, CYCLES / 4);

    $display("checks: %0d, failures: %0d", dut.u_issue_window_sva.checks,
             dut.u_issue_window_sva.failures);
    if (dut.u_issue_window_sva.failures == 0 && dut.u_issue_window_sva.checks > 0 &&
        advances > 0 && peak_atomics == 32 && peak_in_flight == RING)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
