// Issue window checks
module mr_issue_window_chk #(
    parameter integer SLOT_W = 10
) (
    input logic              clk,
    input logic              rst,
    input logic              s_dec_valid,
    input logic              s_dec_ready,
    input logic [SLOT_W-1:0] s_dec_slot,
    input logic [       3:0] s_dec_opcode,
    input logic              s_dec_fence,
    input logic [       2:0] s_dec_blocks,
    input logic [       7:0] s_dec_status,
    input logic              trk_valid,
    input logic              m_app_valid,
    input logic              m_app_ready,
    input logic [SLOT_W-1:0] m_app_slot,
    input logic [       7:0] m_app_peer,
    input logic [       3:0] m_app_opcode,
    input logic [      12:0] m_app_length,
    input logic [       1:0] m_app_epoch,
    input logic [      15:0] m_app_aseq,
    input logic [       1:0] epoch_cur,
    input logic [       1:0] epoch_last,
    input logic              formed_valid,
    input logic [       1:0] formed_epoch,
    input logic [       6:0] formed_count,
    input logic              retired_valid,
    input logic [       1:0] retired_epoch,
    input logic [       6:0] retired_count,
    input logic [  SLOT_W:0] unformed_cur,
    input logic [  SLOT_W:0] unformed_next,
    input logic [  SLOT_W:0] unretired_cur,
    input logic [  SLOT_W:0] unretired_next,
    input logic              atomic_commit,
    input logic [       5:0] atomic_open
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  logic [1:0] epoch_after;
  assign epoch_after = epoch_cur + 2'd1;

  // Handshakes
  a_dec_hold :
  assert property (s_dec_valid && !s_dec_ready |=> s_dec_valid && $stable(
      {s_dec_slot, s_dec_opcode, s_dec_fence, s_dec_blocks, s_dec_status}
  ))
  else $error("issue window: decoded WQE changed while stalled");

  a_app_hold :
  assert property (m_app_valid && !m_app_ready |=> m_app_valid && $stable(
      {m_app_slot, m_app_peer, m_app_opcode, m_app_length, m_app_epoch, m_app_aseq}
  ))
  else $error("issue window: append changed while stalled");

  a_trk_once :
  assert property (disable iff (rst || settled <= 1)
    trk_valid == $past(s_dec_valid && s_dec_ready))
  else $error("issue window: trk does not follow acceptance");

  // Epoch lookahead
  a_epoch_ahead :
  assert property (epoch_last == epoch_cur || epoch_last == epoch_after)
  else $error("issue window: last epoch %0d too far from current %0d", epoch_last, epoch_cur);

  a_no_second_fence :
  assert property (s_dec_valid && s_dec_ready && s_dec_fence |-> epoch_last == epoch_cur)
  else $error("issue window: WQE of epoch_cur + 2 accepted");

  a_app_epoch :
  assert property (m_app_valid |-> m_app_epoch == epoch_cur || m_app_epoch == epoch_after)
  else $error("issue window: append of epoch %0d outside the window", m_app_epoch);

  a_formed_epoch :
  assert property (formed_valid |-> formed_epoch == epoch_cur || formed_epoch == epoch_after)
  else $error("issue window: formed report for epoch %0d", formed_epoch);

  a_retired_epoch :
  assert property (retired_valid |-> retired_epoch == epoch_cur || retired_epoch == epoch_after)
  else $error("issue window: retired report for epoch %0d", retired_epoch);

  // Counters never underflow
  a_formed_cur :
  assert property (formed_valid && formed_epoch == epoch_cur |-> formed_count <= unformed_cur)
  else $error("issue window: formed count underflows the current epoch");

  a_formed_next :
  assert property (formed_valid && formed_epoch == epoch_after |-> formed_count <= unformed_next)
  else $error("issue window: formed count underflows the next epoch");

  a_retired_cur :
  assert property (retired_valid && retired_epoch == epoch_cur |-> retired_count <= unretired_cur)
  else $error("issue window: retired count underflows the current epoch");

  a_retired_next :
  assert property (retired_valid && retired_epoch == epoch_after |->
                   retired_count <= unretired_next)
  else $error("issue window: retired count underflows the next epoch");

  a_formed_le_retired :
  assert property (unformed_cur <= unretired_cur && unformed_next <= unretired_next)
  else $error("issue window: more requests unformed than unretired");

  // Atomic gate
  a_atomic_limit :
  assert property (atomic_open <= 6'd32)
  else $error("issue window: %0d atomics open", atomic_open);

  a_atomic_commit :
  assert property (atomic_commit |-> atomic_open != 6'd0)
  else $error("issue window: atomic commit with no atomic open");

endmodule

bind mr_issue_window mr_issue_window_chk #(
    .SLOT_W(SLOT_W)
) u_issue_window_chk (
    .clk(clk),
    .rst(rst),
    .s_dec_valid(s_dec_valid),
    .s_dec_ready(s_dec_ready),
    .s_dec_slot(s_dec_slot),
    .s_dec_opcode(s_dec_opcode),
    .s_dec_fence(s_dec_fence),
    .s_dec_blocks(s_dec_blocks),
    .s_dec_status(s_dec_status),
    .trk_valid(trk_valid),
    .m_app_valid(m_app_valid),
    .m_app_ready(m_app_ready),
    .m_app_slot(m_app_slot),
    .m_app_peer(m_app_peer),
    .m_app_opcode(m_app_opcode),
    .m_app_length(m_app_length),
    .m_app_epoch(m_app_epoch),
    .m_app_aseq(m_app_aseq),
    .epoch_cur(epoch_cur),
    .epoch_last(epoch_last_reg),
    .formed_valid(formed_valid),
    .formed_epoch(formed_epoch),
    .formed_count(formed_count),
    .retired_valid(retired_valid),
    .retired_epoch(retired_epoch),
    .retired_count(retired_count),
    .unformed_cur(unformed_cur_reg),
    .unformed_next(unformed_next_reg),
    .unretired_cur(unretired_cur_reg),
    .unretired_next(unretired_next_reg),
    .atomic_commit(atomic_commit),
    .atomic_open(atomic_open_reg)
);
