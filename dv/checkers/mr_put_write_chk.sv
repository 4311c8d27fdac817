// Responder PUT write assertions
module mr_put_write_chk (
    input logic         clk,
    input logic         rst,
    input logic         m_wr_bvalid,
    input logic [  7:0] m_wr_bid,
    input logic [255:0] bcount_reg,
    input logic         aw_load,
    input logic [  4:0] prep_tag_reg
);

  // Per-frame B counts never underflow
  wire [4:0] b_tag = m_wr_bid[7:3];
  a_b_count :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_bvalid |-> (bcount_reg[b_tag*8+:8] != 8'd0) || (aw_load && prep_tag_reg == b_tag));
  a_b_count_max :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      aw_load |-> bcount_reg[prep_tag_reg*8+:8] != 8'hFF);

endmodule

bind mr_put_write mr_put_write_chk u_put_write_chk (.*);
