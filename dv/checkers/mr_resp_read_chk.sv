// RESP read engine assertions
module mr_resp_read_chk (
    input logic        clk,
    input logic        rst,
    input logic        m_rd_arvalid,
    input logic        m_rd_arready,
    input logic [63:0] m_rd_araddr,
    input logic [ 7:0] m_rd_arlen,
    input logic [ 7:0] m_rd_arid,
    input logic        m_rd_rvalid,
    input logic [ 7:0] m_rd_rid,
    input logic [63:0] fslot_out_reg,
    input logic        r2_end,
    input logic [ 2:0] r2_fslot,
    input logic        ar_load,
    input logic [ 2:0] rprep_fslot_reg,
    input logic [31:0] ctx_busy_reg
);

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_arvalid && !m_rd_arready |=> m_rd_arvalid &&
      $stable(
      {m_rd_araddr, m_rd_arlen, m_rd_arid}
  ));

  // Burst rules
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_arvalid |-> m_rd_araddr[5:0] == 6'd0);
  a_ar_page :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_arvalid |-> ({1'b0, m_rd_araddr[11:6]} + {1'b0, m_rd_arlen[5:0]}) <= 7'd63 &&
      m_rd_arlen <= 8'd63);
  a_r_id_known :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_rvalid |-> ctx_busy_reg[m_rd_rid[4:0]]);
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      ar_load |=> m_rd_arvalid && ctx_busy_reg[m_rd_arid[4:0]]);

  // Outstanding bursts of a frame never underflow
  a_burst_count :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      r2_end |-> fslot_out_reg[r2_fslot*8+:8] != 8'd0 || (ar_load && rprep_fslot_reg == r2_fslot));

endmodule

bind mr_resp_read mr_resp_read_chk u_resp_read_chk (.*);
