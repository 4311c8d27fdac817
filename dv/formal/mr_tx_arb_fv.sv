// TX arbiter proof harness
module mr_tx_arb_fv #(
    // Set to bound the ACK latency: the MAC and bodies never stall, bodies fit one beat
    parameter integer LIVE = 0
) (
    input wire        clk,
    input wire        rst,
    input wire        ack_req_valid,
    input wire [ 7:0] ack_req_peer,
    input wire        s_resp_valid,
    input wire [ 7:0] s_resp_peer,
    input wire [12:0] s_resp_bytes,
    input wire        s_resp_body_valid,
    input wire        s_req_valid,
    input wire [ 7:0] s_req_peer,
    input wire [12:0] s_req_bytes,
    input wire        s_req_body_valid,
    input wire        m_axis_tx_tready,
    input wire        peer_open_valid,
    input wire [ 7:0] peer_open_index,
    input wire [ 1:0] peer_up,
    input wire        pick
);

  localparam integer DATA_W = 512;
  localparam integer ACK_BOUND = 16;
  localparam [8:0] ACK_WAIT = 9'd4;
  localparam [23:0] OPEN_PSN = 24'h000001;
  localparam [1:0] TYPE_REQ = 2'd1;
  localparam [1:0] TYPE_RESP = 2'd2;
  localparam [1:0] TYPE_ACK = 2'd3;

  // Tie the header fields that no property reads to constants, which keeps
  // the header queues out of the solver's way. Every window read returns an
  // ACK PSN of 0, and an open sets 1.
  wire [15:0] peer_epoch = 16'h0201;
  wire [47:0] peer_addr_mac = 48'h02_00_00_00_00_01;
  wire [31:0] peer_addr_ip = 32'h0a00_0001;
  wire [23:0] ack_rd_psn = 24'd0;
  wire [63:0] ack_rd_sack = 64'd0;
  wire throttle = 1'b0;
  wire [23:0] s_resp_psn = 24'd0;
  wire [6:0] s_resp_records = 7'd1;
  wire [23:0] s_req_psn = 24'd0;
  wire [6:0] s_req_records = 7'd1;

  // Number the REQ body beats that are not dropped, and mark the dropped ones
  reg [14:0] req_beats, resp_beats;
  wire              req_dropping = dut.u_beat.dropping;
  wire [DATA_W-1:0] s_resp_body_data = {{(DATA_W - 16) {1'b0}}, resp_beats, 1'b1};
  wire [DATA_W-1:0] s_req_body_data = {{(DATA_W - 17) {1'b0}}, req_dropping, req_beats, 1'b0};

  wire [       7:0] peer_addr_index;
  wire [       7:0] ack_rd_peer;
  wire              s_resp_ready;
  wire              s_resp_body_ready;
  wire              s_req_ready;
  wire              s_req_body_ready;
  wire [DATA_W-1:0] m_axis_tx_tdata;
  wire [      63:0] m_axis_tx_tkeep;
  wire              m_axis_tx_tvalid;
  wire              m_axis_tx_tlast;
  wire              tx_idle;
  wire              cnt_tx_req;
  wire              cnt_tx_resp;
  wire              cnt_tx_ack;
  wire              m_sent_valid;
  wire [       7:0] m_sent_peer;
  wire [       1:0] peer_busy;

  mr_tx_arb #(
      .DATA_W(DATA_W),
      .NUM_PEERS(2),
      .OPEN_PSN(OPEN_PSN)
  ) dut (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_up(peer_up),
      .cfg_node_id(8'd7),
      .cfg_mac(48'h02_00_00_00_00_07),
      .cfg_ip(32'h0a00_0007),
      .cfg_udp_port(16'd4791),
      .peer_epoch(peer_epoch),
      .peer_addr_index(peer_addr_index),
      .peer_addr_mac(peer_addr_mac),
      .peer_addr_ip(peer_addr_ip),
      .ack_req_valid(ack_req_valid),
      .ack_req_peer(ack_req_peer),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .ack_rd_sack(ack_rd_sack),
      .throttle(throttle),
      .s_resp_valid(s_resp_valid),
      .s_resp_ready(s_resp_ready),
      .s_resp_peer(s_resp_peer),
      .s_resp_psn(s_resp_psn),
      .s_resp_records(s_resp_records),
      .s_resp_bytes(s_resp_bytes),
      .s_resp_body_valid(s_resp_body_valid),
      .s_resp_body_ready(s_resp_body_ready),
      .s_resp_body_data(s_resp_body_data),
      .s_resp_body_last(1'b0),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_peer(s_req_peer),
      .s_req_psn(s_req_psn),
      .s_req_records(s_req_records),
      .s_req_bytes(s_req_bytes),
      .s_req_body_valid(s_req_body_valid),
      .s_req_body_ready(s_req_body_ready),
      .s_req_body_data(s_req_body_data),
      .s_req_body_last(1'b0),
      .s_req_retx(1'b0),
      .m_sent_valid(m_sent_valid),
      .m_sent_peer(m_sent_peer),
      .m_sent_psn(),
      .m_sent_retx(),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .peer_busy(peer_busy),
      .tx_idle(tx_idle),
      .cnt_tx_req(cnt_tx_req),
      .cnt_tx_resp(cnt_tx_resp),
      .cnt_tx_ack(cnt_tx_ack)
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Keep peers and frame sizes legal
  always @(*) begin
    if (!init && !rst) begin
      assume (ack_req_peer < 8'd2 && s_resp_peer < 8'd2 && s_req_peer < 8'd2);
      assume (peer_open_index < 8'd2);
      assume (s_resp_bytes <= 13'd5120 && s_req_bytes <= 13'd5120);
      if (LIVE != 0) begin
        assume (m_axis_tx_tready && s_resp_body_valid && s_req_body_valid);
        assume (s_resp_bytes <= 13'd64 && s_req_bytes <= 13'd64);
      end
    end
  end

  // Hold each offer, with its fields, until it is taken
  reg        resp_held;
  reg        req_held;
  reg [20:0] resp_fields;
  reg [20:0] req_fields;

  always @(posedge clk) begin
    resp_held   <= !rst && s_resp_valid && !s_resp_ready;
    req_held    <= !rst && s_req_valid && !s_req_ready;
    resp_fields <= {s_resp_peer, s_resp_bytes};
    req_fields  <= {s_req_peer, s_req_bytes};
  end

  always @(*) begin
    if (!init && !rst) begin
      if (resp_held) assume (s_resp_valid && {s_resp_peer, s_resp_bytes} == resp_fields);
      if (req_held) assume (s_req_valid && {s_req_peer, s_req_bytes} == req_fields);
    end
  end

  // Number body beats per source
  wire resp_body_take = s_resp_body_valid && s_resp_body_ready;
  wire req_body_take = s_req_body_valid && s_req_body_ready;

  always @(posedge clk) begin
    if (rst) begin
      req_beats  <= 15'd0;
      resp_beats <= 15'd0;
    end else begin
      req_beats  <= req_beats + (req_body_take && !req_dropping);
      resp_beats <= resp_beats + resp_body_take;
    end
  end

  // Follow each header from its choice through the build stages
  wire        resp_take = s_resp_valid && s_resp_ready;
  wire        req_take = s_req_valid && s_req_ready;
  wire        accept = dut.u_head.accept;
  wire [13:0] sel_last_byte = {1'b0, dut.u_head.sel_bytes} + 14'd63;
  reg         b1_valid;
  reg         b2_valid;
  reg  [ 1:0] b1_type;
  reg  [ 1:0] b2_type;
  reg  [ 7:0] b1_peer;
  reg  [ 7:0] b2_peer;
  reg  [ 7:0] b1_beats_m1;
  reg  [ 7:0] b2_beats_m1;
  reg         b1_single;
  reg         b2_single;

  always @(posedge clk) begin
    if (rst) begin
      b1_valid <= 1'b0;
      b2_valid <= 1'b0;
    end else begin
      b1_valid <= accept;
      b2_valid <= b1_valid;
    end
    b1_type <= dut.u_head.sel_type;
    b1_peer <= dut.u_head.sel_peer;
    b1_beats_m1 <= sel_last_byte[13:6];
    b1_single <= (dut.u_head.sel_bytes == 13'd0);
    b2_type <= b1_type;
    b2_peer <= b1_peer;
    b2_beats_m1 <= b1_beats_m1;
    b2_single <= b1_single;
  end

  // Follow the frame taken at the head onto the wire
  wire beat = m_axis_tx_tvalid && m_axis_tx_tready;
  wire [7:0] beat_peer = m_axis_tx_tdata[45*8+:8];
  wire [1:0] beat_type = m_axis_tx_tdata[42*8+:2];
  wire [14:0] beat_body = m_axis_tx_tdata[15:1];
  wire beat_dropped = m_axis_tx_tdata[16];
  wire body_source_resp = m_axis_tx_tdata[0];
  reg mac_in_frame;
  reg [7:0] wire_beat;
  reg [1:0] frame_type;
  reg [7:0] frame_peer;
  reg [7:0] frame_beats_m1;
  reg [14:0] next_req_body;
  reg [14:0] next_resp_body;

  always @(posedge clk) begin
    if (dut.take_head) begin
      frame_type <= dut.next_type;
      frame_peer <= dut.h_peer;
      frame_beats_m1 <= dut.h_beats_m1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mac_in_frame <= 1'b0;
      wire_beat <= 8'd0;
      next_req_body <= 15'd0;
      next_resp_body <= 15'd0;
    end else if (beat) begin
      mac_in_frame <= !m_axis_tx_tlast;
      wire_beat <= m_axis_tx_tlast ? 8'd0 : wire_beat + 1'b1;
      if (mac_in_frame && body_source_resp) next_resp_body <= beat_body + 1'b1;
      if (mac_in_frame && !body_source_resp) next_req_body <= beat_body + 1'b1;
    end
  end

  // Follow one ACK request until an ACK frame to its peer is chosen after it
  reg       ack_marked;
  reg       ack_covered;
  reg [7:0] ack_peer;
  reg [7:0] ack_wait;

  always @(posedge clk) begin
    if (rst) begin
      ack_marked  <= 1'b0;
      ack_covered <= 1'b0;
      ack_wait    <= 8'd0;
    end else if (!ack_marked) begin
      if (ack_req_valid && pick) begin
        ack_marked <= 1'b1;
        ack_peer   <= ack_req_peer;
      end
    end else if (!ack_covered) begin
      if (accept && dut.u_head.sel_type == TYPE_ACK && dut.u_head.sel_peer == ack_peer)
        ack_covered <= 1'b1;
      else ack_wait <= ack_wait + 1'b1;
    end
  end

  // Count the cycles from each ACK request to the next ACK first beat, leaving
  // out MAC stalls and waits for a body beat of the frame in progress
  wire stalled = (m_axis_tx_tvalid && !m_axis_tx_tready) ||
      (!dut.u_beat.first_beat && dut.u_beat.out_ready && dut.u_beat.need_body && !dut.u_beat.body_valid) ||
      (dut.u_beat.out_ready && dut.u_beat.open_hold);
  wire ack_start = beat && !mac_in_frame && (beat_type == TYPE_ACK);
  wire [8:0] beats_left = {8'd0, dut.u_beat.out_valid_reg} + (dut.u_beat.first_beat ? 9'd0 :
      {1'b0, dut.u_beat.frame_beats_m1_reg} + 9'd1 - {1'b0, dut.u_beat.beat_reg});
  wire [8:0] new_left = beats_left + ACK_WAIT - {8'd0, !stalled};
  reg ack_waiting;
  reg [8:0] ack_left;
  wire [8:0] old_left = ack_left - {8'd0, !stalled};
  wire still_waiting = ack_waiting && !ack_start;

  always @(posedge clk) begin
    if (rst) begin
      ack_waiting <= 1'b0;
      ack_left <= 9'd0;
    end else begin
      ack_waiting <= still_waiting || ack_req_valid;
      if (ack_req_valid && (!still_waiting || new_left < old_left)) ack_left <= new_left;
      else ack_left <= old_left;
    end
  end

  // Remember the output beat
  reg prev_live;
  reg prev_stall;
  reg [32:0] prev_beat;
  // Compare the bits that the other properties read, so that the rest of the
  // header falls out of the proof. Simulation checks every bit.
  wire [32:0] beat_seen = {
    m_axis_tx_tlast, m_axis_tx_tdata[45*8+:8], m_axis_tx_tdata[42*8+:8], m_axis_tx_tdata[15:0]
  };

  always @(posedge clk) begin
    prev_live  <= !rst;
    prev_stall <= m_axis_tx_tvalid && !m_axis_tx_tready;
    prev_beat  <= beat_seen;
  end

  // Follow the ACK state of each peer: a window read issued after the peer
  // last opened has landed (0), or only the open has (OPEN_PSN). A read
  // issued in or before the open cycle lands old state.
  reg        rd_q_valid;
  reg        rd_q_peer;
  reg        rd_q_open;
  reg  [1:0] state_known;
  reg  [1:0] state_open;
  wire       open_peer = peer_open_index[0];
  wire       head_peer = dut.h_peer[0];
  wire       rd_new = rd_q_valid && !rd_q_open && !(peer_open_valid && open_peer == rd_q_peer);

  always @(posedge clk) begin
    if (rst) begin
      rd_q_valid  <= 1'b0;
      state_known <= 2'b00;
    end else begin
      rd_q_valid <= 1'b1;
      if (rd_new) begin
        state_known[rd_q_peer] <= 1'b1;
        state_open[rd_q_peer]  <= 1'b0;
      end
      if (peer_open_valid) begin
        state_known[open_peer] <= 1'b1;
        state_open[open_peer]  <= 1'b1;
      end
    end
    rd_q_peer <= dut.ack_rd_peer[0];
    rd_q_open <= peer_open_valid && (open_peer == dut.ack_rd_peer[0]);
  end

  // Classes of the build stages and the queues
  wire s1_ack = dut.u_head.s1_valid_reg && dut.u_head.s1_type_reg == TYPE_ACK;
  wire s1_resp = dut.u_head.s1_valid_reg && dut.u_head.s1_type_reg == TYPE_RESP;
  wire s1_req = dut.u_head.s1_valid_reg && dut.u_head.s1_type_reg == TYPE_REQ;
  wire s2_ack = dut.u_head.s2_valid_reg && dut.u_head.s2_type_reg == TYPE_ACK;
  wire s2_resp = dut.u_head.s2_valid_reg && dut.u_head.s2_type_reg == TYPE_RESP;
  wire s2_req = dut.u_head.s2_valid_reg && dut.u_head.s2_type_reg == TYPE_REQ;

  // No sent event in reset
  always @(posedge clk) begin
    if (!init && rst) assert (!m_sent_valid);
  end

  always @(posedge clk) begin
    if (!init && !rst) begin
      // Build order: ACK, then RESP, then REQ, each while its class has room
      if (resp_take) assert (!(dut.u_head.ack_any && dut.u_head.ack_room));
      if (req_take)
        assert (!(dut.u_head.ack_any && dut.u_head.ack_room) && !(s_resp_valid && dut.u_head.resp_room));
      if (dut.u_head.ack_any && dut.u_head.ack_room)
        assert (accept && dut.u_head.sel_type == TYPE_ACK);
      assert (!(resp_take && req_take));

      // Class order at every frame boundary
      if (dut.take_head && dut.next_type != TYPE_ACK)
        assert (dut.u_head.pending_reg == 2'b00 && dut.u_head.ack_count_reg == 3'd0 && !ack_req_valid);
      if (dut.take_head && dut.next_type == TYPE_REQ)
        assert (dut.u_head.resp_count_reg == 3'd0 && !s_resp_valid);

      // A chosen header reaches the build stage two cycles later with its class,
      // peer and length
      assert (dut.u_head.s2_valid_reg == b2_valid);
      if (b2_valid) begin
        assert (dut.u_head.s2_type_reg == b2_type && dut.u_head.s2_peer_reg == b2_peer);
        assert (dut.u_head.s2_beats_m1_reg == b2_beats_m1 && dut.u_head.s2_single_reg == b2_single);
      end

      // Each class counts its headers in build and queued, at most four
      assert (dut.u_head.ack_count_reg == dut.u_head.ack_q_count + s1_ack + s2_ack);
      assert (dut.u_head.resp_count_reg == dut.u_head.resp_q_count + s1_resp + s2_resp);
      assert (dut.u_head.req_count_reg == dut.u_head.req_q_count + s1_req + s2_req);
      assert (dut.u_head.ack_count_reg <= 3'd4 && dut.u_head.resp_count_reg <= 3'd4 && dut.u_head.req_count_reg <= 3'd4);

      // A header from the build stage is queued behind older ones of its class,
      // and a class starts from its queue head while the queue holds one
      if (s2_ack && dut.u_head.ack_q_valid) assert (dut.u_head.ack_q_push);
      if (s2_resp && dut.u_head.resp_q_valid) assert (dut.u_head.resp_q_push);
      if (s2_req && dut.u_head.req_q_valid) assert (dut.u_head.req_q_push);
      if (dut.u_head.ack_leave) assert (dut.u_head.ack_q_valid || s2_ack);
      if (dut.u_head.resp_leave) assert (dut.u_head.resp_q_valid || s2_resp);
      if (dut.u_head.req_leave) assert (dut.u_head.req_q_valid || s2_req);

      // The stream holds a stalled beat
      if (prev_live && prev_stall) assert (m_axis_tx_tvalid && beat_seen == prev_beat);

      // The frame taken at the head goes out whole: its header, then body beats
      // of its own source in order, and tlast on its last beat only
      if (beat) begin
        assert (m_axis_tx_tlast == (wire_beat == frame_beats_m1));
        if (!mac_in_frame) begin
          assert (beat_type == frame_type && beat_peer == frame_peer);
        end else begin
          assert (frame_type != TYPE_ACK && body_source_resp == (frame_type == TYPE_RESP));
          assert (beat_body == (body_source_resp ? next_resp_body : next_req_body));
          assert (!beat_dropped);
        end
      end

      // A REQ frame starts only while its peer is UP, and one whose peer is not
      // UP is dropped from the head of its class
      if (dut.take_head && dut.next_type == TYPE_REQ) assert (peer_up[head_peer]);
      if (dut.drop_head)
        assert (dut.next_type == TYPE_REQ && !peer_up[head_peer] && !dut.take_head &&
                dut.u_head.req_leave);
      if (dut.u_head.req_leave && !dut.take_head) assert (dut.drop_head);

      // A sent event comes with the first beat of every REQ frame, and only then
      assert (m_sent_valid == (beat && !mac_in_frame && beat_type == TYPE_REQ));
      if (m_sent_valid) assert (m_sent_peer == beat_peer);

      // The next ACK frame starts within the frame in progress plus ACK_WAIT cycles
      if (ack_waiting && !ack_start && !stalled) assert (ack_left != 9'd0);

      // No header binds for a peer in the cycle it opens. After the open a
      // header carries the open state until a read issued after the open
      // lands, then the read.
      if (dut.take_head) assert (!(peer_open_valid && open_peer == head_peer));
      if (dut.take_head && rd_new && rd_q_peer == head_peer)
        assert (dut.u_beat.h_ack_psn == 24'd0);
        else if (dut.take_head && state_known[head_peer])
          assert (dut.u_beat.h_ack_psn == (state_open[head_peer] ? OPEN_PSN : 24'd0));

      // An ACK request is carried by an ACK frame to its peer in time
      if (LIVE != 0) assert (ack_wait <= ACK_BOUND);
    end
  end

endmodule
