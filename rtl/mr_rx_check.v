// RX header and length checks
module mr_rx_check #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer NUM_PORTS = 1,
    parameter integer LANE = 0,
    parameter integer BEAT_W = 7,
    parameter integer DESC_W = 158
) (
    input wire clk,
    input wire rst,

    input wire [ 7:0] cfg_node_id,
    input wire [47:0] cfg_mac,
    input wire [31:0] cfg_ip,
    input wire [15:0] cfg_udp_port,

    input wire [  NUM_PEERS-1:0] peer_up,
    input wire [8*NUM_PEERS-1:0] peer_epoch,

    // Header beat
    input wire              s_hdr_valid,
    input wire [DATA_W-1:0] s_hdr_data,

    // Last beat
    input wire              s_last_valid,
    input wire              s_last_fcs,
    input wire [BEAT_W-1:0] s_last_beat,
    input wire [       6:0] s_last_bytes,

    // Record walk of the body
    output wire [3:0] frame_type,
    input  wire [8:0] walk_count,
    input  wire       walk_bad,

    // Verdict of each frame
    output wire              verdict_valid,
    output wire              verdict_commit,
    output wire [      31:0] verdict_cnt,
    output wire [DESC_W-1:0] verdict_desc,
    output wire [BEAT_W-1:0] verdict_rows,
    output wire [      12:0] verdict_len,
    output wire [       1:0] verdict_type,
    output wire              verdict_throttle,
    output wire              idle
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer MAX_ROWS = (MR_MAX_FRAME_BYTES - MR_HDR_BYTES) / BEAT_BYTES;
  localparam integer SRC_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;

  localparam [BEAT_W-1:0] MAX_ROWS_B = MAX_ROWS[BEAT_W-1:0];
  localparam [6:0] BEAT_BYTES_B = BEAT_BYTES[6:0];
  localparam [7:0] MAX_RECORDS_B = MR_MAX_RECORDS[7:0];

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
      w[n] = {4'd0, hbyte(s_hdr_data, MR_FH_IP + 2 * n), hbyte(s_hdr_data, MR_FH_IP + 2 * n + 1)};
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
    if (s_hdr_valid) begin
      hdr_reg    <= s_hdr_data;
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
  wire [7:0] h_nak = hbyte(hdr_reg, MR_FH_NAK);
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
  wire nak_frame = (h_nak == MR_NAK_REMOTE_ACCESS) && (h_type == MR_FT_ACK);
  wire nak_ok = (h_nak == MR_NAK_NONE) || nak_frame;

  always @(posedge clk) begin
    h2_eth_ok <= (h_eth_dst == cfg_mac) && (h_eth_type == MR_ETHERTYPE_IPV4);
    h2_ip_ok <= (h_ip_vhl == 8'h45) && (h_ip_proto == MR_IP_PROTO_UDP) && (h_ip_dst == cfg_ip);
    h2_udp_port_ok <= (h_udp_dport == cfg_udp_port);
    h2_transport_ok <= (h_ver_type[7:4] == MR_TRANSPORT_VERSION) && (h_type >= MR_FT_REQ) &&
        (h_type <= MR_FT_ACK) && (h_dst == cfg_node_id) && nak_ok;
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
      e1_valid_reg <= s_last_valid;
    end
    e1_fcs_reg     <= s_last_fcs;
    e1_beat_reg    <= s_last_beat;
    e1_beat_m1_reg <= s_last_beat - 1'b1;
    e1_bytes_reg   <= s_last_bytes;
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
  reg [       7:0] e2_epoch_reg;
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
    e2_epoch_reg <= h_epoch;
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
  reg [       7:0] e3_epoch_reg;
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
    e3_epoch_reg <= e2_epoch_reg;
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
  reg [12:0] e4_len_reg;
  reg [12:0] e4_body_reg;
  reg [BEAT_W-1:0] e4_rows_reg;
  reg [1:0] e4_type_reg;
  reg [7:0] e4_src_reg;
  reg [7:0] e4_epoch_reg;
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
    e4_len_reg <= e3_len_reg;
    e4_body_reg <= e3_body_reg;
    e4_rows_reg <= e3_rows_reg;
    e4_type_reg <= e3_type_reg;
    e4_src_reg <= e3_src_reg;
    e4_epoch_reg <= e3_epoch_reg;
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

  reg              e5_valid_reg;
  reg              e5_commit_reg;
  reg [      31:0] e5_cnt_reg;
  reg [DESC_W-1:0] e5_desc_reg;
  reg [BEAT_W-1:0] e5_rows_reg;
  reg [      12:0] e5_len_reg;
  reg [       1:0] e5_type_reg;
  reg              e5_throttle_reg;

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
      e4_epoch_reg,
      e4_rows_reg
    };
    e5_rows_reg <= e4_rows_reg;
    e5_len_reg <= e4_len_reg;
    e5_type_reg <= e4_type_reg;
    e5_throttle_reg <= e4_throttle_reg;
  end

  assign frame_type = h_type;
  assign verdict_valid = e5_valid_reg;
  assign verdict_commit = e5_commit_reg;
  assign verdict_cnt = e5_cnt_reg;
  assign verdict_desc = e5_desc_reg;
  assign verdict_rows = e5_rows_reg;
  assign verdict_len = e5_len_reg;
  assign verdict_type = e5_type_reg;
  assign verdict_throttle = e5_throttle_reg;
  assign idle = !e1_valid_reg && !e2_valid_reg && !e3_valid_reg && !e4_valid_reg && !e5_valid_reg;

  // Mark source bits above the peer count unused
  wire unused_bits = ^{h_src[7:SRC_W]};

endmodule
