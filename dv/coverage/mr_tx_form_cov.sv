// Frame forming cover points
module mr_tx_form_cov (
    input logic       clk,
    input logic       rst,
    input logic       close_valid,
    input logic [6:0] records,
    input logic       record_waiting,
    input logic       over_mtu,
    input logic       first_over_mtu,
    input logic       take,
    input logic       next_epoch
);
  // Frame closed at the record limit
  c_frame_64_records :
  cover property (@(posedge clk) disable iff (rst) close_valid && records == 7'd64);

  // Frame closed because the next record passes the MTU
  c_frame_mtu_limited :
  cover property (@(posedge clk) disable iff (rst) close_valid && record_waiting && over_mtu);

  // First record taken over a lowered MTU
  c_first_over_mtu :
  cover property (@(posedge clk) disable iff (rst) take && first_over_mtu);

  // Record of the next epoch formed while the fence drains
  c_next_epoch_formed :
  cover property (@(posedge clk) disable iff (rst) take && next_epoch);
endmodule

bind mr_tx_form mr_tx_form_cov u_tx_form_cov (
    .clk(clk),
    .rst(rst),
    .close_valid(close_valid),
    .records(nrec_reg),
    .record_waiting(sel_nonempty),
    .over_mtu(cur_req_units > mtu_room_reg),
    .first_over_mtu(nrec_reg == 7'd0 && (mtu_left[9] || resp_left[9])),
    .take(take_normal),
    .next_epoch(cur_is_next && !cur_is_now)
);
