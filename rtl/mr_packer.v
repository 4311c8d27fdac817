// Packer and TX scheduler of one lane
module mr_packer #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10,
    parameter integer RD_TAGS = 64,
    parameter integer RESP_CREDIT = 32,
    parameter integer PAYLOAD_BYTES = 16384
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [12:0] cfg_mtu,
    input wire [15:0] cfg_hold,
    input wire [15:0] cfg_drr_quantum,

    input wire [NUM_PEERS-1:0] peer_up,
    input wire                 peer_open_valid,
    input wire [          7:0] peer_open_index,
    input wire                 peer_down_valid,
    input wire [          7:0] peer_down_index,

    // Dispatch from the issue window
    input  wire              s_app_valid,
    output wire              s_app_ready,
    input  wire [SLOT_W-1:0] s_app_slot,
    input  wire [       7:0] s_app_peer,
    input  wire [       3:0] s_app_opcode,
    input  wire [      12:0] s_app_length,
    input  wire [       1:0] s_app_epoch,
    input  wire [      15:0] s_app_aseq,

    // Fence epochs
    input  wire [1:0] epoch_cur,
    input  wire       form_next_ok,
    input  wire       fence_waiting,
    output wire       formed_valid,
    output wire [1:0] formed_epoch,
    output wire [6:0] formed_count,

    // Frame descriptors to reliability
    output wire              m_frm_valid,
    input  wire              m_frm_ready,
    output wire [       7:0] m_frm_peer,
    output wire [SLOT_W-1:0] m_frm_head_slot,
    output wire [       6:0] m_frm_count,
    output wire [       6:0] m_frm_resp_records,
    output wire [       1:0] m_frm_epoch,
    output wire              m_frm_flush,
    input  wire [      23:0] m_frm_psn,

    input wire [NUM_PEERS-1:0] rel_window_open,
    input wire                 credit_ret_valid,
    input wire [          7:0] credit_ret_peer,
    input wire [          6:0] credit_ret_records,

    // Frames to send again
    input  wire              s_retx_valid,
    output wire              s_retx_ready,
    input  wire [       7:0] s_retx_peer,
    input  wire [      23:0] s_retx_psn,
    input  wire [SLOT_W-1:0] s_retx_head_slot,
    input  wire [       6:0] s_retx_count,
    output wire              retx_fetched,

    // Slot walks for reliability (second next-slot copy)
    input  wire              s_walk_valid,
    output wire              s_walk_ready,
    input  wire [SLOT_W-1:0] s_walk_slot,
    input  wire [       6:0] s_walk_count,
    output wire              m_walk_valid,
    input  wire              m_walk_ready,
    output wire [SLOT_W-1:0] m_walk_slot,
    output wire              m_walk_last,

    // WQE image read port 0
    output wire              m_img_valid,
    input  wire              m_img_ready,
    output wire [SLOT_W-1:0] m_img_slot,
    input  wire              img_rvalid,
    input  wire [    1023:0] img_rdata,

    // Payload read client
    output wire              m_rd_arvalid,
    input  wire              m_rd_arready,
    output wire [      63:0] m_rd_araddr,
    output wire [       7:0] m_rd_arlen,
    output wire [       7:0] m_rd_arid,
    input  wire              m_rd_rvalid,
    output wire              m_rd_rready,
    input  wire [DATA_W-1:0] m_rd_rdata,
    input  wire [       7:0] m_rd_rid,
    input  wire              m_rd_rlast,
    input  wire [       1:0] m_rd_rresp,

    // REQ frames to the TX arbiter
    output wire              m_frame_valid,
    input  wire              m_frame_ready,
    output wire [       7:0] m_frame_peer,
    output wire [      23:0] m_frame_psn,
    output wire [       6:0] m_frame_records,
    output wire [      12:0] m_frame_bytes,
    output wire              m_body_valid,
    input  wire              m_body_ready,
    output wire [DATA_W-1:0] m_body_data,
    output wire              m_body_last,
    output wire              m_frame_retx,

    output wire [NUM_PEERS-1:0] peer_tx_busy,
    output wire                 packer_idle
);
  `include "mr_defs.vh"

  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam integer UNIT_W = $clog2(PAYLOAD_BYTES / 16);
  localparam integer ROW_W = $clog2(PAYLOAD_BYTES / (DATA_W / 8));
  localparam integer FRAME_W = 5;
  localparam integer REC_W = 1 + FRAME_W + SLOT_W + 4 + 13 + 16 + UNIT_W;

  // Frame numbers past formation carry one more bit for the spare frame
  localparam integer FID_W = FRAME_W + 1;
  localparam integer REC_X_W = REC_W + 1;
  localparam integer REQ_W = 1 + FID_W + 64 + 13 + UNIT_W + 4;

  // Spare region, one frame body of the largest size in an even number of rows
  localparam integer BODY_MAX = MR_MAX_FRAME_BYTES - MR_HDR_BYTES;
  localparam integer SPARE_ROWS = 2 * ((BODY_MAX + 2 * (DATA_W / 8) - 1) / (2 * (DATA_W / 8)));

  wire [          8:0] mtu_units = cfg_mtu[12:4];

  // Queues
  wire                 pop_start;
  wire                 pop_hold;
  wire                 pop_take;
  wire [   PEER_W-1:0] pop_peer;
  wire                 pop_linked;
  wire                 sel_nonempty;
  wire [   SLOT_W-1:0] cur_slot;
  wire [          3:0] cur_opcode;
  wire [         12:0] cur_length;
  wire [          1:0] cur_epoch;
  wire [         15:0] cur_aseq;
  wire [          8:0] cur_req_units;
  wire [          8:0] cur_resp_units;
  wire [NUM_PEERS-1:0] nonempty;
  wire [NUM_PEERS-1:0] full;
  wire [NUM_PEERS-1:0] expired;
  wire                 append_busy;
  wire                 rwalk_req_valid;
  wire                 rwalk_req_ready;
  wire [   SLOT_W-1:0] rwalk_req_slot;
  wire [          6:0] rwalk_req_count;
  wire                 rwalk_valid;
  wire                 rwalk_ready;
  wire [   SLOT_W-1:0] rwalk_slot;
  wire                 rwalk_last;
  wire [          3:0] rwalk_opcode;
  wire [         12:0] rwalk_length;
  wire [          1:0] rwalk_epoch;
  wire [         15:0] rwalk_aseq;
  wire [          8:0] rwalk_req_units;

  mr_tx_queues #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W)
  ) u_queues (
      .clk(clk),
      .rst(rst),
      .cfg_hold(cfg_hold),
      .mtu_units(mtu_units),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .peer_up(peer_up),
      .rel_window_open(rel_window_open),
      .s_app_valid(s_app_valid),
      .s_app_ready(s_app_ready),
      .s_app_slot(s_app_slot),
      .s_app_peer(s_app_peer[PEER_W-1:0]),
      .s_app_opcode(s_app_opcode),
      .s_app_length(s_app_length),
      .s_app_epoch(s_app_epoch),
      .s_app_aseq(s_app_aseq),
      .pop_start(pop_start),
      .pop_hold(pop_hold),
      .pop_take(pop_take),
      .pop_peer(pop_peer),
      .pop_linked(pop_linked),
      .sel_nonempty(sel_nonempty),
      .cur_slot(cur_slot),
      .cur_opcode(cur_opcode),
      .cur_length(cur_length),
      .cur_epoch(cur_epoch),
      .cur_aseq(cur_aseq),
      .cur_req_units(cur_req_units),
      .cur_resp_units(cur_resp_units),
      .nonempty(nonempty),
      .full(full),
      .expired(expired),
      .append_busy(append_busy),
      .s_walk_valid(s_walk_valid),
      .s_walk_ready(s_walk_ready),
      .s_walk_slot(s_walk_slot),
      .s_walk_count(s_walk_count),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_slot(m_walk_slot),
      .m_walk_last(m_walk_last),
      .s_rwalk_valid(rwalk_req_valid),
      .s_rwalk_ready(rwalk_req_ready),
      .s_rwalk_slot(rwalk_req_slot),
      .s_rwalk_count(rwalk_req_count),
      .m_rwalk_valid(rwalk_valid),
      .m_rwalk_ready(rwalk_ready),
      .m_rwalk_slot(rwalk_slot),
      .m_rwalk_last(rwalk_last),
      .m_rwalk_opcode(rwalk_opcode),
      .m_rwalk_length(rwalk_length),
      .m_rwalk_epoch(rwalk_epoch),
      .m_rwalk_aseq(rwalk_aseq),
      .m_rwalk_req_units(rwalk_req_units)
  );

  // Scheduler
  wire [NUM_PEERS-1:0] peer_form_hold;
  wire                 pick_valid;
  wire [   PEER_W-1:0] pick_peer;
  wire                 pick_flush;
  wire                 pick_take;
  wire                 close_valid;
  wire [   PEER_W-1:0] close_peer;
  wire [         12:0] close_bytes;
  wire                 abort_valid;
  wire                 abort_room;
  wire [   PEER_W-1:0] abort_peer;

  mr_tx_sched #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W)
  ) u_sched (
      .clk(clk),
      .rst(rst),
      .cfg_drr_quantum(cfg_drr_quantum),
      .nonempty(nonempty),
      .full(full),
      .expired(expired),
      .peer_up(peer_up),
      .rel_window_open(rel_window_open),
      .form_hold(peer_form_hold),
      .fence_waiting(fence_waiting),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .pick_valid(pick_valid),
      .pick_peer(pick_peer),
      .pick_flush(pick_flush),
      .pick_take(pick_take),
      .close_valid(close_valid),
      .close_peer(close_peer),
      .close_bytes(close_bytes),
      .abort_valid(abort_valid),
      .abort_room(abort_room),
      .abort_peer(abort_peer)
  );

  // Formation
  wire                 rec_valid;
  wire                 rec_ready;
  wire [    REC_W-1:0] rec_data;
  wire                 release_valid;
  wire [     UNIT_W:0] release_units;
  wire                 frames_room;
  wire                 alloc_valid;
  wire                 done_valid;
  wire [   PEER_W-1:0] done_peer;
  wire                 push_valid;
  wire [  FRAME_W-1:0] push_frame;
  wire [         23:0] push_psn;
  wire [   PEER_W-1:0] push_peer;
  wire [          6:0] push_records;
  wire [          8:0] push_units;
  wire [    ROW_W-1:0] push_row;
  wire [          1:0] push_epoch;
  wire [NUM_PEERS-1:0] peer_frames_busy;
  wire                 form_idle;
  wire [          7:0] credit_used_sel;

  mr_tx_form #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W),
      .RESP_CREDIT(RESP_CREDIT),
      .UNIT_W(UNIT_W),
      .ROW_W(ROW_W),
      .FRAME_W(FRAME_W),
      .REC_W(REC_W)
  ) u_form (
      .clk(clk),
      .rst(rst),
      .mtu_units(mtu_units),
      .epoch_cur(epoch_cur),
      .form_next_ok(form_next_ok),
      .peer_up(peer_up),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index[PEER_W-1:0]),
      .pick_valid(pick_valid),
      .pick_peer(pick_peer),
      .pick_flush(pick_flush),
      .pick_take(pick_take),
      .close_valid(close_valid),
      .close_peer(close_peer),
      .close_bytes(close_bytes),
      .abort_valid(abort_valid),
      .abort_room(abort_room),
      .abort_peer(abort_peer),
      .pop_start(pop_start),
      .pop_hold(pop_hold),
      .pop_take(pop_take),
      .pop_peer(pop_peer),
      .pop_linked(pop_linked),
      .sel_nonempty(sel_nonempty),
      .cur_slot(cur_slot),
      .cur_opcode(cur_opcode),
      .cur_length(cur_length),
      .cur_epoch(cur_epoch),
      .cur_aseq(cur_aseq),
      .cur_req_units(cur_req_units),
      .cur_resp_units(cur_resp_units),
      .m_rec_valid(rec_valid),
      .m_rec_ready(rec_ready),
      .m_rec_data(rec_data),
      .release_valid(release_valid),
      .release_units(release_units),
      .frames_room(frames_room),
      .alloc_valid(alloc_valid),
      .done_valid(done_valid),
      .done_peer(done_peer),
      .m_frm_valid(m_frm_valid),
      .m_frm_ready(m_frm_ready),
      .m_frm_peer(m_frm_peer),
      .m_frm_head_slot(m_frm_head_slot),
      .m_frm_count(m_frm_count),
      .m_frm_resp_records(m_frm_resp_records),
      .m_frm_epoch(m_frm_epoch),
      .m_frm_flush(m_frm_flush),
      .m_frm_psn(m_frm_psn),
      .formed_valid(formed_valid),
      .formed_epoch(formed_epoch),
      .formed_count(formed_count),
      .push_valid(push_valid),
      .push_frame(push_frame),
      .push_psn(push_psn),
      .push_peer(push_peer),
      .push_records(push_records),
      .push_units(push_units),
      .push_row(push_row),
      .push_epoch(push_epoch),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer[PEER_W-1:0]),
      .credit_ret_records(credit_ret_records),
      .peer_frames_busy(peer_frames_busy),
      .peer_form_hold(peer_form_hold),
      .form_idle(form_idle),
      .credit_used_sel(credit_used_sel)
  );

  // Frames sent again
  wire               spare_free;
  wire               spare_start_valid;
  wire [ PEER_W-1:0] spare_start_peer;
  wire [       23:0] spare_start_psn;
  wire [        6:0] spare_start_records;
  wire               spare_push_valid;
  wire [        8:0] spare_push_units;
  wire               retx_rec_valid;
  wire               retx_rec_ready;
  wire [REC_X_W-1:0] retx_rec_data;
  wire               retx_busy;
  wire               issued_valid;
  wire [  FID_W-1:0] issued_frame;

  mr_tx_retx #(
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W),
      .UNIT_W(UNIT_W),
      .FID_W (FID_W),
      .REC_W (REC_X_W)
  ) u_retx (
      .clk(clk),
      .rst(rst),
      .s_retx_valid(s_retx_valid),
      .s_retx_ready(s_retx_ready),
      .s_retx_peer(s_retx_peer[PEER_W-1:0]),
      .s_retx_psn(s_retx_psn),
      .s_retx_head_slot(s_retx_head_slot),
      .s_retx_count(s_retx_count),
      .spare_free(spare_free),
      .start_valid(spare_start_valid),
      .start_peer(spare_start_peer),
      .start_psn(spare_start_psn),
      .start_records(spare_start_records),
      .push_valid(spare_push_valid),
      .push_units(spare_push_units),
      .m_rwalk_valid(rwalk_req_valid),
      .m_rwalk_ready(rwalk_req_ready),
      .m_rwalk_slot(rwalk_req_slot),
      .m_rwalk_count(rwalk_req_count),
      .s_rwalk_valid(rwalk_valid),
      .s_rwalk_ready(rwalk_ready),
      .s_rwalk_slot(rwalk_slot),
      .s_rwalk_last(rwalk_last),
      .s_rwalk_opcode(rwalk_opcode),
      .s_rwalk_length(rwalk_length),
      .s_rwalk_aseq(rwalk_aseq),
      .s_rwalk_req_units(rwalk_req_units),
      .m_rec_valid(retx_rec_valid),
      .m_rec_ready(retx_rec_ready),
      .m_rec_data(retx_rec_data),
      .busy(retx_busy)
  );

  // Merge the records of both paths. Records of the frame sent again go
  // first, and a new frame's records may be split around them because each
  // record carries its own frame number. A record refused by the writer
  // stays presented until taken.
  reg                merge_hold_reg;
  reg                merge_retx_reg;
  wire               build_rec_ready;
  wire               merge_retx = merge_hold_reg ? merge_retx_reg : retx_rec_valid;
  wire               build_rec_valid = merge_retx ? retx_rec_valid : rec_valid;
  wire [REC_X_W-1:0] rec_ext = {rec_data[REC_W-1], 1'b0, rec_data[REC_W-2:0]};
  wire [REC_X_W-1:0] build_rec_data = merge_retx ? retx_rec_data : rec_ext;

  assign retx_rec_ready = build_rec_ready && merge_retx;
  assign rec_ready = build_rec_ready && !merge_retx;

  always @(posedge clk) begin
    if (rst) begin
      merge_hold_reg <= 1'b0;
      merge_retx_reg <= 1'b0;
    end else begin
      merge_hold_reg <= build_rec_valid && !build_rec_ready;
      merge_retx_reg <= merge_retx;
    end
  end

  // Record writer
  wire [            1:0] fetch_wr_en;
  wire [2*(ROW_W-1)-1:0] fetch_wr_row;
  wire [   2*DATA_W-1:0] fetch_wr_data;
  wire [ 2*DATA_W/8-1:0] fetch_wr_be;
  wire                   fetch_wr_spare;
  wire [            1:0] build_wr_en;
  wire [2*(ROW_W-1)-1:0] build_wr_row;
  wire [   2*DATA_W-1:0] build_wr_data;
  wire [ 2*DATA_W/8-1:0] build_wr_be;
  wire                   build_wr_spare;
  wire                   req_valid;
  wire                   req_ready;
  wire [      REQ_W-1:0] req_data;
  wire                   build_busy;

  mr_tx_build #(
      .DATA_W (DATA_W),
      .SLOT_W (SLOT_W),
      .UNIT_W (UNIT_W),
      .ROW_W  (ROW_W),
      .FRAME_W(FID_W),
      .REC_W  (REC_X_W),
      .REQ_W  (REQ_W)
  ) u_build (
      .clk(clk),
      .rst(rst),
      .s_rec_valid(build_rec_valid),
      .s_rec_ready(build_rec_ready),
      .s_rec_data(build_rec_data),
      .m_img_valid(m_img_valid),
      .m_img_ready(m_img_ready),
      .m_img_slot(m_img_slot),
      .img_rvalid(img_rvalid),
      .img_rdata(img_rdata),
      .bank_busy(fetch_wr_en),
      .wr_en(build_wr_en),
      .wr_row(build_wr_row),
      .wr_data(build_wr_data),
      .wr_be(build_wr_be),
      .wr_spare(build_wr_spare),
      .m_req_valid(req_valid),
      .m_req_ready(req_ready),
      .m_req_data(req_data),
      .busy(build_busy)
  );

  // Payload reads
  wire             inc_valid;
  wire [FID_W-1:0] inc_frame;
  wire             dec_valid;
  wire [FID_W-1:0] dec_frame;
  wire             fetch_busy;

  mr_payload_fetch #(
      .DATA_W (DATA_W),
      .RD_TAGS(RD_TAGS),
      .UNIT_W (UNIT_W),
      .ROW_W  (ROW_W),
      .FRAME_W(FID_W),
      .REQ_W  (REQ_W)
  ) u_fetch (
      .clk(clk),
      .rst(rst),
      .s_req_valid(req_valid),
      .s_req_ready(req_ready),
      .s_req_data(req_data),
      .m_rd_arvalid(m_rd_arvalid),
      .m_rd_arready(m_rd_arready),
      .m_rd_araddr(m_rd_araddr),
      .m_rd_arlen(m_rd_arlen),
      .m_rd_arid(m_rd_arid),
      .m_rd_rvalid(m_rd_rvalid),
      .m_rd_rready(m_rd_rready),
      .m_rd_rdata(m_rd_rdata),
      .m_rd_rid(m_rd_rid),
      .m_rd_rlast(m_rd_rlast),
      .m_rd_rresp(m_rd_rresp),
      .issued_valid(issued_valid),
      .issued_frame(issued_frame),
      .inc_valid(inc_valid),
      .inc_frame(inc_frame),
      .dec_valid(dec_valid),
      .dec_frame(dec_frame),
      .wr_en(fetch_wr_en),
      .wr_row(fetch_wr_row),
      .wr_data(fetch_wr_data),
      .wr_be(fetch_wr_be),
      .wr_spare(fetch_wr_spare),
      .busy(fetch_busy)
  );

  // Frame stream
  wire                 table_empty;
  wire                 held_offer;
  wire [NUM_PEERS-1:0] spare_busy;

  mr_tx_out #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .UNIT_W(UNIT_W),
      .ROW_W(ROW_W),
      .FRAME_W(FRAME_W),
      .SPARE_ROWS(SPARE_ROWS)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .epoch_cur(epoch_cur),
      .peer_up(peer_up),
      .alloc_valid(alloc_valid),
      .frames_room(frames_room),
      .push_valid(push_valid),
      .push_frame(push_frame),
      .push_psn(push_psn),
      .push_peer(push_peer),
      .push_records(push_records),
      .push_units(push_units),
      .push_row(push_row),
      .push_epoch(push_epoch),
      .issued_valid(issued_valid),
      .issued_frame(issued_frame),
      .inc_valid(inc_valid),
      .inc_frame(inc_frame),
      .dec_valid(dec_valid),
      .dec_frame(dec_frame),
      .spare_start_valid(spare_start_valid),
      .spare_start_peer(spare_start_peer),
      .spare_start_psn(spare_start_psn),
      .spare_start_records(spare_start_records),
      .spare_push_valid(spare_push_valid),
      .spare_push_units(spare_push_units),
      .spare_free(spare_free),
      .spare_fetched(retx_fetched),
      .fetch_wr_en(fetch_wr_en),
      .fetch_wr_row(fetch_wr_row),
      .fetch_wr_data(fetch_wr_data),
      .fetch_wr_be(fetch_wr_be),
      .fetch_wr_spare(fetch_wr_spare),
      .build_wr_en(build_wr_en),
      .build_wr_row(build_wr_row),
      .build_wr_data(build_wr_data),
      .build_wr_be(build_wr_be),
      .build_wr_spare(build_wr_spare),
      .release_valid(release_valid),
      .release_units(release_units),
      .done_valid(done_valid),
      .done_peer(done_peer),
      .m_frame_valid(m_frame_valid),
      .m_frame_ready(m_frame_ready),
      .m_frame_peer(m_frame_peer),
      .m_frame_psn(m_frame_psn),
      .m_frame_records(m_frame_records),
      .m_frame_bytes(m_frame_bytes),
      .m_body_valid(m_body_valid),
      .m_body_ready(m_body_ready),
      .m_body_data(m_body_data),
      .m_body_last(m_body_last),
      .m_frame_retx(m_frame_retx),
      .table_empty(table_empty),
      .held_offer(held_offer),
      .spare_busy(spare_busy)
  );

  assign peer_tx_busy = nonempty | peer_frames_busy | spare_busy;
  assign packer_idle = !append_busy && !(|nonempty) && form_idle && table_empty && !build_busy &&
                       !fetch_busy && !retx_busy && spare_free;

  // Inputs this lane does not use
  wire unused_ok = &{
    1'b0,
    cfg_enable,
    cfg_mtu[3:0],
    peer_down_valid,
    peer_down_index,
    peer_open_index[7:PEER_W],
    s_app_peer[7:PEER_W],
    s_retx_peer[7:PEER_W],
    rwalk_epoch,
    credit_ret_peer[7:PEER_W],
    held_offer,
    credit_used_sel
  };

endmodule
