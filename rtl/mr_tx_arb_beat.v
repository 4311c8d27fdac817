// TX arbiter header patch and beat output
module mr_tx_arb_beat #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter [23:0] OPEN_PSN = 24'd0,
    parameter integer BEAT_LOG2 = $clog2(DATA_W / 8),
    parameter integer BEATS_W = 14 - BEAT_LOG2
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

    // Acknowledgment state of the receive window
    output wire [ 7:0] ack_rd_peer,
    input  wire [23:0] ack_rd_psn,
    input  wire [63:0] ack_rd_sack,
    input  wire        throttle,

    // Header in the lookup stage
    input wire       build_valid,
    input wire [7:0] build_peer,

    // Header of the next frame, taken with its first beat
    input  wire                 next_valid,
    input  wire [          1:0] next_type,
    input  wire [          1:0] h_type,
    input  wire                 h_retx,
    input  wire [          7:0] h_peer,
    input  wire [          7:0] h_epoch,
    input  wire [         23:0] h_psn,
    input  wire [          6:0] h_records,
    input  wire [         15:0] h_ip_length,
    input  wire [         15:0] h_udp_length,
    input  wire [         47:0] h_mac,
    input  wire [         31:0] h_ip,
    input  wire [  BEATS_W-1:0] h_beats_m1,
    input  wire [  BEATS_W-1:0] h_body_beats,
    input  wire [BEAT_LOG2-1:0] h_last_bytes_m1,
    input  wire                 h_single,
    input  wire [         15:0] h_csum,
    output wire                 take_head,
    output wire                 drop_head,

    // Frame bodies
    input  wire              s_resp_body_valid,
    output wire              s_resp_body_ready,
    input  wire [DATA_W-1:0] s_resp_body_data,
    input  wire              s_req_body_valid,
    output wire              s_req_body_ready,
    input  wire [DATA_W-1:0] s_req_body_data,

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

    output wire [NUM_PEERS-1:0] peer_sending,

    output wire out_idle,
    output wire cnt_tx_req,
    output wire cnt_tx_resp,
    output wire cnt_tx_ack,
    output wire cnt_tx_throttle,
    output wire [12:0] cnt_tx_bytes
);
  `include "mr_defs.vh"

  localparam integer WIDE = (DATA_W > 512) ? 1 : 0;
  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;

  // Keep the low bits of the frame type
  localparam [1:0] TYPE_REQ = MR_FT_REQ[1:0];
  localparam [1:0] TYPE_RESP = MR_FT_RESP[1:0];
  localparam [1:0] TYPE_ACK = MR_FT_ACK[1:0];

  // Ethernet header ahead of the IPv4 total length
  localparam [12:0] ETH_HDR_BYTES = 13'd14;

  // Read the receive window for the header in build, or else for the next
  // frame's peer, so that queued headers pick up newer ACK state
  reg  [7:0] refresh_peer_reg;
  reg  [7:0] win_peer_reg;
  wire [7:0] win_rd_peer = build_valid ? build_peer : refresh_peer_reg;

  assign ack_rd_peer = win_rd_peer;

  // Mark a read issued in the cycle its peer opens. The window clears at the
  // end of that cycle, so the read returns the old session's state and is
  // neither kept nor forwarded.
  reg win_fresh_reg;

  always @(posedge clk) begin
    if (rst) begin
      refresh_peer_reg <= 8'd0;
      win_peer_reg <= 8'd0;
      win_fresh_reg <= 1'b0;
    end else begin
      if (next_valid) refresh_peer_reg <= h_peer;
      win_peer_reg  <= win_rd_peer;
      win_fresh_reg <= !(peer_open_valid && (peer_open_index == win_rd_peer));
    end
  end

  // Keep the last window state read for each peer. Reads come in time order
  // and the window only moves forward, so the last read is the newest. An
  // open sets its peer to the state the window opens with, and the read
  // landing in that cycle, issued before it, is dropped.
  reg [MR_PSN_W-1:0] win_psn_reg[0:NUM_PEERS-1];
  reg [MR_SACK_W-1:0] win_sack_reg[0:NUM_PEERS-1];
  wire win_keep = win_fresh_reg && !(peer_open_valid && (peer_open_index == win_peer_reg));
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < NUM_PEERS; e = e + 1) begin
      if (peer_open_valid && (peer_open_index == e[7:0])) begin
        win_psn_reg[e]  <= OPEN_PSN;
        win_sack_reg[e] <= {MR_SACK_W{1'b0}};
      end else if (win_keep && (win_peer_reg == e[7:0])) begin
        win_psn_reg[e]  <= ack_rd_psn;
        win_sack_reg[e] <= ack_rd_sack;
      end
    end
  end

  // Bind the ACK fields as the first beat loads. A frame takes the newest
  // state of its peer, at least as new as any frame sent before it, because
  // a header that waited behind another class would otherwise carry the
  // state of its build cycle.
  wire [PEER_W-1:0] h_peer_index = h_peer[PEER_W-1:0];
  wire win_forward = win_fresh_reg && (win_peer_reg == h_peer);
  wire [MR_PSN_W-1:0] h_ack_psn = win_forward ? ack_rd_psn : win_psn_reg[h_peer_index];
  wire [MR_SACK_W-1:0] h_sack = win_forward ? ack_rd_sack : win_sack_reg[h_peer_index];

  // Assemble the header in wire order
  reg [8*MR_HDR_BYTES-1:0] hdr;
  integer b;
  integer k;

  always @(*) begin
    hdr = {(8 * MR_HDR_BYTES) {1'b0}};
    for (b = 0; b < 6; b = b + 1) begin
      hdr[(MR_FH_ETH_DST+b)*8+:8] = h_mac[(5-b)*8+:8];
      hdr[(MR_FH_ETH_SRC+b)*8+:8] = cfg_mac[(5-b)*8+:8];
    end
    hdr[MR_FH_ETH_TYPE*8+:16] = {MR_ETHERTYPE_IPV4[7:0], MR_ETHERTYPE_IPV4[15:8]};
    hdr[MR_FH_IP*8+:8] = 8'h45;
    hdr[MR_FH_IP_TOTLEN*8+:16] = {h_ip_length[7:0], h_ip_length[15:8]};
    hdr[(MR_FH_IP+6)*8+:8] = 8'h40;
    hdr[(MR_FH_IP+8)*8+:8] = MR_IP_TTL;
    hdr[(MR_FH_IP+9)*8+:8] = MR_IP_PROTO_UDP;
    hdr[MR_FH_IP_CSUM*8+:16] = {h_csum[7:0], h_csum[15:8]};
    for (b = 0; b < 4; b = b + 1) begin
      hdr[(MR_FH_IP_SRC+b)*8+:8] = cfg_ip[(3-b)*8+:8];
      hdr[(MR_FH_IP_DST+b)*8+:8] = h_ip[(3-b)*8+:8];
    end
    hdr[MR_FH_UDP*8+:16] = {cfg_udp_port[7:0], cfg_udp_port[15:8]};
    hdr[(MR_FH_UDP+2)*8+:16] = {cfg_udp_port[7:0], cfg_udp_port[15:8]};
    hdr[MR_FH_UDP_LEN*8+:16] = {h_udp_length[7:0], h_udp_length[15:8]};
    hdr[MR_FH_VER_TYPE*8+:8] = {MR_TRANSPORT_VERSION, 2'b00, h_type};
    hdr[MR_FH_FLAGS*8+MR_FH_FLAG_THROTTLE] = throttle;
    hdr[MR_FH_SRC_NODE*8+:8] = cfg_node_id;
    hdr[MR_FH_DST_NODE*8+:8] = h_peer;
    hdr[MR_FH_EPOCH*8+:8] = h_epoch;
    for (b = 0; b < 3; b = b + 1) begin
      hdr[(MR_FH_PSN+b)*8+:8] = h_psn[(2-b)*8+:8];
      hdr[(MR_FH_ACK_PSN+b)*8+:8] = h_ack_psn[(2-b)*8+:8];
    end
    for (b = 0; b < 8; b = b + 1) begin
      hdr[(MR_FH_SACK+b)*8+:8] = h_sack[(7-b)*8+:8];
    end
    hdr[MR_FH_RECORDS*8+:8] = {{(8 - MR_REC_CNT_W) {1'b0}}, h_records};
  end

  // Hold the shape of the frame on the wire after its first beat
  reg [1:0] frame_type_reg;
  reg [BEATS_W-1:0] frame_beats_m1_reg;
  reg [BEATS_W-1:0] frame_body_beats_reg;
  reg [BEAT_LOG2-1:0] frame_last_bytes_m1_reg;

  // Stream the header and body beats
  reg [BEATS_W-1:0] beat_reg;
  reg [BEATS_W-1:0] body_reg;
  reg out_valid_reg;
  reg [DATA_W-1:0] out_data_reg;
  reg [DATA_W/8-1:0] out_keep_reg;
  reg out_last_reg;
  reg [1:0] out_type_reg;
  reg out_first_reg;
  reg out_retx_reg;
  reg [7:0] out_peer_reg;
  reg [MR_PSN_W-1:0] out_psn_reg;
  reg out_throttle_reg;
  reg [12:0] out_bytes_reg;
  reg [DATA_W-1:0] beat_data;
  reg [DATA_W/8-1:0] last_keep;
  reg [NUM_PEERS-1:0] peer_sending_bits;

  wire first_beat = (beat_reg == {BEATS_W{1'b0}});
  wire out_ready = !out_valid_reg || m_axis_tx_tready;

  // Hold the first beat of a frame for a peer in the cycle the peer opens,
  // because both its kept state and the read in flight are still the old
  // session's. The next cycle binds the open state.
  wire open_hold = first_beat && peer_open_valid && (peer_open_index == h_peer);

  // Drop a REQ frame whose peer is no longer UP before its first beat loads,
  // then discard its body. The drop needs no output slot, so it goes on while
  // the MAC stalls, and the next REQ frame waits until the body is gone.
  reg [BEATS_W-1:0] drop_left_reg;
  wire dropping = (drop_left_reg != {BEATS_W{1'b0}});
  wire req_down = (next_type == TYPE_REQ) && !peer_up[h_peer_index];
  wire req_hold = (next_type == TYPE_REQ) && dropping;
  wire head_valid = !first_beat || (next_valid && !open_hold && !req_down && !req_hold);

  assign drop_head = first_beat && next_valid && req_down && !dropping;

  always @(posedge clk) begin
    if (rst) begin
      drop_left_reg <= {BEATS_W{1'b0}};
    end else if (drop_head) begin
      drop_left_reg <= h_body_beats;
    end else if (dropping && s_req_body_valid) begin
      drop_left_reg <= drop_left_reg - 1'b1;
    end
  end

  wire [1:0] frame_type = first_beat ? next_type : frame_type_reg;
  wire [BEATS_W-1:0] frame_body_beats = first_beat ? h_body_beats : frame_body_beats_reg;
  wire [BEAT_LOG2-1:0] frame_last_bytes_m1 = first_beat ? h_last_bytes_m1 : frame_last_bytes_m1_reg;
  wire last_beat = first_beat ? h_single : (beat_reg == frame_beats_m1_reg);
  wire body_left = (body_reg != frame_body_beats);
  wire need_body = body_left && (WIDE != 0 || !first_beat);
  wire wait_body = need_body || (first_beat && frame_body_beats != {BEATS_W{1'b0}});
  wire from_resp = (frame_type == TYPE_RESP);
  wire from_req = (frame_type == TYPE_REQ);
  wire body_valid = (from_resp && s_resp_body_valid) || (from_req && s_req_body_valid);
  wire [DATA_W-1:0] body_data = from_resp ? s_resp_body_data : s_req_body_data;
  wire load = out_ready && head_valid && (!wait_body || body_valid);
  wire take_body = load && need_body;

  assign take_head = load && first_beat;
  assign s_resp_body_ready = out_ready && head_valid && need_body && from_resp;
  assign s_req_body_ready = (out_ready && head_valid && need_body && from_req) || dropping;

  always @(posedge clk) begin
    if (take_head) begin
      frame_type_reg <= next_type;
      frame_beats_m1_reg <= h_beats_m1;
      frame_body_beats_reg <= h_body_beats;
      frame_last_bytes_m1_reg <= h_last_bytes_m1;
    end
  end

  always @(*) begin
    for (k = 0; k < DATA_W / 8; k = k + 1) begin
      last_keep[k] = (k[BEAT_LOG2-1:0] <= frame_last_bytes_m1);
    end
  end

  generate
    if (WIDE != 0) begin : g_wide
      // Shift the body up by the header and carry its top half
      reg [511:0] carry_reg;
      wire [DATA_W-513:0] body_low = need_body ? body_data[DATA_W-513:0] : {(DATA_W - 512) {1'b0}};

      always @(posedge clk) begin
        if (take_body) carry_reg <= body_data[DATA_W-1:DATA_W-512];
      end

      always @(*) begin
        beat_data = first_beat ? {body_low, hdr} : {body_low, carry_reg};
      end
    end else begin : g_narrow
      always @(*) begin
        beat_data = first_beat ? hdr : body_data;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= {BEATS_W{1'b0}};
      body_reg <= {BEATS_W{1'b0}};
    end else if (load) begin
      if (last_beat) begin
        beat_reg <= {BEATS_W{1'b0}};
        body_reg <= {BEATS_W{1'b0}};
      end else begin
        beat_reg <= beat_reg + 1'b1;
        body_reg <= body_reg + {{(BEATS_W - 1) {1'b0}}, take_body};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
    end else if (m_axis_tx_tready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_reg  <= beat_data;
      out_keep_reg  <= last_beat ? last_keep : {(DATA_W / 8) {1'b1}};
      out_type_reg  <= frame_type;
      out_first_reg <= first_beat;
    end
    if (take_head) begin
      out_retx_reg <= h_retx;
      out_peer_reg <= h_peer;
      out_psn_reg <= h_psn;
      out_throttle_reg <= throttle;
      out_bytes_reg <= h_ip_length[12:0] + ETH_HDR_BYTES;
    end
  end

  // Reset the last flag, because it is an output the MAC sees
  always @(posedge clk) begin
    if (rst) begin
      out_last_reg <= 1'b0;
    end else if (load) begin
      out_last_reg <= last_beat;
    end
  end

  assign m_axis_tx_tdata  = out_data_reg;
  assign m_axis_tx_tkeep  = out_keep_reg;
  assign m_axis_tx_tvalid = out_valid_reg && !rst;
  assign m_axis_tx_tlast  = out_last_reg;

  // Count sent frames and report idle
  reg cnt_req_reg;
  reg cnt_resp_reg;
  reg cnt_ack_reg;
  reg cnt_throttle_reg;
  reg [12:0] cnt_bytes_reg;
  wire sent = out_valid_reg && m_axis_tx_tready && out_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_req_reg <= 1'b0;
      cnt_resp_reg <= 1'b0;
      cnt_ack_reg <= 1'b0;
      cnt_throttle_reg <= 1'b0;
      cnt_bytes_reg <= 13'd0;
    end else begin
      cnt_req_reg <= sent && (out_type_reg == TYPE_REQ);
      cnt_resp_reg <= sent && (out_type_reg == TYPE_RESP);
      cnt_ack_reg <= sent && (out_type_reg == TYPE_ACK);
      cnt_throttle_reg <= sent && out_throttle_reg;
      cnt_bytes_reg <= sent ? out_bytes_reg : 13'd0;
    end
  end

  // Report the first beat of a REQ frame as the MAC takes it. The beat is
  // held in the output register, so the report follows tready directly.
  assign m_sent_valid = out_valid_reg && m_axis_tx_tready && out_first_reg &&
      (out_type_reg == TYPE_REQ) && !rst;
  assign m_sent_peer = out_peer_reg;
  assign m_sent_psn = out_psn_reg;
  assign m_sent_retx = out_retx_reg;

  assign cnt_tx_req = cnt_req_reg;
  assign cnt_tx_resp = cnt_resp_reg;
  assign cnt_tx_ack = cnt_ack_reg;
  assign cnt_tx_throttle = cnt_throttle_reg;
  assign cnt_tx_bytes = cnt_bytes_reg;
  assign out_idle = first_beat && !out_valid_reg && !dropping;

  // Mark the peer of the frame in progress until the MAC takes its last beat
  wire sending = !first_beat || out_valid_reg;
  integer p;

  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      peer_sending_bits[p] = sending && (out_peer_reg == p[7:0]);
    end
  end

  assign peer_sending = peer_sending_bits;

endmodule
