// Gate-level reset from unknown state
`timescale 1ns / 1ps

module tb_gate_reset;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 200;
  localparam integer NUM_CONTROLS = 15;

  reg clk = 1'b0;
  always #0.8695 clk = ~clk;

  reg          rst = 1'b1;

  // Idle host, memory and MAC: no valid, every ready asserted
  wire         s_axil_awready;
  wire         s_axil_wready;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_bvalid;
  wire         s_axil_arready;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         s_axil_rvalid;
  wire [  9:0] m_axi_awid;
  wire [ 63:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awvalid;
  wire [511:0] m_axi_wdata;
  wire [ 63:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_bready;
  wire [  9:0] m_axi_arid;
  wire [ 63:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arvalid;
  wire         m_axi_rready;
  wire [511:0] m_axis_tx_tdata;
  wire [ 63:0] m_axis_tx_tkeep;
  wire         m_axis_tx_tvalid;
  wire         m_axis_tx_tlast;
  wire         s_axis_rx_tready;
  wire         irq;

  mr_engine_small u_dut (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(16'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr(16'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid(10'd0),
      .m_axi_bresp(2'd0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid(10'd0),
      .m_axi_rdata(512'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(1'b1),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .s_axis_rx_tdata(512'd0),
      .s_axis_rx_tkeep(64'd0),
      .s_axis_rx_tvalid(1'b0),
      .s_axis_rx_tready(s_axis_rx_tready),
      .s_axis_rx_tlast(1'b0),
      .s_axis_rx_tuser(1'b0),
      .irq(irq)
  );

  wire [NUM_CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axis_tx_tvalid,
    m_axis_tx_tlast,
    s_axis_rx_tready,
    irq
  };

  integer errors = 0;
  integer cycle;

  // Check every control output in the last reset cycle and after it
  task automatic check_known(input integer at);
    begin
      if ($isunknown(controls)) begin
        errors = errors + 1;
        $error(
            "cycle %0d: control output unknown: %b (awready wready bvalid arready rvalid awvalid wvalid wlast bready arvalid rready tx_tvalid tx_tlast rx_tready irq)",
            at, controls);
      end
    end
  endtask

  initial begin
    $display("gate reset: holding reset for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_known(0);
    rst <= 1'b0;
    $display("gate reset: reset released, checking %0d cycles", CHECK_CYCLES);
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known(cycle);
    end
    if (errors == 0) begin
      $display("gate reset: every control output known, TEST PASSED");
    end else begin
      $error("gate reset: %0d cycles with unknown control outputs, TEST FAILED", errors);
    end
    $finish;
  end
endmodule
