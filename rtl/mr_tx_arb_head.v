// TX arbiter class choice and header build
module mr_tx_arb_head #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer BEAT_LOG2 = $clog2(DATA_W / 8),
    parameter integer BEATS_W = 14 - BEAT_LOG2
) (
    input wire clk,
    input wire rst,

    input wire [31:0] cfg_ip,

    input  wire [8*NUM_PEERS-1:0] peer_epoch,
    output wire [            7:0] peer_addr_index,
    input  wire [           47:0] peer_addr_mac,
    input  wire [           31:0] peer_addr_ip,

    // ACK requests from the responder
    input wire       ack_req_valid,
    input wire [7:0] ack_req_peer,

    // RESP frames
    input  wire        s_resp_valid,
    output wire        s_resp_ready,
    input  wire [ 7:0] s_resp_peer,
    input  wire [23:0] s_resp_psn,
    input  wire [ 6:0] s_resp_records,
    input  wire [12:0] s_resp_bytes,

    // REQ frames
    input  wire        s_req_valid,
    output wire        s_req_ready,
    input  wire [ 7:0] s_req_peer,
    input  wire [23:0] s_req_psn,
    input  wire [ 6:0] s_req_records,
    input  wire [12:0] s_req_bytes,
    input  wire        s_req_retx,

    // Header in the lookup stage
    output wire       build_valid,
    output wire [7:0] build_peer,

    // Header of the next frame, taken with its first beat
    output reg                  next_valid,
    output reg  [          1:0] next_type,
    output wire [          1:0] h_type,
    output wire                 h_retx,
    output wire [          7:0] h_peer,
    output wire [          7:0] h_epoch,
    output wire [         23:0] h_psn,
    output wire [          6:0] h_records,
    output wire [         15:0] h_ip_length,
    output wire [         15:0] h_udp_length,
    output wire [         47:0] h_mac,
    output wire [         31:0] h_ip,
    output wire [  BEATS_W-1:0] h_beats_m1,
    output wire [  BEATS_W-1:0] h_body_beats,
    output wire [BEAT_LOG2-1:0] h_last_bytes_m1,
    output wire                 h_single,
    output wire [         15:0] h_csum,
    input  wire                 take_head,
    input  wire                 drop_head,

    output wire [NUM_PEERS-1:0] peer_queued,
    output wire                 head_idle
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam integer CLASS_DEPTH = 4;
  localparam integer CLASS_ADDR_W = 2;
  localparam integer HEADER_COUNT_W = CLASS_ADDR_W + 2;
  localparam integer HDR_LAST_I = MR_HDR_BYTES - 1;
  localparam integer BEAT_ROUND_I = BEAT_BYTES - 1;
  localparam integer SINGLE_MAX_I = BEAT_BYTES - MR_HDR_BYTES;
  localparam integer IP_EXTRA_I = MR_HDR_BYTES - MR_FH_IP;
  localparam integer UDP_EXTRA_I = MR_HDR_BYTES - MR_FH_UDP;
  localparam [CLASS_ADDR_W:0] CLASS_LIMIT = CLASS_DEPTH[CLASS_ADDR_W:0];
  localparam [CLASS_ADDR_W:0] CLASS_NONE = {(CLASS_ADDR_W + 1) {1'b0}};
  localparam [MR_FRAME_BYTES_W:0] HDR_LAST = HDR_LAST_I[MR_FRAME_BYTES_W:0];
  localparam [MR_FRAME_BYTES_W:0] BEAT_ROUND = BEAT_ROUND_I[MR_FRAME_BYTES_W:0];
  localparam [MR_FRAME_BYTES_W-1:0] SINGLE_MAX = SINGLE_MAX_I[MR_FRAME_BYTES_W-1:0];
  localparam [15:0] IP_EXTRA = IP_EXTRA_I[15:0];
  localparam [15:0] UDP_EXTRA = UDP_EXTRA_I[15:0];

  // Fixed IPv4 words (version and IHL, flags, TTL and protocol) plus the header bytes
  localparam [16:0] CSUM_FIXED = 17'h0C511 + {1'b0, IP_EXTRA};

  // Keep the low bits of the frame type
  localparam [1:0] TYPE_REQ = MR_FT_REQ[1:0];
  localparam [1:0] TYPE_RESP = MR_FT_RESP[1:0];
  localparam [1:0] TYPE_ACK = MR_FT_ACK[1:0];

  // Size one header entry. THROTTLE and the ACK fields are not stored but
  // filled in as the first beat loads, so that they are as current as possible.
  localparam integer ENTRY_W = 2 + 1 + 8 + 8 + MR_PSN_W + MR_REC_CNT_W + 16 + 16 + 48 + 32 +
      BEATS_W + BEATS_W + BEAT_LOG2 + 1 + 16;

  // Count the headers of each class in build or queued
  reg  [      CLASS_ADDR_W:0] ack_count_reg;
  reg  [      CLASS_ADDR_W:0] resp_count_reg;
  reg  [      CLASS_ADDR_W:0] req_count_reg;
  wire                        ack_room = (ack_count_reg < CLASS_LIMIT);
  wire                        resp_room = (resp_count_reg < CLASS_LIMIT);
  wire                        req_room = (req_count_reg < CLASS_LIMIT);

  // Select the next header to build
  reg  [       NUM_PEERS-1:0] pending_reg;
  reg  [       NUM_PEERS-1:0] ack_busy_reg;
  wire                        ack_any;
  wire [          PEER_W-1:0] ack_pick;
  wire [       NUM_PEERS-1:0] ack_pick_onehot;
  wire                        choose_ack = ack_any && ack_room;
  wire                        resp_take = s_resp_valid && s_resp_ready;
  wire                        req_take = s_req_valid && s_req_ready;
  wire                        accept = choose_ack || resp_take || req_take;
  reg  [                 1:0] sel_type;
  reg  [                 7:0] sel_peer;
  reg  [        MR_PSN_W-1:0] sel_psn;
  reg  [    MR_REC_CNT_W-1:0] sel_records;
  reg  [MR_FRAME_BYTES_W-1:0] sel_bytes;
  reg                         sel_retx;

  assign s_resp_ready = resp_room && !choose_ack;
  assign s_req_ready  = req_room && !choose_ack && !(s_resp_valid && resp_room);

  // Leave out peers whose ACK is already in build or queued, so that later
  // requests gather into one ACK built after it leaves
  mr_rr_pick #(
      .N(NUM_PEERS),
      .INDEX_W(PEER_W)
  ) u_ack_pick (
      .clk(clk),
      .rst(rst),
      .req(pending_reg & ~ack_busy_reg),
      .advance(choose_ack),
      .grant_valid(ack_any),
      .grant_index(ack_pick),
      .grant_onehot(ack_pick_onehot)
  );

  always @(*) begin
    if (choose_ack) begin
      sel_type = TYPE_ACK;
      sel_peer = {{(8 - PEER_W) {1'b0}}, ack_pick};
      sel_psn = {MR_PSN_W{1'b0}};
      sel_records = {MR_REC_CNT_W{1'b0}};
      sel_bytes = {MR_FRAME_BYTES_W{1'b0}};
      sel_retx = 1'b0;
    end else if (s_resp_valid && resp_room) begin
      sel_type = TYPE_RESP;
      sel_peer = s_resp_peer;
      sel_psn = s_resp_psn;
      sel_records = s_resp_records;
      sel_bytes = s_resp_bytes;
      sel_retx = 1'b0;
    end else begin
      sel_type = TYPE_REQ;
      sel_peer = s_req_peer;
      sel_psn = s_req_psn;
      sel_records = s_req_records;
      sel_bytes = s_req_bytes;
      sel_retx = s_req_retx;
    end
  end

  // Track pending ACKs. A request in the cycle that its peer's ACK is picked
  // keeps its bit, because that ACK may read the window too early.
  reg [NUM_PEERS-1:0] ack_set;
  reg [NUM_PEERS-1:0] ack_sent;
  wire [NUM_PEERS-1:0] ack_clear = choose_ack ? ack_pick_onehot : {NUM_PEERS{1'b0}};
  wire ack_leave;
  integer p;

  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      ack_set[p]  = ack_req_valid && (ack_req_peer == p[7:0]);
      ack_sent[p] = ack_leave && (h_peer == p[7:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg  <= {NUM_PEERS{1'b0}};
      ack_busy_reg <= {NUM_PEERS{1'b0}};
    end else begin
      pending_reg  <= (pending_reg & ~ack_clear) | ack_set;
      ack_busy_reg <= (ack_busy_reg & ~ack_sent) | ack_clear;
    end
  end

  // Look up the peer table and the receive window
  reg                        s1_valid_reg;
  reg [                 1:0] s1_type_reg;
  reg [                 7:0] s1_peer_reg;
  reg [        MR_PSN_W-1:0] s1_psn_reg;
  reg [    MR_REC_CNT_W-1:0] s1_records_reg;
  reg [MR_FRAME_BYTES_W-1:0] s1_bytes_reg;
  reg                        s1_retx_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_peer_reg  <= 8'd0;
    end else begin
      s1_valid_reg <= accept;
      if (accept) s1_peer_reg <= sel_peer;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      s1_type_reg <= sel_type;
      s1_psn_reg <= sel_psn;
      s1_records_reg <= sel_records;
      s1_bytes_reg <= sel_bytes;
      s1_retx_reg <= sel_retx;
    end
  end

  // Look the peer address up in the cycle of the accept
  assign peer_addr_index = accept ? sel_peer : s1_peer_reg;

  // Read the receive window for the header in this stage
  assign build_valid = s1_valid_reg;
  assign build_peer = s1_peer_reg;

  // Start the checksum with the length and the source address
  reg [16:0] s1_len_sum_reg;
  reg [16:0] src_sum_reg;

  always @(posedge clk) begin
    if (accept) s1_len_sum_reg <= {{(17 - MR_FRAME_BYTES_W) {1'b0}}, sel_bytes} + CSUM_FIXED;
    src_sum_reg <= {1'b0, cfg_ip[31:16]} + {1'b0, cfg_ip[15:0]};
  end

  // Compute lengths and beat counts
  wire [MR_FRAME_BYTES_W:0] s1_bytes_ext = {1'b0, s1_bytes_reg};
  wire [MR_FRAME_BYTES_W:0] s1_last_byte = s1_bytes_ext + HDR_LAST;
  wire [MR_FRAME_BYTES_W:0] s1_body_round = s1_bytes_ext + BEAT_ROUND;
  wire [        PEER_W-1:0] s1_peer_index = s1_peer_reg[PEER_W-1:0];

  reg                       s2_valid_reg;
  reg  [               1:0] s2_type_reg;
  reg  [               7:0] s2_peer_reg;
  reg  [               7:0] s2_epoch_reg;
  reg  [      MR_PSN_W-1:0] s2_psn_reg;
  reg  [  MR_REC_CNT_W-1:0] s2_records_reg;
  reg  [              15:0] s2_ip_length_reg;
  reg  [              15:0] s2_udp_length_reg;
  reg  [              47:0] s2_mac_reg;
  reg  [              31:0] s2_ip_reg;
  reg  [              18:0] s2_csum_total_reg;
  reg  [       BEATS_W-1:0] s2_beats_m1_reg;
  reg  [       BEATS_W-1:0] s2_body_beats_reg;
  reg  [     BEAT_LOG2-1:0] s2_last_bytes_m1_reg;
  reg                       s2_single_reg;
  reg                       s2_retx_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_type_reg <= s1_type_reg;
    s2_retx_reg <= s1_retx_reg;
    s2_peer_reg <= s1_peer_reg;
    s2_epoch_reg <= peer_epoch[s1_peer_index*8+:8];
    s2_psn_reg <= s1_psn_reg;
    s2_records_reg <= s1_records_reg;
    s2_ip_length_reg <= {{(15 - MR_FRAME_BYTES_W) {1'b0}}, s1_bytes_ext} + IP_EXTRA;
    s2_udp_length_reg <= {{(15 - MR_FRAME_BYTES_W) {1'b0}}, s1_bytes_ext} + UDP_EXTRA;
    s2_beats_m1_reg <= s1_last_byte[MR_FRAME_BYTES_W:BEAT_LOG2];
    s2_body_beats_reg <= s1_body_round[MR_FRAME_BYTES_W:BEAT_LOG2];
    s2_last_bytes_m1_reg <= s1_last_byte[BEAT_LOG2-1:0];
    s2_single_reg <= (s1_bytes_reg <= SINGLE_MAX);
    s2_mac_reg <= peer_addr_mac;
    s2_ip_reg <= peer_addr_ip;
    s2_csum_total_reg <= {2'b00, s1_len_sum_reg} + {2'b00, src_sum_reg} +
        {3'b000, peer_addr_ip[31:16]} + {3'b000, peer_addr_ip[15:0]};
  end

  // Fold the carries and invert. The first fold leaves at most 6 below the
  // carry, so the second fold is a select of the incremented sum.
  wire [16:0] fold_sum = {1'b0, s2_csum_total_reg[15:0]} + {14'd0, s2_csum_total_reg[18:16]};
  wire [15:0] fold_inc = s2_csum_total_reg[15:0] + {13'd0, s2_csum_total_reg[18:16]} + 16'd1;
  wire [15:0] csum = ~(fold_sum[16] ? fold_inc : fold_sum[15:0]);

  // Pack the header fields
  wire [ENTRY_W-1:0] fld_in = {
    s2_type_reg,
    s2_retx_reg,
    s2_peer_reg,
    s2_epoch_reg,
    s2_psn_reg,
    s2_records_reg,
    s2_ip_length_reg,
    s2_udp_length_reg,
    s2_mac_reg,
    s2_ip_reg,
    s2_beats_m1_reg,
    s2_body_beats_reg,
    s2_last_bytes_m1_reg,
    s2_single_reg,
    csum
  };

  // Queue the built headers by class. A class whose queue is empty sends from
  // the build stage, and a header whose first beat leaves that way is not queued.
  wire s2_ack = s2_valid_reg && (s2_type_reg == TYPE_ACK);
  wire s2_resp = s2_valid_reg && (s2_type_reg == TYPE_RESP);
  wire s2_req = s2_valid_reg && (s2_type_reg == TYPE_REQ);
  wire ack_q_valid;
  wire resp_q_valid;
  wire req_q_valid;
  wire [ENTRY_W-1:0] ack_q_data;
  wire [ENTRY_W-1:0] resp_q_data;
  wire [ENTRY_W-1:0] req_q_data;
  wire ack_q_s_ready;
  wire resp_q_s_ready;
  wire req_q_s_ready;
  wire [CLASS_ADDR_W:0] ack_q_count;
  wire [CLASS_ADDR_W:0] resp_q_count;
  wire [CLASS_ADDR_W:0] req_q_count;
  wire resp_leave;
  wire req_leave;
  wire ack_direct = ack_leave && !ack_q_valid;
  wire resp_direct = resp_leave && !resp_q_valid;
  wire req_direct = req_leave && !req_q_valid;
  wire ack_q_push = s2_ack && !ack_direct;
  wire resp_q_push = s2_resp && !resp_direct;
  wire req_q_push = s2_req && !req_direct;

  mr_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (CLASS_DEPTH),
      .ADDR_W(CLASS_ADDR_W)
  ) u_ack_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(ack_q_push),
      .s_ready(ack_q_s_ready),
      .s_data(fld_in),
      .m_valid(ack_q_valid),
      .m_ready(ack_leave),
      .m_data(ack_q_data),
      .count(ack_q_count)
  );

  mr_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (CLASS_DEPTH),
      .ADDR_W(CLASS_ADDR_W)
  ) u_resp_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(resp_q_push),
      .s_ready(resp_q_s_ready),
      .s_data(fld_in),
      .m_valid(resp_q_valid),
      .m_ready(resp_leave),
      .m_data(resp_q_data),
      .count(resp_q_count)
  );

  mr_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (CLASS_DEPTH),
      .ADDR_W(CLASS_ADDR_W)
  ) u_req_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(req_q_push),
      .s_ready(req_q_s_ready),
      .s_data(fld_in),
      .m_valid(req_q_valid),
      .m_ready(req_leave),
      .m_data(req_q_data),
      .count(req_q_count)
  );

  // Choose the class of the next frame. A class with a request on its way
  // claims the frame boundary even before its header is built, so that a
  // lower class cannot start a long frame in front of it.
  wire ack_claim = (ack_count_reg != CLASS_NONE) || (pending_reg != {NUM_PEERS{1'b0}}) ||
      ack_req_valid;
  wire resp_claim = (resp_count_reg != CLASS_NONE) || s_resp_valid;
  wire ack_head_valid = ack_q_valid || s2_ack;
  wire resp_head_valid = resp_q_valid || s2_resp;
  wire req_head_valid = req_q_valid || s2_req;
  reg [ENTRY_W-1:0] next_entry;

  always @(*) begin
    if (ack_claim) begin
      next_type  = TYPE_ACK;
      next_valid = ack_head_valid;
      next_entry = ack_q_valid ? ack_q_data : fld_in;
    end else if (resp_claim) begin
      next_type  = TYPE_RESP;
      next_valid = resp_head_valid;
      next_entry = resp_q_valid ? resp_q_data : fld_in;
    end else begin
      next_type  = TYPE_REQ;
      next_valid = req_head_valid;
      next_entry = req_q_valid ? req_q_data : fld_in;
    end
  end

  // Unpack the next frame
  assign {h_type, h_retx, h_peer, h_epoch, h_psn, h_records, h_ip_length, h_udp_length, h_mac,
          h_ip, h_beats_m1, h_body_beats, h_last_bytes_m1, h_single, h_csum} = next_entry;

  assign ack_leave = take_head && (next_type == TYPE_ACK);
  assign resp_leave = take_head && (next_type == TYPE_RESP);
  assign req_leave = (take_head || drop_head) && (next_type == TYPE_REQ);

  // Count headers per class from the build choice to the first beat
  always @(posedge clk) begin
    if (rst) begin
      ack_count_reg  <= CLASS_NONE;
      resp_count_reg <= CLASS_NONE;
      req_count_reg  <= CLASS_NONE;
    end else begin
      ack_count_reg  <= ack_count_reg + {{CLASS_ADDR_W{1'b0}}, choose_ack} -
          {{CLASS_ADDR_W{1'b0}}, ack_leave};
      resp_count_reg <= resp_count_reg + {{CLASS_ADDR_W{1'b0}}, resp_take} -
          {{CLASS_ADDR_W{1'b0}}, resp_leave};
      req_count_reg  <= req_count_reg + {{CLASS_ADDR_W{1'b0}}, req_take} -
          {{CLASS_ADDR_W{1'b0}}, req_leave};
    end
  end

  // Count the headers of each peer from the build choice until they leave,
  // so that the peer is not quiet while TX holds a frame for it
  reg [HEADER_COUNT_W-1:0] header_count_reg[0:NUM_PEERS-1];
  wire [PEER_W-1:0] sel_index = sel_peer[PEER_W-1:0];
  wire [PEER_W-1:0] h_index = h_peer[PEER_W-1:0];
  wire head_leave = take_head || drop_head;
  integer c;

  always @(posedge clk) begin
    for (c = 0; c < NUM_PEERS; c = c + 1) begin
      if (rst) begin
        header_count_reg[c] <= {HEADER_COUNT_W{1'b0}};
      end else begin
        header_count_reg[c] <= header_count_reg[c] +
            {{(HEADER_COUNT_W - 1) {1'b0}}, accept && (sel_index == c[PEER_W-1:0])} -
            {{(HEADER_COUNT_W - 1) {1'b0}}, head_leave && (h_index == c[PEER_W-1:0])};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_PEERS; g = g + 1) begin : g_queued
      assign peer_queued[g] = (header_count_reg[g] != {HEADER_COUNT_W{1'b0}}) || pending_reg[g];
    end
  endgenerate

  // Leave queue status to the assertions
  wire unused_status = &{1'b0, s1_body_round[BEAT_LOG2-1:0], ack_q_s_ready, resp_q_s_ready,
      req_q_s_ready, ack_q_count, resp_q_count, req_q_count};

  assign head_idle = (pending_reg == {NUM_PEERS{1'b0}}) && (ack_count_reg == CLASS_NONE) &&
      (resp_count_reg == CLASS_NONE) && (req_count_reg == CLASS_NONE);

endmodule
