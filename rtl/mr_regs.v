// Register file and peer table
module mr_regs #(
    parameter integer NUM_PORTS = 1,
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // Configuration
    output wire        cfg_enable,
    output wire [ 7:0] cfg_node_id,
    output wire [47:0] cfg_mac,
    output wire [31:0] cfg_ip,
    output wire [15:0] cfg_udp_port,
    output wire [12:0] cfg_mtu,
    output wire [15:0] cfg_hold,
    output wire [15:0] cfg_drr_quantum,
    output wire [23:0] cfg_rto,
    output wire [ 3:0] cfg_retry_limit,
    output wire [ 8:0] cfg_credit_max,
    output wire [15:0] cfg_credit_period,
    output wire [15:0] cfg_rx_throttle,
    output wire [15:0] cfg_irq_count,
    output wire [15:0] cfg_irq_time,
    output wire [63:0] cfg_sq_base,
    output wire [ 3:0] cfg_sq_size_log2,
    output wire [63:0] cfg_cq_base,
    output wire [ 3:0] cfg_cq_size_log2,

    // Ring pointers
    output wire [15:0] sq_tail,
    output wire [15:0] cq_head,
    output wire        sq_ring_reset,
    output wire        cq_ring_reset,
    input  wire [15:0] sq_head,
    input  wire [15:0] cq_tail,
    input  wire        engine_idle,

    // Interrupt
    input  wire irq_event,
    output wire irq,

    // Counter increments, one bit per counter
    input wire [31:0] cnt_inc,

    // Peer table
    output wire [  NUM_PEERS-1:0] peer_up,
    output wire [2*NUM_PEERS-1:0] peer_state,
    output wire [8*NUM_PEERS-1:0] peer_epoch,
    output wire                   peer_open_valid,
    output wire [            7:0] peer_open_index,
    output wire                   peer_down_valid,
    output wire [            7:0] peer_down_index,
    input  wire                   hw_down_valid,
    input  wire [            7:0] hw_down_index,
    input  wire [  NUM_PEERS-1:0] peer_busy,
    input  wire [            7:0] peer_addr_index,
    output wire [           47:0] peer_addr_mac,
    output wire [           31:0] peer_addr_ip,

    // Key table
    output wire [   16-1:0] key_valid,
    output wire [16*12-1:0] key_tag,
    output wire [ 16*5-1:0] key_rights,
    output wire [16*64-1:0] key_base,
    output wire [16*32-1:0] key_length
);
`include "mr_defs.vh"

endmodule
