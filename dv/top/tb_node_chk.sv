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
    input logic         rx_tready,
    input logic [ 15:0] axil_awaddr,
    input logic         axil_awvalid,
    input logic [ 31:0] axil_wdata,
    input logic         axil_wvalid,
    input logic [ 15:0] axil_araddr,
    input logic         axil_arvalid,
    input logic [511:0] rx_tdata,
    input logic         rx_tvalid,
    input logic         rx_tlast,
    input logic         rx_tuser
);
  import mr_tb_pkg::*;

  // Outputs quiet in reset and in the first cycle after it, from the first cycle of the run
  a_reset_quiet :
  assert property (@(posedge clk) (rst || $past(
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

  // Follow a register access that the master presents in reset or in the cycle after, and
  // holds, until its response. An access taken before a reset starts is abandoned by it.
  bit rst_last;
  bit held_write;
  bit held_read;
  bit held_aw_done;
  bit held_w_done;
  bit held_ar_done;

  always @(posedge clk) begin
    if (rst && !rst_last) begin
      if (held_aw_done || held_w_done) held_write = 0;
      if (held_ar_done) held_read = 0;
    end
    if ((rst || rst_last) && !held_write && (axil_awvalid || axil_wvalid)) begin
      held_write   = 1;
      held_aw_done = 0;
      held_w_done  = 0;
    end
    if ((rst || rst_last) && !held_read && axil_arvalid) begin
      held_read = 1;
      held_ar_done = 0;
    end

    if (held_write) begin
      if (axil_awvalid && axil_awready) held_aw_done = 1;
      if (axil_wvalid && axil_wready) held_w_done = 1;
      if (!held_aw_done && !axil_awvalid || !held_w_done && !axil_wvalid) begin
        check(0, $sformatf("node %0d write held across reset dropped by the master", NODE));
        held_write = 0;
      end else if (held_aw_done && held_w_done && axil_bvalid && axil_bready && !rst) begin
        held_write = 0;
        peer_sessions.reset_accesses++;
        $display("[%0d] node %0d write presented in reset completes", net.cycle, NODE);
      end
    end

    if (held_read) begin
      if (axil_arvalid && axil_arready) held_ar_done = 1;
      if (!held_ar_done && !axil_arvalid) begin
        check(0, $sformatf("node %0d read held across reset dropped by the master", NODE));
        held_read = 0;
      end else if (held_ar_done && axil_rvalid && axil_rready && !rst) begin
        held_read = 0;
        peer_sessions.reset_accesses++;
        $display("[%0d] node %0d read presented in reset completes", net.cycle, NODE);
      end
    end

    peer_sessions.reset_access_open[NODE] = int'(held_write) + int'(held_read);
    rst_last = rst;
  end

  // Follow the session of each peer and the REQ PSNs delivered, and check the ACK PSN and SACK
  // bitmap of every frame sent against them
  logic [15:0] write_addr;
  logic [31:0] write_data;
  bit          write_addr_seen;
  bit          write_data_seen;
  logic [15:0] read_addr;
  bit          tx_waiting;
  bit          tx_in_frame;
  bit          rx_in_frame;
  bit          rx_request;
  int          rx_source;
  int          rx_epoch;
  int          rx_psn;
  bit          ran;

  always @(posedge clk) begin
    if (rst) begin
      if (ran) net.note_fault($sformatf("node %0d is reset", NODE));
      sessions.node_reset(NODE);
      peer_sessions.node_reset(NODE);
      write_addr_seen = 0;
      write_data_seen = 0;
      tx_waiting = 0;
      tx_in_frame = 0;
      rx_in_frame = 0;
    end else begin
      ran = checking;

      // Catch STATE writes of the peer table
      if (axil_awvalid && axil_awready) begin
        write_addr = axil_awaddr;
        write_addr_seen = 1;
      end
      if (axil_wvalid && axil_wready) begin
        write_data = axil_wdata;
        write_data_seen = 1;
      end
      if (write_addr_seen && write_data_seen) begin
        peer_sessions.written(NODE, write_addr, write_data, net.cycle);
        if (write_addr >= REG_PEERS && write_addr < REG_PEERS + 16 * NUM_PEERS &&
            write_addr[3:0] == 0)
          sessions.state_written(NODE, (write_addr - REG_PEERS) >> 4, write_data[1:0],
                                 write_data[15:8]);
        if (write_addr >= REG_PEERS && write_addr < REG_PEERS + 16 * NUM_PEERS &&
            write_addr[3:0] == 0 && write_data[1:0] != PEER_UP)
          net.note_fault($sformatf("node %0d takes peer %0d out of UP", NODE,
                                   (write_addr - REG_PEERS) >> 4));
        if (write_addr == REG_RTO && write_data[23:0] < RTO_RESET)
          net.note_fault($sformatf("node %0d RTO set to %0d", NODE, write_data[23:0]));
        if (write_addr == REG_PROBE && write_data[23:0] != 0)
          net.note_fault($sformatf("node %0d PROBE set to %0d", NODE, write_data[23:0]));
        write_addr_seen = 0;
        write_data_seen = 0;
      end

      // Catch STATE reads
      if (axil_arvalid && axil_arready) read_addr = axil_araddr;
      if (axil_rvalid && axil_rready) peer_sessions.state_read(NODE, read_addr, axil_rdata, net.cycle);

      // Note the first cycle in which each frame is presented
      if (tx_tvalid && !tx_in_frame && !tx_waiting && checking)
        peer_sessions.presented(NODE, {
                                tx_tdata[0+:8],
                                tx_tdata[8+:8],
                                tx_tdata[16+:8],
                                tx_tdata[24+:8],
                                tx_tdata[32+:8],
                                tx_tdata[40+:8]
                                }, {
                                tx_tdata[30*8+:8], tx_tdata[31*8+:8], tx_tdata[32*8+:8], tx_tdata[33*8+:8]
                                }, tx_tdata[42*8+:4], tx_tdata[46*8+:8], net.cycle);
      tx_waiting = tx_tvalid && !tx_in_frame && !tx_tready;

      // Check the header of each frame as its first beat leaves
      if (tx_tvalid && tx_tready) begin
        if (!tx_in_frame && checking)
          peer_sessions.sent(NODE, tx_tdata[45*8+:8], tx_tdata[46*8+:8], {
                             tx_tdata[51*8+:8], tx_tdata[52*8+:8], tx_tdata[53*8+:8]}, net.cycle);
        if (!tx_in_frame && checking && tx_tkeep == {64{1'b1}})
          sessions.sent(NODE, tx_tdata[45*8+:8], tx_tdata[42*8+:4], tx_tdata[46*8+:8], {
                        tx_tdata[48*8+:8], tx_tdata[49*8+:8], tx_tdata[50*8+:8]}, {
                        tx_tdata[51*8+:8], tx_tdata[52*8+:8], tx_tdata[53*8+:8]}, {
                        tx_tdata[54*8+:8],
                        tx_tdata[55*8+:8],
                        tx_tdata[56*8+:8],
                        tx_tdata[57*8+:8],
                        tx_tdata[58*8+:8],
                        tx_tdata[59*8+:8],
                        tx_tdata[60*8+:8],
                        tx_tdata[61*8+:8]
                        }, net.cycle);
        tx_in_frame = !tx_tlast;
      end

      // Note each REQ frame taken whole, without the bad-FCS flag
      if (rx_tvalid && rx_tready) begin
        if (!rx_in_frame) begin
          rx_request = rx_tdata[42*8+:8] == 8'h11;
          rx_source = rx_tdata[44*8+:8];
          rx_epoch = rx_tdata[46*8+:8];
          rx_psn = {rx_tdata[48*8+:8], rx_tdata[49*8+:8], rx_tdata[50*8+:8]};
        end
        rx_in_frame = !rx_tlast;
        if (rx_tlast && rx_request && !rx_tuser)
          sessions.delivered(NODE, rx_source, rx_epoch, rx_psn);
      end
    end
  end
endmodule
