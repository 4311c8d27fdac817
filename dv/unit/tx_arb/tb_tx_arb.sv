// TX arbiter testbench
module tb_tx_arb #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter logic [23:0] OPEN_PSN = 24'hFFFFF0
);

  localparam integer BEAT = DATA_W / 8;
  localparam integer WATCHDOG = 60000;
  localparam int TYPE_REQ = 1;
  localparam int TYPE_RESP = 2;
  localparam int TYPE_ACK = 3;
  localparam int LIMIT_BYTES = 5120;
  // The window shows a completion this many cycles after its ACK request
  localparam int WINDOW_LAG = 2;
  // Cycles from an ACK request to the first ACK beat, past the beats still to
  // send of the frame in progress
  localparam int ACK_WAIT = 4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [            7:0] cfg_node_id;
  logic [           47:0] cfg_mac;
  logic [           31:0] cfg_ip;
  logic [           15:0] cfg_udp_port;
  logic                   peer_open_valid;
  logic [            7:0] peer_open_index;
  logic [8*NUM_PEERS-1:0] peer_epoch;
  logic [            7:0] peer_addr_index;
  logic [           47:0] peer_addr_mac;
  logic [           31:0] peer_addr_ip;
  logic                   ack_req_valid;
  logic [            7:0] ack_req_peer;
  logic [            7:0] ack_rd_peer;
  logic [           23:0] ack_rd_psn;
  logic [           63:0] ack_rd_sack;
  logic                   throttle;
  logic                   s_resp_valid;
  logic                   s_resp_ready;
  logic [            7:0] s_resp_peer;
  logic [           23:0] s_resp_psn;
  logic [            6:0] s_resp_records;
  logic [           12:0] s_resp_bytes;
  logic                   s_resp_body_valid;
  logic                   s_resp_body_ready;
  logic [     DATA_W-1:0] s_resp_body_data;
  logic                   s_resp_body_last;
  logic                   s_req_retx;
  logic                   m_sent_valid;
  logic [            7:0] m_sent_peer;
  logic [           23:0] m_sent_psn;
  logic                   m_sent_retx;
  logic                   s_req_valid;
  logic                   s_req_ready;
  logic [            7:0] s_req_peer;
  logic [           23:0] s_req_psn;
  logic [            6:0] s_req_records;
  logic [           12:0] s_req_bytes;
  logic                   s_req_body_valid;
  logic                   s_req_body_ready;
  logic [     DATA_W-1:0] s_req_body_data;
  logic                   s_req_body_last;
  logic [     DATA_W-1:0] m_axis_tx_tdata;
  logic [       BEAT-1:0] m_axis_tx_tkeep;
  logic                   m_axis_tx_tvalid;
  logic                   m_axis_tx_tready;
  logic                   m_axis_tx_tlast;
  logic                   tx_idle;
  logic                   cnt_tx_req;
  logic                   cnt_tx_resp;
  logic                   cnt_tx_ack;

  mr_tx_arb #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .OPEN_PSN(OPEN_PSN)
  ) dut (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_up({NUM_PEERS{1'b1}}),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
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
      .s_resp_body_last(s_resp_body_last),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_peer(s_req_peer),
      .s_req_psn(s_req_psn),
      .s_req_records(s_req_records),
      .s_req_bytes(s_req_bytes),
      .s_req_body_valid(s_req_body_valid),
      .s_req_body_ready(s_req_body_ready),
      .s_req_body_data(s_req_body_data),
      .s_req_body_last(s_req_body_last),
      .s_req_retx(s_req_retx),
      .m_sent_valid(m_sent_valid),
      .m_sent_peer(m_sent_peer),
      .m_sent_psn(m_sent_psn),
      .m_sent_retx(m_sent_retx),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .peer_busy(),
      .tx_idle(tx_idle),
      .cnt_tx_req(cnt_tx_req),
      .cnt_tx_resp(cnt_tx_resp),
      .cnt_tx_ack(cnt_tx_ack)
  );

  typedef struct {
    int           kind;
    int unsigned  peer;
    int unsigned  psn;
    int unsigned  records;
    int unsigned  bytes;
    byte unsigned body[$];
    longint       accepted;
    int unsigned  seq;
    bit           retx;
  } frame_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic              last;
  } beat_t;

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Traffic settings of the current phase
  int p_ack = 10;
  int p_resp = 20;
  int p_req = 30;
  int p_ready = 100;
  int max_bytes = 1024;
  bit rotate_acks = 0;
  bit saturate = 0;
  bit traffic_on = 0;

  // Peer table and receive window models
  logic [47:0] peer_mac[NUM_PEERS];
  logic [31:0] peer_ip[NUM_PEERS];
  logic [23:0] ack_base[NUM_PEERS];
  int unsigned ack_version[NUM_PEERS];
  logic [63:0] sack_history[NUM_PEERS][$];
  longint ack_req_cycle[NUM_PEERS][$];
  int unsigned covered[NUM_PEERS];
  int unsigned ack_frames[NUM_PEERS];
  bit throttle_history[longint];
  bit resp_offer_history[longint];
  int unsigned update_peer[$];
  longint update_cycle[$];

  // Sessions: the window of an opened peer restarts at OPEN_PSN with an
  // empty SACK. Versions go on counting, and a frame offered after the open
  // must carry a version of the new session.
  logic [23:0] prev_base[NUM_PEERS];
  int unsigned open_version[NUM_PEERS];
  longint open_cycle[NUM_PEERS];
  int unsigned opens = 0;
  int unsigned after_open_frames = 0;

  // Scheduled opens, ACK requests and sink restarts, by cycle
  longint open_at = -1;
  int unsigned open_peer = 0;
  longint ack_at = -1;
  int unsigned ack_at_peer = 0;
  longint sink_on_at = -1;
  bit reopen_traffic = 0;

  // Source and output models
  frame_t resp_accepted[$];
  frame_t req_accepted[$];
  beat_t resp_beats[$];
  beat_t req_beats[$];
  int unsigned next_seq = 0;
  byte unsigned rx_bytes[$];
  bit in_frame = 0;
  longint first_beat_cycle = 0;
  longint offer_cycle = 0;
  longint first_offer_cycle = 0;
  bit offer_seen = 0;
  longint last_end_cycle = -1;
  int unsigned frames_out[4];
  int unsigned counted[4];
  int unsigned max_gap_saturated = 0;
  int unsigned sent_events = 0;
  int unsigned sent_retx_events = 0;
  int unsigned coalesced = 0;
  frame_t pending_resp;
  frame_t pending_req;
  int unsigned last_seq_class[4];
  bit any_seq_class[4];

  // ACK wait: outstanding request, cycles left to it, and the frame on the wire
  bit ack_waiting = 0;
  int ack_left = 0;
  int unsigned worst_ack_wait = 0;
  int unsigned ack_wait_used = 0;
  int unsigned wire_beats = 0;
  int unsigned wire_sent = 0;
  int wire_kind = 0;
  int directed_peer = -1;
  bit directed_resp = 0;
  longint directed_cycle = -1;
  int directed_kind = 0;
  int directed_target = 0;
  int unsigned directed_hits = 0;
  int fixed_bytes = 0;
  int fixed_peer = -1;
  bit directed_order = 1;

  // ACK state sent per peer, and the REQ frames that must carry a newer state
  bit sent_any[NUM_PEERS];
  int unsigned sent_version[NUM_PEERS];
  int fresh_peer = -1;
  int unsigned fresh_version = 0;
  longint fresh_cycle = -1;
  int unsigned fresh_frames = 0;
  int unsigned stale_built = 0;

  function automatic int unsigned random_bytes();
    int unsigned r;
    if (fixed_bytes != 0) return fixed_bytes;
    r = $urandom_range(0, 99);
    if (r < 70) return 16 * $urandom_range(1, (max_bytes < 256 ? max_bytes : 256) / 16);
    if (r < 95 || max_bytes < 1024) return 16 * $urandom_range(1, max_bytes / 16);
    return 16 * $urandom_range(1, LIMIT_BYTES / 16);
  endfunction

  function automatic frame_t random_frame(int kind);
    frame_t f;
    f.kind = kind;
    f.peer = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(0, NUM_PEERS - 1);
    if (fixed_peer >= 0) f.peer = fixed_peer;
    f.psn = $urandom_range(0, 24'hFFFFFF);
    f.records = $urandom_range(1, 64);
    f.retx = (kind == TYPE_REQ) && ($urandom_range(0, 3) == 0);
    f.bytes = random_bytes();
    for (int i = 0; i < f.bytes; i++) f.body.push_back(8'($urandom));
    return f;
  endfunction

  task automatic push_beats(ref beat_t q[$], input frame_t f);
    int nbeats;
    nbeats = (f.bytes + BEAT - 1) / BEAT;
    for (int b = 0; b < nbeats; b++) begin
      beat_t bt;
      for (int j = 0; j < BEAT; j++) begin
        int idx;
        idx = b * BEAT + j;
        bt.data[j*8+:8] = (idx < f.bytes) ? f.body[idx] : 8'($urandom);
      end
      bt.last = (b == nbeats - 1);
      q.push_back(bt);
    end
  endtask

  task automatic reset_models();
    resp_accepted.delete();
    req_accepted.delete();
    resp_beats.delete();
    req_beats.delete();
    rx_bytes.delete();
    update_peer.delete();
    update_cycle.delete();
    in_frame = 0;
    offer_seen = 0;
    ack_waiting = 0;
    wire_beats = 0;
    wire_sent = 0;
    for (int k = 0; k < 4; k++) any_seq_class[k] = 0;
    last_end_cycle = -1;
    for (int p = 0; p < NUM_PEERS; p++) begin
      ack_version[p] = 0;
      sack_history[p].delete();
      sack_history[p].push_back($urandom);
      ack_req_cycle[p].delete();
      covered[p] = 0;
      ack_frames[p] = 0;
      ack_base[p] = 24'($urandom);
      sent_any[p] = 0;
      prev_base[p] = 24'd0;
      open_version[p] = 0;
      open_cycle[p] = -1;
    end
  endtask

  // Count cycles between edges so every clocked block sees one number
  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
  end

  always @(posedge clk) begin
    throttle_history[cycle]   = throttle;
    resp_offer_history[cycle] = s_resp_valid;
  end

  // Peer table, window reads and ACK requests
  always @(posedge clk) begin
    int unsigned rp;
    while (update_cycle.size() != 0 && update_cycle[0] <= cycle) begin
      int unsigned up;
      up = update_peer.pop_front();
      void'(update_cycle.pop_front());
      ack_version[up]++;
      sack_history[up].push_back({$urandom, $urandom});
    end
    rp = ack_rd_peer;
    peer_addr_mac <= peer_mac[peer_addr_index];
    peer_addr_ip  <= peer_ip[peer_addr_index];
    if (rp < NUM_PEERS) begin
      ack_rd_psn  <= ack_base[rp] + 24'(ack_version[rp]);
      ack_rd_sack <= sack_history[rp][ack_version[rp]];
    end else begin
      ack_rd_psn  <= 'x;
      ack_rd_sack <= 'x;
    end
    // Open the window as the arbiter sees the open, after the read of this cycle
    if (!rst && peer_open_valid) begin
      int unsigned op;
      op = peer_open_index;
      prev_base[op] = ack_base[op];
      ack_version[op]++;
      ack_base[op] = OPEN_PSN - 24'(ack_version[op]);
      sack_history[op].push_back(64'd0);
      open_version[op] = ack_version[op];
      open_cycle[op]   = cycle;
      opens++;
    end
    peer_open_valid <= 1'b0;
    if (!rst && reopen_traffic && cycle % 150 == 0) begin
      open_peer = $urandom_range(0, 3);
      open_at = cycle;
      ack_at_peer = open_peer;
      ack_at = cycle + 20;
    end
    if (!rst && open_at >= 0 && cycle >= open_at) begin
      peer_open_valid <= 1'b1;
      peer_open_index <= 8'(open_peer);
      open_at = -1;
    end
    ack_req_valid <= 1'b0;
    if (!rst && (directed_peer >= 0 || (ack_at >= 0 && cycle >= ack_at) ||
                 (traffic_on && $urandom_range(
            0, 99
        ) < p_ack))) begin
      int unsigned p;
      if (ack_at >= 0 && cycle >= ack_at) begin
        p = ack_at_peer;
        ack_at = -1;
      end else if (directed_peer >= 0) begin
        p = directed_peer;
        directed_peer = -1;
        if (directed_order) directed_cycle = cycle + 1;
      end else if (rotate_acks) p = cycle % NUM_PEERS;
      else
        p = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 3) : $urandom_range(0, NUM_PEERS - 1);
      update_peer.push_back(p);
      update_cycle.push_back(cycle + 1 + WINDOW_LAG);
      ack_req_cycle[p].push_back(cycle + 1);
      ack_req_valid <= 1'b1;
      ack_req_peer  <= 8'(p);
    end
    if (cycle % 97 == 0) throttle <= $urandom_range(0, 1);
  end

  // RESP and REQ sources
  always @(posedge clk) begin
    if (rst) begin
      s_resp_valid <= 1'b0;
      s_req_valid <= 1'b0;
      s_resp_body_valid <= 1'b0;
      s_req_body_valid <= 1'b0;
    end else begin
      if (s_resp_valid && s_resp_ready) begin
        frame_t f;
        f.kind = TYPE_RESP;
        f.peer = s_resp_peer;
        f.psn = s_resp_psn;
        f.records = s_resp_records;
        f.bytes = s_resp_bytes;
        f.body = pending_resp.body;
        f.accepted = cycle;
        f.seq = next_seq++;
        check(f.bytes == pending_resp.bytes, "RESP descriptor changed while offered");
        resp_accepted.push_back(f);
        push_beats(resp_beats, f);
      end
      if (s_req_valid && s_req_ready) begin
        frame_t f;
        f.kind = TYPE_REQ;
        f.peer = s_req_peer;
        f.psn = s_req_psn;
        f.records = s_req_records;
        f.bytes = s_req_bytes;
        f.retx = s_req_retx;
        f.body = pending_req.body;
        f.accepted = cycle;
        f.seq = next_seq++;
        req_accepted.push_back(f);
        push_beats(req_beats, f);
      end

      // Offer descriptors
      if (!(s_resp_valid && !s_resp_ready)) begin
        if (directed_resp || (traffic_on && $urandom_range(0, 99) < p_resp)) begin
          if (directed_resp) begin
            directed_resp  = 0;
            directed_cycle = cycle + 1;
          end
          pending_resp = random_frame(TYPE_RESP);
          s_resp_valid <= 1'b1;
          s_resp_peer <= 8'(pending_resp.peer);
          s_resp_psn <= 24'(pending_resp.psn);
          s_resp_records <= 7'(pending_resp.records);
          s_resp_bytes <= 13'(pending_resp.bytes);
        end else begin
          s_resp_valid <= 1'b0;
        end
      end
      if (!(s_req_valid && !s_req_ready)) begin
        if (traffic_on && $urandom_range(0, 99) < p_req) begin
          pending_req = random_frame(TYPE_REQ);
          s_req_valid <= 1'b1;
          s_req_peer <= 8'(pending_req.peer);
          s_req_psn <= 24'(pending_req.psn);
          s_req_records <= 7'(pending_req.records);
          s_req_bytes <= 13'(pending_req.bytes);
          s_req_retx <= pending_req.retx;
        end else begin
          s_req_valid <= 1'b0;
        end
      end

      // Bodies stream without gaps once their descriptor is taken
      if (s_resp_body_valid && s_resp_body_ready) void'(resp_beats.pop_front());
      if (s_req_body_valid && s_req_body_ready) void'(req_beats.pop_front());
      s_resp_body_valid <= (resp_beats.size() != 0);
      if (resp_beats.size() != 0) begin
        s_resp_body_data <= resp_beats[0].data;
        s_resp_body_last <= resp_beats[0].last;
      end
      s_req_body_valid <= (req_beats.size() != 0);
      if (req_beats.size() != 0) begin
        s_req_body_data <= req_beats[0].data;
        s_req_body_last <= req_beats[0].last;
      end
    end
  end

  // Decode helpers, big-endian
  function automatic int unsigned be(input int offset, input int n);
    int unsigned v = 0;
    for (int i = 0; i < n; i++) v = (v << 8) | rx_bytes[offset+i];
    return v;
  endfunction

  function automatic longint unsigned be64(input int offset, input int n);
    longint unsigned v = 0;
    for (int i = 0; i < n; i++) v = (v << 8) | rx_bytes[offset+i];
    return v;
  endfunction

  // Beats of a frame from the IPv4 total length of its first beat
  function automatic int frame_beats(input logic [DATA_W-1:0] data);
    int total;
    total = {data[16*8+:8], data[17*8+:8]} + 14;
    return (total + BEAT - 1) / BEAT;
  endfunction

  // Check one whole frame against the models
  task automatic check_frame();
    int kind;
    int unsigned peer;
    int unsigned len;
    int unsigned sum;
    int unsigned version;
    frame_t f;

    len = rx_bytes.size();
    check(len >= 64, $sformatf("frame of %0d bytes", len));
    if (len < 64) return;
    kind = rx_bytes[42] & 8'h0F;
    peer = rx_bytes[45];
    frames_out[kind&3]++;
    check((rx_bytes[42] >> 4) == 1, "transport version");
    check(kind >= 1 && kind <= 3, $sformatf("frame type %0d", kind));
    check(peer < NUM_PEERS, $sformatf("destination %0d", peer));
    if (peer >= NUM_PEERS || kind < 1 || kind > 3) return;

    // Ethernet, IPv4 and UDP
    check(be64(0, 6) == peer_mac[peer], "Ethernet destination");
    check(be64(6, 6) == cfg_mac, "Ethernet source");
    check(be(12, 2) == 16'h0800, "EtherType");
    check(rx_bytes[14] == 8'h45 && rx_bytes[15] == 8'h00, "IPv4 version, IHL and DSCP");
    check(be(16, 2) == len - 14, $sformatf("IPv4 total length %0d for %0d bytes", be(16, 2), len));
    check(be(18, 2) == 0 && be(20, 2) == 16'h4000, "IPv4 identification and flags");
    check(rx_bytes[22] == 64 && rx_bytes[23] == 17, "TTL and protocol");
    sum = 0;
    for (int i = 14; i < 34; i += 2) sum += be(i, 2);
    while (sum >> 16) sum = (sum & 16'hFFFF) + (sum >> 16);
    check(sum == 16'hFFFF, $sformatf("IPv4 checksum %04h folds to %04h", be(24, 2), sum));
    check(be(26, 4) == cfg_ip, "source IPv4");
    check(be(30, 4) == peer_ip[peer], "destination IPv4");
    check(be(34, 2) == cfg_udp_port && be(36, 2) == cfg_udp_port, "UDP ports");
    check(be(38, 2) == len - 34, "UDP length");
    check(be(40, 2) == 0, "UDP checksum");

    // Transport header
    check((rx_bytes[43] & 8'hFE) == 0, "reserved flags");
    check(rx_bytes[44] == cfg_node_id, "source node");
    check(rx_bytes[46] == peer_epoch[peer*8+:8], "session epoch");
    check(rx_bytes[47] == 0 && rx_bytes[63] == 0, "NAK code and index");
    if (open_cycle[peer] >= 0 && first_offer_cycle <= open_cycle[peer]) begin
      version = 24'(be(51, 3) - prev_base[peer]);
      check(version < open_version[peer], $sformatf(
            "ACK PSN of peer %0d, offered before its open, ahead of the old session", peer));
    end else begin
      version = 24'(be(51, 3) - ack_base[peer]);
      if (open_cycle[peer] < 0) begin
        check(version <= ack_version[peer], $sformatf(
              "ACK PSN of peer %0d ahead of the window", peer));
      end else begin
        check(version >= open_version[peer] && version <= ack_version[peer], $sformatf(
              "frame to peer %0d offered at %0d, after its open at %0d, carries ACK PSN %06h of the old session",
              peer,
              first_offer_cycle,
              open_cycle[peer],
              be(
                  51, 3
              )
              ));
        if (first_offer_cycle <= open_cycle[peer] + 8) after_open_frames++;
      end
    end
    if (version <= ack_version[peer]) begin
      check(be64(54, 8) == sack_history[peer][version], $sformatf(
            "SACK of peer %0d for ACK version %0d", peer, version));
    end

    if (kind == TYPE_ACK) begin
      check(len == 64, "ACK frame length");
      check(be(48, 3) == 0 && rx_bytes[62] == 0, "ACK PSN and record fields");
      ack_frames[peer]++;
      check(ack_frames[peer] <= ack_req_cycle[peer].size(), $sformatf(
            "more ACK frames than requests for peer %0d", peer));
    end else begin
      if (kind == TYPE_RESP) begin
        check(resp_accepted.size() != 0, "RESP frame with none accepted");
        if (resp_accepted.size() == 0) return;
        f = resp_accepted.pop_front();
      end else begin
        check(req_accepted.size() != 0, "REQ frame with none accepted");
        if (req_accepted.size() == 0) return;
        f = req_accepted.pop_front();
      end
      check(!any_seq_class[kind] || f.seq > last_seq_class[kind],
            "frames of one class out of acceptance order");
      any_seq_class[kind]  = 1;
      last_seq_class[kind] = f.seq;
      check(peer == f.peer, "destination of a data frame");
      check(be(48, 3) == f.psn, "PSN");
      check(rx_bytes[62] == f.records, "record count");
      check(len == 64 + f.bytes, $sformatf("frame length %0d for %0d body bytes", len, f.bytes));
      if (len == 64 + f.bytes) begin
        int bad = 0;
        for (int i = 0; i < f.bytes; i++) if (rx_bytes[64+i] != f.body[i]) bad++;
        check(bad == 0, $sformatf("%0d body bytes differ", bad));
      end
    end

    // Throttle as it was in the cycle before the first beat was offered
    check(throttle_history.exists(first_offer_cycle - 1
          ) && throttle_history[first_offer_cycle-1] == rx_bytes[43][0], "THROTTLE flag");

    // Every frame carries the ACK fields of its peer, never older than those
    // of an earlier frame to that peer
    if (version > covered[peer] && version <= ack_version[peer]) covered[peer] = version;
    if (version <= ack_version[peer]) begin
      check(!sent_any[peer] || version >= sent_version[peer], $sformatf(
            "ACK version %0d to peer %0d after version %0d", version, peer, sent_version[peer]));
      sent_any[peer] = 1;
      sent_version[peer] = version;
    end

    // REQ frames started after the directed ACK request carry the newer state
    if (kind == TYPE_REQ && peer == fresh_peer && first_offer_cycle > fresh_cycle) begin
      check(version >= fresh_version, $sformatf(
            "REQ frame to peer %0d carries ACK version %0d, window at %0d since cycle %0d",
            peer,
            version,
            fresh_version,
            fresh_cycle
            ));
      fresh_frames++;
    end

    // A data frame starts only once every earlier ACK request is covered and
    // no RESP is waiting ahead of a REQ
    if (kind != TYPE_ACK) begin
      for (int p = 0; p < NUM_PEERS; p++) begin
        int unsigned older = 0;
        for (int i = 0; i < ack_req_cycle[p].size(); i++) begin
          if (ack_req_cycle[p][i] < first_offer_cycle) older++;
        end
        check(covered[p] >= older, $sformatf(
              "frame started at %0d passed %0d ACK requests of peer %0d",
              first_offer_cycle,
              older - covered[p],
              p
              ));
      end
    end
    if (kind == TYPE_REQ) begin
      check(resp_accepted.size() == 0 || resp_accepted[0].accepted >= first_offer_cycle - 1,
            "REQ frame started while an accepted RESP waited");
      check(!resp_offer_history[first_offer_cycle-1], "REQ frame started while a RESP was offered");
    end
  endtask

  // Output monitor
  always @(posedge clk) begin
    if (rst) begin
      check(!m_sent_valid, "sent event in reset");
      m_axis_tx_tready <= 1'b0;
    end else begin
      // Sent events: one for the first beat of each REQ frame, with its fields
      begin
        bit req_start;
        req_start = m_axis_tx_tvalid && m_axis_tx_tready && !in_frame &&
            (m_axis_tx_tdata[42*8+:4] == TYPE_REQ);
        check(m_sent_valid == req_start, $sformatf(
              "sent event %0d for a first REQ beat %0d", m_sent_valid, req_start));
        if (m_sent_valid) begin
          sent_events++;
          if (m_sent_retx) sent_retx_events++;
          check(m_sent_peer == m_axis_tx_tdata[45*8+:8], "peer of the sent event");
          check(
              m_sent_psn == {m_axis_tx_tdata[48*8+:8], m_axis_tx_tdata[49*8+:8],
                               m_axis_tx_tdata[50*8+:8]},
              "PSN of the sent event");
          check(req_accepted.size() != 0 && m_sent_retx == req_accepted[0].retx,
                "retransmit flag of the sent event");
        end
      end
      if (m_axis_tx_tvalid) check(!tx_idle, "tx_idle while a beat is offered");
      if (in_frame && !m_axis_tx_tvalid) check(0, "gap inside a frame");
      if (cnt_tx_req) counted[TYPE_REQ]++;
      if (cnt_tx_resp) counted[TYPE_RESP]++;
      if (cnt_tx_ack) counted[TYPE_ACK]++;
      if (m_axis_tx_tvalid && !in_frame && !offer_seen) begin
        offer_seen  = 1;
        offer_cycle = cycle;
      end
      // Check the ACK wait: cycles from a request to the next ACK first beat,
      // leaving out stalls, against the beats left of the frame in progress
      begin
        bit stall;
        bit ack_start;
        int remaining;
        stall = m_axis_tx_tvalid && !m_axis_tx_tready;
        ack_start = m_axis_tx_tvalid && m_axis_tx_tready && !in_frame &&
            (m_axis_tx_tdata[42*8+:4] == TYPE_ACK);
        if (ack_waiting && ack_start) begin
          if (ack_wait_used > worst_ack_wait) worst_ack_wait = ack_wait_used;
          ack_waiting = 0;
        end
        if (ack_waiting && !stall) begin
          check(ack_left > 0, $sformatf(
                "ACK frame later than the bound (%0d cycles waited)", ack_wait_used));
          ack_left--;
          ack_wait_used++;
        end
        if (ack_req_valid) begin
          if (in_frame) remaining = wire_beats - wire_sent;
          else if (m_axis_tx_tvalid) remaining = frame_beats(m_axis_tx_tdata);
          else remaining = 0;
          if (!ack_waiting || remaining + ACK_WAIT - (stall ? 0 : 1) < ack_left) begin
            if (!ack_waiting) ack_wait_used = stall ? 0 : 1;
            ack_left = remaining + ACK_WAIT - (stall ? 0 : 1);
          end
          ack_waiting = 1;
        end
      end
      if (m_axis_tx_tvalid && m_axis_tx_tready) begin
        if (!in_frame) begin
          wire_beats = frame_beats(m_axis_tx_tdata);
          wire_sent  = 0;
          wire_kind  = m_axis_tx_tdata[42*8+:4];
          if (directed_cycle >= 0 && cycle > directed_cycle) begin
            check(wire_kind == directed_kind, $sformatf(
                  "frame of type %0d sent first after the directed request at %0d",
                  wire_kind,
                  directed_cycle
                  ));
            if (directed_kind == TYPE_ACK) begin
              check(m_axis_tx_tdata[45*8+:8] == directed_target, "peer of the directed ACK");
            end
            directed_hits++;
            directed_cycle = -1;
          end
          first_beat_cycle = cycle;
          first_offer_cycle = offer_cycle;
          offer_seen = 0;
          if (saturate && last_end_cycle >= 0) begin
            int unsigned gap;
            gap = cycle - last_end_cycle - 1;
            if (gap > max_gap_saturated) max_gap_saturated = gap;
            check(gap == 0, $sformatf("%0d idle cycles between back-to-back frames", gap));
          end
        end
        in_frame = !m_axis_tx_tlast;
        wire_sent++;
        if (!m_axis_tx_tlast) check(&m_axis_tx_tkeep, "partial tkeep before the last beat");
        for (int j = 0; j < BEAT; j++)
        if (m_axis_tx_tkeep[j]) rx_bytes.push_back(m_axis_tx_tdata[j*8+:8]);
        if (m_axis_tx_tlast) begin
          check_frame();
          rx_bytes.delete();
          last_end_cycle = cycle;
        end
      end
      if (sink_on_at >= 0 && cycle < sink_on_at) m_axis_tx_tready <= 1'b0;
      else m_axis_tx_tready <= ($urandom_range(0, 99) < p_ready);
    end
  end

  // Raise an ACK request or offer a RESP while a REQ frame with at least four
  // beats to go is on the wire, and expect that class next
  task automatic directed_case(input int kind, input int rounds);
    for (int r = 0; r < rounds; r++) begin
      do
      @(posedge clk);
      while (!(in_frame && wire_kind == TYPE_REQ && wire_beats - wire_sent >= 4));
      directed_kind = kind;
      if (kind == TYPE_ACK) begin
        directed_target = $urandom_range(0, NUM_PEERS - 1);
        directed_peer   = directed_target;
      end else begin
        directed_resp = 1;
      end
      do @(posedge clk); while (directed_peer >= 0 || directed_resp || directed_cycle >= 0);
    end
  endtask

  // Build REQ headers to one peer behind a stopped sink, then advance its
  // window with an ACK request and restart the sink. The ACK frame leaves
  // first, and every queued REQ frame behind it must carry the newer state.
  task automatic stale_header_case(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int unsigned peer;
      int unsigned built_version;
      int n;
      peer = $urandom_range(0, NUM_PEERS - 1);
      p_ready = 0;
      fixed_peer = peer;
      fixed_bytes = 256;
      p_req = 100;
      traffic_on = 1;
      n = 0;
      while (req_accepted.size() < 5 && n < 200) begin
        @(posedge clk);
        n++;
      end
      traffic_on = 0;
      repeat (4) @(posedge clk);
      check(req_accepted.size() >= 5, $sformatf(
            "%0d REQ headers taken behind the stopped sink", req_accepted.size()));
      built_version = ack_version[peer];
      stale_built += req_accepted.size();
      directed_order = 0;
      directed_peer  = peer;
      @(posedge clk);
      wait (update_cycle.size() == 0);
      @(posedge clk);
      directed_order = 1;
      check(ack_version[peer] > built_version, "window advanced past the built headers");
      fresh_peer = peer;
      fresh_version = ack_version[peer];
      fresh_cycle = cycle;
      p_ready = 100;
      drain();
      fresh_peer  = -1;
      fixed_peer  = -1;
      fixed_bytes = 0;
    end
  endtask

  // Queue short frames to one peer behind a stopped sink, then open the peer
  // again around the cycle the sink restarts, from two cycles before to three
  // after, with an ACK request to it a few cycles before the open. Frames
  // offered after the open must carry the new session's state.
  task automatic reopen_case(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      int unsigned peer;
      int lead;
      int ack_lead;
      int n;
      peer = $urandom_range(0, NUM_PEERS - 1);
      lead = r % 6 - 2;
      ack_lead = (r / 6) % 6;
      sink_on_at = cycle + 100000;
      fixed_peer = peer;
      fixed_bytes = 16;
      p_ack = 0;
      p_req = 100;
      p_resp = (r % 2 == 0) ? 0 : 100;
      traffic_on = 1;
      n = 0;
      while (req_accepted.size() + resp_accepted.size() < 5 && n < 200) begin
        @(posedge clk);
        n++;
      end
      traffic_on = 0;
      repeat (8) @(posedge clk);
      check(req_accepted.size() + resp_accepted.size() >= 5, $sformatf(
            "%0d headers taken behind the stopped sink", req_accepted.size() + resp_accepted.size()
            ));
      open_peer = peer;
      open_at = cycle + 8;
      sink_on_at = cycle + 8 - lead;
      if (ack_lead != 0) begin
        ack_at_peer = peer;
        ack_at = cycle + 8 - ack_lead;
      end
      p_ready = 100;
      repeat (12) @(posedge clk);
      drain();
      sink_on_at = -1;
    end
    fixed_peer  = -1;
    fixed_bytes = 0;
  endtask

  task automatic run_phase(input string name, input int cycles);
    $display("tx_arb: phase %s, %0d cycles", name, cycles);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
  endtask

  task automatic drain();
    int n;
    n = 0;
    while (!(tx_idle && !s_resp_valid && !s_req_valid && resp_beats.size() == 0 &&
             req_beats.size() == 0 && !ack_req_valid && update_cycle.size() == 0)) begin
      @(posedge clk);
      n++;
      if (n > 20000) $fatal(1, "drain: arbiter never went idle");
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic final_checks(input string name);
    coalesced = 0;
    for (int p = 0; p < NUM_PEERS; p++) begin
      check(covered[p] == ack_version[p], $sformatf(
            "%s: peer %0d has %0d ACK requests, frames carried %0d",
            name,
            p,
            ack_version[p],
            covered[p]
            ));
      if (ack_version[p] > ack_frames[p]) coalesced += ack_version[p] - ack_frames[p];
    end
    check(resp_accepted.size() == 0 && req_accepted.size() == 0, $sformatf(
          "%s: accepted frames never sent", name));
    check(sent_events == frames_out[TYPE_REQ], $sformatf(
          "%s: %0d sent events for %0d REQ frames", name, sent_events, frames_out[TYPE_REQ]));
    check(
        counted[TYPE_REQ] == frames_out[TYPE_REQ] && counted[TYPE_RESP] == frames_out[TYPE_RESP] &&
          counted[TYPE_ACK] == frames_out[TYPE_ACK],
        $sformatf("%s: frame counters", name));
    $display(
        "tx_arb: %s done, frames REQ %0d (%0d sent again) RESP %0d ACK %0d, ACK requests coalesced %0d",
        name, frames_out[TYPE_REQ], sent_retx_events, frames_out[TYPE_RESP], frames_out[TYPE_ACK],
        coalesced);
  endtask

  initial begin
    cfg_node_id = 8'($urandom);
    cfg_mac = {$urandom, $urandom};
    cfg_ip = $urandom;
    cfg_udp_port = 16'($urandom);
    for (int p = 0; p < NUM_PEERS; p++) begin
      peer_mac[p] = {$urandom, $urandom};
      peer_ip[p] = $urandom;
      peer_epoch[p*8+:8] = 8'($urandom);
    end
    throttle = 1'b0;
    peer_open_valid = 1'b0;
    peer_open_index = '0;
    ack_req_peer = '0;
    s_resp_peer = '0;
    s_resp_psn = '0;
    s_resp_records = '0;
    s_resp_bytes = '0;
    s_req_peer = '0;
    s_req_psn = '0;
    s_req_records = '0;
    s_req_bytes = '0;
    s_req_retx = 1'b0;
    s_resp_body_data = '0;
    s_resp_body_last = 1'b0;
    s_req_body_data = '0;
    s_req_body_last = 1'b0;
    reset_models();
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    $display("tx_arb: DATA_W %0d, %0d peers, reset released", DATA_W, NUM_PEERS);

    // Random mix under backpressure
    p_ready = 70;
    run_phase("random mix", 4000);
    drain();
    final_checks("random mix");

    // Light load, so that every class starts frames between the others
    p_ack   = 2;
    p_resp  = 4;
    p_req   = 40;
    p_ready = 90;
    run_phase("light mix", 3000);
    drain();
    final_checks("light mix");

    // Reset in the middle of a frame, then start over
    p_ack = 5;
    p_resp = 30;
    p_req = 60;
    max_bytes = 2048;
    traffic_on = 1;
    wait (m_axis_tx_tvalid && !m_axis_tx_tlast);
    @(posedge clk);
    traffic_on = 0;
    rst <= 1'b1;
    $display("tx_arb: reset at cycle %0d with a frame on the wire", cycle);
    repeat (3) @(posedge clk);
    reset_models();
    for (int k = 1; k < 4; k++) begin
      frames_out[k] = 0;
      counted[k] = 0;
    end
    sent_events = 0;
    sent_retx_events = 0;
    rst <= 1'b0;
    @(posedge clk);
    check(!m_axis_tx_tvalid, "tvalid in the first cycle after reset");

    // Heavy backpressure
    p_ready = 25;
    p_ack = 15;
    max_bytes = 512;
    run_phase("slow sink", 3000);
    drain();
    final_checks("slow sink");

    // Back-to-back ACK frames to every peer
    p_ready = 100;
    p_resp = 0;
    p_req = 0;
    p_ack = 100;
    rotate_acks = 1;
    saturate = 1;
    last_end_cycle = -1;
    run_phase("ACK flood", 1000);
    saturate = 0;
    drain();
    final_checks("ACK flood");

    // Back-to-back short data frames
    rotate_acks = 0;
    p_ack = 0;
    p_resp = 100;
    p_req = 100;
    max_bytes = 16;
    last_end_cycle = -1;
    saturate = 1;
    run_phase("short frames", 800);
    saturate = 0;
    drain();
    final_checks("short frames");
    $display("tx_arb: longest idle between saturated frames %0d cycles", max_gap_saturated);

    // ACK requests and RESP offers behind back-to-back REQ frames
    p_ack = 0;
    p_resp = 0;
    p_req = 100;
    fixed_bytes = 1024;
    traffic_on = 1;
    directed_case(TYPE_ACK, 40);
    directed_case(TYPE_RESP, 20);
    traffic_on  = 0;
    fixed_bytes = 0;
    drain();
    final_checks("directed");
    check(directed_hits == 60, $sformatf("%0d of 60 directed cases seen", directed_hits));
    $display("tx_arb: directed cases seen %0d, longest ACK wait %0d cycles", directed_hits,
             worst_ack_wait);

    // Queued REQ headers, then a newer window state
    $display("tx_arb: phase stale headers");
    p_ack  = 0;
    p_resp = 0;
    stale_header_case(8);
    final_checks("stale headers");
    check(fresh_frames >= 8 * 4, $sformatf(
          "%0d REQ frames sent after the window advanced, of %0d headers built before it",
          fresh_frames,
          stale_built
          ));
    $display(
        "tx_arb: stale headers: %0d REQ frames built before the window advanced, %0d sent after it",
        stale_built, fresh_frames);

    // Reopened peers
    $display("tx_arb: phase reopen");
    reopen_case(36);
    final_checks("reopen");

    // Peers opened again under random traffic
    p_ack = 10;
    p_resp = 20;
    p_req = 30;
    p_ready = 70;
    max_bytes = 256;
    reopen_traffic = 1;
    run_phase("reopen traffic", 3000);
    reopen_traffic = 0;
    drain();
    final_checks("reopen traffic");
    check(after_open_frames >= 36, $sformatf(
          "%0d frames offered in the eight cycles after an open", after_open_frames));
    $display("tx_arb: reopen: %0d opens, %0d frames offered in the eight cycles after one", opens,
             after_open_frames);

    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
