// RX buffer and receive check cover points
module mr_rx_parser_cov (
    input logic clk,
    input logic rst,
    input logic rx_valid,
    input logic rx_ready,
    input logic [31:0] cnt_inc,
    input logic check_valid,
    input logic [6:0] check_rows,
    input logic [7:0] check_records,
    input logic [8:0] walk_count
);
  logic rst_past;

  always_ff @(posedge clk) rst_past <= rst;

  // Beat offered while the buffer is full
  c_rx_buffer_full :
  cover property (@(posedge clk) disable iff (rst || rst_past) rx_valid && !rx_ready);

  // Frames dropped by each receive check
  c_drop_bad_fcs :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[0]);
  c_drop_bad_eth :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[1]);
  c_drop_bad_ip :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[2]);
  c_drop_bad_ip_csum :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[3]);
  c_drop_bad_udp :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[4]);
  c_drop_bad_transport :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[5]);
  c_drop_bad_source :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[6]);
  c_drop_bad_epoch :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[7]);
  c_drop_bad_records :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[8]);
  c_drop_bad_length :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[9]);
  c_drop_wrong_lane :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[19]);
  c_drop_peer_down :
  cover property (@(posedge clk) disable iff (rst) cnt_inc[20]);

  // Record count against the records the body carries
  c_records_claim_more :
  cover property (@(posedge clk) disable iff (rst)
      check_valid && check_rows != 7'd0 && {1'b0, check_records} > walk_count);
  c_records_claim_fewer :
  cover property (@(posedge clk) disable iff (rst)
      check_valid && check_rows != 7'd0 && {1'b0, check_records} < walk_count);
  c_records_over_limit :
  cover property (@(posedge clk) disable iff (rst) check_valid && check_records > 8'd64);
endmodule

bind mr_rx_parser mr_rx_parser_cov u_rx_parser_cov (
    .clk(clk),
    .rst(rst),
    .rx_valid(s_axis_rx_tvalid),
    .rx_ready(tready_reg),
    .cnt_inc(cnt_inc),
    .check_valid(u_check.e3_valid_reg),
    .check_rows(u_check.e3_rows_reg),
    .check_records(u_check.e3_records_reg),
    .walk_count(walk_count)
);
