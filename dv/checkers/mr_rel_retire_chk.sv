// Retire walker checks
module mr_rel_retire_chk #(
    parameter int SLOT_W = 10
) (
    input logic clk,
    input logic rst,
    input logic ret_push,
    input logic ret_push_ready,
    input logic m_walk_valid,
    input logic m_walk_ready,
    input logic [SLOT_W-1:0] m_walk_slot,
    input logic [6:0] m_walk_count,
    input logic s_walk_valid,
    input logic s_walk_ready,
    input logic s_walk_last,
    input logic m_done_valid,
    input logic m_done_ready,
    input logic [SLOT_W-1:0] m_done_slot,
    input logic [7:0] m_done_status,
    input logic hold_valid,
    input logic [SLOT_W-1:0] hold_slot,
    input logic park,
    input logic park_valid
);

  a_retire_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) ret_push |-> ret_push_ready);

  // Handshake stability
  a_walk_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_walk_valid && !m_walk_ready |=>
      m_walk_valid && $stable(
      m_walk_slot
  ) && $stable(
      m_walk_count
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_done_valid && !m_done_ready |=>
      m_done_valid && $stable(
      m_done_slot
  ) && $stable(
      m_done_status
  ));

  // Walk length matches the requested count
  int walk_beats;
  int walk_expect;
  logic walk_on;
  logic [SLOT_W-1:0] walk_first;
  always @(posedge clk) begin
    if (rst) begin
      walk_beats <= 0;
      walk_on <= 0;
    end else begin
      if (m_walk_valid && m_walk_ready) begin
        walk_expect <= m_walk_count;
        walk_beats  <= 0;
        walk_on <= 1;
        walk_first <= m_walk_slot;
      end else if (s_walk_valid && s_walk_ready && s_walk_last) begin
        walk_on <= 0;
      end
      if (s_walk_valid && s_walk_ready) begin
        walk_beats <= walk_beats + 1;
        if (s_walk_last) begin
          a_walk_count :
          assert (walk_beats + 1 == walk_expect)
          else $error("walk of %0d slots, %0d requested", walk_beats + 1, walk_expect);
        end
      end
    end
  end

  // No slot of the frame whose copy is being built is walked to commit
  // while its hold lasts
  a_hold_no_walk :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      hold_valid |-> !(m_walk_valid && m_walk_slot == hold_slot) &&
      !(walk_on && walk_first == hold_slot));

  // One retire at most waits for the copy, because one copy is held at a time
  a_park_once :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) park |-> !park_valid);

endmodule

bind mr_rel_retire mr_rel_retire_chk #(
    .SLOT_W(SLOT_W)
) u_retire_chk (
    .clk(clk),
    .rst(rst),
    .ret_push(ret_push_valid),
    .ret_push_ready(ret_push_ready),
    .m_walk_valid(m_walk_valid),
    .m_walk_ready(m_walk_ready),
    .m_walk_slot(m_walk_slot),
    .m_walk_count(m_walk_count),
    .s_walk_valid(s_walk_valid),
    .s_walk_ready(s_walk_ready),
    .s_walk_last(s_walk_last),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .hold_valid(hold_valid),
    .hold_slot(hold_slot),
    .park(park),
    .park_valid(park_valid_reg)
);
