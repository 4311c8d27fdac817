// TX arbiter properties
module mr_tx_arb_sva #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 2,
    parameter logic [23:0] OPEN_PSN = 24'd0,
    parameter integer BEATS_W = 14 - $clog2(DATA_W / 8),
    parameter integer ACK_BOUND = 400
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 ack_req_valid,
    input logic [          7:0] ack_req_peer,
    input logic                 s_resp_valid,
    input logic                 s_resp_ready,
    input logic                 s_req_valid,
    input logic                 s_req_ready,
    input logic                 s_resp_body_valid,
    input logic                 s_resp_body_ready,
    input logic                 s_req_body_valid,
    input logic                 s_req_body_ready,
    input logic [   DATA_W-1:0] m_axis_tx_tdata,
    input logic                 m_axis_tx_tvalid,
    input logic                 m_axis_tx_tready,
    input logic                 m_axis_tx_tlast,
    input logic                 accept,
    input logic                 ack_any,
    input logic                 ack_room,
    input logic                 resp_room,
    input logic [          1:0] sel_type,
    input logic [          7:0] sel_peer,
    input logic [         12:0] sel_bytes,
    input logic [NUM_PEERS-1:0] pending_reg,
    input logic [          2:0] ack_count_reg,
    input logic [          2:0] resp_count_reg,
    input logic                 take_head,
    input logic [          1:0] next_type,
    input logic                 first_beat,
    input logic                 out_valid_reg,
    input logic                 out_ready,
    input logic                 need_body,
    input logic                 body_valid,
    input logic [  BEATS_W-1:0] beat_reg,
    input logic [  BEATS_W-1:0] frame_beats_m1_reg,
    input logic                 m_sent_valid,
    input logic [          7:0] m_sent_peer,
    input logic                 peer_open_valid,
    input logic [          7:0] peer_open_index,
    input logic [          7:0] ack_rd_peer,
    input logic [         23:0] ack_rd_psn,
    input logic [          7:0] h_peer,
    input logic [         23:0] h_ack_psn,
    input logic                 open_hold
);

  localparam logic [1:0] TYPE_REQ = 2'd1;
  localparam logic [1:0] TYPE_RESP = 2'd2;
  localparam logic [1:0] TYPE_ACK = 2'd3;
  localparam int ACK_WAIT = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;

  logic resp_take, req_take, beat;
  assign resp_take = s_resp_valid && s_resp_ready;
  assign req_take = s_req_valid && s_req_ready;
  assign beat = m_axis_tx_tvalid && m_axis_tx_tready;

  // Model chosen frames in order per class and the frame on the wire
  typedef struct {
    logic [7:0] peer;
    int beats;
  } frame_t;
  frame_t chosen[4][$];
  frame_t head;
  logic [1:0] wire_kind;
  logic [1:0] kind;
  int beat_index;
  logic [14:0] next_body[4];
  logic [1:0] body_kind;

  always_comb begin
    kind = (beat_index == 0) ? m_axis_tx_tdata[42*8+:2] : wire_kind;
    head = (chosen[kind].size() > 0) ? chosen[kind][0] : '{8'd0, 0};
    body_kind = m_axis_tx_tdata[0] ? TYPE_RESP : TYPE_REQ;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < 4; k++) chosen[k].delete();
      beat_index <= 0;
      for (int k = 0; k < 4; k++) next_body[k] <= 15'd0;
    end else begin
      if (beat) begin
        beat_index <= m_axis_tx_tlast ? 0 : beat_index + 1;
        wire_kind  <= kind;
        if (m_axis_tx_tlast && chosen[kind].size() > 0) void'(chosen[kind].pop_front());
        if (beat_index > 0) next_body[body_kind] <= m_axis_tx_tdata[15:1] + 1'b1;
      end
      if (accept) chosen[sel_type].push_back('{sel_peer, (int'(sel_bytes) + 63) / 64 + 1});
    end
  end

  // Build order: ACK, then RESP, then REQ, each while its class has room
  a_priority :
  assert property ((resp_take |-> !(ack_any && ack_room)) and
                   (req_take |-> !(ack_any && ack_room) && !(s_resp_valid && resp_room)) and
                   (ack_any && ack_room |-> accept && sel_type == TYPE_ACK))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: header built out of priority order");
  end

  // Class order at every frame boundary
  a_boundary :
  assert property ((take_head && next_type != TYPE_ACK |->
                    pending_reg == '0 && ack_count_reg == '0 && !ack_req_valid) and
                   (take_head && next_type == TYPE_REQ |-> resp_count_reg == '0 && !s_resp_valid))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: frame started while a higher class waited");
  end

  // The stream holds a stalled beat
  a_hold :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(
      {m_axis_tx_tlast, m_axis_tx_tdata}
  ))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: stalled beat changed");
  end

  // Each frame goes out whole: header, then its own body beats in order, tlast at its end
  a_header :
  assert property (beat && beat_index == 0 |-> kind != 2'd0 && chosen[kind].size() > 0 &&
                   m_axis_tx_tdata[45*8+:8] == head.peer)
    checks++;
  else begin
    failures++;
    $error("tx arbiter: header for peer %0d type %0d, expected peer %0d", m_axis_tx_tdata[45*8+:8],
           kind, head.peer);
  end

  a_body :
  assert property (beat && beat_index > 0 |-> kind != TYPE_ACK && body_kind == kind &&
                   m_axis_tx_tdata[15:1] == next_body[body_kind])
    checks++;
  else begin
    failures++;
    $error("tx arbiter: body beat %0d of source %0d inside a frame of type %0d",
           m_axis_tx_tdata[15:1], body_kind, kind);
  end

  a_last :
  assert property (beat |-> m_axis_tx_tlast == (beat_index + 1 == head.beats)) checks++;
  else begin
    failures++;
    $error("tx arbiter: tlast on beat %0d of %0d", beat_index, head.beats);
  end

  // Every ACK request is carried by a later ACK frame to its peer. There is
  // one property a peer, because Verilator takes no local variable across a
  // delay range.
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_ack
    a_ack_covered :
    assert property (ack_req_valid && ack_req_peer == p |->
                     ##[1:ACK_BOUND] (accept && sel_type == TYPE_ACK && sel_peer == p))
      checks++;
    else begin
      failures++;
      $error("tx arbiter: ACK request of peer %0d not carried within %0d cycles", p, ACK_BOUND);
    end
  end

  // The next ACK frame starts within the beats left of the frame in progress
  // plus ACK_WAIT cycles, leaving out MAC stalls and body waits
  logic stalled, ack_start, ack_waiting;
  int beats_left, ack_left;

  assign stalled = (m_axis_tx_tvalid && !m_axis_tx_tready) ||
      (!first_beat && out_ready && need_body && !body_valid) || (out_ready && open_hold);
  assign ack_start = beat && beat_index == 0 && m_axis_tx_tdata[42*8+:2] == TYPE_ACK;
  assign beats_left = int'(out_valid_reg) +
      (first_beat ? 0 : int'(frame_beats_m1_reg) + 1 - int'(beat_reg));

  always_ff @(posedge clk) begin
    if (rst) begin
      ack_waiting <= 1'b0;
      ack_left <= 0;
    end else begin
      int   left;
      logic waiting;
      waiting = ack_waiting && !ack_start;
      left = ack_left - (stalled ? 0 : 1);
      if (ack_req_valid) begin
        if (!waiting || beats_left + ACK_WAIT - (stalled ? 0 : 1) < left)
          left = beats_left + ACK_WAIT - (stalled ? 0 : 1);
        waiting = 1'b1;
      end
      ack_waiting <= waiting;
      ack_left <= left;
    end
  end

  // A sent event comes with the first beat of every REQ frame, and only then
  a_sent :
  assert property ((m_sent_valid == (beat && beat_index == 0 && m_axis_tx_tdata[42*8+:2] == TYPE_REQ))
                   and (m_sent_valid |-> m_sent_peer == m_axis_tx_tdata[45*8+:8]))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: sent event %0d for a beat of type %0d", m_sent_valid,
           m_axis_tx_tdata[42*8+:2]);
  end

  a_sent_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !m_sent_valid) checks++;
  else begin
    failures++;
    $error("tx arbiter: sent event in reset");
  end

  a_ack_wait :
  assert property (ack_waiting && !ack_start && !stalled |-> ack_left > 0) checks++;
  else begin
    failures++;
    $error("tx arbiter: ACK frame later than the frame in progress plus %0d cycles", ACK_WAIT);
  end

  // ACK state after an open: no header binds for a peer in the cycle it
  // opens, and a later header carries OPEN_PSN until a read issued after the
  // open lands, then the newest such read
  logic                 rd_q_valid;
  logic [          7:0] rd_q_peer;
  logic                 rd_q_open;
  logic                 rd_new;
  logic [NUM_PEERS-1:0] state_known;
  logic [         23:0] state_psn   [NUM_PEERS];
  logic                 want_known;
  logic [         23:0] want_psn;

  assign rd_new = rd_q_valid && rd_q_peer < NUM_PEERS && !rd_q_open &&
      !(peer_open_valid && peer_open_index == rd_q_peer);

  always_comb begin
    want_known = 1'b0;
    want_psn   = 24'd0;
    if (h_peer < NUM_PEERS) begin
      if (rd_new && rd_q_peer == h_peer) begin
        want_known = 1'b1;
        want_psn   = ack_rd_psn;
      end else begin
        want_known = state_known[h_peer];
        want_psn   = state_psn[h_peer];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_q_valid  <= 1'b0;
      state_known <= '0;
    end else begin
      rd_q_valid <= 1'b1;
      for (int q = 0; q < NUM_PEERS; q++) begin
        if (peer_open_valid && peer_open_index == q) begin
          state_known[q] <= 1'b1;
          state_psn[q]   <= OPEN_PSN;
        end else if (rd_new && rd_q_peer == q) begin
          state_known[q] <= 1'b1;
          state_psn[q]   <= ack_rd_psn;
        end
      end
    end
    rd_q_peer <= ack_rd_peer;
    rd_q_open <= peer_open_valid && peer_open_index == ack_rd_peer;
  end

  a_open_hold :
  assert property (take_head |-> !(peer_open_valid && peer_open_index == h_peer)) checks++;
  else begin
    failures++;
    $error("tx arbiter: header to peer %0d bound in the cycle it opens", h_peer);
  end

  a_open_state :
  assert property (take_head && want_known |-> h_ack_psn == want_psn) checks++;
  else begin
    failures++;
    $error("tx arbiter: header to peer %0d bound with ACK PSN %06h, want %06h", h_peer, h_ack_psn,
           want_psn);
  end

endmodule

bind mr_tx_arb mr_tx_arb_sva #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS),
    .OPEN_PSN(OPEN_PSN)
) u_tx_arb_sva (
    .*,
    .accept(u_head.accept),
    .ack_any(u_head.ack_any),
    .ack_room(u_head.ack_room),
    .resp_room(u_head.resp_room),
    .sel_type(u_head.sel_type),
    .sel_peer(u_head.sel_peer),
    .sel_bytes(u_head.sel_bytes),
    .pending_reg(u_head.pending_reg),
    .ack_count_reg(u_head.ack_count_reg),
    .resp_count_reg(u_head.resp_count_reg),
    .first_beat(u_beat.first_beat),
    .out_valid_reg(u_beat.out_valid_reg),
    .out_ready(u_beat.out_ready),
    .need_body(u_beat.need_body),
    .body_valid(u_beat.body_valid),
    .beat_reg(u_beat.beat_reg),
    .frame_beats_m1_reg(u_beat.frame_beats_m1_reg),
    .h_ack_psn(u_beat.h_ack_psn),
    .open_hold(u_beat.open_hold)
);
