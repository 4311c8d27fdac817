// TX arbiter and frame header builder of one lane
module mr_tx_arb #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input wire clk,
    input wire rst,

    // Peer brought UP
    input wire                 peer_open_valid,
    input wire [          7:0] peer_open_index,
    input wire [NUM_PEERS-1:0] peer_up,

    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,

    input  wire [8*NUM_PEERS-1:0] peer_epoch,
    output wire [            7:0] peer_addr_index,
    input  wire [           47:0] peer_addr_mac,
    input  wire [           31:0] peer_addr_ip,

    // ACK requests from the responder
    input wire       ack_req_valid,
    input wire [7:0] ack_req_peer,

    // Acknowledgment state of the receive window
    output wire [ 7:0] ack_rd_peer,
    input  wire [23:0] ack_rd_psn,
    input  wire [63:0] ack_rd_sack,
    input  wire        throttle,

    // RESP frames
    input  wire              s_resp_valid,
    output wire              s_resp_ready,
    input  wire [       7:0] s_resp_peer,
    input  wire [      23:0] s_resp_psn,
    input  wire [       6:0] s_resp_records,
    input  wire [      12:0] s_resp_bytes,
    input  wire              s_resp_body_valid,
    output wire              s_resp_body_ready,
    input  wire [DATA_W-1:0] s_resp_body_data,
    input  wire              s_resp_body_last,

    // REQ frames
    input  wire              s_req_valid,
    output wire              s_req_ready,
    input  wire [       7:0] s_req_peer,
    input  wire [      23:0] s_req_psn,
    input  wire [       6:0] s_req_records,
    input  wire [      12:0] s_req_bytes,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,
    input  wire              s_req_body_last,
    input  wire              s_req_retx,

    // REQ frames whose first beat the MAC has taken
    output wire        m_sent_valid,
    output wire [ 7:0] m_sent_peer,
    output wire [23:0] m_sent_psn,
    output wire        m_sent_retx,

    // MAC stream
    output wire [  DATA_W-1:0] m_axis_tx_tdata,
    output wire [DATA_W/8-1:0] m_axis_tx_tkeep,
    output wire                m_axis_tx_tvalid,
    input  wire                m_axis_tx_tready,
    output wire                m_axis_tx_tlast,

    output wire [NUM_PEERS-1:0] peer_busy,

    output wire tx_idle,
    output wire cnt_tx_req,
    output wire cnt_tx_resp,
    output wire cnt_tx_ack,
    output wire cnt_tx_throttle,
    output wire [12:0] cnt_tx_bytes
);
  `include "mr_defs.vh"

  localparam integer BEAT_LOG2 = $clog2(DATA_W / 8);
  localparam integer BEATS_W = MR_FRAME_BYTES_W + 1 - BEAT_LOG2;

  // Header of the next frame
  wire                    build_valid;
  wire [             7:0] build_peer;
  wire                    next_valid;
  wire [             1:0] next_type;
  wire [             1:0] h_type;
  wire                    h_retx;
  wire [             7:0] h_peer;
  wire [             7:0] h_epoch;
  wire [    MR_PSN_W-1:0] h_psn;
  wire [MR_REC_CNT_W-1:0] h_records;
  wire [            15:0] h_ip_length;
  wire [            15:0] h_udp_length;
  wire [            47:0] h_mac;
  wire [            31:0] h_ip;
  wire [     BEATS_W-1:0] h_beats_m1;
  wire [     BEATS_W-1:0] h_body_beats;
  wire [   BEAT_LOG2-1:0] h_last_bytes_m1;
  wire                    h_single;
  wire [            15:0] h_csum;
  wire                    take_head;
  wire                    drop_head;
  wire [   NUM_PEERS-1:0] peer_queued;
  wire [   NUM_PEERS-1:0] peer_sending;
  wire                    head_idle;
  wire                    out_idle;

  // Class choice and header build
  mr_tx_arb_head #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .BEAT_LOG2(BEAT_LOG2),
      .BEATS_W(BEATS_W)
  ) u_head (
      .clk(clk),
      .rst(rst),
      .cfg_ip(cfg_ip),
      .peer_epoch(peer_epoch),
      .peer_addr_index(peer_addr_index),
      .peer_addr_mac(peer_addr_mac),
      .peer_addr_ip(peer_addr_ip),
      .ack_req_valid(ack_req_valid),
      .ack_req_peer(ack_req_peer),
      .s_resp_valid(s_resp_valid),
      .s_resp_ready(s_resp_ready),
      .s_resp_peer(s_resp_peer),
      .s_resp_psn(s_resp_psn),
      .s_resp_records(s_resp_records),
      .s_resp_bytes(s_resp_bytes),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_peer(s_req_peer),
      .s_req_psn(s_req_psn),
      .s_req_records(s_req_records),
      .s_req_bytes(s_req_bytes),
      .s_req_retx(s_req_retx),
      .build_valid(build_valid),
      .build_peer(build_peer),
      .next_valid(next_valid),
      .next_type(next_type),
      .h_type(h_type),
      .h_retx(h_retx),
      .h_peer(h_peer),
      .h_epoch(h_epoch),
      .h_psn(h_psn),
      .h_records(h_records),
      .h_ip_length(h_ip_length),
      .h_udp_length(h_udp_length),
      .h_mac(h_mac),
      .h_ip(h_ip),
      .h_beats_m1(h_beats_m1),
      .h_body_beats(h_body_beats),
      .h_last_bytes_m1(h_last_bytes_m1),
      .h_single(h_single),
      .h_csum(h_csum),
      .take_head(take_head),
      .drop_head(drop_head),
      .peer_queued(peer_queued),
      .head_idle(head_idle)
  );

  // Header patch and beat output
  mr_tx_arb_beat #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .OPEN_PSN(OPEN_PSN),
      .BEAT_LOG2(BEAT_LOG2),
      .BEATS_W(BEATS_W)
  ) u_beat (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_up(peer_up),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .ack_rd_sack(ack_rd_sack),
      .throttle(throttle),
      .build_valid(build_valid),
      .build_peer(build_peer),
      .next_valid(next_valid),
      .next_type(next_type),
      .h_type(h_type),
      .h_retx(h_retx),
      .h_peer(h_peer),
      .h_epoch(h_epoch),
      .h_psn(h_psn),
      .h_records(h_records),
      .h_ip_length(h_ip_length),
      .h_udp_length(h_udp_length),
      .h_mac(h_mac),
      .h_ip(h_ip),
      .h_beats_m1(h_beats_m1),
      .h_body_beats(h_body_beats),
      .h_last_bytes_m1(h_last_bytes_m1),
      .h_single(h_single),
      .h_csum(h_csum),
      .take_head(take_head),
      .drop_head(drop_head),
      .s_resp_body_valid(s_resp_body_valid),
      .s_resp_body_ready(s_resp_body_ready),
      .s_resp_body_data(s_resp_body_data),
      .s_req_body_valid(s_req_body_valid),
      .s_req_body_ready(s_req_body_ready),
      .s_req_body_data(s_req_body_data),
      .m_sent_valid(m_sent_valid),
      .m_sent_peer(m_sent_peer),
      .m_sent_psn(m_sent_psn),
      .m_sent_retx(m_sent_retx),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .peer_sending(peer_sending),
      .out_idle(out_idle),
      .cnt_tx_req(cnt_tx_req),
      .cnt_tx_resp(cnt_tx_resp),
      .cnt_tx_ack(cnt_tx_ack),
      .cnt_tx_throttle(cnt_tx_throttle),
      .cnt_tx_bytes(cnt_tx_bytes)
  );

  assign tx_idle   = head_idle && out_idle;
  assign peer_busy = peer_queued | peer_sending;

  // Leave body last flags to the assertions
  wire unused_body_last = &{1'b0, s_resp_body_last, s_req_body_last};

endmodule
