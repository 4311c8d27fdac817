// Register file
module mr_regs #(
    parameter integer NUM_PORTS = 1,
    // Kept for a uniform parameter list across units
    /* verilator lint_off UNUSEDPARAM */
    parameter integer DATA_W = 512,
    /* verilator lint_on UNUSEDPARAM */
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // AXI4-Lite slave
    // Byte offsets within a word are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output wire [23:0] cfg_probe,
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

    // Counter increments, one bit per 32-bit counter but MEM_ERRORS, which
    // takes a count, and bytes per byte counter
    input wire [  64-1:0] cnt_inc,
    input wire [     1:0] cnt_mem_errors,
    input wire [6*13-1:0] cnt_bytes,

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
    // Indexes above the peer count are never presented
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            7:0] peer_addr_index,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam [8:0] PEER_LIMIT = NUM_PEERS[8:0];
  localparam [3:0] SIZE_LOG2_MIN = 4'd4;
  localparam [3:0] SIZE_LOG2_MAX = SLOT_W[3:0];
  localparam [31:0] CAPS_VALUE = {NUM_PEERS[15:0], SLOT_W[7:0], NUM_PORTS[7:0]};
  localparam [1:0] AXI_OKAY = 2'b00;

  // Reset values
  localparam [15:0] UDP_PORT_RESET = 16'd4791;
  localparam [12:0] MTU_RESET = 13'd4096;
  localparam [15:0] HOLD_RESET = 16'd64;
  localparam [15:0] DRR_QUANTUM_RESET = 16'd4096;
  localparam [23:0] RTO_RESET = 24'd65536;
  localparam [23:0] PROBE_RESET = 24'd0;
  localparam [3:0] RETRY_LIMIT_RESET = 4'd7;
  localparam [8:0] CREDIT_MAX_RESET = 9'd256;
  localparam [15:0] CREDIT_PERIOD_RESET = 16'd1024;
  localparam [15:0] RX_THROTTLE_RESET = 16'd12288;
  localparam [15:0] IRQ_COUNT_RESET = 16'd1;

  // Address windows, compared on the bits above each window
  localparam [7:0] COUNTERS_PAGE = 8'h01;  // addr[15:8]
  localparam [4:0] PEERS_PAGE = 5'h02;  // addr[15:11]
  localparam [6:0] KEYS_PAGE = 7'h10;  // addr[15:9]

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge[b*8+:8] = strb[b] ? data[b*8+:8] : old_value[b*8+:8];
      end
    end
  endfunction

  function [3:0] clamp_size;
    input [3:0] value;
    begin
      if (value < SIZE_LOG2_MIN) clamp_size = SIZE_LOG2_MIN;
      else if (value > SIZE_LOG2_MAX) clamp_size = SIZE_LOG2_MAX;
      else clamp_size = value;
    end
  endfunction

  // Port enable, low in reset and the first cycle after it. The rst term keeps
  // a transfer from completing at the edge that starts a reset.
  reg  port_en_reg;
  wire port_en = port_en_reg && !rst;

  always @(posedge clk) begin
    if (rst) port_en_reg <= 1'b0;
    else port_en_reg <= 1'b1;
  end

  // Write channel
  reg         wr_pending_reg;
  reg  [15:2] wr_addr_reg;
  reg  [31:0] wr_data_reg;
  reg  [ 3:0] wr_strb_reg;
  reg         bvalid_reg;
  wire        wr_accept;
  wire        wr_apply;
  wire        wr_hold;

  assign wr_accept = port_en && !wr_pending_reg && !bvalid_reg && s_axil_awvalid && s_axil_wvalid;
  assign s_axil_awready = wr_accept;
  assign s_axil_wready = wr_accept;
  assign s_axil_bvalid = bvalid_reg && !rst;
  assign s_axil_bresp = AXI_OKAY;

  always @(posedge clk) begin
    if (wr_accept) begin
      wr_addr_reg <= s_axil_awaddr[15:2];
      wr_data_reg <= s_axil_wdata;
      wr_strb_reg <= s_axil_wstrb;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_pending_reg <= 1'b0;
      bvalid_reg <= 1'b0;
    end else begin
      if (wr_accept) wr_pending_reg <= 1'b1;
      else if (wr_apply) wr_pending_reg <= 1'b0;
      if (wr_apply) bvalid_reg <= 1'b1;
      else if (s_axil_bready) bvalid_reg <= 1'b0;
    end
  end

  // Write decode
  wire [13:0] wr_word = wr_addr_reg[15:2];
  wire wr_counter = (wr_addr_reg[15:8] == COUNTERS_PAGE);
  wire [5:0] wr_counter_index = wr_addr_reg[7:2];
  wire [6:0] wr_peer_full = wr_addr_reg[10:4];
  wire wr_peer = (wr_addr_reg[15:11] == PEERS_PAGE) && ({2'b00, wr_peer_full} < PEER_LIMIT);
  wire [PEER_W-1:0] wr_peer_index = wr_addr_reg[4+:PEER_W];
  wire [3:0] wr_peer_word = {wr_addr_reg[3:2], 2'b00};
  wire wr_peer_state = wr_peer && (wr_peer_word == MR_PEER_STATE_WORD);
  wire wr_key = (wr_addr_reg[15:9] == KEYS_PAGE);
  wire [3:0] wr_key_index = wr_addr_reg[8:5];
  wire [4:0] wr_key_word = {wr_addr_reg[4:2], 2'b00};

  // Hold a peer state write for a cycle when a hardware DOWN arrives with it
  assign wr_hold  = wr_peer_state && hw_down_valid;
  assign wr_apply = wr_pending_reg && !wr_hold;

  function wr_hit;
    input [13:0] word;
    begin
      wr_hit = wr_apply && (wr_word == word);
    end
  endfunction

  // Configuration registers
  reg         ctrl_enable_reg;
  reg  [ 7:0] node_id_reg;
  reg  [31:0] mac_lo_reg;
  reg  [15:0] mac_hi_reg;
  reg  [31:0] ip_reg;
  reg  [15:0] udp_port_reg;
  reg  [12:0] mtu_reg;
  reg  [15:0] hold_reg;
  reg  [15:0] drr_quantum_reg;
  reg  [23:0] rto_reg;
  reg  [23:0] probe_reg;
  reg  [ 3:0] retry_limit_reg;
  reg  [ 8:0] credit_max_reg;
  reg  [15:0] credit_period_reg;
  reg  [15:0] rx_throttle_reg;
  reg  [15:0] irq_count_reg;
  reg  [15:0] irq_time_reg;
  reg         irq_status_reg;
  reg         irq_enable_reg;
  reg  [31:0] sq_base_lo_reg;
  reg  [31:0] sq_base_hi_reg;
  reg  [ 3:0] sq_size_reg;
  reg  [15:0] sq_tail_reg;
  reg  [31:0] cq_base_lo_reg;
  reg  [31:0] cq_base_hi_reg;
  reg  [ 3:0] cq_size_reg;
  reg  [15:0] cq_head_reg;
  reg         sq_ring_reset_reg;
  reg         cq_ring_reset_reg;

  // Byte merge of each narrow register
  // Only the bits a register holds are kept from its merged word.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] ctrl_enable_merged = merge({31'd0, ctrl_enable_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] node_id_merged = merge({24'd0, node_id_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] mac_hi_merged = merge({16'd0, mac_hi_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] udp_port_merged = merge({16'd0, udp_port_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] mtu_merged = merge({19'd0, mtu_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] hold_merged = merge({16'd0, hold_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] drr_quantum_merged = merge({16'd0, drr_quantum_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] rto_merged = merge({8'd0, rto_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] probe_merged = merge({8'd0, probe_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] retry_limit_merged = merge({28'd0, retry_limit_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] credit_max_merged = merge({23'd0, credit_max_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] credit_period_merged = merge({16'd0, credit_period_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] rx_throttle_merged = merge({16'd0, rx_throttle_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] irq_count_merged = merge({16'd0, irq_count_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] irq_time_merged = merge({16'd0, irq_time_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] irq_enable_merged = merge({31'd0, irq_enable_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] sq_size_merged = merge({28'd0, sq_size_reg}, wr_data_reg, wr_strb_reg);
  // Apply a doorbell in its W handshake, so the fetcher sees the tail at once.
  // No other write is pending then, so the order against SQ_SIZE holds.
  wire        tail_write = wr_accept && (s_axil_awaddr[15:2] == MR_REG_SQ_TAIL[15:2]);
  wire [31:0] tail_write_merged = merge({16'd0, sq_tail_reg}, s_axil_wdata, s_axil_wstrb);
  wire [15:0] tail_write_value = tail_write_merged[15:0];
  wire [31:0] cq_size_merged = merge({28'd0, cq_size_reg}, wr_data_reg, wr_strb_reg);
  wire [31:0] cq_head_merged = merge({16'd0, cq_head_reg}, wr_data_reg, wr_strb_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      ctrl_enable_reg <= 1'b0;
      node_id_reg <= 8'd0;
      mac_lo_reg <= 32'd0;
      mac_hi_reg <= 16'd0;
      ip_reg <= 32'd0;
      udp_port_reg <= UDP_PORT_RESET;
      mtu_reg <= MTU_RESET;
      hold_reg <= HOLD_RESET;
      drr_quantum_reg <= DRR_QUANTUM_RESET;
      rto_reg <= RTO_RESET;
      probe_reg <= PROBE_RESET;
      retry_limit_reg <= RETRY_LIMIT_RESET;
      credit_max_reg <= CREDIT_MAX_RESET;
      credit_period_reg <= CREDIT_PERIOD_RESET;
      rx_throttle_reg <= RX_THROTTLE_RESET;
      irq_count_reg <= IRQ_COUNT_RESET;
      irq_time_reg <= 16'd0;
      irq_enable_reg <= 1'b0;
      sq_base_lo_reg <= 32'd0;
      sq_base_hi_reg <= 32'd0;
      sq_size_reg <= SIZE_LOG2_MAX;
      sq_tail_reg <= 16'd0;
      cq_base_lo_reg <= 32'd0;
      cq_base_hi_reg <= 32'd0;
      cq_size_reg <= SIZE_LOG2_MAX;
      cq_head_reg <= 16'd0;
      sq_ring_reset_reg <= 1'b0;
      cq_ring_reset_reg <= 1'b0;
    end else begin
      sq_ring_reset_reg <= wr_hit(MR_REG_SQ_SIZE[15:2]);
      cq_ring_reset_reg <= wr_hit(MR_REG_CQ_SIZE[15:2]);
      if (wr_hit(MR_REG_CTRL[15:2])) ctrl_enable_reg <= ctrl_enable_merged[0];
      if (wr_hit(MR_REG_NODE_ID[15:2])) node_id_reg <= node_id_merged[7:0];
      if (wr_hit(MR_REG_MAC_HI[15:2])) mac_hi_reg <= mac_hi_merged[15:0];
      if (wr_hit(MR_REG_UDP_PORT[15:2])) udp_port_reg <= udp_port_merged[15:0];
      if (wr_hit(MR_REG_MTU[15:2])) mtu_reg <= mtu_merged[12:0];
      if (wr_hit(MR_REG_HOLD[15:2])) hold_reg <= hold_merged[15:0];
      if (wr_hit(MR_REG_DRR_QUANTUM[15:2])) drr_quantum_reg <= drr_quantum_merged[15:0];
      if (wr_hit(MR_REG_RTO[15:2])) rto_reg <= rto_merged[23:0];
      if (wr_hit(MR_REG_RETRY_LIMIT[15:2])) retry_limit_reg <= retry_limit_merged[3:0];
      if (wr_hit(MR_REG_CREDIT_MAX[15:2])) credit_max_reg <= credit_max_merged[8:0];
      if (wr_hit(MR_REG_CREDIT_PERIOD[15:2])) credit_period_reg <= credit_period_merged[15:0];
      if (wr_hit(MR_REG_RX_THROTTLE[15:2])) rx_throttle_reg <= rx_throttle_merged[15:0];
      if (wr_hit(MR_REG_IRQ_COUNT[15:2])) irq_count_reg <= irq_count_merged[15:0];
      if (wr_hit(MR_REG_IRQ_TIME[15:2])) irq_time_reg <= irq_time_merged[15:0];
      if (wr_hit(MR_REG_IRQ_ENABLE[15:2])) irq_enable_reg <= irq_enable_merged[0];
      if (wr_hit(MR_REG_PROBE[15:2])) probe_reg <= probe_merged[23:0];
      if (wr_hit(MR_REG_MAC_LO[15:2])) mac_lo_reg <= merge(mac_lo_reg, wr_data_reg, wr_strb_reg);
      if (wr_hit(MR_REG_IP_ADDR[15:2])) ip_reg <= merge(ip_reg, wr_data_reg, wr_strb_reg);

      // Keep ring bases 4 KB aligned
      if (wr_hit(MR_REG_SQ_BASE_LO[15:2]))
        sq_base_lo_reg <= merge(sq_base_lo_reg, wr_data_reg, wr_strb_reg) & 32'hFFFF_F000;
      if (wr_hit(MR_REG_SQ_BASE_HI[15:2]))
        sq_base_hi_reg <= merge(sq_base_hi_reg, wr_data_reg, wr_strb_reg);
      if (wr_hit(MR_REG_CQ_BASE_LO[15:2]))
        cq_base_lo_reg <= merge(cq_base_lo_reg, wr_data_reg, wr_strb_reg) & 32'hFFFF_F000;
      if (wr_hit(MR_REG_CQ_BASE_HI[15:2]))
        cq_base_hi_reg <= merge(cq_base_hi_reg, wr_data_reg, wr_strb_reg);

      // Resize rings and clear their pointers
      if (wr_hit(MR_REG_SQ_SIZE[15:2])) begin
        sq_size_reg <= clamp_size(sq_size_merged[3:0]);
        sq_tail_reg <= 16'd0;
      end else if (tail_write) begin
        sq_tail_reg <= tail_write_value;
      end
      if (wr_hit(MR_REG_CQ_SIZE[15:2])) begin
        cq_size_reg <= clamp_size(cq_size_merged[3:0]);
        cq_head_reg <= 16'd0;
      end else if (wr_hit(MR_REG_CQ_HEAD[15:2])) begin
        cq_head_reg <= cq_head_merged[15:0];
      end
    end
  end

  // Interrupt status, a new event wins over the clear
  always @(posedge clk) begin
    if (rst) irq_status_reg <= 1'b0;
    else if (irq_event) irq_status_reg <= 1'b1;
    else if (wr_hit(MR_REG_IRQ_STATUS[15:2]) && wr_strb_reg[0] && wr_data_reg[0])
      irq_status_reg <= 1'b0;
  end

  assign irq = irq_status_reg && irq_enable_reg && !rst;

  assign cfg_enable = ctrl_enable_reg;
  assign cfg_node_id = node_id_reg;
  assign cfg_mac = {mac_hi_reg, mac_lo_reg};
  assign cfg_ip = ip_reg;
  assign cfg_udp_port = udp_port_reg;
  assign cfg_mtu = mtu_reg;
  assign cfg_hold = hold_reg;
  assign cfg_drr_quantum = drr_quantum_reg;
  assign cfg_rto = rto_reg;
  assign cfg_probe = probe_reg;
  assign cfg_retry_limit = retry_limit_reg;
  assign cfg_credit_max = credit_max_reg;
  assign cfg_credit_period = credit_period_reg;
  assign cfg_rx_throttle = rx_throttle_reg;
  assign cfg_irq_count = irq_count_reg;
  assign cfg_irq_time = irq_time_reg;
  assign cfg_sq_base = {sq_base_hi_reg, sq_base_lo_reg};
  assign cfg_sq_size_log2 = sq_size_reg;
  assign cfg_cq_base = {cq_base_hi_reg, cq_base_lo_reg};
  assign cfg_cq_size_log2 = cq_size_reg;
  assign sq_tail = tail_write ? tail_write_value : sq_tail_reg;
  assign cq_head = cq_head_reg;
  assign sq_ring_reset = sq_ring_reset_reg;
  assign cq_ring_reset = cq_ring_reset_reg;

  // Read channel: accept, gather by group, select
  reg         rd_stage1_reg;
  reg  [15:2] rd_addr_reg;
  reg         rd_stage2_reg;
  reg         rd_peer_addr_sel_reg;
  reg  [31:0] rd_group_data_reg;
  reg  [ 3:0] rd_peer_word_reg;
  reg  [79:0] rd_peer_addr_reg;
  reg         rvalid_reg;
  reg  [31:0] rdata_reg;
  wire        rd_accept;

  assign rd_accept = port_en && !rd_stage1_reg && !rd_stage2_reg && !rvalid_reg && s_axil_arvalid;
  assign s_axil_arready = rd_accept;
  assign s_axil_rvalid = rvalid_reg && !rst;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = AXI_OKAY;

  wire [13:0] rd_word = rd_addr_reg[15:2];
  wire        rd_counter = (rd_addr_reg[15:8] == COUNTERS_PAGE);
  wire [ 6:0] rd_peer_full = rd_addr_reg[10:4];
  wire        rd_peer = (rd_addr_reg[15:11] == PEERS_PAGE) && ({2'b00, rd_peer_full} < PEER_LIMIT);
  wire [ 3:0] rd_peer_word = {rd_addr_reg[3:2], 2'b00};
  wire        rd_key = (rd_addr_reg[15:9] == KEYS_PAGE);

  // Counters. Hardware DOWNs come from the retry limit alone while NAKs are not built.
  wire [31:0] counter_rd_data;
  wire        hw_down_taken;
  wire [63:0] counter_events = cnt_inc | ({63'd0, hw_down_taken} << MR_CNT_RETRY_LIMIT);

  mr_reg_counters u_counters (
      .clk(clk),
      .rst(rst),
      .cnt_inc(counter_events),
      .cnt_mem_errors(cnt_mem_errors),
      .cnt_bytes(cnt_bytes),
      .clear_valid(wr_apply && wr_counter),
      .clear_index(wr_counter_index),
      .rd_valid(rd_stage1_reg && rd_counter),
      .rd_index(rd_addr_reg[7:2]),
      .rd_data(counter_rd_data)
  );

  // Key table
  wire [31:0] key_rd_data;

  mr_reg_keys u_keys (
      .clk(clk),
      .rst(rst),
      .wr_valid(wr_apply && wr_key),
      .wr_index(wr_key_index),
      .wr_word(wr_key_word),
      .wr_data(wr_data_reg),
      .wr_strb(wr_strb_reg),
      .rd_index(rd_addr_reg[8:5]),
      .rd_word({rd_addr_reg[4:2], 2'b00}),
      .rd_data(key_rd_data),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length)
  );

  // Peer table
  wire [31:0] peer_rd_state;
  wire [79:0] axil_addr_rd_data;

  mr_reg_peers #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W)
  ) u_peers (
      .clk(clk),
      .rst(rst),
      .wr_valid(wr_apply && wr_peer),
      .wr_index(wr_peer_index),
      .wr_full(wr_peer_full),
      .wr_word(wr_peer_word),
      .wr_data(wr_data_reg),
      .wr_strb(wr_strb_reg),
      .rd_ram_en(rd_accept),
      .rd_ram_index(s_axil_araddr[4+:PEER_W]),
      .rd_addr_data(axil_addr_rd_data),
      .rd_index(rd_addr_reg[4+:PEER_W]),
      .rd_state_data(peer_rd_state),
      .peer_up(peer_up),
      .peer_state(peer_state),
      .peer_epoch(peer_epoch),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .hw_down_valid(hw_down_valid),
      .hw_down_index(hw_down_index),
      .peer_busy(peer_busy),
      .peer_addr_index(peer_addr_index),
      .peer_addr_mac(peer_addr_mac),
      .peer_addr_ip(peer_addr_ip),
      .hw_down_taken(hw_down_taken)
  );

  reg rd_peer_addr_sel;
  reg [31:0] rd_group_data;

  always @(*) begin
    rd_peer_addr_sel = 1'b0;
    rd_group_data = 32'd0;
    if (rd_counter) begin
      rd_group_data = counter_rd_data;
    end else if (rd_peer) begin
      if (rd_peer_word == MR_PEER_STATE_WORD) begin
        rd_group_data = peer_rd_state;
      end else begin
        rd_peer_addr_sel = 1'b1;
      end
    end else if (rd_key) begin
      rd_group_data = key_rd_data;
    end else begin
      case (rd_word)
        MR_REG_ID[15:2]: rd_group_data = MR_ID_VALUE;
        MR_REG_CAPS[15:2]: rd_group_data = CAPS_VALUE;
        MR_REG_CTRL[15:2]: rd_group_data = {31'd0, ctrl_enable_reg};
        MR_REG_STATUS[15:2]: rd_group_data = {31'd0, engine_idle};
        MR_REG_NODE_ID[15:2]: rd_group_data = {24'd0, node_id_reg};
        MR_REG_MAC_LO[15:2]: rd_group_data = mac_lo_reg;
        MR_REG_MAC_HI[15:2]: rd_group_data = {16'd0, mac_hi_reg};
        MR_REG_IP_ADDR[15:2]: rd_group_data = ip_reg;
        MR_REG_UDP_PORT[15:2]: rd_group_data = {16'd0, udp_port_reg};
        MR_REG_MTU[15:2]: rd_group_data = {19'd0, mtu_reg};
        MR_REG_HOLD[15:2]: rd_group_data = {16'd0, hold_reg};
        MR_REG_DRR_QUANTUM[15:2]: rd_group_data = {16'd0, drr_quantum_reg};
        MR_REG_RTO[15:2]: rd_group_data = {8'd0, rto_reg};
        MR_REG_RETRY_LIMIT[15:2]: rd_group_data = {28'd0, retry_limit_reg};
        MR_REG_CREDIT_MAX[15:2]: rd_group_data = {23'd0, credit_max_reg};
        MR_REG_CREDIT_PERIOD[15:2]: rd_group_data = {16'd0, credit_period_reg};
        MR_REG_RX_THROTTLE[15:2]: rd_group_data = {16'd0, rx_throttle_reg};
        MR_REG_IRQ_COUNT[15:2]: rd_group_data = {16'd0, irq_count_reg};
        MR_REG_IRQ_TIME[15:2]: rd_group_data = {16'd0, irq_time_reg};
        MR_REG_IRQ_STATUS[15:2]: rd_group_data = {31'd0, irq_status_reg};
        MR_REG_IRQ_ENABLE[15:2]: rd_group_data = {31'd0, irq_enable_reg};
        MR_REG_PROBE[15:2]: rd_group_data = {8'd0, probe_reg};
        MR_REG_SQ_BASE_LO[15:2]: rd_group_data = sq_base_lo_reg;
        MR_REG_SQ_BASE_HI[15:2]: rd_group_data = sq_base_hi_reg;
        MR_REG_SQ_SIZE[15:2]: rd_group_data = {28'd0, sq_size_reg};
        MR_REG_SQ_TAIL[15:2]: rd_group_data = {16'd0, sq_tail_reg};
        MR_REG_SQ_HEAD[15:2]: rd_group_data = {16'd0, sq_head};
        MR_REG_CQ_BASE_LO[15:2]: rd_group_data = cq_base_lo_reg;
        MR_REG_CQ_BASE_HI[15:2]: rd_group_data = cq_base_hi_reg;
        MR_REG_CQ_SIZE[15:2]: rd_group_data = {28'd0, cq_size_reg};
        MR_REG_CQ_HEAD[15:2]: rd_group_data = {16'd0, cq_head_reg};
        MR_REG_CQ_TAIL[15:2]: rd_group_data = {16'd0, cq_tail};
        default: rd_group_data = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rd_accept) rd_addr_reg <= s_axil_araddr[15:2];
    if (rd_stage1_reg) begin
      rd_peer_addr_sel_reg <= rd_peer_addr_sel;
      rd_group_data_reg <= rd_group_data;
      rd_peer_word_reg <= rd_peer_word;
      rd_peer_addr_reg <= axil_addr_rd_data;
    end
    if (rd_stage2_reg) begin
      if (rd_peer_addr_sel_reg) begin
        case (rd_peer_word_reg)
          MR_PEER_MAC_LO_WORD: rdata_reg <= rd_peer_addr_reg[31:0];
          MR_PEER_MAC_HI_WORD: rdata_reg <= {16'd0, rd_peer_addr_reg[47:32]};
          default: rdata_reg <= rd_peer_addr_reg[79:48];
        endcase
      end else begin
        rdata_reg <= rd_group_data_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_stage1_reg <= 1'b0;
      rd_stage2_reg <= 1'b0;
      rvalid_reg <= 1'b0;
    end else begin
      rd_stage1_reg <= rd_accept;
      rd_stage2_reg <= rd_stage1_reg;
      if (rd_stage2_reg) rvalid_reg <= 1'b1;
      else if (s_axil_rready) rvalid_reg <= 1'b0;
    end
  end

endmodule
