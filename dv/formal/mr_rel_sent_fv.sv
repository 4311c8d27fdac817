// Sent PSN proof harness
module mr_rel_sent_fv (
    input wire        clk,
    input wire        rst,
    input wire        peer_open_valid,
    input wire [ 7:0] peer_open_index,
    input wire        peer_down_valid,
    input wire [ 7:0] peer_down_index,
    input wire        s_frm_valid,
    input wire [ 7:0] s_frm_peer,
    input wire [ 3:0] s_frm_head_slot,
    input wire [ 6:0] s_frm_count,
    input wire [ 6:0] s_frm_resp_records,
    input wire [ 1:0] s_frm_epoch,
    input wire        s_frm_flush,
    input wire        m_retx_ready,
    input wire        s_sent_valid,
    input wire [ 7:0] s_sent_peer,
    input wire [23:0] s_sent_psn,
    input wire        s_sent_retx,
    input wire        s_ack_valid,
    input wire [ 7:0] s_ack_peer,
    input wire [23:0] s_ack_psn,
    input wire [63:0] s_ack_sack,
    input wire        s_ack_throttle,
    input wire        s_rchk_valid,
    input wire [ 7:0] s_rchk_peer,
    input wire [23:0] s_rchk_psn,
    input wire        land_done_valid,
    input wire [ 7:0] land_done_peer,
    input wire [23:0] land_done_psn,
    input wire        m_walk_ready,
    input wire        s_walk_valid,
    input wire [ 3:0] s_walk_slot,
    input wire        m_done_ready,
    input wire        retx_fetched,
    input wire        pick
);
  `include "mr_defs.vh"

  localparam integer NUM_PEERS = 2;
  localparam integer SLOT_W = 4;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer COUNT_W = 8;
  // Start near the PSN wrap so short traces cross it
  localparam [23:0] OPEN_PSN = 24'hFFFFFC;

  wire              hw_down_valid;
  wire [       7:0] hw_down_index;
  wire              s_frm_ready;
  wire [      23:0] s_frm_psn;
  wire [       1:0] rel_window_open;
  wire              credit_ret_valid;
  wire [       7:0] credit_ret_peer;
  wire [       6:0] credit_ret_records;
  wire              m_retx_valid;
  wire [       7:0] m_retx_peer;
  wire [      23:0] m_retx_psn;
  wire [SLOT_W-1:0] m_retx_head_slot;
  wire [       6:0] m_retx_count;
  wire              s_ack_ready;
  wire              s_rchk_ready;
  wire              rchk_rvalid;
  wire              rchk_ok;
  wire              m_walk_valid;
  wire [SLOT_W-1:0] m_walk_slot;
  wire [       6:0] m_walk_count;
  wire              s_walk_ready;
  reg               s_walk_last;
  wire              m_done_valid;
  wire [SLOT_W-1:0] m_done_slot;
  wire [       7:0] m_done_status;
  wire              retired_valid;
  wire [       1:0] retired_epoch;
  wire [       6:0] retired_count;
  wire [       1:0] peer_answered_busy;
  wire              rel_idle;
  wire              cnt_bad_ack;
  wire              cnt_dup_resp;
  wire              cnt_stray_resp;
  wire              cnt_retransmit;
  wire              cnt_timeout;

  mr_reliability #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .OPEN_PSN(OPEN_PSN)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_rto(24'd2),
      .cfg_probe(24'd1),
      .cfg_retry_limit(4'd1),
      .cfg_credit_max(9'd4),
      .cfg_credit_period(16'd4),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .hw_down_valid(hw_down_valid),
      .hw_down_index(hw_down_index),
      .s_frm_valid(s_frm_valid),
      .s_frm_ready(s_frm_ready),
      .s_frm_peer(s_frm_peer),
      .s_frm_head_slot(s_frm_head_slot),
      .s_frm_count(s_frm_count),
      .s_frm_resp_records(s_frm_resp_records),
      .s_frm_epoch(s_frm_epoch),
      .s_frm_flush(s_frm_flush),
      .s_frm_psn(s_frm_psn),
      .rel_window_open(rel_window_open),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer),
      .credit_ret_records(credit_ret_records),
      .m_retx_valid(m_retx_valid),
      .m_retx_ready(m_retx_ready),
      .m_retx_peer(m_retx_peer),
      .m_retx_psn(m_retx_psn),
      .m_retx_head_slot(m_retx_head_slot),
      .m_retx_count(m_retx_count),
      .retx_fetched(retx_fetched),
      .s_sent_valid(s_sent_valid),
      .s_sent_peer(s_sent_peer),
      .s_sent_psn(s_sent_psn),
      .s_sent_retx(s_sent_retx),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_peer(s_ack_peer),
      .s_ack_psn(s_ack_psn),
      .s_ack_sack(s_ack_sack),
      .s_ack_throttle(s_ack_throttle),
      .s_ack_nak(8'd0),
      .s_ack_nak_psn(24'd0),
      .s_rchk_valid(s_rchk_valid),
      .s_rchk_ready(s_rchk_ready),
      .s_rchk_peer(s_rchk_peer),
      .s_rchk_psn(s_rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .land_done_valid(land_done_valid),
      .land_done_peer(land_done_peer),
      .land_done_psn(land_done_psn),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_slot(m_walk_slot),
      .m_walk_count(m_walk_count),
      .s_walk_valid(s_walk_valid),
      .s_walk_ready(s_walk_ready),
      .s_walk_slot(s_walk_slot),
      .s_walk_last(s_walk_last),
      .m_done_valid(m_done_valid),
      .m_done_ready(m_done_ready),
      .m_done_slot(m_done_slot),
      .m_done_status(m_done_status),
      .retired_valid(retired_valid),
      .retired_epoch(retired_epoch),
      .retired_count(retired_count),
      .epoch_cur(2'd0),
      .resp_held(),
      .peer_answered_busy(peer_answered_busy),
      .rel_idle(rel_idle),
      .cnt_bad_ack(cnt_bad_ack),
      .cnt_dup_resp(cnt_dup_resp),
      .cnt_stray_resp(cnt_stray_resp),
      .cnt_retransmit(cnt_retransmit),
      .cnt_timeout(cnt_timeout)
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  wire frm_take = s_frm_valid && s_frm_ready;
  wire frm_peer = s_frm_peer[0];
  wire frm_ring = frm_take && !s_frm_flush && !dut.u_ring.down_flag_reg[frm_peer];
  wire sent_peer = s_sent_peer[0];
  wire sent_new = s_sent_valid && !s_sent_retx;
  wire walk_req = m_walk_valid && m_walk_ready;
  wire walk_beat = s_walk_valid && s_walk_ready;
  wire done_take = m_done_valid && m_done_ready;
  wire open_now[0:1];
  assign open_now[0] = peer_open_valid && !peer_open_index[0];
  assign open_now[1] = peer_open_valid && peer_open_index[0];

  // Frames formed, frames sent and a DOWN seen, per peer since it opened
  reg     [COUNT_W-1:0] formed[0:1];
  reg     [COUNT_W-1:0] sent  [0:1];
  reg                   downed[0:1];
  integer               p;

  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (rst || open_now[p]) begin
        formed[p] <= {COUNT_W{1'b0}};
        sent[p]   <= {COUNT_W{1'b0}};
        downed[p] <= 1'b0;
      end else begin
        if (frm_ring && (frm_peer == p)) formed[p] <= formed[p] + 1'b1;
        if (sent_new && (sent_peer == p)) sent[p] <= sent[p] + 1'b1;
        if (peer_down_valid && (peer_down_index[0] == p)) downed[p] <= 1'b1;
      end
    end
  end

  // PSN offset from the first PSN of a session
  function [23:0] offset;
    input [23:0] psn;
    begin
      offset = psn - OPEN_PSN;
    end
  endfunction

  // Keep inputs to two peers, one state change a cycle, and frames inside the window.
  // A peer that opens in this cycle was not up before, so it has no frame yet, and
  // the registers open a peer only after a cycle in which it was not busy.
  reg [1:0] answered_busy_q;
  always @(posedge clk) answered_busy_q <= peer_answered_busy;

  // TX reports new frames in PSN order and only frames that were formed, and
  // sends again only frames that it sent before.
  always @(*) begin
    if (!init && !rst) begin
      assume (!(peer_open_valid && peer_down_valid));
      assume (peer_open_index < 8'd2 && peer_down_index < 8'd2);
      assume (s_frm_peer < 8'd2 && s_ack_peer < 8'd2 && s_rchk_peer < 8'd2);
      assume (land_done_peer < 8'd2 && s_sent_peer < 8'd2);
      assume (s_frm_count <= 7'd64 && s_frm_resp_records <= s_frm_count);
      if (s_frm_valid && !s_frm_flush) assume (rel_window_open[frm_peer]);
      if (s_frm_valid && peer_open_valid) assume (peer_open_index[0] != frm_peer);
      if (peer_open_valid) assume (!answered_busy_q[peer_open_index[0]]);
      if (s_sent_valid) assume (!(peer_open_valid && (peer_open_index[0] == sent_peer)));
      if (sent_new) begin
        assume (offset(s_sent_psn) == {16'd0, sent[sent_peer]});
        assume (sent[sent_peer] < formed[sent_peer]);
      end
      if (s_sent_valid && s_sent_retx) assume (offset(s_sent_psn) < {16'd0, sent[sent_peer]});
      // The packer reports a copy's reads only after it has taken the copy
      if (retx_fetched) assume (dut.hold_valid && !m_retx_valid);
    end
  end

  // Slots held by frames whose walk has not ended
  wire                 walk_end = dut.u_retire.walk_end;
  wire    [SLOT_W-1:0] walk_head = dut.u_retire.walk_head;
  wire                 walk_down = dut.u_retire.walk_down;
  reg     [ SLOTS-1:0] busy;
  integer              s;

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (rst) busy[s] <= 1'b0;
      else if (frm_take && (s_frm_head_slot == s)) busy[s] <= 1'b1;
      else if (walk_end && (walk_head == s)) busy[s] <= 1'b0;
    end
  end

  // Answer each walk with its head slot first and then other slots, the last one marked
  reg [6:0] walk_left;
  reg       walk_first;

  always @(posedge clk) begin
    if (rst) begin
      walk_left  <= 7'd0;
      walk_first <= 1'b0;
    end else if (walk_req) begin
      walk_left  <= m_walk_count;
      walk_first <= 1'b1;
    end else if (walk_beat) begin
      walk_left  <= walk_left - 1'b1;
      walk_first <= 1'b0;
    end
  end

  // Follow one chosen frame from formation to the end of its walk
  reg marked;
  reg mark_peer;
  reg [23:0] mark_psn;
  reg [SLOT_W-1:0] mark_head;
  reg mark_gone;
  reg mark_closed;
  reg mark_sent;
  reg mark_shut;

  wire mark_live = marked && !mark_gone;
  wire              mark_decided = marked && (dut.u_ring.dq_peer[0] == mark_peer) &&
      (dut.u_ring.dq_psn == mark_psn) && (dut.u_ring.dq_retire || dut.u_ring.rchk_answer);
  wire              mark_taken = marked && dut.u_retx.res_take &&
      (dut.u_retx.res_peer[0] == mark_peer) && (dut.u_retx.res_psn == mark_psn);

  always @(posedge clk) begin
    if (rst) begin
      marked <= 1'b0;
    end else if (frm_ring && pick && !marked) begin
      marked    <= 1'b1;
      mark_peer <= frm_peer;
      mark_psn  <= s_frm_psn;
      mark_head <= s_frm_head_slot;
      mark_gone <= 1'b0;
      mark_closed <= 1'b0;
      mark_sent <= 1'b0;
      mark_shut <= 1'b0;
    end else if (marked) begin
      if (mark_decided) mark_shut <= 1'b1;
      if (walk_end && (walk_head == mark_head)) mark_gone <= 1'b1;
      if (open_now[mark_peer]) mark_closed <= 1'b1;
      if (sent_new && (sent_peer == mark_peer) && (s_sent_psn == mark_psn) && !mark_closed)
        mark_sent <= 1'b1;
    end
  end

  // A frame's head slot is its own until its walk ends
  always @(*) begin
    s_walk_last = (walk_left == 7'd1);
    if (!init && !rst) begin
      if (s_walk_valid) assume (walk_left != 7'd0);
      if (s_walk_valid && walk_first) assume (s_walk_slot == walk_head);
      if (s_walk_valid && !walk_first && mark_live) assume (s_walk_slot != mark_head);
      if (frm_take) assume (!busy[s_frm_head_slot]);
    end
  end

  // Delay RESP checks to their results
  localparam integer RCHK_LAT = 4;
  reg                   rchk_pipe_peer [0:RCHK_LAT-1];
  reg     [       23:0] rchk_pipe_psn  [0:RCHK_LAT-1];
  reg     [COUNT_W-1:0] rchk_pipe_sent;
  integer               k;

  always @(posedge clk) begin
    rchk_pipe_peer[0] <= s_rchk_peer[0];
    rchk_pipe_psn[0]  <= s_rchk_psn;
    for (k = 1; k < RCHK_LAT; k = k + 1) begin
      rchk_pipe_peer[k] <= rchk_pipe_peer[k-1];
      rchk_pipe_psn[k]  <= rchk_pipe_psn[k-1];
    end
    rchk_pipe_sent <= sent[rchk_pipe_peer[RCHK_LAT-2]];
  end

  // Decisions of the descriptor ring
  wire        dq_peer = dut.u_ring.dq_peer[0];
  wire [23:0] dq_offset = offset(dut.u_ring.dq_psn);
  wire        dq_normal = dut.u_ring.ack_retire || dut.u_ring.land_retire;
  wire        base_peer0_ok = downed[0] || (offset(dut.u_ring.base_psn[0]) <= {16'd0, sent[0]});
  wire        base_peer1_ok = downed[1] || (offset(dut.u_ring.base_psn[1]) <= {16'd0, sent[1]});

  // Check that nothing at or above the sent PSN is answered, retired or sent again
  always @(posedge clk) begin
    if (!init && !rst) begin
      // No descriptor decision answers, retires or sends again an unsent frame
      if (dq_normal || dut.u_ring.rchk_answer || (dut.retx_res_valid && dut.retx_res_send))
        assert (dq_offset < {16'd0, sent[dq_peer]});

      // A RESP passes only for a sent frame
      if (rchk_ok) assert (offset(rchk_pipe_psn[RCHK_LAT-1]) < {16'd0, rchk_pipe_sent});

      // Only sent frames go again
      if (m_retx_valid) assert (offset(m_retx_psn) < {16'd0, sent[m_retx_peer[0]]});

      // No ACK moves the base past the sent PSN
      assert (base_peer0_ok && base_peer1_ok);

      // The chosen frame retires, completes and is reported normally only after it was sent
      if (mark_live && dut.ret_push_valid && (dut.ret_push_head == mark_head) && !dut.ret_push_down)
        assert (mark_sent);
      if (mark_live && done_take && walk_first && (walk_head == mark_head) &&
          (m_done_status == MR_ST_OK))
        assert (mark_sent);
      if (mark_live && walk_end && (walk_head == mark_head) && !walk_down) assert (mark_sent);

      // A copy is taken only while the chosen frame is open, and its walk
      // waits while a copy of it is held in building
      if (mark_taken && !mark_closed) assert (!mark_shut);
      if (mark_live && walk_req && (m_walk_slot == mark_head))
        assert (!(dut.hold_valid && (dut.hold_slot == mark_head)));
    end
  end

  // Events the checks need to see
  always @(posedge clk) begin
    if (!init && !rst) begin
      cover (dut.u_ring.ack_retire);
      cover (dut.u_ring.land_retire);
      cover (rchk_ok);
      cover (dut.retx_res_valid && dut.retx_res_send);
      cover (m_retx_valid);
      cover (mark_live && mark_shut && dut.hold_valid && (dut.hold_slot == mark_head));
      cover (dut.fast_valid && dut.fast_ready);
      cover (cnt_timeout);
      cover (hw_down_valid);
      cover (mark_live && walk_end && (walk_head == mark_head) && !walk_down);
      cover (mark_live && dut.ret_push_valid && (dut.ret_push_head == mark_head) && dut.ret_push_down);
    end
  end

endmodule
