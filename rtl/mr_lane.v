// One port's lane: packer, reliability, receive path and memory master
module mr_lane #(
    parameter integer NUM_PORTS = 1,
    parameter integer LANE = 0,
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

    // Configuration
    input wire        cfg_enable,
    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,
    input wire [12:0] cfg_mtu,
    input wire [15:0] cfg_hold,
    input wire [15:0] cfg_drr_quantum,
    input wire [23:0] cfg_rto,
    input wire [23:0] cfg_probe,
    input wire [ 3:0] cfg_retry_limit,
    input wire [ 8:0] cfg_credit_max,
    input wire [15:0] cfg_credit_period,
    input wire [15:0] cfg_rx_throttle,
    input wire [ 3:0] cfg_sq_size_log2,

    // Peer table
    input  wire [  NUM_PEERS-1:0] peer_up,
    input  wire [8*NUM_PEERS-1:0] peer_epoch,
    input  wire                   peer_open_valid,
    input  wire [            7:0] peer_open_index,
    input  wire                   peer_down_valid,
    input  wire [            7:0] peer_down_index,
    output wire                   hw_down_valid,
    output wire [            7:0] hw_down_index,
    output wire [  NUM_PEERS-1:0] peer_busy,
    output wire [            7:0] peer_addr_index,
    input  wire [           47:0] peer_addr_mac,
    input  wire [           31:0] peer_addr_ip,

    // Key table
    input wire [   16-1:0] key_valid,
    input wire [16*12-1:0] key_tag,
    input wire [ 16*5-1:0] key_rights,
    input wire [16*64-1:0] key_base,
    input wire [16*32-1:0] key_length,

    // WQE image write from the fetcher
    input wire                  img_wr_valid,
    input wire [    SLOT_W-1:0] img_wr_slot,
    input wire [    DATA_W-1:0] img_wr_data,
    input wire [DATA_W/256-1:0] img_wr_block_en,

    // Dispatch from the issue window
    input  wire              s_app_valid,
    output wire              s_app_ready,
    input  wire [SLOT_W-1:0] s_app_slot,
    input  wire [       7:0] s_app_peer,
    input  wire [       3:0] s_app_opcode,
    input  wire [      12:0] s_app_length,
    input  wire [       1:0] s_app_epoch,
    input  wire [      15:0] s_app_aseq,

    // Fence epochs
    input  wire [1:0] epoch_cur,
    input  wire       form_next_ok,
    input  wire       fence_waiting,
    output wire       formed_valid,
    output wire [1:0] formed_epoch,
    output wire [6:0] formed_count,
    output wire       retired_valid,
    output wire [1:0] retired_epoch,
    output wire [6:0] retired_count,

    // Done slots and atomic results to commit
    output wire              m_done_valid,
    input  wire              m_done_ready,
    output wire [SLOT_W-1:0] m_done_slot,
    output wire [       7:0] m_done_status,
    output wire              result_valid,
    output wire [       4:0] result_index,
    output wire [      63:0] result_value,

    // Shared-unit memory clients on this lane's master
    input  wire              s_fetch_arvalid,
    output wire              s_fetch_arready,
    input  wire [      63:0] s_fetch_araddr,
    input  wire [       7:0] s_fetch_arlen,
    input  wire [       7:0] s_fetch_arid,
    output wire              s_fetch_rvalid,
    input  wire              s_fetch_rready,
    output wire [DATA_W-1:0] s_fetch_rdata,
    output wire [       7:0] s_fetch_rid,
    output wire              s_fetch_rlast,
    output wire [       1:0] s_fetch_rresp,

    input  wire                s_cqe_awvalid,
    output wire                s_cqe_awready,
    input  wire [        63:0] s_cqe_awaddr,
    input  wire [         7:0] s_cqe_awlen,
    input  wire [         7:0] s_cqe_awid,
    input  wire                s_cqe_wvalid,
    output wire                s_cqe_wready,
    input  wire [  DATA_W-1:0] s_cqe_wdata,
    input  wire [DATA_W/8-1:0] s_cqe_wstrb,
    input  wire                s_cqe_wlast,
    output wire                s_cqe_bvalid,
    input  wire                s_cqe_bready,
    output wire [         7:0] s_cqe_bid,
    output wire [         1:0] s_cqe_bresp,

    // AXI4 master
    output wire [         9:0] m_axi_awid,
    output wire [        63:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    output wire [  DATA_W-1:0] m_axi_wdata,
    output wire [DATA_W/8-1:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    input  wire [         9:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    output wire [         9:0] m_axi_arid,
    output wire [        63:0] m_axi_araddr,
    output wire [         7:0] m_axi_arlen,
    output wire [         2:0] m_axi_arsize,
    output wire [         1:0] m_axi_arburst,
    output wire                m_axi_arvalid,
    input  wire                m_axi_arready,
    input  wire [         9:0] m_axi_rid,
    input  wire [  DATA_W-1:0] m_axi_rdata,
    input  wire [         1:0] m_axi_rresp,
    input  wire                m_axi_rlast,
    input  wire                m_axi_rvalid,
    output wire                m_axi_rready,

    // MAC streams
    output wire [  DATA_W-1:0] m_axis_tx_tdata,
    output wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire                m_axis_tx_tvalid,
    input  wire                m_axis_tx_tready,
    output wire                m_axis_tx_tlast,
    input  wire [  DATA_W-1:0] s_axis_rx_tdata,
    input  wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input  wire                s_axis_rx_tvalid,
    output wire                s_axis_rx_tready,
    input  wire                s_axis_rx_tlast,
    input  wire                s_axis_rx_tuser,

    output wire            lane_idle,
    output wire [    63:0] cnt_inc,
    output wire [     1:0] cnt_mem_errors,
    output wire [6*13-1:0] cnt_bytes
);
  `include "mr_defs.vh"

  // WQE image copy of this lane
  wire              img0_valid;
  wire              img0_ready;
  wire [SLOT_W-1:0] img0_slot;
  wire              img0_rvalid;
  wire [    1023:0] img0_rdata;
  wire              img1_valid;
  wire              img1_ready;
  wire [SLOT_W-1:0] img1_slot;
  wire              img1_rvalid;
  wire [     255:0] img1_rdata;

  mr_wqe_store #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) u_wqe_store (
      .clk(clk),
      .rst(rst),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .img_wr_valid(img_wr_valid),
      .img_wr_slot(img_wr_slot),
      .img_wr_data(img_wr_data),
      .img_wr_block_en(img_wr_block_en),
      .s_rd0_valid(img0_valid),
      .s_rd0_ready(img0_ready),
      .s_rd0_slot(img0_slot),
      .rd0_rvalid(img0_rvalid),
      .rd0_rdata(img0_rdata),
      .s_rd1_valid(img1_valid),
      .s_rd1_ready(img1_ready),
      .s_rd1_slot(img1_slot),
      .rd1_rvalid(img1_rvalid),
      .rd1_rdata(img1_rdata)
  );

  // Memory clients
  wire [MR_NUM_RD_CLIENTS-1:0] rd_arvalid;
  wire [MR_NUM_RD_CLIENTS-1:0] rd_arready;
  wire [MR_NUM_RD_CLIENTS*64-1:0] rd_araddr;
  wire [MR_NUM_RD_CLIENTS*8-1:0] rd_arlen;
  wire [MR_NUM_RD_CLIENTS*8-1:0] rd_arid;
  wire [MR_NUM_RD_CLIENTS-1:0] rd_rvalid;
  wire [MR_NUM_RD_CLIENTS-1:0] rd_rready;
  wire [DATA_W-1:0] rd_rdata;
  wire [7:0] rd_rid;
  wire rd_rlast;
  wire [1:0] rd_rresp;

  wire [MR_NUM_WR_CLIENTS-1:0] wr_awvalid;
  wire [MR_NUM_WR_CLIENTS-1:0] wr_awready;
  wire [MR_NUM_WR_CLIENTS*64-1:0] wr_awaddr;
  wire [MR_NUM_WR_CLIENTS*8-1:0] wr_awlen;
  wire [MR_NUM_WR_CLIENTS*8-1:0] wr_awid;
  wire [MR_NUM_WR_CLIENTS-1:0] wr_wvalid;
  wire [MR_NUM_WR_CLIENTS-1:0] wr_wready;
  wire [MR_NUM_WR_CLIENTS*DATA_W-1:0] wr_wdata;
  wire [MR_NUM_WR_CLIENTS*DATA_W/8-1:0] wr_wstrb;
  wire [MR_NUM_WR_CLIENTS-1:0] wr_wlast;
  wire [MR_NUM_WR_CLIENTS-1:0] wr_bvalid;
  wire [MR_NUM_WR_CLIENTS-1:0] wr_bready;
  wire [7:0] wr_bid;
  wire [1:0] wr_bresp;

  // Fetch reads and CQE writes from the shared units
  assign rd_arvalid[MR_RDC_FETCH] = s_fetch_arvalid;
  assign s_fetch_arready = rd_arready[MR_RDC_FETCH];
  assign rd_araddr[MR_RDC_FETCH*64+:64] = s_fetch_araddr;
  assign rd_arlen[MR_RDC_FETCH*8+:8] = s_fetch_arlen;
  assign rd_arid[MR_RDC_FETCH*8+:8] = s_fetch_arid;
  assign s_fetch_rvalid = rd_rvalid[MR_RDC_FETCH];
  assign rd_rready[MR_RDC_FETCH] = s_fetch_rready;
  assign s_fetch_rdata = rd_rdata;
  assign s_fetch_rid = rd_rid;
  assign s_fetch_rlast = rd_rlast;
  assign s_fetch_rresp = rd_rresp;

  assign wr_awvalid[MR_WRC_CQE] = s_cqe_awvalid;
  assign s_cqe_awready = wr_awready[MR_WRC_CQE];
  assign wr_awaddr[MR_WRC_CQE*64+:64] = s_cqe_awaddr;
  assign wr_awlen[MR_WRC_CQE*8+:8] = s_cqe_awlen;
  assign wr_awid[MR_WRC_CQE*8+:8] = s_cqe_awid;
  assign wr_wvalid[MR_WRC_CQE] = s_cqe_wvalid;
  assign s_cqe_wready = wr_wready[MR_WRC_CQE];
  assign wr_wdata[MR_WRC_CQE*DATA_W+:DATA_W] = s_cqe_wdata;
  assign wr_wstrb[MR_WRC_CQE*DATA_W/8+:DATA_W/8] = s_cqe_wstrb;
  assign wr_wlast[MR_WRC_CQE] = s_cqe_wlast;
  assign s_cqe_bvalid = wr_bvalid[MR_WRC_CQE];
  assign wr_bready[MR_WRC_CQE] = s_cqe_bready;
  assign s_cqe_bid = wr_bid;
  assign s_cqe_bresp = wr_bresp;

  // Packer to reliability
  wire                 resp_held;
  wire                 frm_valid;
  wire                 frm_ready;
  wire [          7:0] frm_peer;
  wire [   SLOT_W-1:0] frm_head_slot;
  wire [          6:0] frm_count;
  wire [          6:0] frm_resp_records;
  wire [          1:0] frm_epoch;
  wire                 frm_flush;
  wire [         23:0] frm_psn;
  wire [NUM_PEERS-1:0] rel_window_open;
  wire                 credit_ret_valid;
  wire [          7:0] credit_ret_peer;
  wire [          6:0] credit_ret_records;
  wire                 walk_req_valid;
  wire                 walk_req_ready;
  wire [   SLOT_W-1:0] walk_req_slot;
  wire [          6:0] walk_req_count;
  wire                 walk_valid;
  wire                 walk_ready;
  wire [   SLOT_W-1:0] walk_slot;
  wire                 walk_last;

  // Packer to TX arbiter
  wire                 req_frame_valid;
  wire                 req_frame_ready;
  wire [          7:0] req_frame_peer;
  wire [         23:0] req_frame_psn;
  wire [          6:0] req_frame_records;
  wire [         12:0] req_frame_bytes;
  wire                 req_frame_retx;

  // Retransmissions and sent frames
  wire                 retx_valid;
  wire                 retx_ready;
  wire [          7:0] retx_peer;
  wire [         23:0] retx_psn;
  wire [   SLOT_W-1:0] retx_head_slot;
  wire [          6:0] retx_count;
  wire                 retx_fetched;
  wire                 sent_valid;
  wire [          7:0] sent_peer;
  wire [         23:0] sent_psn;
  wire                 sent_retx;
  wire                 req_body_valid;
  wire                 req_body_ready;
  wire [   DATA_W-1:0] req_body_data;
  wire                 req_body_last;

  wire [NUM_PEERS-1:0] peer_tx_busy;
  wire [NUM_PEERS-1:0] rx_src_busy;
  wire                 packer_idle;

  mr_packer #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .RD_TAGS(RD_TAGS),
      .RESP_CREDIT(RESP_CREDIT),
      .PAYLOAD_BYTES(PAYLOAD_BYTES)
  ) u_packer (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .cfg_mtu(cfg_mtu),
      .cfg_hold(cfg_hold),
      .cfg_drr_quantum(cfg_drr_quantum),
      .peer_up(peer_up),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .s_app_valid(s_app_valid),
      .s_app_ready(s_app_ready),
      .s_app_slot(s_app_slot),
      .s_app_peer(s_app_peer),
      .s_app_opcode(s_app_opcode),
      .s_app_length(s_app_length),
      .s_app_epoch(s_app_epoch),
      .s_app_aseq(s_app_aseq),
      .epoch_cur(epoch_cur),
      .form_next_ok(form_next_ok && !resp_held),
      .fence_waiting(fence_waiting),
      .formed_valid(formed_valid),
      .formed_epoch(formed_epoch),
      .formed_count(formed_count),
      .m_frm_valid(frm_valid),
      .m_frm_ready(frm_ready),
      .m_frm_peer(frm_peer),
      .m_frm_head_slot(frm_head_slot),
      .m_frm_count(frm_count),
      .m_frm_resp_records(frm_resp_records),
      .m_frm_epoch(frm_epoch),
      .m_frm_flush(frm_flush),
      .m_frm_psn(frm_psn),
      .rel_window_open(rel_window_open),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer),
      .credit_ret_records(credit_ret_records),
      .s_retx_valid(retx_valid),
      .s_retx_ready(retx_ready),
      .s_retx_peer(retx_peer),
      .s_retx_psn(retx_psn),
      .s_retx_head_slot(retx_head_slot),
      .s_retx_count(retx_count),
      .retx_fetched(retx_fetched),
      .s_walk_valid(walk_req_valid),
      .s_walk_ready(walk_req_ready),
      .s_walk_slot(walk_req_slot),
      .s_walk_count(walk_req_count),
      .m_walk_valid(walk_valid),
      .m_walk_ready(walk_ready),
      .m_walk_slot(walk_slot),
      .m_walk_last(walk_last),
      .m_img_valid(img0_valid),
      .m_img_ready(img0_ready),
      .m_img_slot(img0_slot),
      .img_rvalid(img0_rvalid),
      .img_rdata(img0_rdata),
      .m_rd_arvalid(rd_arvalid[MR_RDC_PAYLOAD]),
      .m_rd_arready(rd_arready[MR_RDC_PAYLOAD]),
      .m_rd_araddr(rd_araddr[MR_RDC_PAYLOAD*64+:64]),
      .m_rd_arlen(rd_arlen[MR_RDC_PAYLOAD*8+:8]),
      .m_rd_arid(rd_arid[MR_RDC_PAYLOAD*8+:8]),
      .m_rd_rvalid(rd_rvalid[MR_RDC_PAYLOAD]),
      .m_rd_rready(rd_rready[MR_RDC_PAYLOAD]),
      .m_rd_rdata(rd_rdata),
      .m_rd_rid(rd_rid),
      .m_rd_rlast(rd_rlast),
      .m_rd_rresp(rd_rresp),
      .m_frame_valid(req_frame_valid),
      .m_frame_ready(req_frame_ready),
      .m_frame_peer(req_frame_peer),
      .m_frame_psn(req_frame_psn),
      .m_frame_records(req_frame_records),
      .m_frame_bytes(req_frame_bytes),
      .m_body_valid(req_body_valid),
      .m_body_ready(req_body_ready),
      .m_body_data(req_body_data),
      .m_body_last(req_body_last),
      .m_frame_retx(req_frame_retx),
      .peer_tx_busy(peer_tx_busy),
      .packer_idle(packer_idle)
  );

  // Parser to reliability and receive window
  wire              cls_valid;
  wire              cls_ready;
  wire [       7:0] cls_src;
  wire [      23:0] cls_psn;
  wire              cls_key_fail;
  wire [       6:0] cls_key_index;
  wire              cls_rvalid;
  wire [       1:0] cls_result;
  wire              rchk_valid;
  wire              rchk_ready;
  wire [       7:0] rchk_peer;
  wire [      23:0] rchk_psn;
  wire              rchk_rvalid;
  wire              rchk_ok;
  wire              ack_valid;
  wire              ack_ready;
  wire [       7:0] ack_peer;
  wire [      23:0] ack_psn;
  wire [      63:0] ack_sack;
  wire              ack_throttle;
  wire [       7:0] ack_nak;
  wire [      23:0] ack_nak_psn;

  // Parser to responder and landing
  wire              rxq_valid;
  wire              rxq_ready;
  wire [       7:0] rxq_src;
  wire [      23:0] rxq_psn;
  wire [       6:0] rxq_records;
  wire [      12:0] rxq_bytes;
  wire              rxq_dup;
  wire              rxq_body_valid;
  wire              rxq_body_ready;
  wire [DATA_W-1:0] rxq_body_data;
  wire              rxq_body_last;
  wire              rxp_valid;
  wire              rxp_ready;
  wire [       7:0] rxp_src;
  wire [      23:0] rxp_psn;
  wire [       6:0] rxp_records;
  wire [      12:0] rxp_bytes;
  wire              rxp_body_valid;
  wire              rxp_body_ready;
  wire [DATA_W-1:0] rxp_body_data;
  wire              rxp_body_last;

  wire              throttle;
  wire              rx_idle;
  wire [      31:0] rx_cnt_inc;
  wire              rx_cnt_req;
  wire              rx_cnt_resp;
  wire              rx_cnt_ack;
  wire              rx_cnt_throttle;
  wire [      12:0] rx_cnt_bytes;

  mr_rx_parser #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .NUM_PORTS(NUM_PORTS),
      .LANE(LANE),
      .RX_BUF_BYTES(RX_BUF_BYTES)
  ) u_rx_parser (
      .clk(clk),
      .rst(rst),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
      .cfg_rx_throttle(cfg_rx_throttle),
      .peer_up(peer_up),
      .peer_epoch(peer_epoch),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .s_axis_rx_tdata(s_axis_rx_tdata),
      .s_axis_rx_tkeep(s_axis_rx_tkeep),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .s_axis_rx_tlast(s_axis_rx_tlast),
      .s_axis_rx_tuser(s_axis_rx_tuser),
      .m_cls_valid(cls_valid),
      .m_cls_ready(cls_ready),
      .m_cls_src(cls_src),
      .m_cls_psn(cls_psn),
      .m_cls_key_fail(cls_key_fail),
      .m_cls_key_index(cls_key_index),
      .cls_rvalid(cls_rvalid),
      .cls_result(cls_result),
      .m_rchk_valid(rchk_valid),
      .m_rchk_ready(rchk_ready),
      .m_rchk_peer(rchk_peer),
      .m_rchk_psn(rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .m_ack_valid(ack_valid),
      .m_ack_ready(ack_ready),
      .m_ack_peer(ack_peer),
      .m_ack_psn(ack_psn),
      .m_ack_sack(ack_sack),
      .m_ack_throttle(ack_throttle),
      .m_ack_nak(ack_nak),
      .m_ack_nak_psn(ack_nak_psn),
      .m_req_valid(rxq_valid),
      .m_req_ready(rxq_ready),
      .m_req_src(rxq_src),
      .m_req_psn(rxq_psn),
      .m_req_records(rxq_records),
      .m_req_bytes(rxq_bytes),
      .m_req_dup(rxq_dup),
      .m_req_body_valid(rxq_body_valid),
      .m_req_body_ready(rxq_body_ready),
      .m_req_body_data(rxq_body_data),
      .m_req_body_last(rxq_body_last),
      .m_resp_valid(rxp_valid),
      .m_resp_ready(rxp_ready),
      .m_resp_src(rxp_src),
      .m_resp_psn(rxp_psn),
      .m_resp_records(rxp_records),
      .m_resp_bytes(rxp_bytes),
      .m_resp_body_valid(rxp_body_valid),
      .m_resp_body_ready(rxp_body_ready),
      .m_resp_body_data(rxp_body_data),
      .m_resp_body_last(rxp_body_last),
      .throttle(throttle),
      .rx_idle(rx_idle),
      .cnt_inc(rx_cnt_inc),
      .cnt_rx_req(rx_cnt_req),
      .cnt_rx_resp(rx_cnt_resp),
      .cnt_rx_ack(rx_cnt_ack),
      .cnt_rx_throttle(rx_cnt_throttle),
      .cnt_rx_bytes(rx_cnt_bytes),
      .src_busy(rx_src_busy)
  );

  // Receive window
  wire                 cmp_valid;
  wire [          7:0] cmp_src;
  wire [         23:0] cmp_psn;
  wire [          7:0] ack_rd_peer;
  wire [         23:0] ack_rd_psn;
  wire [         63:0] ack_rd_sack;
  wire [NUM_PEERS-1:0] src_busy;
  wire                 ack_req_valid;
  wire [          7:0] ack_req_peer;
  wire                 ack_send_valid;
  wire [          7:0] ack_send_peer;

  mr_rx_window #(
      .NUM_PEERS(NUM_PEERS),
      .OPEN_PSN (OPEN_PSN)
  ) u_rx_window (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .s_cls_valid(cls_valid),
      .s_cls_ready(cls_ready),
      .s_cls_src(cls_src),
      .s_cls_psn(cls_psn),
      .s_cls_key_fail(cls_key_fail),
      .s_cls_key_index(cls_key_index),
      .cls_rvalid(cls_rvalid),
      .cls_result(cls_result),
      .cmp_valid(cmp_valid),
      .cmp_src(cmp_src),
      .cmp_psn(cmp_psn),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .ack_rd_sack(ack_rd_sack),
      .s_ackreq_valid(ack_req_valid),
      .s_ackreq_peer(ack_req_peer),
      .m_ackreq_valid(ack_send_valid),
      .m_ackreq_peer(ack_send_peer),
      .src_busy(src_busy)
  );

  // Responder
  wire                 desc_valid;
  wire                 desc_ready;
  wire [          7:0] desc_src;
  wire                 desc_dup;
  wire [          3:0] desc_opcode;
  wire [   SLOT_W-1:0] desc_slot;
  wire [         15:0] desc_aseq;
  wire [         63:0] desc_raddr;
  wire [         12:0] desc_length;
  wire [         15:0] desc_rkey;
  wire                 job_valid;
  wire                 job_ready;
  wire [          7:0] job_peer;
  wire [         23:0] job_psn;
  wire [          6:0] job_records;
  wire                 job_dup;
  wire [NUM_PEERS-1:0] peer_req_busy;
  wire                 responder_idle;
  wire                 responder_dup_no_space;
  wire                 atom_valid;
  wire                 atom_ready;
  wire [          4:0] atom_tag;
  wire [          7:0] atom_src;
  wire                 atom_cas;
  wire [         15:0] atom_aseq;
  wire [         63:0] atom_raddr;
  wire [         63:0] atom_operand_a;
  wire [         63:0] atom_operand_b;
  wire [         31:0] atom_frame_busy;

  mr_responder #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) u_responder (
      .clk(clk),
      .rst(rst),
      .s_req_valid(rxq_valid),
      .s_req_ready(rxq_ready),
      .s_req_src(rxq_src),
      .s_req_psn(rxq_psn),
      .s_req_records(rxq_records),
      .s_req_bytes(rxq_bytes),
      .s_req_dup(rxq_dup),
      .s_req_body_valid(rxq_body_valid),
      .s_req_body_ready(rxq_body_ready),
      .s_req_body_data(rxq_body_data),
      .s_req_body_last(rxq_body_last),
      .m_wr_awvalid(wr_awvalid[MR_WRC_PUT]),
      .m_wr_awready(wr_awready[MR_WRC_PUT]),
      .m_wr_awaddr(wr_awaddr[MR_WRC_PUT*64+:64]),
      .m_wr_awlen(wr_awlen[MR_WRC_PUT*8+:8]),
      .m_wr_awid(wr_awid[MR_WRC_PUT*8+:8]),
      .m_wr_wvalid(wr_wvalid[MR_WRC_PUT]),
      .m_wr_wready(wr_wready[MR_WRC_PUT]),
      .m_wr_wdata(wr_wdata[MR_WRC_PUT*DATA_W+:DATA_W]),
      .m_wr_wstrb(wr_wstrb[MR_WRC_PUT*DATA_W/8+:DATA_W/8]),
      .m_wr_wlast(wr_wlast[MR_WRC_PUT]),
      .m_wr_bvalid(wr_bvalid[MR_WRC_PUT]),
      .m_wr_bready(wr_bready[MR_WRC_PUT]),
      .m_wr_bid(wr_bid),
      .m_wr_bresp(wr_bresp),
      .cmp_valid(cmp_valid),
      .cmp_src(cmp_src),
      .cmp_psn(cmp_psn),
      .ack_req_valid(ack_req_valid),
      .ack_req_peer(ack_req_peer),
      .m_desc_valid(desc_valid),
      .m_desc_ready(desc_ready),
      .m_desc_src(desc_src),
      .m_desc_dup(desc_dup),
      .m_desc_opcode(desc_opcode),
      .m_desc_slot(desc_slot),
      .m_desc_aseq(desc_aseq),
      .m_desc_raddr(desc_raddr),
      .m_desc_length(desc_length),
      .m_desc_rkey(desc_rkey),
      .m_job_valid(job_valid),
      .m_job_ready(job_ready),
      .m_job_peer(job_peer),
      .m_job_psn(job_psn),
      .m_job_records(job_records),
      .m_job_dup(job_dup),
      .m_atom_valid(atom_valid),
      .m_atom_ready(atom_ready),
      .m_atom_tag(atom_tag),
      .m_atom_src(atom_src),
      .m_atom_cas(atom_cas),
      .m_atom_aseq(atom_aseq),
      .m_atom_raddr(atom_raddr),
      .m_atom_operand_a(atom_operand_a),
      .m_atom_operand_b(atom_operand_b),
      .atom_frame_busy(atom_frame_busy),
      .peer_req_busy(peer_req_busy),
      .responder_idle(responder_idle),
      .cnt_dup_no_space(responder_dup_no_space)
  );

  // Atomic execution and replay cache
  wire                         cache_rd_en;
  wire [$clog2(NUM_PEERS)-1:0] cache_rd_peer;
  wire [                  4:0] cache_rd_index;
  wire [                 15:0] cache_rd_aseq;
  wire [                 63:0] cache_rd_value;
  wire                         atomic_idle;

  mr_atomic #(
      .DATA_W(DATA_W),
      .PEER_W($clog2(NUM_PEERS))
  ) u_atomic (
      .clk(clk),
      .rst(rst),
      .s_atom_valid(atom_valid),
      .s_atom_ready(atom_ready),
      .s_atom_tag(atom_tag),
      .s_atom_src(atom_src),
      .s_atom_cas(atom_cas),
      .s_atom_aseq(atom_aseq),
      .s_atom_raddr(atom_raddr),
      .s_atom_operand_a(atom_operand_a),
      .s_atom_operand_b(atom_operand_b),
      .frame_busy(atom_frame_busy),
      .m_rd_arvalid(rd_arvalid[MR_RDC_ATOMIC]),
      .m_rd_arready(rd_arready[MR_RDC_ATOMIC]),
      .m_rd_araddr(rd_araddr[MR_RDC_ATOMIC*64+:64]),
      .m_rd_arlen(rd_arlen[MR_RDC_ATOMIC*8+:8]),
      .m_rd_arid(rd_arid[MR_RDC_ATOMIC*8+:8]),
      .m_rd_rvalid(rd_rvalid[MR_RDC_ATOMIC]),
      .m_rd_rready(rd_rready[MR_RDC_ATOMIC]),
      .m_rd_rdata(rd_rdata),
      .m_rd_rid(rd_rid),
      .m_rd_rlast(rd_rlast),
      .m_rd_rresp(rd_rresp),
      .m_wr_awvalid(wr_awvalid[MR_WRC_ATOMIC]),
      .m_wr_awready(wr_awready[MR_WRC_ATOMIC]),
      .m_wr_awaddr(wr_awaddr[MR_WRC_ATOMIC*64+:64]),
      .m_wr_awlen(wr_awlen[MR_WRC_ATOMIC*8+:8]),
      .m_wr_awid(wr_awid[MR_WRC_ATOMIC*8+:8]),
      .m_wr_wvalid(wr_wvalid[MR_WRC_ATOMIC]),
      .m_wr_wready(wr_wready[MR_WRC_ATOMIC]),
      .m_wr_wdata(wr_wdata[MR_WRC_ATOMIC*DATA_W+:DATA_W]),
      .m_wr_wstrb(wr_wstrb[MR_WRC_ATOMIC*DATA_W/8+:DATA_W/8]),
      .m_wr_wlast(wr_wlast[MR_WRC_ATOMIC]),
      .m_wr_bvalid(wr_bvalid[MR_WRC_ATOMIC]),
      .m_wr_bready(wr_bready[MR_WRC_ATOMIC]),
      .m_wr_bid(wr_bid),
      .m_wr_bresp(wr_bresp),
      .cache_rd_en(cache_rd_en),
      .cache_rd_peer(cache_rd_peer),
      .cache_rd_index(cache_rd_index),
      .cache_rd_aseq(cache_rd_aseq),
      .cache_rd_value(cache_rd_value),
      .atomic_idle(atomic_idle)
  );

  // RESP builder
  wire                 resp_frame_valid;
  wire                 resp_frame_ready;
  wire [          7:0] resp_frame_peer;
  wire [         23:0] resp_frame_psn;
  wire [          6:0] resp_frame_records;
  wire [         12:0] resp_frame_bytes;
  wire                 resp_body_valid;
  wire                 resp_body_ready;
  wire [   DATA_W-1:0] resp_body_data;
  wire                 resp_body_last;
  wire [NUM_PEERS-1:0] peer_resp_busy;
  wire                 resp_idle;
  wire                 resp_dup_no_space;

  mr_resp_build #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .RESP_CREDIT(RESP_CREDIT)
  ) u_resp_build (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .s_desc_valid(desc_valid),
      .s_desc_ready(desc_ready),
      .s_desc_src(desc_src),
      .s_desc_dup(desc_dup),
      .s_desc_opcode(desc_opcode),
      .s_desc_slot(desc_slot),
      .s_desc_aseq(desc_aseq),
      .s_desc_raddr(desc_raddr),
      .s_desc_length(desc_length),
      .s_desc_rkey(desc_rkey),
      .s_job_valid(job_valid),
      .s_job_ready(job_ready),
      .s_job_peer(job_peer),
      .s_job_psn(job_psn),
      .s_job_records(job_records),
      .s_job_dup(job_dup),
      .m_rd_arvalid(rd_arvalid[MR_RDC_RESP]),
      .m_rd_arready(rd_arready[MR_RDC_RESP]),
      .m_rd_araddr(rd_araddr[MR_RDC_RESP*64+:64]),
      .m_rd_arlen(rd_arlen[MR_RDC_RESP*8+:8]),
      .m_rd_arid(rd_arid[MR_RDC_RESP*8+:8]),
      .m_rd_rvalid(rd_rvalid[MR_RDC_RESP]),
      .m_rd_rready(rd_rready[MR_RDC_RESP]),
      .m_rd_rdata(rd_rdata),
      .m_rd_rid(rd_rid),
      .m_rd_rlast(rd_rlast),
      .m_rd_rresp(rd_rresp),
      .cache_rd_en(cache_rd_en),
      .cache_rd_peer(cache_rd_peer),
      .cache_rd_index(cache_rd_index),
      .cache_rd_aseq(cache_rd_aseq),
      .cache_rd_value(cache_rd_value),
      .m_frame_valid(resp_frame_valid),
      .m_frame_ready(resp_frame_ready),
      .m_frame_peer(resp_frame_peer),
      .m_frame_psn(resp_frame_psn),
      .m_frame_records(resp_frame_records),
      .m_frame_bytes(resp_frame_bytes),
      .m_body_valid(resp_body_valid),
      .m_body_ready(resp_body_ready),
      .m_body_data(resp_body_data),
      .m_body_last(resp_body_last),
      .peer_resp_busy(peer_resp_busy),
      .resp_idle(resp_idle),
      .cnt_dup_no_space(resp_dup_no_space)
  );

  // Reliability
  wire                 land_done_valid;
  wire [          7:0] land_done_peer;
  wire [         23:0] land_done_psn;
  wire [NUM_PEERS-1:0] peer_answered_busy;
  wire                 rel_idle;
  wire                 rel_bad_ack;
  wire                 rel_dup_resp;
  wire                 rel_stray_resp;
  wire                 rel_retransmit;
  wire                 rel_timeout;
  wire                 rel_ack_unsent;
  wire                 rel_ack_retired;
  wire                 rel_retx_timeout;
  wire                 rel_retx_sack;

  mr_reliability #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .OPEN_PSN(OPEN_PSN)
  ) u_reliability (
      .clk(clk),
      .rst(rst),
      .cfg_rto(cfg_rto),
      .cfg_probe(cfg_probe),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_credit_max(cfg_credit_max),
      .cfg_credit_period(cfg_credit_period),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .hw_down_valid(hw_down_valid),
      .hw_down_index(hw_down_index),
      .s_frm_valid(frm_valid),
      .s_frm_ready(frm_ready),
      .s_frm_peer(frm_peer),
      .s_frm_head_slot(frm_head_slot),
      .s_frm_count(frm_count),
      .s_frm_resp_records(frm_resp_records),
      .s_frm_epoch(frm_epoch),
      .s_frm_flush(frm_flush),
      .s_frm_psn(frm_psn),
      .rel_window_open(rel_window_open),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer),
      .credit_ret_records(credit_ret_records),
      .m_retx_valid(retx_valid),
      .m_retx_ready(retx_ready),
      .m_retx_peer(retx_peer),
      .m_retx_psn(retx_psn),
      .m_retx_head_slot(retx_head_slot),
      .m_retx_count(retx_count),
      .retx_fetched(retx_fetched),
      .s_sent_valid(sent_valid),
      .s_sent_peer(sent_peer),
      .s_sent_psn(sent_psn),
      .s_sent_retx(sent_retx),
      .s_ack_valid(ack_valid),
      .s_ack_ready(ack_ready),
      .s_ack_peer(ack_peer),
      .s_ack_psn(ack_psn),
      .s_ack_sack(ack_sack),
      .s_ack_throttle(ack_throttle),
      .s_ack_nak(ack_nak),
      .s_ack_nak_psn(ack_nak_psn),
      .s_rchk_valid(rchk_valid),
      .s_rchk_ready(rchk_ready),
      .s_rchk_peer(rchk_peer),
      .s_rchk_psn(rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .land_done_valid(land_done_valid),
      .land_done_peer(land_done_peer),
      .land_done_psn(land_done_psn),
      .m_walk_valid(walk_req_valid),
      .m_walk_ready(walk_req_ready),
      .m_walk_slot(walk_req_slot),
      .m_walk_count(walk_req_count),
      .s_walk_valid(walk_valid),
      .s_walk_ready(walk_ready),
      .s_walk_slot(walk_slot),
      .s_walk_last(walk_last),
      .m_done_valid(m_done_valid),
      .m_done_ready(m_done_ready),
      .m_done_slot(m_done_slot),
      .m_done_status(m_done_status),
      .retired_valid(retired_valid),
      .retired_epoch(retired_epoch),
      .retired_count(retired_count),
      .epoch_cur(epoch_cur),
      .resp_held(resp_held),
      .peer_answered_busy(peer_answered_busy),
      .rel_idle(rel_idle),
      .cnt_bad_ack(rel_bad_ack),
      .cnt_dup_resp(rel_dup_resp),
      .cnt_stray_resp(rel_stray_resp),
      .cnt_retransmit(rel_retransmit),
      .cnt_timeout(rel_timeout),
      .cnt_ack_unsent(rel_ack_unsent),
      .cnt_ack_retired(rel_ack_retired),
      .cnt_retx_timeout(rel_retx_timeout),
      .cnt_retx_sack(rel_retx_sack)
  );

  // Landing of RESP data
  wire land_idle;

  mr_resp_land #(
      .DATA_W(DATA_W),
      .SLOT_W(SLOT_W)
  ) u_resp_land (
      .clk(clk),
      .rst(rst),
      .s_resp_valid(rxp_valid),
      .s_resp_ready(rxp_ready),
      .s_resp_src(rxp_src),
      .s_resp_psn(rxp_psn),
      .s_resp_records(rxp_records),
      .s_resp_bytes(rxp_bytes),
      .s_resp_body_valid(rxp_body_valid),
      .s_resp_body_ready(rxp_body_ready),
      .s_resp_body_data(rxp_body_data),
      .s_resp_body_last(rxp_body_last),
      .m_img_valid(img1_valid),
      .m_img_ready(img1_ready),
      .m_img_slot(img1_slot),
      .img_rvalid(img1_rvalid),
      .img_rdata(img1_rdata),
      .m_wr_awvalid(wr_awvalid[MR_WRC_LAND]),
      .m_wr_awready(wr_awready[MR_WRC_LAND]),
      .m_wr_awaddr(wr_awaddr[MR_WRC_LAND*64+:64]),
      .m_wr_awlen(wr_awlen[MR_WRC_LAND*8+:8]),
      .m_wr_awid(wr_awid[MR_WRC_LAND*8+:8]),
      .m_wr_wvalid(wr_wvalid[MR_WRC_LAND]),
      .m_wr_wready(wr_wready[MR_WRC_LAND]),
      .m_wr_wdata(wr_wdata[MR_WRC_LAND*DATA_W+:DATA_W]),
      .m_wr_wstrb(wr_wstrb[MR_WRC_LAND*DATA_W/8+:DATA_W/8]),
      .m_wr_wlast(wr_wlast[MR_WRC_LAND]),
      .m_wr_bvalid(wr_bvalid[MR_WRC_LAND]),
      .m_wr_bready(wr_bready[MR_WRC_LAND]),
      .m_wr_bid(wr_bid),
      .m_wr_bresp(wr_bresp),
      .land_done_valid(land_done_valid),
      .land_done_peer(land_done_peer),
      .land_done_psn(land_done_psn),
      .result_valid(result_valid),
      .result_index(result_index),
      .result_value(result_value),
      .land_idle(land_idle)
  );

  // TX arbiter
  wire [NUM_PEERS-1:0] arb_peer_busy;
  wire tx_idle;
  wire tx_cnt_req;
  wire tx_cnt_resp;
  wire tx_cnt_ack;
  wire tx_cnt_throttle;
  wire [12:0] tx_cnt_bytes;

  mr_tx_arb #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .OPEN_PSN(OPEN_PSN)
  ) u_tx_arb (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_up(peer_up),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
      .peer_epoch(peer_epoch),
      .peer_addr_index(peer_addr_index),
      .peer_addr_mac(peer_addr_mac),
      .peer_addr_ip(peer_addr_ip),
      .ack_req_valid(ack_send_valid),
      .ack_req_peer(ack_send_peer),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .ack_rd_sack(ack_rd_sack),
      .throttle(throttle),
      .s_resp_valid(resp_frame_valid),
      .s_resp_ready(resp_frame_ready),
      .s_resp_peer(resp_frame_peer),
      .s_resp_psn(resp_frame_psn),
      .s_resp_records(resp_frame_records),
      .s_resp_bytes(resp_frame_bytes),
      .s_resp_body_valid(resp_body_valid),
      .s_resp_body_ready(resp_body_ready),
      .s_resp_body_data(resp_body_data),
      .s_resp_body_last(resp_body_last),
      .s_req_valid(req_frame_valid),
      .s_req_ready(req_frame_ready),
      .s_req_peer(req_frame_peer),
      .s_req_psn(req_frame_psn),
      .s_req_records(req_frame_records),
      .s_req_bytes(req_frame_bytes),
      .s_req_body_valid(req_body_valid),
      .s_req_body_ready(req_body_ready),
      .s_req_body_data(req_body_data),
      .s_req_body_last(req_body_last),
      .s_req_retx(req_frame_retx),
      .m_sent_valid(sent_valid),
      .m_sent_peer(sent_peer),
      .m_sent_psn(sent_psn),
      .m_sent_retx(sent_retx),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .peer_busy(arb_peer_busy),
      .tx_idle(tx_idle),
      .cnt_tx_req(tx_cnt_req),
      .cnt_tx_resp(tx_cnt_resp),
      .cnt_tx_ack(tx_cnt_ack),
      .cnt_tx_throttle(tx_cnt_throttle),
      .cnt_tx_bytes(tx_cnt_bytes)
  );

  // Memory master
  wire port_idle;

  mr_axi_port #(
      .DATA_W(DATA_W),
      .NUM_RD(MR_NUM_RD_CLIENTS),
      .NUM_WR(MR_NUM_WR_CLIENTS)
  ) u_axi_port (
      .clk(clk),
      .rst(rst),
      .s_rd_arvalid(rd_arvalid),
      .s_rd_arready(rd_arready),
      .s_rd_araddr(rd_araddr),
      .s_rd_arlen(rd_arlen),
      .s_rd_arid(rd_arid),
      .s_rd_rvalid(rd_rvalid),
      .s_rd_rready(rd_rready),
      .s_rd_rdata(rd_rdata),
      .s_rd_rid(rd_rid),
      .s_rd_rlast(rd_rlast),
      .s_rd_rresp(rd_rresp),
      .s_wr_awvalid(wr_awvalid),
      .s_wr_awready(wr_awready),
      .s_wr_awaddr(wr_awaddr),
      .s_wr_awlen(wr_awlen),
      .s_wr_awid(wr_awid),
      .s_wr_wvalid(wr_wvalid),
      .s_wr_wready(wr_wready),
      .s_wr_wdata(wr_wdata),
      .s_wr_wstrb(wr_wstrb),
      .s_wr_wlast(wr_wlast),
      .s_wr_bvalid(wr_bvalid),
      .s_wr_bready(wr_bready),
      .s_wr_bid(wr_bid),
      .s_wr_bresp(wr_bresp),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .port_idle(port_idle),
      .cnt_mem_errors(cnt_mem_errors)
  );

  // Busy peers and idle
  assign peer_busy = peer_tx_busy | arb_peer_busy | rx_src_busy | src_busy | peer_req_busy |
      peer_resp_busy | peer_answered_busy;
  assign lane_idle = packer_idle && rx_idle && responder_idle && atomic_idle && resp_idle && rel_idle &&
      land_idle && tx_idle && port_idle;

  // Counters of this lane
  reg [63:0] cnt_lane;
  always @(*) begin
    cnt_lane = {32'd0, rx_cnt_inc};
    cnt_lane[MR_CNT_RX_BAD_ACK] = rx_cnt_inc[MR_CNT_RX_BAD_ACK] | rel_bad_ack;
    cnt_lane[MR_CNT_RX_DUP_RESP] = rx_cnt_inc[MR_CNT_RX_DUP_RESP] | rel_dup_resp;
    cnt_lane[MR_CNT_RX_STRAY_RESP] = rx_cnt_inc[MR_CNT_RX_STRAY_RESP] | rel_stray_resp;
    cnt_lane[MR_CNT_RX_DUP_NO_SPACE] = rx_cnt_inc[MR_CNT_RX_DUP_NO_SPACE] |
        responder_dup_no_space | resp_dup_no_space;
    cnt_lane[MR_CNT_TX_REQ] = tx_cnt_req;
    cnt_lane[MR_CNT_TX_RESP] = tx_cnt_resp;
    cnt_lane[MR_CNT_TX_ACK] = tx_cnt_ack;
    cnt_lane[MR_CNT_RETRANSMITS] = rel_retransmit;
    cnt_lane[MR_CNT_TIMEOUTS] = rel_timeout;
    cnt_lane[MR_CNT_RX_ACK_UNSENT] = rel_ack_unsent;
    cnt_lane[MR_CNT_RX_ACK_RETIRED] = rel_ack_retired;
    cnt_lane[MR_CNT_RETX_TIMEOUT] = rel_retx_timeout;
    cnt_lane[MR_CNT_RETX_SACK] = rel_retx_sack;
    cnt_lane[MR_CNT_TX_THROTTLE] = tx_cnt_throttle;
    cnt_lane[MR_CNT_RX_THROTTLE] = rx_cnt_throttle;
    cnt_lane[MR_CNT_RX_REQ] = rx_cnt_req;
    cnt_lane[MR_CNT_RX_RESP] = rx_cnt_resp;
    cnt_lane[MR_CNT_RX_ACK] = rx_cnt_ack;
  end
  assign cnt_inc = cnt_lane;

  // Route frame bytes to the byte counter of their type
  assign cnt_bytes = {
    rx_cnt_ack ? rx_cnt_bytes : 13'd0,
    rx_cnt_resp ? rx_cnt_bytes : 13'd0,
    rx_cnt_req ? rx_cnt_bytes : 13'd0,
    tx_cnt_ack ? tx_cnt_bytes : 13'd0,
    tx_cnt_resp ? tx_cnt_bytes : 13'd0,
    tx_cnt_req ? tx_cnt_bytes : 13'd0
  };

endmodule
