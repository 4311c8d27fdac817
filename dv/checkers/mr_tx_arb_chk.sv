// TX arbiter assertions
module mr_tx_arb_chk #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter logic [23:0] OPEN_PSN = 24'd0,
    parameter integer BEATS_W = 14 - $clog2(DATA_W / 8)
) (
    input logic clk,
    input logic rst,

    input logic                 peer_open_valid,
    input logic [          7:0] peer_open_index,
    input logic [NUM_PEERS-1:0] peer_up,
    input logic [NUM_PEERS-1:0] peer_busy,

    input logic                s_resp_valid,
    input logic                s_resp_ready,
    input logic [         7:0] s_resp_peer,
    input logic [        23:0] s_resp_psn,
    input logic [         6:0] s_resp_records,
    input logic [        12:0] s_resp_bytes,
    input logic                s_resp_body_valid,
    input logic                s_resp_body_ready,
    input logic [  DATA_W-1:0] s_resp_body_data,
    input logic                s_resp_body_last,
    input logic                s_req_valid,
    input logic                s_req_ready,
    input logic [         7:0] s_req_peer,
    input logic [        23:0] s_req_psn,
    input logic [         6:0] s_req_records,
    input logic [        12:0] s_req_bytes,
    input logic                s_req_body_valid,
    input logic                s_req_body_ready,
    input logic [  DATA_W-1:0] s_req_body_data,
    input logic                s_req_body_last,
    input logic                s_req_retx,
    input logic                m_sent_valid,
    input logic [         7:0] m_sent_peer,
    input logic [        23:0] m_sent_psn,
    input logic                m_sent_retx,
    input logic [  DATA_W-1:0] m_axis_tx_tdata,
    input logic [DATA_W/8-1:0] m_axis_tx_tkeep,
    input logic                m_axis_tx_tvalid,
    input logic                m_axis_tx_tready,
    input logic                m_axis_tx_tlast,
    input logic                cnt_tx_req,
    input logic                cnt_tx_resp,
    input logic                cnt_tx_ack,
    input logic [         7:0] ack_rd_peer,
    input logic [        23:0] ack_rd_psn,
    input logic [        63:0] ack_rd_sack,

    input logic               ack_req_valid,
    input logic               take_head,
    input logic               drop_head,
    input logic [        1:0] next_type,
    input logic [        7:0] h_peer,
    input logic [BEATS_W-1:0] h_body_beats,
    input logic               first_beat,
    input logic               out_valid_reg,
    input logic [BEATS_W-1:0] beat_reg,
    input logic [BEATS_W-1:0] frame_beats_m1_reg,
    input logic               out_ready,
    input logic               need_body,
    input logic               body_valid,
    input logic               open_hold
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Stream handshake
  a_tx_hold :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(
      m_axis_tx_tdata
  ) && $stable(
      m_axis_tx_tkeep
  ) && $stable(
      m_axis_tx_tlast
  ))
  else $error("tx: beat changed before tready");

  a_tx_keep_full :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tlast |-> &m_axis_tx_tkeep)
  else $error("tx: partial tkeep before the last beat");

  a_tx_keep_last :
  assert property (m_axis_tx_tvalid && m_axis_tx_tlast |->
                   m_axis_tx_tkeep[0] && ((m_axis_tx_tkeep & (m_axis_tx_tkeep + 1'b1)) == '0))
  else $error("tx: last tkeep not contiguous from byte 0");

  a_tx_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !m_axis_tx_tvalid ##1 !m_axis_tx_tvalid)
  else $error("tx: tvalid high in or just after reset");

  // Source handshakes
  a_resp_hold :
  assert property (s_resp_valid && !s_resp_ready |=> s_resp_valid && $stable(
      s_resp_peer
  ) && $stable(
      s_resp_psn
  ) && $stable(
      s_resp_records
  ) && $stable(
      s_resp_bytes
  ))
  else $error("tx: RESP descriptor dropped before ready");

  a_req_hold :
  assert property (s_req_valid && !s_req_ready |=> s_req_valid && $stable(
      s_req_peer
  ) && $stable(
      s_req_psn
  ) && $stable(
      s_req_records
  ) && $stable(
      s_req_bytes
  ))
  else $error("tx: REQ descriptor dropped before ready");

  a_resp_body_hold :
  assert property (s_resp_body_valid && !s_resp_body_ready |=> s_resp_body_valid && $stable(
      s_resp_body_data
  ) && $stable(
      s_resp_body_last
  ))
  else $error("tx: RESP body beat dropped before ready");

  a_req_body_hold :
  assert property (s_req_body_valid && !s_req_body_ready |=> s_req_body_valid && $stable(
      s_req_body_data
  ) && $stable(
      s_req_body_last
  ))
  else $error("tx: REQ body beat dropped before ready");

  // Body last flag on the last body beat of each frame. The bodies of a
  // class follow the order of its descriptors.
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BODY_DEPTH = 16;
  logic [7:0] resp_body_beats [BODY_DEPTH];
  logic [7:0] req_body_beats  [BODY_DEPTH];
  int         resp_body_wr;
  int         resp_body_rd;
  int         req_body_wr;
  int         req_body_rd;
  logic [7:0] resp_body_taken;
  logic [7:0] req_body_taken;
  logic       resp_body_take;
  logic       req_body_take;
  logic       resp_body_end;
  logic       req_body_end;

  assign resp_body_take = s_resp_body_valid && s_resp_body_ready;
  assign req_body_take  = s_req_body_valid && s_req_body_ready;
  assign resp_body_end  = resp_body_taken + 1'b1 == resp_body_beats[resp_body_rd%BODY_DEPTH];
  assign req_body_end   = req_body_taken + 1'b1 == req_body_beats[req_body_rd%BODY_DEPTH];

  always_ff @(posedge clk) begin
    if (rst) begin
      resp_body_wr <= 0;
      resp_body_rd <= 0;
      req_body_wr <= 0;
      req_body_rd <= 0;
      resp_body_taken <= 8'd0;
      req_body_taken <= 8'd0;
    end else begin
      if (s_resp_valid && s_resp_ready && s_resp_bytes != 13'd0) begin
        resp_body_beats[resp_body_wr%BODY_DEPTH] <= 8'((s_resp_bytes + BEAT_BYTES - 1) / BEAT_BYTES);
        resp_body_wr <= resp_body_wr + 1;
      end
      if (s_req_valid && s_req_ready && s_req_bytes != 13'd0) begin
        req_body_beats[req_body_wr%BODY_DEPTH] <= 8'((s_req_bytes + BEAT_BYTES - 1) / BEAT_BYTES);
        req_body_wr <= req_body_wr + 1;
      end
      if (resp_body_take) begin
        resp_body_taken <= resp_body_end ? 8'd0 : resp_body_taken + 1'b1;
        if (resp_body_end) resp_body_rd <= resp_body_rd + 1;
      end
      if (req_body_take) begin
        req_body_taken <= req_body_end ? 8'd0 : req_body_taken + 1'b1;
        if (req_body_end) req_body_rd <= req_body_rd + 1;
      end
    end
  end

  a_body_last :
  assert property ((resp_body_take |-> resp_body_rd != resp_body_wr &&
                    s_resp_body_last == resp_body_end) and
                   (req_body_take |-> req_body_rd != req_body_wr &&
                    s_req_body_last == req_body_end))
  else $error("tx: body last flag disagrees with the frame length");

  a_body_depth :
  assert property (resp_body_wr - resp_body_rd <= 8 && req_body_wr - req_body_rd <= 8)
  else $error("tx: more frame bodies in the arbiter than its stages hold");

  a_counters :
  assert property ($onehot0({cnt_tx_req, cnt_tx_resp, cnt_tx_ack}))
  else $error("tx: two frame counters in one cycle");

  // ACK wait. Count the cycles from an ACK request to the first beat of the
  // next ACK frame, leaving out MAC stalls and waits for a body beat of the
  // frame in progress. The count is at most the beats of that frame not yet
  // taken by the MAC plus ACK_WAIT.
  localparam int ACK_WAIT = 4;
  logic mac_in_frame;
  logic ack_waiting;
  int   ack_left;
  int   beats_left;
  logic stalled;
  logic ack_start;

  assign stalled = (m_axis_tx_tvalid && !m_axis_tx_tready) ||
      (!first_beat && out_ready && need_body && !body_valid) || (out_ready && open_hold);
  assign ack_start = m_axis_tx_tvalid && m_axis_tx_tready && !mac_in_frame &&
      (m_axis_tx_tdata[42*8+:4] == 4'd3);
  assign beats_left = int'(out_valid_reg) +
      (first_beat ? 0 : int'(frame_beats_m1_reg) + 1 - int'(beat_reg));

  always_ff @(posedge clk) begin
    if (rst) begin
      mac_in_frame <= 1'b0;
      ack_waiting <= 1'b0;
      ack_left <= 0;
    end else begin
      int   left;
      logic waiting;
      if (m_axis_tx_tvalid && m_axis_tx_tready) mac_in_frame <= !m_axis_tx_tlast;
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

  a_ack_wait :
  assert property (ack_waiting && !ack_start && !stalled |-> ack_left > 0)
  else $error("tx: ACK frame later than the frame in progress plus %0d cycles", ACK_WAIT);

  // ACK PSN order per peer. The window read shows each peer's ACK PSN a
  // cycle after ack_rd_peer. It only moves back when the peer is opened
  // again, and that starts a new sequence of sent values. A first beat
  // already offered when its peer opens belongs to the old sequence.
  localparam logic [23:0] PSN_HALF = 24'h80_0000;
  logic [          7:0] rd_peer_q;
  logic                 rd_valid_q;
  logic [NUM_PEERS-1:0] win_seen;
  logic [         23:0] win_psn     [NUM_PEERS];
  logic [NUM_PEERS-1:0] sent_seen;
  logic [         23:0] sent_psn    [NUM_PEERS];
  logic                 tx_first;
  logic [          7:0] tx_peer;
  logic [         23:0] tx_ack_psn;
  logic                 tx_known;
  logic [         23:0] tx_last_psn;
  logic                 tx_old;
  logic                 old_held;

  assign tx_first = m_axis_tx_tvalid && m_axis_tx_tready && !mac_in_frame;
  assign tx_peer = m_axis_tx_tdata[45*8+:8];
  assign tx_ack_psn = {
    m_axis_tx_tdata[51*8+:8], m_axis_tx_tdata[52*8+:8], m_axis_tx_tdata[53*8+:8]
  };
  assign tx_old = old_held || (peer_open_valid && m_axis_tx_tvalid && !mac_in_frame &&
                              peer_open_index == tx_peer);
  assign tx_known = (tx_peer < NUM_PEERS) && sent_seen[tx_peer] && !tx_old;
  assign tx_last_psn = (tx_peer < NUM_PEERS) ? sent_psn[tx_peer] : 24'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_valid_q <= 1'b0;
      win_seen   <= '0;
      sent_seen  <= '0;
      old_held   <= 1'b0;
    end else begin
      old_held   <= tx_old && m_axis_tx_tvalid && !m_axis_tx_tready;
      rd_valid_q <= 1'b1;
      rd_peer_q  <= ack_rd_peer;
      if (rd_valid_q && rd_peer_q < NUM_PEERS) begin
        if (win_seen[rd_peer_q] && ((ack_rd_psn - win_psn[rd_peer_q]) & PSN_HALF) != 0)
          sent_seen[rd_peer_q] <= 1'b0;
        win_seen[rd_peer_q] <= 1'b1;
        win_psn[rd_peer_q]  <= ack_rd_psn;
      end
      if (tx_first && tx_peer < NUM_PEERS && !tx_old) begin
        sent_seen[tx_peer] <= 1'b1;
        sent_psn[tx_peer]  <= tx_ack_psn;
      end
      if (peer_open_valid && peer_open_index < NUM_PEERS) sent_seen[peer_open_index] <= 1'b0;
    end
  end

  a_ack_psn_order :
  assert property (tx_first && tx_known |-> ((tx_ack_psn - tx_last_psn) & PSN_HALF) == 0)
  else
    $error(
        "tx: ACK PSN %0d to peer %0d behind %0d sent before",
        $sampled(
            tx_ack_psn
        ),
        $sampled(
            tx_peer
        ),
        $sampled(
            tx_last_psn
        )
    );

  // Sent events: exactly one for the first beat of each REQ frame, with the
  // peer, PSN and retransmit flag of its descriptor. REQ frames leave in the
  // order their descriptors were taken.
  localparam int SENT_DEPTH = 16;
  logic        req_first;
  logic [32:0] sent_q    [SENT_DEPTH];
  int          sent_wr;
  int          sent_rd;
  logic [32:0] sent_head;

  assign req_first = tx_first && (m_axis_tx_tdata[42*8+:2] == 2'd1);
  assign sent_head = sent_q[sent_rd%SENT_DEPTH];

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_wr <= 0;
      sent_rd <= 0;
    end else begin
      if (s_req_valid && s_req_ready) begin
        sent_q[sent_wr%SENT_DEPTH] <= {s_req_retx, s_req_peer, s_req_psn};
        sent_wr <= sent_wr + 1;
      end
      if (m_sent_valid || drop_head) sent_rd <= sent_rd + 1;
    end
  end

  a_sent_first_beat :
  assert property (m_sent_valid == req_first)
  else $error("tx: sent event %0d without the first beat of a REQ frame", $sampled(m_sent_valid));

  a_sent_fields :
  assert property (m_sent_valid |-> m_sent_peer == tx_peer && m_sent_psn == {
    m_axis_tx_tdata[48*8+:8], m_axis_tx_tdata[49*8+:8], m_axis_tx_tdata[50*8+:8]
  })
  else $error("tx: sent event fields disagree with the frame header");

  a_sent_order :
  assert property (m_sent_valid |-> sent_rd != sent_wr &&
                   {m_sent_retx, m_sent_peer, m_sent_psn} == sent_head)
  else $error("tx: sent event does not match the next REQ descriptor");

  a_sent_depth :
  assert property (sent_wr - sent_rd <= 8)
  else $error("tx: more REQ descriptors in the arbiter than its stages hold");

  // REQ frames of a peer that is not UP. The first beat of a REQ frame loads
  // only while its peer is UP, and a frame is dropped only when its peer is
  // not UP, in the place of the next REQ descriptor. A REQ frame starts only
  // once the bodies of the frames before it, dropped ones included, are gone.
  int req_heads;

  always_ff @(posedge clk) begin
    if (rst) req_heads <= 0;
    else if ((drop_head || (take_head && next_type == 2'd1)) && h_body_beats != '0)
      req_heads <= req_heads + 1;
  end

  a_req_peer_up :
  assert property (take_head && next_type == 2'd1 |-> h_peer < NUM_PEERS && peer_up[h_peer] &&
                   req_body_rd == req_heads && req_body_taken == 8'd0)
  else $error("tx: REQ frame to peer %0d starts while the peer is not UP", $sampled(h_peer));

  a_drop_peer_down :
  assert property (drop_head |-> next_type == 2'd1 && !take_head && h_peer < NUM_PEERS &&
                   !peer_up[h_peer] && sent_rd != sent_wr && sent_head[31:24] == h_peer)
  else $error("tx: REQ frame to peer %0d dropped while the peer is UP", $sampled(h_peer));

  // Busy peers. A peer is busy while a REQ descriptor for it waits in the
  // arbiter and while a frame to it is on the wire.
  logic [NUM_PEERS-1:0] req_waiting;
  logic [          7:0] wire_peer;

  always_comb begin
    req_waiting = '0;
    for (int i = 0; i < 8; i++) begin
      if (sent_rd + i < sent_wr && sent_q[(sent_rd+i)%SENT_DEPTH][31:24] < NUM_PEERS)
        req_waiting[sent_q[(sent_rd+i)%SENT_DEPTH][31:24]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_first) wire_peer <= tx_peer;
  end

  a_busy_held :
  assert property ((req_waiting & ~peer_busy) == '0)
  else $error("tx: peer with a REQ frame in the arbiter not busy (%h)", $sampled(req_waiting));

  a_busy_wire :
  assert property (m_axis_tx_tvalid && mac_in_frame && wire_peer < NUM_PEERS |->
                   peer_busy[wire_peer])
  else $error("tx: peer %0d not busy with its frame on the wire", $sampled(wire_peer));

endmodule

bind mr_tx_arb mr_tx_arb_chk #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS),
    .OPEN_PSN(OPEN_PSN)
) u_tx_arb_chk (
    .*,
    .first_beat(u_beat.first_beat),
    .out_valid_reg(u_beat.out_valid_reg),
    .beat_reg(u_beat.beat_reg),
    .frame_beats_m1_reg(u_beat.frame_beats_m1_reg),
    .out_ready(u_beat.out_ready),
    .need_body(u_beat.need_body),
    .body_valid(u_beat.body_valid),
    .open_hold(u_beat.open_hold)
);
