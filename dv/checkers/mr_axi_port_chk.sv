// Memory port assertions
module mr_axi_port_chk #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 4,
    parameter integer NUM_WR = 4
) (
    input logic clk,
    input logic rst,

    input logic [   NUM_RD-1:0] s_rd_arvalid,
    input logic [   NUM_RD-1:0] s_rd_arready,
    input logic [NUM_RD*64-1:0] s_rd_araddr,
    input logic [ NUM_RD*8-1:0] s_rd_arlen,
    input logic [ NUM_RD*8-1:0] s_rd_arid,
    input logic [   NUM_RD-1:0] s_rd_rvalid,
    input logic [   NUM_WR-1:0] s_wr_awvalid,
    input logic [   NUM_WR-1:0] s_wr_awready,
    input logic [NUM_WR*64-1:0] s_wr_awaddr,
    input logic [ NUM_WR*8-1:0] s_wr_awlen,
    input logic [ NUM_WR*8-1:0] s_wr_awid,
    input logic [   NUM_WR-1:0] s_wr_wvalid,
    input logic [   NUM_WR-1:0] s_wr_wready,
    input logic [   NUM_WR-1:0] s_wr_bvalid,

    input logic [         9:0] m_axi_awid,
    input logic [        63:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [  DATA_W-1:0] m_axi_wdata,
    input logic [DATA_W/8-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [         9:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [         9:0] m_axi_arid,
    input logic [        63:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [         9:0] m_axi_rid,
    input logic [  DATA_W-1:0] m_axi_rdata,
    input logic [         1:0] m_axi_rresp,
    input logic                m_axi_rlast,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,

    input logic                      ar_take,
    input logic                      aw_take,
    input logic [$clog2(NUM_WR)-1:0] aw_pick,
    input logic                      rd_end,
    input logic                      wr_end,
    input logic [              11:0] rd_outstanding_reg,
    input logic [              11:0] wr_outstanding_reg,
    input logic [               1:0] cnt_mem_errors
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Master channels hold until accepted
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("axi: AR changed before arready");

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("axi: AW changed before awready");

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("axi: W changed before wready");

  // Slave responses hold until accepted
  a_r_hold :
  assert property (m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rlast
  ) && $stable(
      m_axi_rresp
  ))
  else $error("axi: R changed before rready");

  a_b_hold :
  assert property (m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bid
  ) && $stable(
      m_axi_bresp
  ))
  else $error("axi: B changed before bready");

  // Client requests hold until accepted
  genvar k;
  generate
    for (k = 0; k < NUM_RD; k = k + 1) begin : g_rd
      a_client_ar_hold :
      assert property (s_rd_arvalid[k] && !s_rd_arready[k] |=> s_rd_arvalid[k] && $stable(
          s_rd_araddr[k*64+:64]
      ) && $stable(
          s_rd_arlen[k*8+:8]
      ) && $stable(
          s_rd_arid[k*8+:8]
      ))
      else $error("axi: read client %0d dropped its AR", k);
    end
    for (k = 0; k < NUM_WR; k = k + 1) begin : g_wr
      a_client_aw_hold :
      assert property (s_wr_awvalid[k] && !s_wr_awready[k] |=> s_wr_awvalid[k] && $stable(
          s_wr_awaddr[k*64+:64]
      ) && $stable(
          s_wr_awlen[k*8+:8]
      ) && $stable(
          s_wr_awid[k*8+:8]
      ))
      else $error("axi: write client %0d dropped its AW", k);
    end
  endgenerate

  // Reset values
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) rst |->
                   !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready ||
                     m_axi_bready) ##1
                   !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready ||
                     m_axi_bready))
  else $error("axi: valid or ready high in or just after reset");

  // Known clients only
  a_r_client :
  assert property (m_axi_rvalid |-> m_axi_rid[9:8] < NUM_RD)
  else $error("axi: R for unknown client %0d", m_axi_rid[9:8]);

  a_b_client :
  assert property (m_axi_bvalid |-> m_axi_bid[9:8] < NUM_WR)
  else $error("axi: B for unknown client %0d", m_axi_bid[9:8]);

  a_r_route :
  assert property ($onehot0(s_rd_rvalid) && $onehot0(s_wr_bvalid))
  else $error("axi: response routed to two clients");

  a_client_grant :
  assert property ($onehot0(
      s_rd_arready & s_rd_arvalid
  ) && $onehot0(
      s_wr_awready & s_wr_awvalid
  ) && $onehot0(
      s_wr_wready
  ))
  else $error("axi: two clients granted at once");

  // Outstanding counters
  a_rd_underflow :
  assert property (rd_end |-> (rd_outstanding_reg != '0) || ar_take)
  else $error("axi: R last without an outstanding read");

  a_wr_underflow :
  assert property (wr_end |-> (wr_outstanding_reg != '0) || aw_take)
  else $error("axi: B without an outstanding write");

  a_no_wrap :
  assert property ((rd_outstanding_reg != '1) && (wr_outstanding_reg != '1))
  else $error("axi: outstanding counter wrapped");

  // Every R beat and B response other than OKAY is counted a cycle later,
  // both when they fall in one cycle
  logic [1:0] errors_seen;
  assign errors_seen = 2'(m_axi_rvalid && m_axi_rready && (m_axi_rresp != 2'b00)) +
      2'(m_axi_bvalid && m_axi_bready && (m_axi_bresp != 2'b00));

  a_mem_errors :
  assert property (cnt_mem_errors == $past(errors_seen))
  else $error("axi: %0d memory errors counted, %0d returned", cnt_mem_errors, $past(errors_seen));

  // W beats of every burst equal awlen + 1
  int unsigned aw_lens         [$];
  int unsigned w_beat;
  logic        w_has_burst;
  logic        w_last_expected;

  always_comb begin
    w_has_burst = (aw_lens.size() != 0);
    w_last_expected = w_has_burst && (w_beat == aw_lens[0]);
  end

  always @(posedge clk) begin
    if (rst) begin
      aw_lens.delete();
      w_beat <= 0;
    end else begin
      if (aw_take) aw_lens.push_back(s_wr_awlen[aw_pick*8+:8]);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          void'(aw_lens.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end

  a_w_after_grant :
  assert property (m_axi_wvalid |-> w_has_burst)
  else $error("axi: W beat without a granted AW");

  a_w_count :
  assert property (m_axi_wvalid |-> (m_axi_wlast == w_last_expected))
  else $error("axi: W beats differ from awlen + 1");

endmodule

bind mr_axi_port mr_axi_port_chk #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
) u_axi_port_chk (.*);
