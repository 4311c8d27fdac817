// Issue window properties
module mr_issue_window_sva #(
    parameter integer SLOT_W = 10
) (
    input logic              clk,
    input logic              rst,
    input logic              s_dec_valid,
    input logic              s_dec_ready,
    input logic [SLOT_W-1:0] s_dec_slot,
    input logic [       3:0] s_dec_opcode,
    input logic              s_dec_fence,
    input logic [       7:0] s_dec_status,
    input logic [       7:0] s_dec_dest,
    input logic              s_dec_held,
    input logic              trk_valid,
    input logic [SLOT_W-1:0] trk_slot,
    input logic [       1:0] epoch_cur,
    input logic              formed_valid,
    input logic [       1:0] formed_epoch,
    input logic [       6:0] formed_count,
    input logic              retired_valid,
    input logic [       1:0] retired_epoch,
    input logic [       6:0] retired_count,
    input logic              atomic_commit,
    input logic              m_app_valid,
    input logic              m_app_ready,
    input logic [       7:0] m_app_peer,
    input logic              app_held,
    input logic              peer_hold_valid,
    input logic [       7:0] peer_hold_index,
    input logic [       1:0] peer_held,
    input logic [  SLOT_W:0] unformed_cur_reg,
    input logic [  SLOT_W:0] unformed_next_reg,
    input logic [  SLOT_W:0] unretired_cur_reg,
    input logic [  SLOT_W:0] unretired_next_reg,
    input logic [       5:0] atomic_open_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  // Classify the offered WQE
  logic accept, done, atomic, dispatch;
  assign accept = s_dec_valid && s_dec_ready;
  assign done = (s_dec_status != 8'h00) || (s_dec_opcode == 4'd0);
  assign atomic = !done && ((s_dec_opcode == 4'd3) || (s_dec_opcode == 4'd4));
  assign dispatch = accept && !done;

  // Model the epoch of the last accepted WQE
  logic [1:0] last;
  logic [1:0] offer_epoch;
  logic [1:0] after;
  assign offer_epoch = last + s_dec_fence;
  assign after = epoch_cur + 2'd1;

  always_ff @(posedge clk) begin
    if (rst) last <= 2'd0;
    else if (accept) last <= offer_epoch;
  end

  // Model the per-epoch counts and open atomics
  int unformed[4];
  int unretired[4];
  int in_flight;
  int atomics_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int e = 0; e < 4; e++) begin
        unformed[e]  <= 0;
        unretired[e] <= 0;
      end
      atomics_open <= 0;
    end else begin
      for (int e = 0; e < 4; e++) begin
        unformed[e] <= unformed[e] + int'(dispatch && offer_epoch == e) -
            ((formed_valid && formed_epoch == e) ? int'(formed_count) : 0);
        unretired[e] <= unretired[e] + int'(dispatch && offer_epoch == e) -
            ((retired_valid && retired_epoch == e) ? int'(retired_count) : 0);
      end
      atomics_open <= atomics_open + int'(dispatch && atomic) - int'(atomic_commit);
    end
  end

  assign in_flight = unretired[0] + unretired[1] + unretired[2] + unretired[3];

  // Counters follow the model and never underflow
  a_unformed :
  assert property (unformed_cur_reg == unformed[epoch_cur] && unformed_next_reg == unformed[after])
    checks++;
  else begin
    failures++;
    $error("issue window: unformed %0d/%0d, model %0d/%0d", unformed_cur_reg, unformed_next_reg,
           unformed[epoch_cur], unformed[after]);
  end

  a_unretired :
  assert property (unretired_cur_reg == unretired[epoch_cur] &&
                   unretired_next_reg == unretired[after])
    checks++;
  else begin
    failures++;
    $error("issue window: unretired %0d/%0d, model %0d/%0d", unretired_cur_reg,
           unretired_next_reg, unretired[epoch_cur], unretired[after]);
  end

  a_formed_underflow :
  assert property (formed_valid && formed_epoch == epoch_cur |->
                   unformed_cur_reg + dispatch >= formed_count)
    checks++;
  else begin
    failures++;
    $error("issue window: %0d formed from %0d unformed", formed_count, unformed_cur_reg);
  end

  a_retired_underflow :
  assert property (retired_valid && retired_epoch == epoch_cur |->
                   unretired_cur_reg + dispatch >= retired_count)
    checks++;
  else begin
    failures++;
    $error("issue window: %0d retired from %0d unretired", retired_count, unretired_cur_reg);
  end

  // Epoch release
  a_epoch_step :
  assert property (disable iff (rst || settled <= 1) epoch_cur != $past(epoch_cur) |->
                   epoch_cur == $past(epoch_cur) + 2'd1 && $past(unretired_cur_reg) == 0)
    checks++;
  else begin
    failures++;
    $error("issue window: epoch moved from %0d to %0d", $past(epoch_cur), epoch_cur);
  end

  a_no_epoch_plus2 :
  assert property (accept |-> offer_epoch == epoch_cur || offer_epoch == after)
    checks++;
  else begin
    failures++;
    $error("issue window: WQE of epoch %0d accepted at epoch %0d", offer_epoch, epoch_cur);
  end

  // One trk report per accepted WQE
  a_trk_once :
  assert property (disable iff (rst || settled <= 1)
    accept |=> trk_valid && trk_slot == $past(s_dec_slot))
    checks++;
  else begin
    failures++;
    $error("issue window: accepted WQE not reported on trk");
  end

  a_trk_only :
  assert property (disable iff (rst || settled <= 1) trk_valid |-> $past(accept))
    checks++;
  else begin
    failures++;
    $error("issue window: trk without an accepted WQE");
  end

  // Dispatched WQEs not yet appended, and per peer the reported WQEs that have not left
  int app_pending;
  int live[2];
  logic app_fire;
  assign app_fire = m_app_valid && m_app_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      app_pending <= 0;
      live <= '{0, 0};
    end else begin
      app_pending <= app_pending + int'(dispatch) - int'(app_fire);
      for (int p = 0; p < 2; p++)
        live[p] <= live[p] + int'(peer_hold_valid && peer_hold_index == p) -
            int'(accept && done && s_dec_held && s_dec_dest == p) -
            int'(app_fire && app_held && m_app_peer == p);
    end
  end

  a_app_bypass :
  assert property (m_app_valid == (app_pending != 0 || dispatch))
    checks++;
  else begin
    failures++;
    $error("issue window: append valid %0b with %0d pending", m_app_valid, app_pending);
  end

  a_peer_held :
  assert property ((live[0] == 0 || peer_held[0]) && (live[1] == 0 || peer_held[1]))
    checks++;
  else begin
    failures++;
    $error("issue window: %0d and %0d WQEs held, busy peers %b", live[0], live[1], peer_held);
  end

  // Atomic gate
  a_atomic_limit :
  assert property (atomics_open <= 32 && atomic_open_reg == atomics_open)
    checks++;
  else begin
    failures++;
    $error("issue window: %0d atomics open, counter %0d", atomics_open, atomic_open_reg);
  end

endmodule

bind mr_issue_window mr_issue_window_sva #(
    .SLOT_W(SLOT_W)
) u_issue_window_sva (
    .*
);
