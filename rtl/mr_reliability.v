// Reliability engine of one lane
module mr_reliability #(
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10,
    // First PSN of a session. Only tests set it, to cross the PSN wrap quickly.
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_rto,
    input wire [23:0] cfg_probe,
    input wire [ 3:0] cfg_retry_limit,
    input wire [ 8:0] cfg_credit_max,
    input wire [15:0] cfg_credit_period,

    input  wire       peer_open_valid,
    input  wire [7:0] peer_open_index,
    input  wire       peer_down_valid,
    input  wire [7:0] peer_down_index,
    output wire       hw_down_valid,
    output wire [7:0] hw_down_index,

    // Frame descriptors from the packer
    input  wire              s_frm_valid,
    output wire              s_frm_ready,
    input  wire [       7:0] s_frm_peer,
    input  wire [SLOT_W-1:0] s_frm_head_slot,
    input  wire [       6:0] s_frm_count,
    input  wire [       6:0] s_frm_resp_records,
    input  wire [       1:0] s_frm_epoch,
    input  wire              s_frm_flush,
    output wire [      23:0] s_frm_psn,

    output wire [NUM_PEERS-1:0] rel_window_open,
    output wire                 credit_ret_valid,
    output wire [          7:0] credit_ret_peer,
    output wire [          6:0] credit_ret_records,

    // Frames to send again
    output wire              m_retx_valid,
    input  wire              m_retx_ready,
    output wire [       7:0] m_retx_peer,
    output wire [      23:0] m_retx_psn,
    output wire [SLOT_W-1:0] m_retx_head_slot,
    output wire [       6:0] m_retx_count,
    // The packer has fetched every WQE and payload beat of the copy it took
    input  wire              retx_fetched,

    // REQ frames whose first beat the MAC has taken
    input wire        s_sent_valid,
    input wire [ 7:0] s_sent_peer,
    input wire [23:0] s_sent_psn,
    input wire        s_sent_retx,

    // Acknowledgment fields of every accepted frame
    input  wire        s_ack_valid,
    output wire        s_ack_ready,
    input  wire [ 7:0] s_ack_peer,
    input  wire [23:0] s_ack_psn,
    input  wire [63:0] s_ack_sack,
    input  wire        s_ack_throttle,
    input  wire [ 7:0] s_ack_nak,
    input  wire [23:0] s_ack_nak_psn,

    // RESP check: a RESP frame answers an open descriptor
    input  wire        s_rchk_valid,
    output wire        s_rchk_ready,
    input  wire [ 7:0] s_rchk_peer,
    input  wire [23:0] s_rchk_psn,
    output wire        rchk_rvalid,
    output wire        rchk_ok,

    // RESP frame landed with every B response
    input wire        land_done_valid,
    input wire [ 7:0] land_done_peer,
    input wire [23:0] land_done_psn,

    // Slot walks
    output wire              m_walk_valid,
    input  wire              m_walk_ready,
    output wire [SLOT_W-1:0] m_walk_slot,
    output wire [       6:0] m_walk_count,
    input  wire              s_walk_valid,
    output wire              s_walk_ready,
    input  wire [SLOT_W-1:0] s_walk_slot,
    input  wire              s_walk_last,

    // Done slots to commit
    output wire              m_done_valid,
    input  wire              m_done_ready,
    output wire [SLOT_W-1:0] m_done_slot,
    output wire [       7:0] m_done_status,

    // Retired requests by fence epoch
    output wire       retired_valid,
    output wire [1:0] retired_epoch,
    output wire [6:0] retired_count,

    // Frames with responses still outstanding in the released epoch
    input  wire [1:0] epoch_cur,
    output wire       resp_held,

    output wire [NUM_PEERS-1:0] peer_answered_busy,
    output wire                 rel_idle,
    output wire                 cnt_bad_ack,
    output wire                 cnt_dup_resp,
    output wire                 cnt_stray_resp,
    output wire                 cnt_retransmit,
    output wire                 cnt_timeout,
    output wire                 cnt_ack_unsent,
    output wire                 cnt_ack_retired,
    output wire                 cnt_retx_timeout,
    output wire                 cnt_retx_sack
);

  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam integer OUT_W = 9;

  // Register the sent reports of the TX arbiter
  reg              sent_valid_reg;
  reg [PEER_W-1:0] sent_peer_reg;
  reg [      23:0] sent_psn_reg;
  reg              sent_retx_reg;

  always @(posedge clk) begin
    if (rst) begin
      sent_valid_reg <= 1'b0;
      sent_retx_reg  <= 1'b0;
    end else begin
      sent_valid_reg <= s_sent_valid;
      sent_retx_reg  <= s_sent_retx;
    end
  end

  always @(posedge clk) begin
    sent_peer_reg <= s_sent_peer[PEER_W-1:0];
    sent_psn_reg  <= s_sent_psn;
  end

  wire                   sent_new_valid = sent_valid_reg && !sent_retx_reg;

  // Retransmission signals between the ring, the ACK engine and the retransmit queue
  wire                   retx_rd_req;
  wire                   retx_rd_grant;
  wire [     PEER_W-1:0] retx_rd_peer;
  wire [           23:0] retx_rd_psn;
  wire                   retx_rd_timeout;
  wire                   retx_res_valid;
  wire                   retx_res_send;
  wire [     PEER_W-1:0] retx_res_peer;
  wire [           23:0] retx_res_psn;
  wire [     SLOT_W-1:0] retx_res_head;
  wire [            6:0] retx_res_count;
  wire                   retx_res_timeout;
  wire                   tmr_sent_valid;
  wire [     PEER_W-1:0] tmr_sent_peer;
  wire                   tmr_adv_valid;
  wire [     PEER_W-1:0] tmr_adv_peer;
  wire [     PEER_W-1:0] exp_look_peer;
  wire [           23:0] exp_look_base_psn;
  wire                   exp_look_any_sent;
  wire [     PEER_W-1:0] adv_look_peer;
  wire                   adv_look_any_sent;
  wire [  NUM_PEERS-1:0] retry_exceeded;
  wire                   fast_valid;
  wire                   fast_ready;
  wire [     PEER_W-1:0] fast_peer;
  wire [           23:0] fast_psn;
  wire [           64:0] fast_mask;
  wire [  NUM_PEERS-1:0] fast_blocked;
  wire [9*NUM_PEERS-1:0] credit_window;

  wire [  NUM_PEERS-1:0] ring_busy;
  wire [  NUM_PEERS-1:0] retx_busy;
  wire                   hold_valid;
  wire [     SLOT_W-1:0] hold_slot;

  // Descriptor ring
  wire [     PEER_W-1:0] ack_look_peer;
  wire [           23:0] ack_look_base_psn;
  wire [      OUT_W-1:0] ack_look_sent_low;
  wire                   ack_rd_req;
  wire                   ack_rd_grant;
  wire [     PEER_W-1:0] ack_rd_peer;
  wire [           23:0] ack_rd_psn;
  wire                   ret_push_valid;
  wire [     SLOT_W-1:0] ret_push_head;
  wire [            6:0] ret_push_count;
  wire [            6:0] ret_push_resp;
  wire [            1:0] ret_push_epoch;
  wire [            7:0] ret_push_peer;
  wire                   ret_push_down;
  wire                   ret_push_retry;
  wire                   ret_room;
  wire                   ring_idle;

  mr_rel_ring #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W),
      .OUT_W(OUT_W),
      .OPEN_PSN(OPEN_PSN)
  ) u_ring (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index[PEER_W-1:0]),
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
      .credit_window(credit_window),
      .sent_valid(sent_new_valid),
      .sent_peer(sent_peer_reg),
      .sent_psn(sent_psn_reg),
      .s_rchk_valid(s_rchk_valid),
      .s_rchk_ready(s_rchk_ready),
      .s_rchk_peer(s_rchk_peer[PEER_W-1:0]),
      .s_rchk_psn(s_rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .land_done_valid(land_done_valid),
      .land_done_peer(land_done_peer[PEER_W-1:0]),
      .land_done_psn(land_done_psn),
      .ack_look_peer(ack_look_peer),
      .ack_look_base_psn(ack_look_base_psn),
      .ack_look_sent_low(ack_look_sent_low),
      .ack_rd_req(ack_rd_req),
      .ack_rd_grant(ack_rd_grant),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .retx_rd_req(retx_rd_req),
      .retx_rd_grant(retx_rd_grant),
      .retx_rd_peer(retx_rd_peer),
      .retx_rd_psn(retx_rd_psn),
      .retx_rd_timeout(retx_rd_timeout),
      .retx_res_valid(retx_res_valid),
      .retx_res_send(retx_res_send),
      .retx_res_peer(retx_res_peer),
      .retx_res_psn(retx_res_psn),
      .retx_res_head(retx_res_head),
      .retx_res_count(retx_res_count),
      .retx_res_timeout(retx_res_timeout),
      .tmr_sent_valid(tmr_sent_valid),
      .tmr_sent_peer(tmr_sent_peer),
      .tmr_adv_valid(tmr_adv_valid),
      .tmr_adv_peer(tmr_adv_peer),
      .exp_look_peer(exp_look_peer),
      .exp_look_base_psn(exp_look_base_psn),
      .exp_look_any_sent(exp_look_any_sent),
      .adv_look_peer(adv_look_peer),
      .adv_look_any_sent(adv_look_any_sent),
      .retry_exceeded(retry_exceeded),
      .ret_push_valid(ret_push_valid),
      .ret_push_head(ret_push_head),
      .ret_push_count(ret_push_count),
      .ret_push_resp(ret_push_resp),
      .ret_push_epoch(ret_push_epoch),
      .ret_push_peer(ret_push_peer),
      .ret_push_down(ret_push_down),
      .ret_push_retry(ret_push_retry),
      .ret_room(ret_room),
      .peer_answered_busy(ring_busy),
      .ring_idle(ring_idle),
      .cnt_dup_resp(cnt_dup_resp),
      .cnt_stray_resp(cnt_stray_resp)
  );

  // ACK and SACK processing
  wire ack_idle;

  mr_rel_ack #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .OUT_W(OUT_W),
      .OPEN_PSN(OPEN_PSN)
  ) u_ack (
      .clk(clk),
      .rst(rst),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_peer(s_ack_peer[PEER_W-1:0]),
      .s_ack_psn(s_ack_psn),
      .s_ack_sack(s_ack_sack),
      .look_peer(ack_look_peer),
      .look_base_psn(ack_look_base_psn),
      .look_sent_low(ack_look_sent_low),
      .rd_req(ack_rd_req),
      .rd_grant(ack_rd_grant),
      .rd_peer(ack_rd_peer),
      .rd_psn(ack_rd_psn),
      .fast_valid(fast_valid),
      .fast_ready(fast_ready),
      .fast_peer(fast_peer),
      .fast_psn(fast_psn),
      .fast_mask(fast_mask),
      .fast_blocked(fast_blocked),
      .ack_idle(ack_idle),
      .cnt_bad_ack(cnt_bad_ack),
      .cnt_ack_unsent(cnt_ack_unsent),
      .cnt_ack_retired(cnt_ack_retired)
  );

  // Retire walks
  wire held_inc_valid = s_frm_valid && s_frm_ready && (s_frm_resp_records != 7'd0);
  wire retire_idle;

  mr_rel_retire #(
      .SLOT_W(SLOT_W)
  ) u_retire (
      .clk(clk),
      .rst(rst),
      .ret_push_valid(ret_push_valid),
      .ret_push_head(ret_push_head),
      .ret_push_count(ret_push_count),
      .ret_push_resp(ret_push_resp),
      .ret_push_epoch(ret_push_epoch),
      .ret_push_peer(ret_push_peer),
      .ret_push_down(ret_push_down),
      .ret_push_retry(ret_push_retry),
      .ret_room(ret_room),
      .hold_valid(hold_valid),
      .hold_slot(hold_slot),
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
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer),
      .credit_ret_records(credit_ret_records),
      .held_inc_valid(held_inc_valid),
      .held_inc_epoch(s_frm_epoch),
      .epoch_cur(epoch_cur),
      .resp_held(resp_held),
      .retire_idle(retire_idle)
  );

  // Deadlines
  wire              arm_valid;
  wire [PEER_W-1:0] arm_peer;
  wire [      23:0] arm_time;
  wire              disarm_valid;
  wire [PEER_W-1:0] disarm_peer;
  wire              exp_valid;
  wire              exp_ready;
  wire [PEER_W-1:0] exp_peer;
  wire              wheel_idle;

  mr_timer_wheel #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W)
  ) u_wheel (
      .clk(clk),
      .rst(rst),
      .cfg_rto(arm_time),
      .arm_valid(arm_valid),
      .arm_peer(arm_peer),
      .disarm_valid(disarm_valid),
      .disarm_peer(disarm_peer),
      .m_exp_valid(exp_valid),
      .m_exp_ready(exp_ready),
      .m_exp_peer(exp_peer),
      .wheel_idle(wheel_idle)
  );

  // Timeouts, fast retransmission and the retransmit queue
  wire retx_idle;

  mr_rel_retx #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W)
  ) u_retx (
      .clk(clk),
      .rst(rst),
      .cfg_rto(cfg_rto),
      .cfg_probe(cfg_probe),
      .cfg_retry_limit(cfg_retry_limit),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index[PEER_W-1:0]),
      .tmr_sent_valid(tmr_sent_valid),
      .tmr_sent_peer(tmr_sent_peer),
      .tmr_adv_valid(tmr_adv_valid),
      .tmr_adv_peer(tmr_adv_peer),
      .exp_look_peer(exp_look_peer),
      .exp_look_base_psn(exp_look_base_psn),
      .exp_look_any_sent(exp_look_any_sent),
      .adv_look_peer(adv_look_peer),
      .adv_look_any_sent(adv_look_any_sent),
      .arm_valid(arm_valid),
      .arm_peer(arm_peer),
      .arm_time(arm_time),
      .disarm_valid(disarm_valid),
      .disarm_peer(disarm_peer),
      .s_exp_valid(exp_valid),
      .s_exp_ready(exp_ready),
      .s_exp_peer(exp_peer),
      .fast_valid(fast_valid),
      .fast_ready(fast_ready),
      .fast_peer(fast_peer),
      .fast_psn(fast_psn),
      .fast_mask(fast_mask),
      .fast_blocked(fast_blocked),
      .rd_req(retx_rd_req),
      .rd_grant(retx_rd_grant),
      .rd_peer(retx_rd_peer),
      .rd_psn(retx_rd_psn),
      .rd_timeout(retx_rd_timeout),
      .res_valid(retx_res_valid),
      .res_send(retx_res_send),
      .res_peer(retx_res_peer),
      .res_psn(retx_res_psn),
      .res_head(retx_res_head),
      .res_count(retx_res_count),
      .res_timeout(retx_res_timeout),
      .m_retx_valid(m_retx_valid),
      .m_retx_ready(m_retx_ready),
      .m_retx_peer(m_retx_peer),
      .m_retx_psn(m_retx_psn),
      .m_retx_head_slot(m_retx_head_slot),
      .m_retx_count(m_retx_count),
      .retx_fetched(retx_fetched),
      .hold_valid(hold_valid),
      .hold_slot(hold_slot),
      .hw_down_valid(hw_down_valid),
      .hw_down_index(hw_down_index),
      .retry_exceeded(retry_exceeded),
      .retx_busy(retx_busy),
      .retx_idle(retx_idle),
      .cnt_timeout(cnt_timeout),
      .cnt_retx_timeout(cnt_retx_timeout),
      .cnt_retx_sack(cnt_retx_sack)
  );

  // Credit windows
  mr_rel_credit #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W)
  ) u_credit (
      .clk(clk),
      .rst(rst),
      .cfg_credit_max(cfg_credit_max),
      .cfg_credit_period(cfg_credit_period),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .throttle_valid(s_ack_valid && s_ack_ready && s_ack_throttle),
      .throttle_peer(s_ack_peer[PEER_W-1:0]),
      .credit_window(credit_window)
  );

  assign peer_answered_busy = ring_busy | retx_busy;

  // Idle
  reg idle_reg;
  always @(posedge clk) begin
    if (rst) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= ring_idle && ack_idle && retire_idle && retx_idle && !s_frm_valid &&
          !s_ack_valid && !land_done_valid;
    end
  end
  assign rel_idle = idle_reg;

  assign cnt_retransmit = sent_valid_reg && sent_retx_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, s_ack_nak, s_ack_peer, s_ack_nak_psn, peer_open_index,
      peer_down_index, s_rchk_peer, land_done_peer, s_sent_peer, wheel_idle};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
