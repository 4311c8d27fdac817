// Meadowlark-RMA engine
module mr_engine #(
    parameter integer NUM_PORTS = 1,
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10,
    parameter integer RD_TAGS = 64,
    parameter integer RESP_CREDIT = 32,
    parameter integer PAYLOAD_BYTES = 16384,
    parameter integer RX_BUF_BYTES = 16384,
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input wire clk,
    input wire rst,

    // Registers and doorbells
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

    // AXI4 masters, port k in field k
    output wire [      NUM_PORTS*10-1:0] m_axi_awid,
    output wire [      NUM_PORTS*64-1:0] m_axi_awaddr,
    output wire [       NUM_PORTS*8-1:0] m_axi_awlen,
    output wire [       NUM_PORTS*3-1:0] m_axi_awsize,
    output wire [       NUM_PORTS*2-1:0] m_axi_awburst,
    output wire [         NUM_PORTS-1:0] m_axi_awvalid,
    input  wire [         NUM_PORTS-1:0] m_axi_awready,
    output wire [  NUM_PORTS*DATA_W-1:0] m_axi_wdata,
    output wire [NUM_PORTS*DATA_W/8-1:0] m_axi_wstrb,
    output wire [         NUM_PORTS-1:0] m_axi_wlast,
    output wire [         NUM_PORTS-1:0] m_axi_wvalid,
    input  wire [         NUM_PORTS-1:0] m_axi_wready,
    input  wire [      NUM_PORTS*10-1:0] m_axi_bid,
    input  wire [       NUM_PORTS*2-1:0] m_axi_bresp,
    input  wire [         NUM_PORTS-1:0] m_axi_bvalid,
    output wire [         NUM_PORTS-1:0] m_axi_bready,
    output wire [      NUM_PORTS*10-1:0] m_axi_arid,
    output wire [      NUM_PORTS*64-1:0] m_axi_araddr,
    output wire [       NUM_PORTS*8-1:0] m_axi_arlen,
    output wire [       NUM_PORTS*3-1:0] m_axi_arsize,
    output wire [       NUM_PORTS*2-1:0] m_axi_arburst,
    output wire [         NUM_PORTS-1:0] m_axi_arvalid,
    input  wire [         NUM_PORTS-1:0] m_axi_arready,
    input  wire [      NUM_PORTS*10-1:0] m_axi_rid,
    input  wire [  NUM_PORTS*DATA_W-1:0] m_axi_rdata,
    input  wire [       NUM_PORTS*2-1:0] m_axi_rresp,
    input  wire [         NUM_PORTS-1:0] m_axi_rlast,
    input  wire [         NUM_PORTS-1:0] m_axi_rvalid,
    output wire [         NUM_PORTS-1:0] m_axi_rready,

    // MAC streams, port k in field k
    output wire [  NUM_PORTS*DATA_W-1:0] m_axis_tx_tdata,
    output wire [NUM_PORTS*DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire [         NUM_PORTS-1:0] m_axis_tx_tvalid,
    input  wire [         NUM_PORTS-1:0] m_axis_tx_tready,
    output wire [         NUM_PORTS-1:0] m_axis_tx_tlast,
    input  wire [  NUM_PORTS*DATA_W-1:0] s_axis_rx_tdata,
    input  wire [NUM_PORTS*DATA_W/8-1:0] s_axis_rx_tkeep,
    input  wire [         NUM_PORTS-1:0] s_axis_rx_tvalid,
    output wire [         NUM_PORTS-1:0] s_axis_rx_tready,
    input  wire [         NUM_PORTS-1:0] s_axis_rx_tlast,
    input  wire [         NUM_PORTS-1:0] s_axis_rx_tuser,

    output wire irq
);
  `include "mr_defs.vh"

  // Configuration
  wire                   cfg_enable;
  wire [            7:0] cfg_node_id;
  wire [           47:0] cfg_mac;
  wire [           31:0] cfg_ip;
  wire [           15:0] cfg_udp_port;
  wire [           12:0] cfg_mtu;
  wire [           15:0] cfg_hold;
  wire [           15:0] cfg_drr_quantum;
  wire [           23:0] cfg_rto;
  wire [           23:0] cfg_probe;
  wire [            3:0] cfg_retry_limit;
  wire [            8:0] cfg_credit_max;
  wire [           15:0] cfg_credit_period;
  wire [           15:0] cfg_rx_throttle;
  wire [           15:0] cfg_irq_count;
  wire [           15:0] cfg_irq_time;
  wire [           63:0] cfg_sq_base;
  wire [            3:0] cfg_sq_size_log2;
  wire [           63:0] cfg_cq_base;
  wire [            3:0] cfg_cq_size_log2;
  wire [           15:0] sq_tail;
  wire [           15:0] cq_head;
  wire                   sq_ring_reset;
  wire                   cq_ring_reset;
  wire [           15:0] sq_head;
  wire [           15:0] cq_tail;
  wire                   engine_idle;
  wire                   irq_event;
  wire [           63:0] cnt_inc;
  wire [            1:0] cnt_mem_errors;
  wire [       6*13-1:0] cnt_bytes;

  // Peer table
  wire [  NUM_PEERS-1:0] peer_up;
  wire [2*NUM_PEERS-1:0] peer_state;
  wire [8*NUM_PEERS-1:0] peer_epoch;
  wire                   peer_open_valid;
  wire [            7:0] peer_open_index;
  wire                   peer_down_valid;
  wire [            7:0] peer_down_index;
  wire                   hw_down_valid;
  wire [            7:0] hw_down_index;
  wire [  NUM_PEERS-1:0] lane_peer_busy;
  wire [  NUM_PEERS-1:0] peer_held;
  wire [  NUM_PEERS-1:0] peer_busy = lane_peer_busy | peer_held;
  wire [            7:0] peer_addr_index;
  wire [           47:0] peer_addr_mac;
  wire [           31:0] peer_addr_ip;

  // Key table
  wire [         16-1:0] key_valid;
  wire [      16*12-1:0] key_tag;
  wire [       16*5-1:0] key_rights;
  wire [      16*64-1:0] key_base;
  wire [      16*32-1:0] key_length;

  mr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cfg_enable(cfg_enable),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
      .cfg_mtu(cfg_mtu),
      .cfg_hold(cfg_hold),
      .cfg_drr_quantum(cfg_drr_quantum),
      .cfg_rto(cfg_rto),
      .cfg_probe(cfg_probe),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_credit_max(cfg_credit_max),
      .cfg_credit_period(cfg_credit_period),
      .cfg_rx_throttle(cfg_rx_throttle),
      .cfg_irq_count(cfg_irq_count),
      .cfg_irq_time(cfg_irq_time),
      .cfg_sq_base(cfg_sq_base),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .cfg_cq_base(cfg_cq_base),
      .cfg_cq_size_log2(cfg_cq_size_log2),
      .sq_tail(sq_tail),
      .cq_head(cq_head),
      .sq_ring_reset(sq_ring_reset),
      .cq_ring_reset(cq_ring_reset),
      .sq_head(sq_head),
      .cq_tail(cq_tail),
      .engine_idle(engine_idle),
      .irq_event(irq_event),
      .irq(irq),
      .cnt_inc(cnt_inc),
      .cnt_mem_errors(cnt_mem_errors),
      .cnt_bytes(cnt_bytes),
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
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length)
  );

  // Fetcher
  wire                  fetch_arvalid;
  wire                  fetch_arready;
  wire [          63:0] fetch_araddr;
  wire [           7:0] fetch_arlen;
  wire [           7:0] fetch_arid;
  wire                  fetch_rvalid;
  wire                  fetch_rready;
  wire [    DATA_W-1:0] fetch_rdata;
  wire [           7:0] fetch_rid;
  wire                  fetch_rlast;
  wire [           1:0] fetch_rresp;
  wire                  img_wr_valid;
  wire [    SLOT_W-1:0] img_wr_slot;
  wire [    DATA_W-1:0] img_wr_data;
  wire [DATA_W/256-1:0] img_wr_block_en;
  wire                  wqe_valid;
  wire                  wqe_ready;
  wire [    SLOT_W-1:0] wqe_slot;
  wire [         255:0] wqe_header;
  wire                  fetch_idle;

  mr_sq_fetch #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) u_sq_fetch (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .cfg_sq_base(cfg_sq_base),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .sq_tail(sq_tail),
      .sq_head(sq_head),
      .sq_ring_reset(sq_ring_reset),
      .m_rd_arvalid(fetch_arvalid),
      .m_rd_arready(fetch_arready),
      .m_rd_araddr(fetch_araddr),
      .m_rd_arlen(fetch_arlen),
      .m_rd_arid(fetch_arid),
      .m_rd_rvalid(fetch_rvalid),
      .m_rd_rready(fetch_rready),
      .m_rd_rdata(fetch_rdata),
      .m_rd_rid(fetch_rid),
      .m_rd_rlast(fetch_rlast),
      .m_rd_rresp(fetch_rresp),
      .img_wr_valid(img_wr_valid),
      .img_wr_slot(img_wr_slot),
      .img_wr_data(img_wr_data),
      .img_wr_block_en(img_wr_block_en),
      .m_wqe_valid(wqe_valid),
      .m_wqe_ready(wqe_ready),
      .m_wqe_slot(wqe_slot),
      .m_wqe_header(wqe_header),
      .fetch_idle(fetch_idle)
  );

  // Decoder
  wire              dec_valid;
  wire              dec_ready;
  wire [SLOT_W-1:0] dec_slot;
  wire [       3:0] dec_opcode;
  wire              dec_fence;
  wire [       2:0] dec_blocks;
  wire [       7:0] dec_dest;
  wire [      12:0] dec_length;
  wire [       7:0] dec_status;
  wire              dec_held;
  wire              dec_hold_valid;
  wire [       7:0] dec_hold_index;
  wire              dec_cnt_error;
  wire [       8:0] dec_cnt_bad;

  mr_wqe_decode #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) u_wqe_decode (
      .clk(clk),
      .rst(rst),
      .cfg_mtu(cfg_mtu),
      .peer_up(peer_up),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .s_wqe_valid(wqe_valid),
      .s_wqe_ready(wqe_ready),
      .s_wqe_slot(wqe_slot),
      .s_wqe_header(wqe_header),
      .m_dec_valid(dec_valid),
      .m_dec_ready(dec_ready),
      .m_dec_slot(dec_slot),
      .m_dec_opcode(dec_opcode),
      .m_dec_fence(dec_fence),
      .m_dec_blocks(dec_blocks),
      .m_dec_dest(dec_dest),
      .m_dec_length(dec_length),
      .m_dec_status(dec_status),
      .m_dec_held(dec_held),
      .peer_hold_valid(dec_hold_valid),
      .peer_hold_index(dec_hold_index),
      .cnt_wqe_error(dec_cnt_error),
      .cnt_wqe_bad(dec_cnt_bad)
  );

  // Issue window
  wire              trk_valid;
  wire [SLOT_W-1:0] trk_slot;
  wire [       3:0] trk_opcode;
  wire [       2:0] trk_blocks;
  wire              trk_done;
  wire [       7:0] trk_status;
  wire              app_valid;
  wire              app_ready;
  wire [SLOT_W-1:0] app_slot;
  wire [       7:0] app_peer;
  wire [       3:0] app_opcode;
  wire [      12:0] app_length;
  wire [       1:0] app_epoch;
  wire [      15:0] app_aseq;
  wire [       1:0] epoch_cur;
  wire              form_next_ok;
  wire              fence_waiting;
  wire              formed_valid;
  wire [       1:0] formed_epoch;
  wire [       6:0] formed_count;
  wire              retired_valid;
  wire [       1:0] retired_epoch;
  wire [       6:0] retired_count;
  wire              atomic_commit;
  wire              window_idle;

  mr_issue_window #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) u_issue_window (
      .clk(clk),
      .rst(rst),
      .s_dec_valid(dec_valid),
      .s_dec_ready(dec_ready),
      .s_dec_slot(dec_slot),
      .s_dec_opcode(dec_opcode),
      .s_dec_fence(dec_fence),
      .s_dec_blocks(dec_blocks),
      .s_dec_dest(dec_dest),
      .s_dec_length(dec_length),
      .s_dec_status(dec_status),
      .s_dec_held(dec_held),
      .trk_valid(trk_valid),
      .trk_slot(trk_slot),
      .trk_opcode(trk_opcode),
      .trk_blocks(trk_blocks),
      .trk_done(trk_done),
      .trk_status(trk_status),
      .m_app_valid(app_valid),
      .m_app_ready(app_ready),
      .m_app_slot(app_slot),
      .m_app_peer(app_peer),
      .m_app_opcode(app_opcode),
      .m_app_length(app_length),
      .m_app_epoch(app_epoch),
      .m_app_aseq(app_aseq),
      .epoch_cur(epoch_cur),
      .form_next_ok(form_next_ok),
      .fence_waiting(fence_waiting),
      .formed_valid(formed_valid),
      .formed_epoch(formed_epoch),
      .formed_count(formed_count),
      .retired_valid(retired_valid),
      .retired_epoch(retired_epoch),
      .retired_count(retired_count),
      .atomic_commit(atomic_commit),
      .peer_hold_valid(dec_hold_valid),
      .peer_hold_index(dec_hold_index),
      .peer_held(peer_held),
      .window_idle(window_idle)
  );

  // Commit
  wire                done_valid;
  wire                done_ready;
  wire [  SLOT_W-1:0] done_slot;
  wire [         7:0] done_status;
  wire                result_valid;
  wire [         4:0] result_index;
  wire [        63:0] result_value;
  wire                cqe_awvalid;
  wire                cqe_awready;
  wire [        63:0] cqe_awaddr;
  wire [         7:0] cqe_awlen;
  wire [         7:0] cqe_awid;
  wire                cqe_wvalid;
  wire                cqe_wready;
  wire [  DATA_W-1:0] cqe_wdata;
  wire [DATA_W/8-1:0] cqe_wstrb;
  wire                cqe_wlast;
  wire                cqe_bvalid;
  wire                cqe_bready;
  wire [         7:0] cqe_bid;
  wire [         1:0] cqe_bresp;
  wire                cq_full_stall;
  wire                commit_idle;

  mr_commit #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) u_commit (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .cfg_cq_base(cfg_cq_base),
      .cfg_cq_size_log2(cfg_cq_size_log2),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .cq_head(cq_head),
      .sq_ring_reset(sq_ring_reset),
      .cq_ring_reset(cq_ring_reset),
      .cfg_irq_count(cfg_irq_count),
      .cfg_irq_time(cfg_irq_time),
      .trk_valid(trk_valid),
      .trk_slot(trk_slot),
      .trk_opcode(trk_opcode),
      .trk_blocks(trk_blocks),
      .trk_done(trk_done),
      .trk_status(trk_status),
      .s_done_valid(done_valid),
      .s_done_ready(done_ready),
      .s_done_slot(done_slot),
      .s_done_status(done_status),
      .result_valid(result_valid),
      .result_index(result_index),
      .result_value(result_value),
      .m_wr_awvalid(cqe_awvalid),
      .m_wr_awready(cqe_awready),
      .m_wr_awaddr(cqe_awaddr),
      .m_wr_awlen(cqe_awlen),
      .m_wr_awid(cqe_awid),
      .m_wr_wvalid(cqe_wvalid),
      .m_wr_wready(cqe_wready),
      .m_wr_wdata(cqe_wdata),
      .m_wr_wstrb(cqe_wstrb),
      .m_wr_wlast(cqe_wlast),
      .m_wr_bvalid(cqe_bvalid),
      .m_wr_bready(cqe_bready),
      .m_wr_bid(cqe_bid),
      .m_wr_bresp(cqe_bresp),
      .sq_head(sq_head),
      .cq_tail(cq_tail),
      .irq_event(irq_event),
      .atomic_commit(atomic_commit),
      .cnt_cq_full_stall(cq_full_stall),
      .commit_idle(commit_idle)
  );

  // Lanes
  wire [NUM_PORTS-1:0] lane_idle;
  wire [NUM_PORTS*64-1:0] lane_cnt_inc;
  wire [NUM_PORTS*2-1:0] lane_cnt_mem_errors;
  wire [NUM_PORTS*6*13-1:0] lane_cnt_bytes;

  generate
    if (NUM_PORTS != 1) begin : g_lane_check
      // The two-lane build needs per-lane dispatch and memory clients
      initial $fatal(1, "mr_engine: only NUM_PORTS = 1 is built");
    end

    genvar lane;
    for (lane = 0; lane < NUM_PORTS; lane = lane + 1) begin : g_lane
      mr_lane #(
          .NUM_PORTS(NUM_PORTS),
          .LANE(lane),
          .DATA_W(DATA_W),
          .NUM_PEERS(NUM_PEERS),
          .SLOT_W(SLOT_W),
          .RD_TAGS(RD_TAGS),
          .RESP_CREDIT(RESP_CREDIT),
          .PAYLOAD_BYTES(PAYLOAD_BYTES),
          .RX_BUF_BYTES(RX_BUF_BYTES),
          .OPEN_PSN(OPEN_PSN)
      ) u_lane (
          .clk(clk),
          .rst(rst),
          .cfg_enable(cfg_enable),
          .cfg_node_id(cfg_node_id),
          .cfg_mac(cfg_mac),
          .cfg_ip(cfg_ip),
          .cfg_udp_port(cfg_udp_port),
          .cfg_mtu(cfg_mtu),
          .cfg_hold(cfg_hold),
          .cfg_drr_quantum(cfg_drr_quantum),
          .cfg_rto(cfg_rto),
          .cfg_probe(cfg_probe),
          .cfg_retry_limit(cfg_retry_limit),
          .cfg_credit_max(cfg_credit_max),
          .cfg_credit_period(cfg_credit_period),
          .cfg_rx_throttle(cfg_rx_throttle),
          .cfg_sq_size_log2(cfg_sq_size_log2),
          .peer_up(peer_up),
          .peer_epoch(peer_epoch),
          .peer_open_valid(peer_open_valid),
          .peer_open_index(peer_open_index),
          .peer_down_valid(peer_down_valid),
          .peer_down_index(peer_down_index),
          .hw_down_valid(hw_down_valid),
          .hw_down_index(hw_down_index),
          .peer_busy(lane_peer_busy),
          .peer_addr_index(peer_addr_index),
          .peer_addr_mac(peer_addr_mac),
          .peer_addr_ip(peer_addr_ip),
          .key_valid(key_valid),
          .key_tag(key_tag),
          .key_rights(key_rights),
          .key_base(key_base),
          .key_length(key_length),
          .img_wr_valid(img_wr_valid),
          .img_wr_slot(img_wr_slot),
          .img_wr_data(img_wr_data),
          .img_wr_block_en(img_wr_block_en),
          .s_app_valid(app_valid),
          .s_app_ready(app_ready),
          .s_app_slot(app_slot),
          .s_app_peer(app_peer),
          .s_app_opcode(app_opcode),
          .s_app_length(app_length),
          .s_app_epoch(app_epoch),
          .s_app_aseq(app_aseq),
          .epoch_cur(epoch_cur),
          .form_next_ok(form_next_ok),
          .fence_waiting(fence_waiting),
          .formed_valid(formed_valid),
          .formed_epoch(formed_epoch),
          .formed_count(formed_count),
          .retired_valid(retired_valid),
          .retired_epoch(retired_epoch),
          .retired_count(retired_count),
          .m_done_valid(done_valid),
          .m_done_ready(done_ready),
          .m_done_slot(done_slot),
          .m_done_status(done_status),
          .result_valid(result_valid),
          .result_index(result_index),
          .result_value(result_value),
          .s_fetch_arvalid(fetch_arvalid),
          .s_fetch_arready(fetch_arready),
          .s_fetch_araddr(fetch_araddr),
          .s_fetch_arlen(fetch_arlen),
          .s_fetch_arid(fetch_arid),
          .s_fetch_rvalid(fetch_rvalid),
          .s_fetch_rready(fetch_rready),
          .s_fetch_rdata(fetch_rdata),
          .s_fetch_rid(fetch_rid),
          .s_fetch_rlast(fetch_rlast),
          .s_fetch_rresp(fetch_rresp),
          .s_cqe_awvalid(cqe_awvalid),
          .s_cqe_awready(cqe_awready),
          .s_cqe_awaddr(cqe_awaddr),
          .s_cqe_awlen(cqe_awlen),
          .s_cqe_awid(cqe_awid),
          .s_cqe_wvalid(cqe_wvalid),
          .s_cqe_wready(cqe_wready),
          .s_cqe_wdata(cqe_wdata),
          .s_cqe_wstrb(cqe_wstrb),
          .s_cqe_wlast(cqe_wlast),
          .s_cqe_bvalid(cqe_bvalid),
          .s_cqe_bready(cqe_bready),
          .s_cqe_bid(cqe_bid),
          .s_cqe_bresp(cqe_bresp),
          .m_axi_awid(m_axi_awid[lane*10+:10]),
          .m_axi_awaddr(m_axi_awaddr[lane*64+:64]),
          .m_axi_awlen(m_axi_awlen[lane*8+:8]),
          .m_axi_awsize(m_axi_awsize[lane*3+:3]),
          .m_axi_awburst(m_axi_awburst[lane*2+:2]),
          .m_axi_awvalid(m_axi_awvalid[lane]),
          .m_axi_awready(m_axi_awready[lane]),
          .m_axi_wdata(m_axi_wdata[lane*DATA_W+:DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[lane*DATA_W/8+:DATA_W/8]),
          .m_axi_wlast(m_axi_wlast[lane]),
          .m_axi_wvalid(m_axi_wvalid[lane]),
          .m_axi_wready(m_axi_wready[lane]),
          .m_axi_bid(m_axi_bid[lane*10+:10]),
          .m_axi_bresp(m_axi_bresp[lane*2+:2]),
          .m_axi_bvalid(m_axi_bvalid[lane]),
          .m_axi_bready(m_axi_bready[lane]),
          .m_axi_arid(m_axi_arid[lane*10+:10]),
          .m_axi_araddr(m_axi_araddr[lane*64+:64]),
          .m_axi_arlen(m_axi_arlen[lane*8+:8]),
          .m_axi_arsize(m_axi_arsize[lane*3+:3]),
          .m_axi_arburst(m_axi_arburst[lane*2+:2]),
          .m_axi_arvalid(m_axi_arvalid[lane]),
          .m_axi_arready(m_axi_arready[lane]),
          .m_axi_rid(m_axi_rid[lane*10+:10]),
          .m_axi_rdata(m_axi_rdata[lane*DATA_W+:DATA_W]),
          .m_axi_rresp(m_axi_rresp[lane*2+:2]),
          .m_axi_rlast(m_axi_rlast[lane]),
          .m_axi_rvalid(m_axi_rvalid[lane]),
          .m_axi_rready(m_axi_rready[lane]),
          .m_axis_tx_tdata(m_axis_tx_tdata[lane*DATA_W+:DATA_W]),
          .m_axis_tx_tkeep(m_axis_tx_tkeep[lane*DATA_W/8+:DATA_W/8]),
          .m_axis_tx_tvalid(m_axis_tx_tvalid[lane]),
          .m_axis_tx_tready(m_axis_tx_tready[lane]),
          .m_axis_tx_tlast(m_axis_tx_tlast[lane]),
          .s_axis_rx_tdata(s_axis_rx_tdata[lane*DATA_W+:DATA_W]),
          .s_axis_rx_tkeep(s_axis_rx_tkeep[lane*DATA_W/8+:DATA_W/8]),
          .s_axis_rx_tvalid(s_axis_rx_tvalid[lane]),
          .s_axis_rx_tready(s_axis_rx_tready[lane]),
          .s_axis_rx_tlast(s_axis_rx_tlast[lane]),
          .s_axis_rx_tuser(s_axis_rx_tuser[lane]),
          .lane_idle(lane_idle[lane]),
          .cnt_inc(lane_cnt_inc[lane*64+:64]),
          .cnt_mem_errors(lane_cnt_mem_errors[lane*2+:2]),
          .cnt_bytes(lane_cnt_bytes[lane*6*13+:6*13])
      );
    end
  endgenerate

  // Engine idle and counters
  assign engine_idle = fetch_idle && window_idle && commit_idle && (&lane_idle);

  reg [63:0] cnt_all;
  always @(*) begin
    cnt_all = lane_cnt_inc[63:0];
    cnt_all[MR_CNT_WQE_ERRORS] = dec_cnt_error;
    cnt_all[MR_CNT_CQ_FULL_STALLS] = cq_full_stall;
    cnt_all[MR_CNT_WQE_BAD_OPCODE+:9] = dec_cnt_bad;
  end
  assign cnt_inc = cnt_all;
  assign cnt_mem_errors = lane_cnt_mem_errors[1:0];

  assign cnt_bytes = lane_cnt_bytes[6*13-1:0];

endmodule
