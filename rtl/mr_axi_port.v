// AXI4 memory master of one lane
module mr_axi_port #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 4,
    parameter integer NUM_WR = 4
) (
    input wire clk,
    input wire rst,

    // Read clients, client k in field k
    input  wire [   NUM_RD-1:0] s_rd_arvalid,
    output wire [   NUM_RD-1:0] s_rd_arready,
    input  wire [NUM_RD*64-1:0] s_rd_araddr,
    input  wire [ NUM_RD*8-1:0] s_rd_arlen,
    input  wire [ NUM_RD*8-1:0] s_rd_arid,
    output wire [   NUM_RD-1:0] s_rd_rvalid,
    input  wire [   NUM_RD-1:0] s_rd_rready,
    output wire [   DATA_W-1:0] s_rd_rdata,
    output wire [          7:0] s_rd_rid,
    output wire                 s_rd_rlast,
    output wire [          1:0] s_rd_rresp,

    // Write clients, client k in field k
    input  wire [          NUM_WR-1:0] s_wr_awvalid,
    output wire [          NUM_WR-1:0] s_wr_awready,
    input  wire [       NUM_WR*64-1:0] s_wr_awaddr,
    input  wire [        NUM_WR*8-1:0] s_wr_awlen,
    input  wire [        NUM_WR*8-1:0] s_wr_awid,
    input  wire [          NUM_WR-1:0] s_wr_wvalid,
    output wire [          NUM_WR-1:0] s_wr_wready,
    input  wire [   NUM_WR*DATA_W-1:0] s_wr_wdata,
    input  wire [NUM_WR*DATA_W/8-1:0] s_wr_wstrb,
    input  wire [          NUM_WR-1:0] s_wr_wlast,
    output wire [          NUM_WR-1:0] s_wr_bvalid,
    input  wire [          NUM_WR-1:0] s_wr_bready,
    output wire [                 7:0] s_wr_bid,
    output wire [                 1:0] s_wr_bresp,

    // AXI4 master
    output wire [     9:0] m_axi_awid,
    output wire [    63:0] m_axi_awaddr,
    output wire [     7:0] m_axi_awlen,
    output wire [     2:0] m_axi_awsize,
    output wire [     1:0] m_axi_awburst,
    output wire            m_axi_awvalid,
    input  wire            m_axi_awready,
    output wire [DATA_W-1:0] m_axi_wdata,
    output wire [DATA_W/8-1:0] m_axi_wstrb,
    output wire            m_axi_wlast,
    output wire            m_axi_wvalid,
    input  wire            m_axi_wready,
    input  wire [     9:0] m_axi_bid,
    input  wire [     1:0] m_axi_bresp,
    input  wire            m_axi_bvalid,
    output wire            m_axi_bready,
    output wire [     9:0] m_axi_arid,
    output wire [    63:0] m_axi_araddr,
    output wire [     7:0] m_axi_arlen,
    output wire [     2:0] m_axi_arsize,
    output wire [     1:0] m_axi_arburst,
    output wire            m_axi_arvalid,
    input  wire            m_axi_arready,
    input  wire [     9:0] m_axi_rid,
    input  wire [DATA_W-1:0] m_axi_rdata,
    input  wire [     1:0] m_axi_rresp,
    input  wire            m_axi_rlast,
    input  wire            m_axi_rvalid,
    output wire            m_axi_rready,

    output wire port_idle
);
`include "mr_defs.vh"

endmodule
