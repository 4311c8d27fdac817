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
    input logic       data_ready
);

  // Frames in flight and queues
  a_frames_max :
  assert property (@(posedge clk) disable iff (rst) frames_out_reg <= 6'd32);
  a_frame_fifo :
  assert property (@(posedge clk) disable iff (rst) frm_push |-> frm_in_ready);
  a_data_fifo :
  assert property (@(posedge clk) disable iff (rst) data_push |-> data_ready);
  a_window :
  assert property (@(posedge clk) disable iff (rst) win_pops <= win_count_reg);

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
    .data_ready(m_data_ready)
);
