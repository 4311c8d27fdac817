// RESP descriptor store assertions
module mr_resp_store_chk #(
    parameter int NUM_PEERS   = 32,
    parameter int RESP_CREDIT = 32
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic [NUM_PEERS*($clog2(RESP_CREDIT)+1)-1:0] part_count_reg,
    input logic [                                  6:0] pool_count_reg,
    input logic                                         rec_rd
);

  localparam int PCNT_W = $clog2(RESP_CREDIT) + 1;

  // Partitions and the duplicate pool never overflow
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_part
    a_partition :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        part_count_reg[p*PCNT_W+:PCNT_W] <= RESP_CREDIT);
  end
  a_pool :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) pool_count_reg <= 7'd64);

  // A record read returns in the second cycle, so the next read waits a
  // cycle to keep its data in place until the setup takes it
  a_record_read_spacing :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) rec_rd |=> !rec_rd);

endmodule

bind mr_resp_store mr_resp_store_chk #(
    .NUM_PEERS  (NUM_PEERS),
    .RESP_CREDIT(RESP_CREDIT)
) u_resp_store_chk (.*);
