// Reliability engine proof harness
module mr_reliability_fv (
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
    input wire        s_ack_valid,
    input wire [ 7:0] s_ack_peer,
    input wire [23:0] s_ack_psn,
    input wire [63:0] s_ack_sack,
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
    input wire        s_sent_valid,
    input wire [ 7:0] s_sent_peer,
    input wire [23:0] s_sent_psn,
    input wire        retx_fetched,
    input wire        pick
);

  localparam integer NUM_PEERS = 2;
  localparam integer SLOT_W = 4;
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
  wire              m_retx_valid;

  mr_reliability #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .OPEN_PSN(OPEN_PSN)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_rto(24'd1000),
      .cfg_probe(24'd500),
      .cfg_retry_limit(4'd3),
      .cfg_credit_max(9'd64),
      .cfg_credit_period(16'd100),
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
      .m_retx_ready(1'b1),
      .m_retx_peer(),
      .m_retx_psn(),
      .m_retx_head_slot(),
      .m_retx_count(),
      .retx_fetched(retx_fetched),
      .s_sent_valid(s_sent_valid),
      .s_sent_peer(s_sent_peer),
      .s_sent_psn(s_sent_psn),
      .s_sent_retx(1'b0),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_peer(s_ack_peer),
      .s_ack_psn(s_ack_psn),
      .s_ack_sack(s_ack_sack),
      .s_ack_throttle(1'b0),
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
  wire rchk_take = s_rchk_valid && s_rchk_ready;
  wire walk_req = m_walk_valid && m_walk_ready;
  wire walk_beat = s_walk_valid && s_walk_ready;
  wire done_take = m_done_valid && m_done_ready;

  // Keep inputs to two peers, one state change a cycle, and frames inside the window.
  // A peer that opens in this cycle was not up before, so it has no frame yet.
  always @(*) begin
    if (!init && !rst) begin
      assume (!(peer_open_valid && peer_down_valid));
      assume (peer_open_index < 8'd2 && peer_down_index < 8'd2);
      assume (s_frm_peer < 8'd2 && s_ack_peer < 8'd2 && s_rchk_peer < 8'd2);
      assume (land_done_peer < 8'd2);
      assume (s_frm_count <= 7'd64 && s_frm_resp_records <= s_frm_count);
      if (s_frm_valid && !s_frm_flush) assume (rel_window_open[frm_peer]);
      if (s_frm_valid && peer_open_valid) assume (peer_open_index[0] != frm_peer);
      // The packer reports a copy's reads only after it has taken the copy
      if (retx_fetched) assume (dut.hold_valid && !m_retx_valid);
    end
  end

  // Send formed frames in PSN order, one report each. The report takes two
  // cycles to move the sent PSN, so a peer sends at most every third cycle.
  reg [1:0] sent_recent[0:1];
  wire sent_peer = s_sent_peer[0];

  always @(posedge clk) begin
    if (rst) begin
      sent_recent[0] <= 2'd0;
      sent_recent[1] <= 2'd0;
    end else begin
      sent_recent[0] <= {sent_recent[0][0], s_sent_valid && !sent_peer};
      sent_recent[1] <= {sent_recent[1][0], s_sent_valid && sent_peer};
    end
  end

  always @(*) begin
    if (!init && !rst && s_sent_valid) begin
      assume (s_sent_peer < 8'd2);
      assume (sent_recent[sent_peer] == 2'd0);
      assume (s_sent_psn == dut.u_ring.sent_psn_reg[sent_peer]);
      assume (s_sent_psn != dut.u_ring.next_psn[sent_peer]);
      assume (!(peer_open_valid && (peer_open_index[0] == sent_peer)));
    end
  end

  // Answer each walk request with its slots, the last one marked
  reg [6:0] walk_left;

  always @(posedge clk) begin
    if (rst) walk_left <= 7'd0;
    else if (walk_req) walk_left <= m_walk_count;
    else if (walk_beat) walk_left <= walk_left - 1'b1;
  end

  always @(*) begin
    s_walk_last = (walk_left == 7'd1);
    if (!init && !rst && s_walk_valid) assume (walk_left != 7'd0);
  end

  // Totals of records pushed, walked and reported
  reg [11:0] records_in, records_done, records_retired;
  reg [ 7:0] frames_ring [0:1];

  always @(posedge clk) begin
    if (rst) begin
      records_in      <= 12'd0;
      records_done    <= 12'd0;
      records_retired <= 12'd0;
      frames_ring[0]  <= 8'd0;
      frames_ring[1]  <= 8'd0;
    end else begin
      records_in      <= records_in + (frm_take ? s_frm_count : 7'd0);
      records_done    <= records_done + done_take;
      records_retired <= records_retired + (retired_valid ? retired_count : 7'd0);
      if (frm_ring) frames_ring[frm_peer] <= frames_ring[frm_peer] + 1'b1;
      if (peer_open_valid) frames_ring[peer_open_index[0]] <= 8'd0;
    end
  end

  // Follow one chosen frame through its descriptor
  reg        marked;
  reg        mark_peer;
  reg [23:0] mark_psn;
  reg        mark_resp;
  reg [ 1:0] mark_state;
  reg [ 1:0] mark_retires;

  wire mark_hit = marked && (dut.u_ring.dq_peer == mark_peer) && (dut.u_ring.dq_psn == mark_psn);
  wire mark_retire_now = mark_hit && dut.u_ring.dq_retire;
  wire mark_answer_now = mark_hit && dut.u_ring.rchk_answer;
  wire mark_killed = marked && peer_open_valid && (peer_open_index[0] == mark_peer);

  always @(posedge clk) begin
    if (rst) begin
      marked <= 1'b0;
    end else if (mark_killed) begin
      marked <= 1'b0;
    end else if (frm_ring && pick && !marked) begin
      marked       <= 1'b1;
      mark_peer    <= frm_peer;
      mark_psn     <= s_frm_psn;
      mark_resp    <= (s_frm_resp_records != 7'd0);
      mark_state   <= 2'd1;
      mark_retires <= 2'd0;
    end else begin
      if (mark_answer_now) mark_state <= 2'd2;
      if (mark_retire_now) begin
        mark_state   <= 2'd3;
        mark_retires <= mark_retires + 1'b1;
      end
    end
  end

  // Delay RESP checks to their results
  reg        rchk_pipe_valid[0:3];
  reg        rchk_pipe_peer [0:3];
  reg [23:0] rchk_pipe_psn  [0:3];
  reg [ 7:0] rchk_pipe_pushed;
  reg        rchk_mark_open;

  always @(posedge clk) begin
    rchk_pipe_valid[0] <= rchk_take && !rst;
    rchk_pipe_peer[0]  <= s_rchk_peer[0];
    rchk_pipe_psn[0]   <= s_rchk_psn;
    rchk_pipe_valid[1] <= rchk_pipe_valid[0] && !rst;
    rchk_pipe_peer[1]  <= rchk_pipe_peer[0];
    rchk_pipe_psn[1]   <= rchk_pipe_psn[0];
    rchk_pipe_valid[2] <= rchk_pipe_valid[1] && !rst;
    rchk_pipe_peer[2]  <= rchk_pipe_peer[1];
    rchk_pipe_psn[2]   <= rchk_pipe_psn[1];
    rchk_pipe_valid[3] <= rchk_pipe_valid[2] && !rst;
    rchk_pipe_peer[3]  <= rchk_pipe_peer[2];
    rchk_pipe_psn[3]   <= rchk_pipe_psn[2];
    rchk_pipe_pushed   <= frames_ring[rchk_pipe_peer[2]];
    rchk_mark_open     <= marked && !mark_killed && (mark_state == 2'd1) && mark_resp &&
        (rchk_pipe_peer[2] == mark_peer) && (rchk_pipe_psn[2] == mark_psn);
  end

  wire [23:0] rchk_offset = rchk_pipe_psn[3] - OPEN_PSN;
  wire rchk_is_mark = marked && (rchk_pipe_peer[3] == mark_peer) && (rchk_pipe_psn[3] == mark_psn);

  // Check windows, retirement and RESP checks
  integer p;
  always @(posedge clk) begin
    if (!init && !rst) begin
      for (p = 0; p < 2; p = p + 1) begin
        assert (dut.u_ring.next_psn[p] - dut.u_ring.base_psn[p] ==
                {15'd0, dut.u_ring.out_count[p]});
        assert (dut.u_ring.out_count[p] <= 9'd255);
        assert (rel_window_open[p] == ((dut.u_ring.next_psn[p] - dut.u_ring.base_psn[p] < 24'd255) &&
                (dut.u_ring.out_count[p] < dut.credit_window[9*p+:9])));
        assert (dut.u_ring.sent_psn_reg[p] - dut.u_ring.base_psn[p] <=
                dut.u_ring.next_psn[p] - dut.u_ring.base_psn[p]);
      end

      // Only sent frames retire with OK or take a RESP
      if (dut.u_ring.ack_retire || dut.u_ring.land_retire || dut.u_ring.rchk_answer)
        assert (dut.u_ring.dq_psn - dut.u_ring.dq_base_psn <
                dut.u_ring.dq_sent_psn - dut.u_ring.dq_base_psn);

      assert (records_retired <= records_in);
      assert (records_done <= records_in);

      if (marked) assert (mark_retires <= 2'd1);

      // A copy is taken only of an open frame, and no walk starts at the
      // head slot of the copy held in building
      if (marked && dut.u_retx.res_take && (dut.u_retx.res_peer == mark_peer) &&
          (dut.u_retx.res_psn == mark_psn))
        assert (mark_state == 2'd1);
      if (walk_req && dut.hold_valid) assert (m_walk_slot != dut.hold_slot);
      if (mark_retire_now) assert (mark_state != 2'd3);

      assert (rchk_rvalid == rchk_pipe_valid[3]);
      if (rchk_ok) begin
        assert (rchk_rvalid);
        assert (rchk_offset < {16'd0, rchk_pipe_pushed});
        if (rchk_is_mark) assert (rchk_mark_open);
      end
    end
  end

endmodule
