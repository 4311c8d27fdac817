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
    input logic [7:0] m_done_status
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
  always @(posedge clk) begin
    if (rst) begin
      walk_beats <= 0;
    end else begin
      if (m_walk_valid && m_walk_ready) begin
        walk_expect <= m_walk_count;
        walk_beats  <= 0;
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
    .m_done_status(m_done_status)
);
