// RESP parser checks
module mr_land_parse_chk (
    input logic clk,
    input logic rst,
    input logic cmd_push,
    input logic cmd_push_ready,
    input logic data_push,
    input logic data_push_ready,
    input logic img_rvalid,
    input logic laddr_push_ready
);

  // Queues are pushed only with room
  a_cmd_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) cmd_push |-> cmd_push_ready);
  a_data_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) data_push |-> data_push_ready);
  a_laddr_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      img_rvalid |-> laddr_push_ready);

endmodule

bind mr_land_parse mr_land_parse_chk u_land_parse_chk (.*);
