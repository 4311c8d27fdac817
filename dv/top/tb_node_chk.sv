// Port rules of one engine
module tb_node_chk #(
    parameter int NODE = 0
) (
    input logic         clk,
    input logic         rst,
    input logic         checking,
    input logic         axil_awready,
    input logic         axil_wready,
    input logic [  1:0] axil_bresp,
    input logic         axil_bvalid,
    input logic         axil_bready,
    input logic         axil_arready,
    input logic [ 31:0] axil_rdata,
    input logic [  1:0] axil_rresp,
    input logic         axil_rvalid,
    input logic         axil_rready,
    input logic         axil_irq,
    input logic [  9:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bready,
    input logic [  9:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rready,
    input logic [511:0] tx_tdata,
    input logic [ 63:0] tx_tkeep,
    input logic         tx_tvalid,
    input logic         tx_tready,
    input logic         tx_tlast,
    input logic         rx_tready
);
  import mr_tb_pkg::*;

  // Outputs quiet in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) checking && (rst || $past(
      rst
  )) |-> !axil_awready && !axil_wready && !axil_arready && !axil_bvalid && !axil_rvalid &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready &&
      !tx_tvalid && !rx_tready && !axil_irq)
  else begin
    errors_seen++;
    $error(
        "node %0d output active in reset or the cycle after (rst %b, past %b): axil %b axi %b tx %b rx %b irq %b",
        NODE, $sampled(rst), $past(rst), $sampled({axil_awready, axil_wready, axil_arready,
                                                   axil_bvalid, axil_rvalid}),
        $sampled({m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready}),
        $sampled(tx_tvalid), $sampled(rx_tready), $sampled(axil_irq));
  end

  // Known control outputs out of reset
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        axil_awready,
        axil_wready,
        axil_arready,
        axil_bvalid,
        axil_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_bready,
        m_axi_rready,
        tx_tvalid,
        rx_tready,
        axil_irq
      }
  ))
  else begin
    errors_seen++;
    $error("node %0d control output unknown", NODE);
  end

  // Valid held with a stable payload until ready
  a_axil_b_stable :
  assert property (@(posedge clk) disable iff (rst) axil_bvalid && !axil_bready |=>
      axil_bvalid && $stable(
      axil_bresp
  ))
  else begin
    errors_seen++;
    $error("node %0d AXI4-Lite B dropped before ready", NODE);
  end

  a_axil_r_stable :
  assert property (@(posedge clk) disable iff (rst) axil_rvalid && !axil_rready |=>
      axil_rvalid && $stable(
      {axil_rdata, axil_rresp}
  ))
  else begin
    errors_seen++;
    $error("node %0d AXI4-Lite R dropped before ready", NODE);
  end

  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else begin
    errors_seen++;
    $error("node %0d AW dropped before ready", NODE);
  end

  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else begin
    errors_seen++;
    $error("node %0d W dropped before ready", NODE);
  end

  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else begin
    errors_seen++;
    $error("node %0d AR dropped before ready", NODE);
  end

  a_tx_stable :
  assert property (@(posedge clk) disable iff (rst) tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      {tx_tdata, tx_tkeep, tx_tlast}
  ))
  else begin
    errors_seen++;
    $error("node %0d TX beat dropped before ready", NODE);
  end
endmodule
