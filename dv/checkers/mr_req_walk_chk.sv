// REQ walker assertions
module mr_req_walk_chk (
    input logic       clk,
    input logic       rst,
    input logic [5:0] frames_out_reg,
    input logic [1:0] win_count_reg,
    input logic [1:0] win_pops,
    input logic       frm_push,
    input logic       frm_in_ready,
    input logic       data_push,
    input logic       data_ready,
    input logic       atom_valid,
    input logic       dup_reg
);

  // Frames in flight and queues
  a_frames_max :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) frames_out_reg <= 6'd32);
  a_frame_fifo :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) frm_push |-> frm_in_ready);
  a_data_fifo :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) data_push |-> data_ready);
  a_window :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) win_pops <= win_count_reg);

  // A duplicate frame is answered from the replay cache and executes nothing
  a_dup_no_atomic :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) atom_valid |-> !dup_reg);

endmodule

bind mr_req_walk mr_req_walk_chk u_req_walk_chk (
    .clk(clk),
    .rst(rst),
    .frames_out_reg(frames_out_reg),
    .win_count_reg(win_count_reg),
    .win_pops(win_pops),
    .frm_push(frm_push),
    .frm_in_ready(m_frm_ready),
    .data_push(data_push),
    .data_ready(m_data_ready),
    .atom_valid(m_atom_valid),
    .dup_reg(dup_reg)
);
