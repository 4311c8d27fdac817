// Descriptor ring of the reliability engine
module mr_rel_ring #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10,
    parameter integer OUT_W = 9,
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input wire clk,
    input wire rst,

    input wire              peer_open_valid,
    input wire [PEER_W-1:0] peer_open_index,
    input wire              peer_down_valid,
    input wire [PEER_W-1:0] peer_down_index,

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

    output wire [  NUM_PEERS-1:0] rel_window_open,
    input  wire [9*NUM_PEERS-1:0] credit_window,

    // New REQ frames on the wire
    input wire              sent_valid,
    input wire [PEER_W-1:0] sent_peer,
    input wire [      23:0] sent_psn,

    // RESP check
    input  wire              s_rchk_valid,
    output wire              s_rchk_ready,
    input  wire [PEER_W-1:0] s_rchk_peer,
    input  wire [      23:0] s_rchk_psn,
    output wire              rchk_rvalid,
    output wire              rchk_ok,

    // Landed RESP frames
    input wire              land_done_valid,
    input wire [PEER_W-1:0] land_done_peer,
    input wire [      23:0] land_done_psn,

    // Peer state for the ACK engine
    input  wire [PEER_W-1:0] ack_look_peer,
    output wire [      23:0] ack_look_base_psn,
    output wire [ OUT_W-1:0] ack_look_sent_low,

    // Descriptor reads of the ACK engine
    input  wire              ack_rd_req,
    output wire              ack_rd_grant,
    input  wire [PEER_W-1:0] ack_rd_peer,
    input  wire [      23:0] ack_rd_psn,

    // Descriptor reads of the retransmit queue
    input  wire              retx_rd_req,
    output wire              retx_rd_grant,
    input  wire [PEER_W-1:0] retx_rd_peer,
    input  wire [      23:0] retx_rd_psn,
    input  wire              retx_rd_timeout,
    output wire              retx_res_valid,
    output wire              retx_res_send,
    output wire [PEER_W-1:0] retx_res_peer,
    output wire [      23:0] retx_res_psn,
    output wire [SLOT_W-1:0] retx_res_head,
    output wire [       6:0] retx_res_count,
    output wire              retx_res_timeout,

    // Deadline events and look-ups
    output wire                 tmr_sent_valid,
    output wire [   PEER_W-1:0] tmr_sent_peer,
    output wire                 tmr_adv_valid,
    output wire [   PEER_W-1:0] tmr_adv_peer,
    input  wire [   PEER_W-1:0] exp_look_peer,
    output wire [         23:0] exp_look_base_psn,
    output wire                 exp_look_any_sent,
    input  wire [   PEER_W-1:0] adv_look_peer,
    output wire                 adv_look_any_sent,
    input  wire [NUM_PEERS-1:0] retry_exceeded,

    // Frames to retire
    output wire              ret_push_valid,
    output wire [SLOT_W-1:0] ret_push_head,
    output wire [       6:0] ret_push_count,
    output wire [       6:0] ret_push_resp,
    output wire [       1:0] ret_push_epoch,
    output wire [       7:0] ret_push_peer,
    output wire              ret_push_down,
    output wire              ret_push_retry,
    input  wire              ret_room,

    output wire [NUM_PEERS-1:0] peer_answered_busy,
    output wire                 ring_idle,
    output wire                 cnt_dup_resp,
    output wire                 cnt_stray_resp
);
  `include "mr_defs.vh"

  localparam integer RING_W = 8;
  localparam integer DESC_ADDR_W = PEER_W + RING_W;
  localparam integer DESC_DEPTH = NUM_PEERS * MR_DESC_RING;

  // Descriptor states
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_OPEN = 2'd1;
  localparam [1:0] ST_ANSWERED = 2'd2;
  localparam [1:0] ST_RETIRED = 2'd3;

  // Descriptor word fields
  localparam integer D_STATE = 0;
  localparam integer D_HEAD = 2;
  localparam integer D_COUNT = D_HEAD + SLOT_W;
  localparam integer D_RESP = D_COUNT + MR_REC_CNT_W;
  localparam integer D_HAS_RESP = D_RESP + MR_REC_CNT_W;
  localparam integer D_EPOCH = D_HAS_RESP + 1;
  localparam integer D_RETRY = D_EPOCH + MR_FEPOCH_W;
  localparam integer DESC_W = D_RETRY + 4;

  // Descriptor operations of the read pipeline
  localparam [2:0] OP_RCHK = 3'd0;
  localparam [2:0] OP_LAND = 3'd1;
  localparam [2:0] OP_ACK = 3'd2;
  localparam [2:0] OP_DOWN = 3'd3;
  localparam [2:0] OP_ADV = 3'd4;
  localparam [2:0] OP_RETX = 3'd5;

  localparam integer LAND_ADDR_W = 4;
  localparam integer LAND_DEPTH = 1 << LAND_ADDR_W;

  // Down scan states
  localparam [1:0] DN_IDLE = 2'd0;
  localparam [1:0] DN_CALC = 2'd1;
  localparam [1:0] DN_SCAN = 2'd2;

  integer                   p;

  // Per-peer state
  reg     [           23:0] next_psn                          [0:NUM_PEERS-1];
  reg     [           23:0] base_psn                          [0:NUM_PEERS-1];
  reg     [           23:0] sent_psn_reg                      [0:NUM_PEERS-1];
  reg     [      OUT_W-1:0] out_count                         [0:NUM_PEERS-1];
  reg     [      OUT_W-1:0] answered_count                    [0:NUM_PEERS-1];
  reg     [  NUM_PEERS-1:0] down_flag_reg;
  reg     [  NUM_PEERS-1:0] scan_req_reg;
  reg     [  NUM_PEERS-1:0] adv_pending_reg;

  wire    [     PEER_W-1:0] open_peer = peer_open_index;
  wire    [     PEER_W-1:0] down_peer = peer_down_index;
  wire    [     PEER_W-1:0] frm_peer = s_frm_peer[PEER_W-1:0];

  // Descriptor RAM
  wire                      desc_wr_en;
  wire    [DESC_ADDR_W-1:0] desc_wr_addr;
  wire    [     DESC_W-1:0] desc_wr_data;
  wire                      desc_rd_en;
  wire    [DESC_ADDR_W-1:0] desc_rd_addr;
  wire    [     DESC_W-1:0] desc_rd_data;

  mr_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (DESC_DEPTH),
      .ADDR_W(DESC_ADDR_W),
      .IN_REG(1)
  ) u_desc_ram (
      .clk(clk),
      .wr_en(desc_wr_en),
      .wr_addr(desc_wr_addr),
      .wr_data(desc_wr_data),
      .rd_en(desc_rd_en),
      .rd_addr(desc_rd_addr),
      .rd_data(desc_rd_data)
  );

  // Landed frames wait here because land_done has no ready
  wire                 land_valid;
  wire                 land_pop;
  wire [PEER_W+24-1:0] land_data;
  wire                 land_push_ready;
  wire [LAND_ADDR_W:0] land_count;

  mr_fifo #(
      .WIDTH (PEER_W + 24),
      .DEPTH (LAND_DEPTH),
      .ADDR_W(LAND_ADDR_W)
  ) u_land_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(land_done_valid),
      .s_ready(land_push_ready),
      .s_data({land_done_peer, land_done_psn}),
      .m_valid(land_valid),
      .m_ready(land_pop),
      .m_data(land_data),
      .count(land_count)
  );

  // Read pipeline registers
  reg               rq_valid;
  reg  [       2:0] rq_op;
  reg  [PEER_W-1:0] rq_peer;
  reg  [      23:0] rq_psn;
  // Timeout of a retransmit read, retry limit of a down-scan read
  reg               rq_flag;
  reg               xq_valid;
  reg               xq_flag;
  reg  [       2:0] xq_op;
  reg  [PEER_W-1:0] xq_peer;
  reg  [      23:0] xq_psn;
  reg               xq_kill;
  reg               dq_valid;
  reg               dq_flag;
  reg  [       2:0] dq_op;
  reg  [PEER_W-1:0] dq_peer;
  reg  [      23:0] dq_psn;
  reg  [      23:0] dq_dist;
  reg  [ OUT_W-1:0] dq_out;
  reg  [ OUT_W-1:0] dq_sent_out;
  reg               dq_kill;
  reg               bypass_read_hit;
  reg  [DESC_W-1:0] bypass_read_data;
  reg               bypass_read_hit_dq;
  reg  [DESC_W-1:0] bypass_read_data_dq;
  reg               bypass_next_hit;
  reg  [DESC_W-1:0] bypass_next_data;

  // Frame acceptance
  // Refuse a 257th outstanding frame, which would reuse the descriptor of the
  // oldest. The packer's window check normally stops a peer one frame
  // earlier, but it reads a registered flag and can overshoot by one.
  wire              frm_ring_full = (out_count[frm_peer] >= 9'd256) && !s_frm_flush;
  // Hold frames while a decision owns the write port or the retire queue is short.
  assign s_frm_ready = !dq_valid && ret_room && !frm_ring_full;
  wire frm_fire = s_frm_valid && s_frm_ready;
  wire frm_to_ring = frm_fire && !s_frm_flush && !down_flag_reg[frm_peer];
  wire frm_to_retire = frm_fire && !frm_to_ring;
  wire frm_wait = s_frm_valid && !s_frm_ready;
  assign s_frm_psn = next_psn[frm_peer];

  // Peer state of the ACK engine
  assign ack_look_base_psn = base_psn[ack_look_peer];
  assign ack_look_sent_low = sent_psn_reg[ack_look_peer][OUT_W-1:0];

  // Down scan registers
  reg [       1:0] dn_state;
  reg [PEER_W-1:0] dn_peer;
  reg [      23:0] dn_psn;
  reg [ OUT_W-1:0] dn_left;
  reg              dn_retry;

  // Lowest set bit of a peer mask
  function [PEER_W-1:0] first_peer;
    input [NUM_PEERS-1:0] mask;
    integer i;
    begin
      first_peer = {PEER_W{1'b0}};
      for (i = NUM_PEERS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) first_peer = i[PEER_W-1:0];
      end
    end
  endfunction

  // Read requests of the down scan and the base advance
  wire dn_rd_req = (dn_state == DN_SCAN) && (dn_left != {OUT_W{1'b0}});

  reg [NUM_PEERS-1:0] adv_candidates;
  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      adv_candidates[p] = adv_pending_reg[p] && (out_count[p] != {OUT_W{1'b0}});
    end
  end
  wire [PEER_W-1:0] adv_peer = first_peer(adv_candidates);
  wire adv_busy = (rq_valid && (rq_op == OP_ADV)) || (xq_valid && (xq_op == OP_ADV)) ||
      (dq_valid && (dq_op == OP_ADV));
  wire adv_rd_req = (adv_candidates != {NUM_PEERS{1'b0}}) && !adv_busy;

  // Read arbiter
  // Stop issuing while a frame waits, so the decision stage frees the write port.
  assign s_rchk_ready = !frm_wait;
  wire rchk_fire = s_rchk_valid && s_rchk_ready;
  wire grant_land = !frm_wait && !rchk_fire && land_valid && ret_room;
  wire grant_ack = !frm_wait && !rchk_fire && !land_valid && ret_room && ack_rd_req;
  wire grant_retx = !frm_wait && !rchk_fire && !land_valid && !ack_rd_req && retx_rd_req;
  wire grant_dn = !frm_wait && !rchk_fire && !land_valid && !ack_rd_req && !retx_rd_req &&
      ret_room && dn_rd_req;
  wire grant_adv = !frm_wait && !rchk_fire && !land_valid && !ack_rd_req && !retx_rd_req &&
      !dn_rd_req && adv_rd_req;
  assign land_pop = grant_land;
  assign ack_rd_grant = grant_ack;
  assign retx_rd_grant = grant_retx;

  always @(posedge clk) begin
    if (rst) begin
      rq_valid <= 1'b0;
    end else begin
      rq_valid <= rchk_fire || grant_land || grant_ack || grant_retx || grant_dn || grant_adv;
    end
  end

  always @(posedge clk) begin
    rq_flag <= grant_retx ? retx_rd_timeout : dn_retry;
    if (rchk_fire) begin
      rq_op   <= OP_RCHK;
      rq_peer <= s_rchk_peer;
      rq_psn  <= s_rchk_psn;
    end else if (grant_land) begin
      rq_op   <= OP_LAND;
      rq_peer <= land_data[24+:PEER_W];
      rq_psn  <= land_data[23:0];
    end else if (grant_ack) begin
      rq_op   <= OP_ACK;
      rq_peer <= ack_rd_peer;
      rq_psn  <= ack_rd_psn;
    end else if (grant_retx) begin
      rq_op   <= OP_RETX;
      rq_peer <= retx_rd_peer;
      rq_psn  <= retx_rd_psn;
    end else if (grant_dn) begin
      rq_op   <= OP_DOWN;
      rq_peer <= dn_peer;
      rq_psn  <= dn_psn;
    end else begin
      rq_op   <= OP_ADV;
      rq_peer <= adv_peer;
      rq_psn  <= base_psn[adv_peer];
    end
  end

  // Read stage
  // The RAM registers its inputs, so data returns two cycles after the
  // request and a write lands a cycle after it is made. Writes made in the
  // read cycle and the one after are caught by the bypass.
  assign desc_rd_en   = rq_valid;
  assign desc_rd_addr = {rq_peer, rq_psn[RING_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      xq_valid <= 1'b0;
      dq_valid <= 1'b0;
    end else begin
      xq_valid <= rq_valid;
      dq_valid <= xq_valid;
    end
  end

  always @(posedge clk) begin
    xq_op <= rq_op;
    xq_peer <= rq_peer;
    xq_psn <= rq_psn;
    xq_flag <= rq_flag;
    xq_kill <= peer_open_valid && (open_peer == rq_peer);
    bypass_read_hit <= desc_wr_en && (desc_wr_addr == desc_rd_addr);
    bypass_read_data <= desc_wr_data;
  end

  // Wait stage
  always @(posedge clk) begin
    dq_op <= xq_op;
    dq_peer <= xq_peer;
    dq_psn <= xq_psn;
    dq_flag <= xq_flag;
    dq_dist <= xq_psn - base_psn[xq_peer];
    dq_out <= out_count[xq_peer];
    dq_sent_out <= sent_psn_reg[xq_peer][OUT_W-1:0] - base_psn[xq_peer][OUT_W-1:0];
    dq_kill <= xq_kill || (peer_open_valid && (open_peer == xq_peer));
    bypass_read_hit_dq <= bypass_read_hit;
    bypass_read_data_dq <= bypass_read_data;
    bypass_next_hit <= desc_wr_en && (desc_wr_addr == {xq_peer, xq_psn[RING_W-1:0]});
    bypass_next_data <= desc_wr_data;
  end

  // Decision stage
  wire [DESC_W-1:0] dq_desc = bypass_next_hit ? bypass_next_data :
      bypass_read_hit_dq ? bypass_read_data_dq : desc_rd_data;
  wire [1:0] dq_state = dq_desc[D_STATE+:2];
  wire dq_has_resp = dq_desc[D_HAS_RESP];
  wire dq_in_window = (dq_dist[23:OUT_W] == {(24 - OUT_W) {1'b0}}) && (dq_dist[OUT_W-1:0] < dq_out);
  wire dq_dead = dq_kill || (peer_open_valid && (open_peer == dq_peer));
  wire dq_at_base = (dq_psn == base_psn[dq_peer]);
  wire dq_live = dq_valid && dq_in_window && !dq_dead;
  // Only frames below the sent PSN can be answered or acknowledged
  wire dq_in_sent = (dq_dist[OUT_W-1:0] < dq_sent_out);
  wire dq_live_sent = dq_live && dq_in_sent;

  wire rchk_answer = dq_live_sent && (dq_op == OP_RCHK) && (dq_state == ST_OPEN) && dq_has_resp;
  wire rchk_dup = dq_live && (dq_op == OP_RCHK) &&
      ((dq_state == ST_ANSWERED) || (dq_state == ST_RETIRED));
  wire land_retire = dq_live && (dq_op == OP_LAND) && (dq_state == ST_ANSWERED);
  wire ack_retire = dq_live_sent && (dq_op == OP_ACK) && (dq_state == ST_OPEN) && !dq_has_resp;
  wire down_retire = dq_live && (dq_op == OP_DOWN) && (dq_state == ST_OPEN);
  wire dq_retire = land_retire || ack_retire || down_retire;
  wire adv_free = dq_live && (dq_op == OP_ADV) && dq_at_base && (dq_state == ST_RETIRED);
  wire adv_stop = dq_valid && (dq_op == OP_ADV) && dq_at_base && !adv_free;
  wire dq_advance = adv_free || (dq_retire && dq_at_base);

  reg [1:0] dq_new_state;
  always @(*) begin
    if (rchk_answer) dq_new_state = ST_ANSWERED;
    else if (dq_advance) dq_new_state = ST_FREE;
    else dq_new_state = ST_RETIRED;
  end
  wire dq_write = rchk_answer || dq_retire || adv_free;

  // Descriptor writes
  wire [DESC_W-1:0] frm_desc;
  assign frm_desc[D_STATE+:2] = ST_OPEN;
  assign frm_desc[D_HEAD+:SLOT_W] = s_frm_head_slot;
  assign frm_desc[D_COUNT+:MR_REC_CNT_W] = s_frm_count;
  assign frm_desc[D_RESP+:MR_REC_CNT_W] = s_frm_resp_records;
  assign frm_desc[D_HAS_RESP] = (s_frm_resp_records != 7'd0);
  assign frm_desc[D_EPOCH+:MR_FEPOCH_W] = s_frm_epoch;
  assign frm_desc[D_RETRY+:4] = 4'd0;

  assign desc_wr_en = frm_to_ring || dq_write;
  assign desc_wr_addr = frm_to_ring ? {frm_peer, next_psn[frm_peer][RING_W-1:0]} :
      {dq_peer, dq_psn[RING_W-1:0]};
  assign desc_wr_data = frm_to_ring ? frm_desc : {dq_desc[DESC_W-1:2], dq_new_state};

  // Retire pushes: a flush frame at once, a ring frame from the decision stage
  assign ret_push_valid = frm_to_retire || dq_retire;
  assign {ret_push_head, ret_push_count, ret_push_resp, ret_push_epoch, ret_push_peer,
          ret_push_down, ret_push_retry} = frm_to_retire ?
      {s_frm_head_slot, s_frm_count, s_frm_resp_records, s_frm_epoch, s_frm_peer, 2'b10} :
      {dq_desc[D_HEAD+:SLOT_W], dq_desc[D_COUNT+:MR_REC_CNT_W], dq_desc[D_RESP+:MR_REC_CNT_W],
       dq_desc[D_EPOCH+:MR_FEPOCH_W], {{(8 - PEER_W) {1'b0}}, dq_peer}, down_retire,
       down_retire && dq_flag};

  // Retransmit read results
  assign retx_res_valid = dq_valid && (dq_op == OP_RETX);
  assign retx_res_send = dq_live_sent && (dq_op == OP_RETX) && (dq_state == ST_OPEN);
  assign retx_res_peer = dq_peer;
  assign retx_res_psn = dq_psn;
  assign retx_res_head = dq_desc[D_HEAD+:SLOT_W];
  assign retx_res_count = dq_desc[D_COUNT+:MR_REC_CNT_W];
  assign retx_res_timeout = dq_flag;

  // RESP check result
  reg rchk_rvalid_reg;
  reg rchk_ok_reg;
  reg dup_resp_reg;
  reg stray_resp_reg;
  always @(posedge clk) begin
    if (rst) begin
      rchk_rvalid_reg <= 1'b0;
      rchk_ok_reg <= 1'b0;
      dup_resp_reg <= 1'b0;
      stray_resp_reg <= 1'b0;
    end else begin
      rchk_rvalid_reg <= dq_valid && (dq_op == OP_RCHK);
      rchk_ok_reg <= rchk_answer;
      dup_resp_reg <= rchk_dup;
      stray_resp_reg <= dq_valid && (dq_op == OP_RCHK) && !rchk_answer && !rchk_dup;
    end
  end
  assign rchk_rvalid = rchk_rvalid_reg;
  assign rchk_ok = rchk_ok_reg;
  assign cnt_dup_resp = dup_resp_reg;
  assign cnt_stray_resp = stray_resp_reg;

  // Per-peer PSNs and counts
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst || (peer_open_valid && (open_peer == p[PEER_W-1:0]))) begin
        next_psn[p] <= OPEN_PSN;
        base_psn[p] <= OPEN_PSN;
        out_count[p] <= {OUT_W{1'b0}};
        answered_count[p] <= {OUT_W{1'b0}};
      end else begin
        if (frm_to_ring && (frm_peer == p[PEER_W-1:0])) begin
          next_psn[p]  <= next_psn[p] + 24'd1;
          out_count[p] <= out_count[p] + 1'b1;
        end
        if (dq_advance && (dq_peer == p[PEER_W-1:0])) begin
          base_psn[p]  <= base_psn[p] + 24'd1;
          out_count[p] <= out_count[p] - 1'b1;
        end
        if (rchk_answer && (dq_peer == p[PEER_W-1:0])) begin
          answered_count[p] <= answered_count[p] + 1'b1;
        end
        if (land_retire && (dq_peer == p[PEER_W-1:0])) begin
          answered_count[p] <= answered_count[p] - 1'b1;
        end
      end
    end
  end

  // Take no sent report of a peer that is down. A frame that had started on
  // the wire still reports its first beat after the down scan may have moved
  // the base past it.
  wire sent_take = sent_valid && !down_flag_reg[sent_peer];

  // Deadline events: a new frame sent with no sent frame unretired, and base advances
  assign tmr_sent_valid = sent_take && (base_psn[sent_peer] == sent_psn_reg[sent_peer]);
  assign tmr_sent_peer = sent_peer;
  assign tmr_adv_valid = dq_advance;
  assign tmr_adv_peer = dq_peer;
  assign exp_look_base_psn = base_psn[exp_look_peer];
  assign exp_look_any_sent = (base_psn[exp_look_peer] != sent_psn_reg[exp_look_peer]);
  assign adv_look_any_sent = (base_psn[adv_look_peer] != sent_psn_reg[adv_look_peer]);

  // Sent PSN per peer
  // Move the sent PSN along with a base that passes it, which only frames
  // retired by a down scan do, so base to sent never goes negative.
  wire [23:0] sent_psn_next = sent_psn + 24'd1;
  wire [23:0] dq_base_psn = base_psn[dq_peer];
  wire [23:0] dq_sent_psn = sent_psn_reg[dq_peer];
  wire dq_base_at_sent = (dq_base_psn == dq_sent_psn);

  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst || (peer_open_valid && (open_peer == p[PEER_W-1:0]))) begin
        sent_psn_reg[p] <= OPEN_PSN;
      end else if (sent_take && (sent_peer == p[PEER_W-1:0])) begin
        sent_psn_reg[p] <= sent_psn_next;
      end else if (dq_advance && dq_base_at_sent && (dq_peer == p[PEER_W-1:0])) begin
        sent_psn_reg[p] <= sent_psn_reg[p] + 24'd1;
      end
    end
  end

  // Peer flags
  wire [NUM_PEERS-1:0] open_mask = peer_open_valid ? ({{(NUM_PEERS - 1) {1'b0}}, 1'b1} << open_peer) :
      {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] down_mask = peer_down_valid ? ({{(NUM_PEERS - 1) {1'b0}}, 1'b1} << down_peer) :
      {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] dn_start_mask = (dn_state == DN_IDLE) && (scan_req_reg != {NUM_PEERS{1'b0}}) ?
      ({{(NUM_PEERS - 1) {1'b0}}, 1'b1} << first_peer(
      scan_req_reg
  )) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] adv_set_mask = dq_retire || dq_advance ?
      ({{(NUM_PEERS - 1) {1'b0}}, 1'b1} << dq_peer) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] adv_clear_mask = adv_stop ? ({{(NUM_PEERS - 1) {1'b0}}, 1'b1} << dq_peer) :
      {NUM_PEERS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      down_flag_reg <= {NUM_PEERS{1'b0}};
      scan_req_reg <= {NUM_PEERS{1'b0}};
      adv_pending_reg <= {NUM_PEERS{1'b0}};
    end else begin
      down_flag_reg <= (down_flag_reg | down_mask) & ~open_mask;
      scan_req_reg <= ((scan_req_reg & ~dn_start_mask) | down_mask) & ~open_mask;
      adv_pending_reg <= ((adv_pending_reg & ~adv_clear_mask) | adv_set_mask) & ~open_mask;
    end
  end

  // Down scan
  always @(posedge clk) begin
    if (rst) begin
      dn_state <= DN_IDLE;
    end else begin
      case (dn_state)
        DN_IDLE: begin
          if (scan_req_reg != {NUM_PEERS{1'b0}}) dn_state <= DN_CALC;
        end
        DN_CALC: begin
          dn_state <= DN_SCAN;
        end
        DN_SCAN: begin
          if ((dn_left == {OUT_W{1'b0}}) || ((dn_left == {{(OUT_W - 1) {1'b0}}, 1'b1}) && grant_dn))
            dn_state <= DN_IDLE;
        end
        default: dn_state <= DN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (dn_state)
      DN_IDLE: dn_peer <= first_peer(scan_req_reg);
      DN_CALC: begin
        dn_psn   <= base_psn[dn_peer];
        dn_left  <= out_count[dn_peer];
        dn_retry <= retry_exceeded[dn_peer];
      end
      DN_SCAN: begin
        if (grant_dn) begin
          dn_psn  <= dn_psn + 24'd1;
          dn_left <= dn_left - 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Window, busy and idle
  reg [NUM_PEERS-1:0] window_open;
  reg [NUM_PEERS-1:0] answered_busy;
  reg any_out;
  always @(*) begin
    any_out = 1'b0;
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      window_open[p] = (out_count[p] < 9'd255) && (out_count[p] < credit_window[9*p+:9]);
      answered_busy[p] = (answered_count[p] != {OUT_W{1'b0}}) || scan_req_reg[p] ||
          ((dn_state != DN_IDLE) && (dn_peer == p[PEER_W-1:0])) ||
          (rq_valid && (rq_op == OP_DOWN) && (rq_peer == p[PEER_W-1:0])) ||
          (xq_valid && (xq_op == OP_DOWN) && (xq_peer == p[PEER_W-1:0])) ||
          (dq_valid && (dq_op == OP_DOWN) && (dq_peer == p[PEER_W-1:0]));
      any_out = any_out || (out_count[p] != {OUT_W{1'b0}});
    end
  end
  assign rel_window_open = window_open;
  assign peer_answered_busy = answered_busy;
  assign ring_idle = !any_out && (dn_state == DN_IDLE) && (scan_req_reg == {NUM_PEERS{1'b0}}) &&
      !land_valid && !rq_valid && !xq_valid && !dq_valid;

  // Flat copies of the per-peer counts for the bound checker
  reg [NUM_PEERS*OUT_W-1:0] out_flat;
  reg [NUM_PEERS*OUT_W-1:0] answered_flat;
  reg [NUM_PEERS*24-1:0] sent_out_flat;
  always @(*) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      out_flat[p*OUT_W+:OUT_W] = out_count[p];
      answered_flat[p*OUT_W+:OUT_W] = answered_count[p];
      sent_out_flat[p*24+:24] = sent_psn_reg[p] - base_psn[p];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, land_push_ready, land_count, out_flat, answered_flat, sent_out_flat};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
