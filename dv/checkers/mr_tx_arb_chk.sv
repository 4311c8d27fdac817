// TX arbiter assertions
module mr_tx_arb_chk #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter logic [23:0] OPEN_PSN = 24'd0,
    parameter integer BEATS_W = 14 - $clog2(DATA_W / 8)
) (
    input logic clk,
    input logic rst,

    input logic       peer_open_valid,
    input logic [7:0] peer_open_index,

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

    input logic                 ack_req_valid,
    input logic [NUM_PEERS-1:0] pending_reg,
    input logic [NUM_PEERS-1:0] ack_busy_reg,
    input logic [          2:0] ack_count_reg,
    input logic [          2:0] resp_count_reg,
    input logic [          2:0] req_count_reg,
    input logic                 ack_any,
    input logic                 ack_room,
    input logic                 resp_room,
    input logic                 choose_ack,
    input logic                 s1_valid_reg,
    input logic [          1:0] s1_type_reg,
    input logic                 s2_valid_reg,
    input logic [          1:0] s2_type_reg,
    input logic                 ack_q_push,
    input logic                 resp_q_push,
    input logic                 req_q_push,
    input logic                 ack_q_s_ready,
    input logic                 resp_q_s_ready,
    input logic                 req_q_s_ready,
    input logic                 ack_q_valid,
    input logic                 resp_q_valid,
    input logic                 req_q_valid,
    input logic [          2:0] ack_q_count,
    input logic [          2:0] resp_q_count,
    input logic [          2:0] req_q_count,
    input logic                 ack_leave,
    input logic                 resp_leave,
    input logic                 req_leave,
    input logic                 take_head,
    input logic [          7:0] h_peer,
    input logic [         23:0] h_ack_psn,
    input logic [         63:0] h_sack,
    input logic                 open_hold,
    input logic                 first_beat,
    input logic                 out_valid_reg,
    input logic [  BEATS_W-1:0] beat_reg,
    input logic [  BEATS_W-1:0] frame_beats_m1_reg,
    input logic                 out_ready,
    input logic                 need_body,
    input logic                 body_valid,
    input logic                 take_body,
    input logic                 from_resp,
    input logic [  BEATS_W-1:0] body_reg,
    input logic [  BEATS_W-1:0] frame_body_beats
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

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

  // Body last flag on the last body beat of the frame on the wire
  a_body_last :
  assert property (take_body |->
                   ((from_resp ? s_resp_body_last : s_req_body_last) ==
                    (body_reg + 1'b1 == frame_body_beats)))
  else $error("tx: body last flag disagrees with the frame length");

  // Build order: ACK, then RESP, then REQ, each while its class has room
  a_req_priority :
  assert property (s_req_valid && s_req_ready |-> !choose_ack && !(s_resp_valid && resp_room))
  else $error("tx: REQ header built while a RESP or ACK could be");

  a_resp_priority :
  assert property (s_resp_valid && s_resp_ready |-> !choose_ack)
  else $error("tx: RESP header built while an ACK could be");

  a_ack_build :
  assert property (ack_any && ack_room |-> choose_ack)
  else $error("tx: pending ACK with room not built");

  // Class order at every frame boundary
  a_boundary_ack :
  assert property (take_head && !ack_leave |->
                   (pending_reg == '0) && (ack_count_reg == '0) && !ack_req_valid)
  else $error("tx: data frame started while an ACK waited");

  a_boundary_resp :
  assert property (req_leave |-> (resp_count_reg == '0) && !s_resp_valid)
  else $error("tx: REQ frame started while a RESP waited");

  // Class counts cover the build stages and the queues
  a_ack_count :
  assert property (ack_count_reg == ack_q_count + (s1_valid_reg && s1_type_reg == 2'd3) +
                   (s2_valid_reg && s2_type_reg == 2'd3))
  else $error("tx: ACK header count disagrees with the build stages and queue");

  a_resp_count :
  assert property (resp_count_reg == resp_q_count + (s1_valid_reg && s1_type_reg == 2'd2) +
                   (s2_valid_reg && s2_type_reg == 2'd2))
  else $error("tx: RESP header count disagrees with the build stages and queue");

  a_req_count :
  assert property (req_count_reg == req_q_count + (s1_valid_reg && s1_type_reg == 2'd1) +
                   (s2_valid_reg && s2_type_reg == 2'd1))
  else $error("tx: REQ header count disagrees with the build stages and queue");

  a_count_bound :
  assert property (ack_count_reg <= 3'd4 && resp_count_reg <= 3'd4 && req_count_reg <= 3'd4)
  else $error("tx: more headers of a class than its queue holds");

  // One ACK in flight per peer, each marking its peer busy
  a_ack_busy :
  assert property ($countones(ack_busy_reg) == ack_count_reg)
  else $error("tx: busy peers disagree with the ACK headers in flight");

  // Queues: room on push, a head on leave
  a_queue_room :
  assert property ((ack_q_push |-> ack_q_s_ready) and (resp_q_push |-> resp_q_s_ready) and
                   (req_q_push |-> req_q_s_ready))
  else $error("tx: header queue overflow");

  a_leave_head :
  assert property ((ack_leave |-> ack_q_valid || (s2_valid_reg && s2_type_reg == 2'd3)) and
                   (resp_leave |-> resp_q_valid || (s2_valid_reg && s2_type_reg == 2'd2)) and
                   (req_leave |-> req_q_valid || (s2_valid_reg && s2_type_reg == 2'd1)))
  else $error("tx: frame started without its header");

  a_bypass_empty :
  assert property ((s2_valid_reg && s2_type_reg == 2'd3 && ack_q_valid |-> ack_q_push) and
                   (s2_valid_reg && s2_type_reg == 2'd2 && resp_q_valid |-> resp_q_push) and
                   (s2_valid_reg && s2_type_reg == 2'd1 && req_q_valid |-> req_q_push))
  else $error("tx: header passed its queue out of order");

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

  // ACK state after an open. A header takes the last window state read for
  // its peer since the peer last opened, or the open state (OPEN_PSN and an
  // empty SACK) while no such read has landed. A read issued in or before
  // the open cycle shows the old session.
  logic                 rd_open_q;
  logic                 rd_new;
  logic [NUM_PEERS-1:0] state_known;
  logic [         23:0] state_psn   [NUM_PEERS];
  logic [         63:0] state_sack  [NUM_PEERS];
  logic                 want_known;
  logic [         23:0] want_psn;
  logic [         63:0] want_sack;

  assign rd_new = rd_valid_q && rd_peer_q < NUM_PEERS && !rd_open_q &&
      !(peer_open_valid && peer_open_index == rd_peer_q);

  always_comb begin
    want_known = 1'b0;
    want_psn   = 24'd0;
    want_sack  = 64'd0;
    if (h_peer < NUM_PEERS) begin
      if (peer_open_valid && peer_open_index == h_peer) begin
        want_known = 1'b1;
        want_psn   = OPEN_PSN;
      end else if (rd_new && rd_peer_q == h_peer) begin
        want_known = 1'b1;
        want_psn   = ack_rd_psn;
        want_sack  = ack_rd_sack;
      end else begin
        want_known = state_known[h_peer];
        want_psn   = state_psn[h_peer];
        want_sack  = state_sack[h_peer];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_open_q   <= 1'b0;
      state_known <= '0;
    end else begin
      rd_open_q <= peer_open_valid && peer_open_index == ack_rd_peer;
      for (int q = 0; q < NUM_PEERS; q++) begin
        if (peer_open_valid && peer_open_index == q) begin
          state_known[q] <= 1'b1;
          state_psn[q]   <= OPEN_PSN;
          state_sack[q]  <= 64'd0;
        end else if (rd_new && rd_peer_q == q) begin
          state_known[q] <= 1'b1;
          state_psn[q]   <= ack_rd_psn;
          state_sack[q]  <= ack_rd_sack;
        end
      end
    end
  end

  a_ack_state_open :
  assert property (take_head && want_known |-> h_ack_psn == want_psn && h_sack == want_sack)
  else
    $error(
        "tx: header to peer %0d bound with ACK PSN %06h, want %06h of its current session",
        $sampled(
            h_peer
        ),
        $sampled(
            h_ack_psn
        ),
        $sampled(
            want_psn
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
      if (m_sent_valid) sent_rd <= sent_rd + 1;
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

endmodule

bind mr_tx_arb mr_tx_arb_chk #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS),
    .OPEN_PSN(OPEN_PSN)
) u_tx_arb_chk (.*);
