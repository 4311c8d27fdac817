// Store-and-forward RX parser of one lane
module mr_rx_parser #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer NUM_PORTS = 1,
    parameter integer LANE = 0,
    parameter integer RX_BUF_BYTES = 16384
) (
    input wire clk,
    input wire rst,

    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,
    input wire [15:0] cfg_rx_throttle,

    input wire [  NUM_PEERS-1:0] peer_up,
    input wire [8*NUM_PEERS-1:0] peer_epoch,

    // MAC stream
    input  wire [  DATA_W-1:0] s_axis_rx_tdata,
    input  wire [DATA_W/8-1:0] s_axis_rx_tkeep,
    input  wire                s_axis_rx_tvalid,
    output wire                s_axis_rx_tready,
    input  wire                s_axis_rx_tlast,
    input  wire                s_axis_rx_tuser,

    // REQ window classification
    output wire        m_cls_valid,
    input  wire        m_cls_ready,
    output wire [ 7:0] m_cls_src,
    output wire [23:0] m_cls_psn,
    input  wire        cls_rvalid,
    input  wire [ 1:0] cls_result,

    // RESP check against the descriptor ring
    output wire        m_rchk_valid,
    input  wire        m_rchk_ready,
    output wire [ 7:0] m_rchk_peer,
    output wire [23:0] m_rchk_psn,
    input  wire        rchk_rvalid,
    input  wire        rchk_ok,

    // Acknowledgment fields of every accepted frame
    output wire        m_ack_valid,
    input  wire        m_ack_ready,
    output wire [ 7:0] m_ack_peer,
    output wire [23:0] m_ack_psn,
    output wire [63:0] m_ack_sack,
    output wire        m_ack_throttle,
    output wire [ 7:0] m_ack_nak,
    output wire [23:0] m_ack_nak_psn,

    // Accepted REQ frames to the responder
    output wire              m_req_valid,
    input  wire              m_req_ready,
    output wire [       7:0] m_req_src,
    output wire [      23:0] m_req_psn,
    output wire [       6:0] m_req_records,
    output wire [      12:0] m_req_bytes,
    output wire              m_req_dup,
    output wire              m_req_body_valid,
    input  wire              m_req_body_ready,
    output wire [DATA_W-1:0] m_req_body_data,
    output wire              m_req_body_last,

    // Accepted RESP frames to the landing unit
    output wire              m_resp_valid,
    input  wire              m_resp_ready,
    output wire [       7:0] m_resp_src,
    output wire [      23:0] m_resp_psn,
    output wire [       6:0] m_resp_records,
    output wire [      12:0] m_resp_bytes,
    output wire              m_resp_body_valid,
    input  wire              m_resp_body_ready,
    output wire [DATA_W-1:0] m_resp_body_data,
    output wire              m_resp_body_last,

    output wire        throttle,
    output wire        rx_idle,
    output wire [31:0] cnt_inc
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer ROWS = RX_BUF_BYTES / BEAT_BYTES;
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer PTR_W = ROW_W + 1;
  localparam integer MAX_ROWS = (MR_MAX_FRAME_BYTES - MR_HDR_BYTES) / BEAT_BYTES;
  localparam integer BEAT_W = 7;
  localparam integer SRC_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;

  // Leave room for beats and frames already past the ready check
  localparam integer ROW_MARGIN = 8;
  localparam integer CF_ADDR_W = 5;
  localparam integer CF_DEPTH = 1 << CF_ADDR_W;
  localparam integer CF_MARGIN = 8;

  localparam [BEAT_W-1:0] MAX_ROWS_B = MAX_ROWS[BEAT_W-1:0];
  localparam [6:0] BEAT_BYTES_B = BEAT_BYTES[6:0];
  localparam [7:0] MAX_RECORDS_B = MR_MAX_RECORDS[7:0];
  localparam integer ROW_LIMIT = ROWS - ROW_MARGIN;
  localparam [PTR_W-1:0] ROW_LIMIT_B = ROW_LIMIT[PTR_W-1:0];
  localparam integer CF_LIMIT = CF_DEPTH - CF_MARGIN;
  localparam [CF_ADDR_W:0] CF_LIMIT_B = CF_LIMIT[CF_ADDR_W:0];

  function [7:0] hbyte;
    input [DATA_W-1:0] beat;
    input integer offset;
    begin
      hbyte = beat[8*offset+:8];
    end
  endfunction

  function [19:0] csa_sum;
    input [19:0] a;
    input [19:0] b;
    input [19:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [19:0] csa_carry;
    input [19:0] a;
    input [19:0] b;
    input [19:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // Count input beats
  reg tready_reg;
  reg [BEAT_W-1:0] beat_idx_reg;
  reg [6:0] last_bytes;
  integer b;

  wire in_fire = s_axis_rx_tvalid && tready_reg;
  wire in_hdr = in_fire && (beat_idx_reg == {BEAT_W{1'b0}});
  wire in_body = in_fire && (beat_idx_reg != {BEAT_W{1'b0}}) && (beat_idx_reg <= MAX_ROWS_B);
  wire in_last = in_fire && s_axis_rx_tlast;

  always @* begin
    last_bytes = 7'd0;
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin
      if (s_axis_rx_tkeep[b]) last_bytes = b[6:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_idx_reg <= {BEAT_W{1'b0}};
    end else if (in_fire) begin
      if (s_axis_rx_tlast) beat_idx_reg <= {BEAT_W{1'b0}};
      else if (beat_idx_reg != {BEAT_W{1'b1}}) beat_idx_reg <= beat_idx_reg + 1'b1;
    end
  end

  // Hold the header beat and compress the checksum words
  reg [DATA_W-1:0] hdr_reg;
  reg [      19:0] csum_s_reg;
  reg [      19:0] csum_c_reg;

  reg [      19:0] w          [0:9];
  reg [      19:0] l1s        [0:2];
  reg [      19:0] l1c        [0:2];
  reg [19:0] l2s0, l2c0, l2s1, l2c1, l3s, l3c, l4s, l4c, l5s, l5c;
  integer n;

  always @* begin
    for (n = 0; n < 10; n = n + 1) begin
      w[n] = {
        4'd0, hbyte(s_axis_rx_tdata, MR_FH_IP + 2 * n), hbyte(s_axis_rx_tdata, MR_FH_IP + 2 * n + 1)
      };
    end
    for (n = 0; n < 3; n = n + 1) begin
      l1s[n] = csa_sum(w[3*n], w[3*n+1], w[3*n+2]);
      l1c[n] = csa_carry(w[3*n], w[3*n+1], w[3*n+2]);
    end
    l2s0 = csa_sum(l1s[0], l1c[0], l1s[1]);
    l2c0 = csa_carry(l1s[0], l1c[0], l1s[1]);
    l2s1 = csa_sum(l1c[1], l1s[2], l1c[2]);
    l2c1 = csa_carry(l1c[1], l1s[2], l1c[2]);
    l3s  = csa_sum(l2s0, l2c0, l2s1);
    l3c  = csa_carry(l2s0, l2c0, l2s1);
    l4s  = csa_sum(l3s, l3c, l2c1);
    l4c  = csa_carry(l3s, l3c, l2c1);
    l5s  = csa_sum(l4s, l4c, w[9]);
    l5c  = csa_carry(l4s, l4c, w[9]);
  end

  always @(posedge clk) begin
    if (in_hdr) begin
      hdr_reg    <= s_axis_rx_tdata;
      csum_s_reg <= l5s;
      csum_c_reg <= l5c;
    end
  end

  // Extract header fields
  wire [47:0] h_eth_dst = {
    hbyte(hdr_reg, 0),
    hbyte(hdr_reg, 1),
    hbyte(hdr_reg, 2),
    hbyte(hdr_reg, 3),
    hbyte(hdr_reg, 4),
    hbyte(hdr_reg, 5)
  };
  wire [15:0] h_eth_type = {hbyte(hdr_reg, MR_FH_ETH_TYPE), hbyte(hdr_reg, MR_FH_ETH_TYPE + 1)};
  wire [7:0] h_ip_vhl = hbyte(hdr_reg, MR_FH_IP);
  wire [15:0] h_ip_len = {hbyte(hdr_reg, MR_FH_IP_TOTLEN), hbyte(hdr_reg, MR_FH_IP_TOTLEN + 1)};
  wire [7:0] h_ip_proto = hbyte(hdr_reg, MR_FH_IP + 9);
  wire [31:0] h_ip_dst = {
    hbyte(hdr_reg, MR_FH_IP_DST),
    hbyte(hdr_reg, MR_FH_IP_DST + 1),
    hbyte(hdr_reg, MR_FH_IP_DST + 2),
    hbyte(hdr_reg, MR_FH_IP_DST + 3)
  };
  wire [15:0] h_udp_dport = {hbyte(hdr_reg, MR_FH_UDP + 2), hbyte(hdr_reg, MR_FH_UDP + 3)};
  wire [15:0] h_udp_len = {hbyte(hdr_reg, MR_FH_UDP_LEN), hbyte(hdr_reg, MR_FH_UDP_LEN + 1)};
  wire [7:0] h_ver_type = hbyte(hdr_reg, MR_FH_VER_TYPE);
  wire [7:0] h_flags = hbyte(hdr_reg, MR_FH_FLAGS);
  wire [7:0] h_src = hbyte(hdr_reg, MR_FH_SRC_NODE);
  wire [7:0] h_dst = hbyte(hdr_reg, MR_FH_DST_NODE);
  wire [7:0] h_epoch = hbyte(hdr_reg, MR_FH_EPOCH);
  wire [23:0] h_psn = {
    hbyte(hdr_reg, MR_FH_PSN), hbyte(hdr_reg, MR_FH_PSN + 1), hbyte(hdr_reg, MR_FH_PSN + 2)
  };
  wire [23:0] h_ack_psn = {
    hbyte(hdr_reg, MR_FH_ACK_PSN),
    hbyte(hdr_reg, MR_FH_ACK_PSN + 1),
    hbyte(hdr_reg, MR_FH_ACK_PSN + 2)
  };
  wire [63:0] h_sack = {
    hbyte(hdr_reg, MR_FH_SACK),
    hbyte(hdr_reg, MR_FH_SACK + 1),
    hbyte(hdr_reg, MR_FH_SACK + 2),
    hbyte(hdr_reg, MR_FH_SACK + 3),
    hbyte(hdr_reg, MR_FH_SACK + 4),
    hbyte(hdr_reg, MR_FH_SACK + 5),
    hbyte(hdr_reg, MR_FH_SACK + 6),
    hbyte(hdr_reg, MR_FH_SACK + 7)
  };
  wire [7:0] h_records = hbyte(hdr_reg, MR_FH_RECORDS);
  wire [SRC_W-1:0] h_src_idx = h_src[SRC_W-1:0];
  wire [3:0] h_type = h_ver_type[3:0];

  // Check header fields
  reg h2_eth_ok;
  reg h2_ip_ok;
  reg h2_udp_port_ok;
  reg h2_transport_ok;
  reg h2_src_bad;
  reg h2_wrong_lane;
  reg h2_peer_up;
  reg h2_epoch_ok;
  reg [16:0] h2_ip_len_p14;
  reg [16:0] h2_udp_len_p34;
  reg [19:0] h2_csum_sum;

  wire lane_match = ((h_src[0] ^ cfg_node_id[0]) == LANE[0]);

  always @(posedge clk) begin
    h2_eth_ok <= (h_eth_dst == cfg_mac) && (h_eth_type == MR_ETHERTYPE_IPV4);
    h2_ip_ok <= (h_ip_vhl == 8'h45) && (h_ip_proto == MR_IP_PROTO_UDP) && (h_ip_dst == cfg_ip);
    h2_udp_port_ok <= (h_udp_dport == cfg_udp_port);
    h2_transport_ok <= (h_ver_type[7:4] == MR_TRANSPORT_VERSION) && (h_type >= MR_FT_REQ) &&
        (h_type <= MR_FT_ACK) && (h_dst == cfg_node_id);
    h2_src_bad <= ({24'd0, h_src} >= NUM_PEERS);
    h2_wrong_lane <= (NUM_PORTS == 2) && !lane_match;
    h2_peer_up <= peer_up[h_src_idx];
    h2_epoch_ok <= (h_epoch == peer_epoch[h_src_idx*8+:8]);
    h2_ip_len_p14 <= {1'b0, h_ip_len} + 17'd14;
    h2_udp_len_p34 <= {1'b0, h_udp_len} + 17'd34;
    h2_csum_sum <= csum_s_reg + csum_c_reg;
  end

  // Fold the checksum carries once
  reg [16:0] h3_csum_fold;

  always @(posedge clk) begin
    h3_csum_fold <= {1'b0, h2_csum_sum[15:0]} + {13'd0, h2_csum_sum[19:16]};
  end

  // Delay body writes by four cycles, so that the drop decision of a frame
  // lands before the first row of the next frame is written
  reg              d1_valid_reg;
  reg              d1_first_reg;
  reg              d1_last_reg;
  reg [       6:0] d1_bytes_reg;
  reg [DATA_W-1:0] d1_data_reg;
  reg              d2_valid_reg;
  reg [DATA_W-1:0] d2_data_reg;
  reg              d3_valid_reg;
  reg [DATA_W-1:0] d3_data_reg;
  reg              d4_valid_reg;
  reg [DATA_W-1:0] d4_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      d3_valid_reg <= 1'b0;
      d4_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= in_body;
      d2_valid_reg <= d1_valid_reg;
      d3_valid_reg <= d2_valid_reg;
      d4_valid_reg <= d3_valid_reg;
    end
    d1_first_reg <= (beat_idx_reg == {{(BEAT_W - 1) {1'b0}}, 1'b1});
    d1_last_reg  <= s_axis_rx_tlast;
    d1_bytes_reg <= last_bytes;
    d1_data_reg  <= s_axis_rx_tdata;
    d2_data_reg  <= d1_data_reg;
    d3_data_reg  <= d2_data_reg;
    d4_data_reg  <= d3_data_reg;
  end

  // Walk the records
  wire [8:0] walk_count;
  wire       walk_bad;

  mr_rx_walk #(
      .DATA_W(DATA_W)
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .s_valid(d1_valid_reg),
      .s_first(d1_first_reg),
      .s_last(d1_last_reg),
      .s_data(d1_data_reg),
      .s_last_bytes(d1_bytes_reg),
      .frame_type(h_type),
      .rec_count(walk_count),
      .rec_bad(walk_bad)
  );

  // Capture the last beat
  reg              e1_valid_reg;
  reg              e1_fcs_reg;
  reg [BEAT_W-1:0] e1_beat_reg;
  reg [BEAT_W-1:0] e1_beat_m1_reg;
  reg [       6:0] e1_bytes_reg;

  always @(posedge clk) begin
    if (rst) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= in_last;
    end
    e1_fcs_reg     <= s_axis_rx_tuser;
    e1_beat_reg    <= beat_idx_reg;
    e1_beat_m1_reg <= beat_idx_reg - 1'b1;
    e1_bytes_reg   <= last_bytes;
  end

  // Compute lengths and take the descriptor fields
  reg              e2_valid_reg;
  reg              e2_fcs_reg;
  reg              e2_long_reg;
  reg              e2_short_reg;
  reg [      12:0] e2_len_reg;
  reg [      12:0] e2_body_reg;
  reg [BEAT_W-1:0] e2_rows_reg;
  reg [       1:0] e2_type_reg;
  reg [       7:0] e2_src_reg;
  reg [      23:0] e2_psn_reg;
  reg [      23:0] e2_ack_psn_reg;
  reg [      63:0] e2_sack_reg;
  reg              e2_throttle_reg;
  reg [       7:0] e2_records_reg;

  always @(posedge clk) begin
    if (rst) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
    e2_fcs_reg <= e1_fcs_reg;
    e2_long_reg <= (e1_beat_reg > MAX_ROWS_B);
    e2_short_reg <= (e1_beat_reg == {BEAT_W{1'b0}}) && (e1_bytes_reg != BEAT_BYTES_B);
    e2_len_reg <= {e1_beat_reg, 6'd0} + {6'd0, e1_bytes_reg};
    e2_body_reg <= {e1_beat_m1_reg, 6'd0} + {6'd0, e1_bytes_reg};
    e2_rows_reg <= e1_beat_reg;
    e2_type_reg <= h_type[1:0];
    e2_src_reg <= h_src;
    e2_psn_reg <= h_psn;
    e2_ack_psn_reg <= h_ack_psn;
    e2_sack_reg <= h_sack;
    e2_throttle_reg <= h_flags[MR_FH_FLAG_THROTTLE];
    e2_records_reg <= h_records;
  end

  // Take the header check flags
  reg              e3_valid_reg;
  reg              e3_fcs_reg;
  reg              e3_length_bad_reg;
  reg [      12:0] e3_len_reg;
  reg [      12:0] e3_body_reg;
  reg [BEAT_W-1:0] e3_rows_reg;
  reg [       1:0] e3_type_reg;
  reg [       7:0] e3_src_reg;
  reg [      23:0] e3_psn_reg;
  reg [      23:0] e3_ack_psn_reg;
  reg [      63:0] e3_sack_reg;
  reg              e3_throttle_reg;
  reg [       7:0] e3_records_reg;
  reg              e3_eth_ok_reg;
  reg              e3_ip_ok_reg;
  reg              e3_udp_port_ok_reg;
  reg              e3_transport_ok_reg;
  reg              e3_src_bad_reg;
  reg              e3_wrong_lane_reg;
  reg              e3_peer_up_reg;
  reg              e3_epoch_ok_reg;
  reg [      16:0] e3_ip_len_p14_reg;
  reg [      16:0] e3_udp_len_p34_reg;

  always @(posedge clk) begin
    if (rst) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
    end
    e3_fcs_reg <= e2_fcs_reg;
    e3_length_bad_reg <= e2_long_reg || e2_short_reg;
    e3_len_reg <= e2_len_reg;
    e3_body_reg <= e2_body_reg;
    e3_rows_reg <= e2_rows_reg;
    e3_type_reg <= e2_type_reg;
    e3_src_reg <= e2_src_reg;
    e3_psn_reg <= e2_psn_reg;
    e3_ack_psn_reg <= e2_ack_psn_reg;
    e3_sack_reg <= e2_sack_reg;
    e3_throttle_reg <= e2_throttle_reg;
    e3_records_reg <= e2_records_reg;
    e3_eth_ok_reg <= h2_eth_ok;
    e3_ip_ok_reg <= h2_ip_ok;
    e3_udp_port_ok_reg <= h2_udp_port_ok;
    e3_transport_ok_reg <= h2_transport_ok;
    e3_src_bad_reg <= h2_src_bad;
    e3_wrong_lane_reg <= h2_wrong_lane;
    e3_peer_up_reg <= h2_peer_up;
    e3_epoch_ok_reg <= h2_epoch_ok;
    e3_ip_len_p14_reg <= h2_ip_len_p14;
    e3_udp_len_p34_reg <= h2_udp_len_p34;
  end

  // Compare lengths and the record walk
  reg e4_valid_reg;
  reg e4_fcs_reg;
  reg e4_length_bad_reg;
  reg e4_eth_ok_reg;
  reg e4_ip_ok_reg;
  reg e4_csum_ok_reg;
  reg e4_udp_ok_reg;
  reg e4_transport_ok_reg;
  reg e4_src_bad_reg;
  reg e4_wrong_lane_reg;
  reg e4_peer_up_reg;
  reg e4_epoch_ok_reg;
  reg e4_records_ok_reg;
  reg [12:0] e4_body_reg;
  reg [BEAT_W-1:0] e4_rows_reg;
  reg [1:0] e4_type_reg;
  reg [7:0] e4_src_reg;
  reg [23:0] e4_psn_reg;
  reg [23:0] e4_ack_psn_reg;
  reg [63:0] e4_sack_reg;
  reg e4_throttle_reg;
  reg [6:0] e4_records_reg;

  wire e3_walk_ok = (e3_rows_reg == {BEAT_W{1'b0}}) ? (e3_records_reg == 8'd0) :
      (!walk_bad && (walk_count == {1'b0, e3_records_reg}));

  always @(posedge clk) begin
    if (rst) begin
      e4_valid_reg <= 1'b0;
    end else begin
      e4_valid_reg <= e3_valid_reg;
    end
    e4_fcs_reg <= e3_fcs_reg;
    e4_length_bad_reg <= e3_length_bad_reg;
    e4_eth_ok_reg <= e3_eth_ok_reg;
    e4_ip_ok_reg <= e3_ip_ok_reg && (e3_ip_len_p14_reg == {4'd0, e3_len_reg});
    e4_csum_ok_reg <= (h3_csum_fold == 17'h0FFFF);
    e4_udp_ok_reg <= e3_udp_port_ok_reg && (e3_udp_len_p34_reg == {4'd0, e3_len_reg});
    e4_transport_ok_reg <= e3_transport_ok_reg;
    e4_src_bad_reg <= e3_src_bad_reg;
    e4_wrong_lane_reg <= e3_wrong_lane_reg;
    e4_peer_up_reg <= e3_peer_up_reg;
    e4_epoch_ok_reg <= e3_epoch_ok_reg;
    e4_records_ok_reg <= e3_walk_ok && (e3_records_reg <= MAX_RECORDS_B);
    e4_body_reg <= e3_body_reg;
    e4_rows_reg <= e3_rows_reg;
    e4_type_reg <= e3_type_reg;
    e4_src_reg <= e3_src_reg;
    e4_psn_reg <= e3_psn_reg;
    e4_ack_psn_reg <= e3_ack_psn_reg;
    e4_sack_reg <= e3_sack_reg;
    e4_throttle_reg <= e3_throttle_reg;
    e4_records_reg <= e3_records_reg[6:0];
  end

  // Pick the first failing check
  reg [31:0] drop_cnt;

  always @* begin
    drop_cnt = 32'd0;
    if (e4_fcs_reg) drop_cnt[MR_CNT_RX_BAD_FCS] = 1'b1;
    else if (e4_length_bad_reg) drop_cnt[MR_CNT_RX_BAD_LENGTH] = 1'b1;
    else if (!e4_eth_ok_reg) drop_cnt[MR_CNT_RX_BAD_ETH] = 1'b1;
    else if (!e4_ip_ok_reg) drop_cnt[MR_CNT_RX_BAD_IP] = 1'b1;
    else if (!e4_csum_ok_reg) drop_cnt[MR_CNT_RX_BAD_IP_CSUM] = 1'b1;
    else if (!e4_udp_ok_reg) drop_cnt[MR_CNT_RX_BAD_UDP] = 1'b1;
    else if (!e4_transport_ok_reg) drop_cnt[MR_CNT_RX_BAD_TRANSPORT] = 1'b1;
    else if (e4_src_bad_reg) drop_cnt[MR_CNT_RX_BAD_SOURCE] = 1'b1;
    else if (e4_wrong_lane_reg) drop_cnt[MR_CNT_RX_WRONG_LANE] = 1'b1;
    else if (!e4_peer_up_reg) drop_cnt[MR_CNT_RX_PEER_DOWN] = 1'b1;
    else if (!e4_epoch_ok_reg) drop_cnt[MR_CNT_RX_BAD_EPOCH] = 1'b1;
    else if (!e4_records_ok_reg) drop_cnt[MR_CNT_RX_BAD_RECORDS] = 1'b1;
  end

  localparam integer CF_W = 2 + 8 + 24 + 24 + 64 + 1 + 7 + 13 + BEAT_W;

  reg              e5_valid_reg;
  reg              e5_commit_reg;
  reg [      31:0] e5_cnt_reg;
  reg [  CF_W-1:0] e5_desc_reg;
  reg [BEAT_W-1:0] e5_rows_reg;

  always @(posedge clk) begin
    if (rst) begin
      e5_valid_reg <= 1'b0;
    end else begin
      e5_valid_reg <= e4_valid_reg;
    end
    e5_commit_reg <= (drop_cnt == 32'd0);
    e5_cnt_reg <= drop_cnt;
    e5_cnt_reg[MR_CNT_RX_FRAMES] <= (drop_cnt == 32'd0);
    e5_desc_reg <= {
      e4_type_reg,
      e4_src_reg,
      e4_psn_reg,
      e4_ack_psn_reg,
      e4_sack_reg,
      e4_throttle_reg,
      e4_records_reg,
      e4_body_reg,
      e4_rows_reg
    };
    e5_rows_reg <= e4_rows_reg;
  end

  wire             e5_commit = e5_valid_reg && e5_commit_reg;
  wire             e5_drop = e5_valid_reg && !e5_commit_reg;

  // Move the buffer pointers
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] commit_ptr_reg;
  wire [PTR_W-1:0] rd_ptr;
  wire [PTR_W-1:0] used_rows = wr_ptr_reg - rd_ptr;
  wire             buf_rd_en;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      commit_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (d4_valid_reg) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      else if (e5_drop) wr_ptr_reg <= commit_ptr_reg;
      if (e5_commit) commit_ptr_reg <= commit_ptr_reg + {{(PTR_W - BEAT_W) {1'b0}}, e5_rows_reg};
    end
  end

  wire [DATA_W-1:0] buf_rd_data;

  mr_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (ROWS),
      .ADDR_W(ROW_W),
      .IN_REG(1)
  ) u_buf (
      .clk(clk),
      .wr_en(d4_valid_reg),
      .wr_addr(wr_ptr_reg[ROW_W-1:0]),
      .wr_data(d4_data_reg),
      .rd_en(buf_rd_en),
      .rd_addr(rd_ptr[ROW_W-1:0]),
      .rd_data(buf_rd_data)
  );

  // Deliver committed frames
  wire [CF_ADDR_W:0] commit_count;
  wire [       31:0] deliver_cnt;
  wire               deliver_idle;

  mr_rx_deliver #(
      .DATA_W(DATA_W),
      .PTR_W(PTR_W),
      .BEAT_W(BEAT_W),
      .CF_ADDR_W(CF_ADDR_W),
      .CF_W(CF_W)
  ) u_deliver (
      .clk(clk),
      .rst(rst),
      .s_commit_valid(e5_commit),
      .s_commit_desc(e5_desc_reg),
      .commit_count(commit_count),
      .buf_rd_en(buf_rd_en),
      .rd_ptr(rd_ptr),
      .buf_rd_data(buf_rd_data),
      .m_cls_valid(m_cls_valid),
      .m_cls_ready(m_cls_ready),
      .m_cls_src(m_cls_src),
      .m_cls_psn(m_cls_psn),
      .cls_rvalid(cls_rvalid),
      .cls_result(cls_result),
      .m_rchk_valid(m_rchk_valid),
      .m_rchk_ready(m_rchk_ready),
      .m_rchk_peer(m_rchk_peer),
      .m_rchk_psn(m_rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .m_ack_valid(m_ack_valid),
      .m_ack_ready(m_ack_ready),
      .m_ack_peer(m_ack_peer),
      .m_ack_psn(m_ack_psn),
      .m_ack_sack(m_ack_sack),
      .m_ack_throttle(m_ack_throttle),
      .m_ack_nak(m_ack_nak),
      .m_ack_nak_psn(m_ack_nak_psn),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_src(m_req_src),
      .m_req_psn(m_req_psn),
      .m_req_records(m_req_records),
      .m_req_bytes(m_req_bytes),
      .m_req_dup(m_req_dup),
      .m_req_body_valid(m_req_body_valid),
      .m_req_body_ready(m_req_body_ready),
      .m_req_body_data(m_req_body_data),
      .m_req_body_last(m_req_body_last),
      .m_resp_valid(m_resp_valid),
      .m_resp_ready(m_resp_ready),
      .m_resp_src(m_resp_src),
      .m_resp_psn(m_resp_psn),
      .m_resp_records(m_resp_records),
      .m_resp_bytes(m_resp_bytes),
      .m_resp_body_valid(m_resp_body_valid),
      .m_resp_body_ready(m_resp_body_ready),
      .m_resp_body_data(m_resp_body_data),
      .m_resp_body_last(m_resp_body_last),
      .cnt_inc(deliver_cnt),
      .idle(deliver_idle)
  );

  // Hold the MAC while the buffer is full
  always @(posedge clk) begin
    if (rst) begin
      tready_reg <= 1'b0;
    end else begin
      tready_reg <= (used_rows <= ROW_LIMIT_B) && (commit_count <= CF_LIMIT_B);
    end
  end

  // Gate with reset so that no beat is taken in the cycle reset rises
  assign s_axis_rx_tready = tready_reg && !rst;

  // Merge counter events
  reg [31:0] cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_reg <= 32'd0;
    end else begin
      cnt_reg <= (e5_valid_reg ? e5_cnt_reg : 32'd0) | deliver_cnt;
    end
  end

  assign cnt_inc = cnt_reg;

  // Compare the buffer level
  reg throttle_reg;

  always @(posedge clk) begin
    if (rst) begin
      throttle_reg <= 1'b0;
    end else begin
      throttle_reg <= ({{(32 - PTR_W - 6) {1'b0}}, used_rows, 6'd0} > {16'd0, cfg_rx_throttle});
    end
  end

  assign throttle = throttle_reg;

  assign rx_idle = (beat_idx_reg == {BEAT_W{1'b0}}) && !d1_valid_reg && !d2_valid_reg &&
      !d3_valid_reg && !d4_valid_reg && !e1_valid_reg && !e2_valid_reg && !e3_valid_reg &&
      !e4_valid_reg && !e5_valid_reg && deliver_idle;

  // Mark source bits above the peer count unused
  wire unused_bits = ^{h_src[7:SRC_W]};

endmodule
