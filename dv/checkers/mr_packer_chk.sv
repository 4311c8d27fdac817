// Packer checks
module mr_packer_chk #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10,
    parameter integer UNITS = 1024,
    parameter integer ROW_W = 8,
    parameter integer SPARE_ROWS = 80,
    parameter integer RESP_CREDIT = 32
) (
    input logic clk,
    input logic rst,

    input logic [1:0] epoch_cur,

    input logic              m_frm_valid,
    input logic              m_frm_ready,
    input logic [       7:0] m_frm_peer,
    input logic [SLOT_W-1:0] m_frm_head_slot,
    input logic [       6:0] m_frm_count,
    input logic [       6:0] m_frm_resp_records,
    input logic [       1:0] m_frm_epoch,
    input logic              m_frm_flush,

    input logic              m_walk_valid,
    input logic              m_walk_ready,
    input logic [SLOT_W-1:0] m_walk_slot,
    input logic              m_walk_last,

    input logic              m_img_valid,
    input logic              m_img_ready,
    input logic [SLOT_W-1:0] m_img_slot,
    input logic              img_rvalid,
    input logic              img_expect,

    input logic        m_rd_arvalid,
    input logic        m_rd_arready,
    input logic [63:0] m_rd_araddr,
    input logic [ 7:0] m_rd_arlen,
    input logic [ 7:0] m_rd_arid,

    input logic              m_frame_valid,
    input logic              m_frame_ready,
    input logic [       7:0] m_frame_peer,
    input logic [      23:0] m_frame_psn,
    input logic [       6:0] m_frame_records,
    input logic [      12:0] m_frame_bytes,
    input logic              m_body_valid,
    input logic              m_body_ready,
    input logic [DATA_W-1:0] m_body_data,
    input logic              m_body_last,

    // FIFOs filled on reserved space
    input logic rec_push,
    input logic rec_full,
    input logic desc_push,
    input logic desc_full,
    input logic img_push,
    input logic img_full,
    input logic tag_push,
    input logic tag_full,
    input logic tag_pop,
    input logic tag_empty,
    input logic body_push,
    input logic body_full,

    // Counters and invariants
    input logic        credit_ret_valid,
    input logic [ 6:0] credit_ret_records,
    input logic [ 7:0] credit_used,
    input logic [ 9:0] credit_stale,
    input logic        credit_start,
    input logic [ 7:0] credit_start_used,
    input logic        credit_open,
    input logic        credit_open_close,
    input logic        pend_dec,
    input logic [ 7:0] pend_count,
    input logic [10:0] free_units,
    input logic        take_joined,
    input logic [ 1:0] take_epoch,
    input logic [ 1:0] frame_epoch,
    input logic        held_offer,
    input logic [ 1:0] build_wr_en,
    input logic [ 1:0] fetch_wr_en,

    // Frames sent again
    input logic              s_retx_valid,
    input logic              s_retx_ready,
    input logic [       7:0] s_retx_peer,
    input logic [      23:0] s_retx_psn,
    input logic [SLOT_W-1:0] s_retx_head_slot,
    input logic [       6:0] s_retx_count,
    input logic              m_frame_retx,
    input logic              retx_fetched,
    input logic              retx_walking,
    input logic              spare_free,
    input logic              spare_live,
    input logic [      23:0] spare_psn,
    input logic              spare_ready,
    input logic              head_offer,
    input logic              cur_spare,
    input logic              build_wr_spare,
    input logic              fetch_wr_spare,
    input logic [ ROW_W-2:0] build_wr_row0,
    input logic [ ROW_W-2:0] build_wr_row1,
    input logic [ ROW_W-2:0] fetch_wr_row0,
    input logic [ ROW_W-2:0] fetch_wr_row1,
    input logic              form_rec_spare,
    input logic              form_rec_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Handshake stability
  a_frm_stable :
  assert property (m_frm_valid && !m_frm_ready |=> m_frm_valid && $stable(
      {m_frm_peer, m_frm_head_slot, m_frm_count, m_frm_resp_records, m_frm_epoch, m_frm_flush}
  ));
  a_walk_stable :
  assert property (m_walk_valid && !m_walk_ready |=> m_walk_valid && $stable(
      {m_walk_slot, m_walk_last}
  ));
  a_img_stable :
  assert property (m_img_valid && !m_img_ready |=> m_img_valid && $stable(m_img_slot));
  a_ar_stable :
  assert property (m_rd_arvalid && !m_rd_arready |=> m_rd_arvalid && $stable(
      {m_rd_araddr, m_rd_arlen, m_rd_arid}
  ));
  a_frame_stable :
  assert property (m_frame_valid && !m_frame_ready |=> m_frame_valid && $stable(
      {m_frame_peer, m_frame_psn, m_frame_records, m_frame_bytes}
  ));
  a_body_stable :
  assert property (m_body_valid && !m_body_ready |=> m_body_valid && $stable(
      {m_body_data, m_body_last}
  ));

  // Image data returns two cycles after each accepted read
  a_img_return :
  assert property (img_rvalid == img_expect);

  // FIFOs written on reserved space never overflow
  a_rec_overflow :
  assert property (!(rec_push && rec_full));
  a_desc_overflow :
  assert property (!(desc_push && desc_full));
  a_img_overflow :
  assert property (!(img_push && img_full));
  a_tag_overflow :
  assert property (!(tag_push && tag_full));
  a_tag_underflow :
  assert property (!(tag_pop && tag_empty));
  a_body_overflow :
  assert property (!(body_push && body_full));

  // Counters never underflow. A return is charged to the stale credit of an
  // earlier session while any is left, and to the session's own otherwise.
  a_credit_underflow :
  assert property (credit_ret_valid && credit_stale == 10'd0 |->
                   {1'b0, credit_ret_records} <= credit_used);
  a_credit_stale_underflow :
  assert property (credit_ret_valid && credit_stale != 10'd0 |->
                   {3'b000, credit_ret_records} <= credit_stale)
  else $error("packer: credit return larger than the stale credit of its peer");
  a_credit_range :
  assert property (credit_start |-> credit_start_used <= RESP_CREDIT)
  else $error("packer: frame started with more response credit used than the peer has");
  a_credit_open_close :
  assert property (credit_open |-> !credit_open_close)
  else $error("packer: frame holding response credit closed as its peer opened");
  a_pending_underflow :
  assert property (pend_dec |-> pend_count != 8'd0);
  a_free_range :
  assert property (free_units <= UNITS);

  // One epoch a frame, and a held frame is never offered
  a_single_epoch :
  assert property (take_joined |-> take_epoch == frame_epoch);
  a_held_offer :
  assert property (!held_offer);

  // Retransmit requests hold until taken, and are taken only into a free
  // spare region
  a_retx_stable :
  assert property (s_retx_valid && !s_retx_ready |=> s_retx_valid && $stable(
      {s_retx_peer, s_retx_psn, s_retx_head_slot, s_retx_count}
  ))
  else $error("packer: retransmit request changed before ready");
  a_retx_free :
  assert property (s_retx_valid && s_retx_ready |-> spare_free && s_retx_count != 7'd0)
  else $error("packer: retransmit request taken while the spare region is in use");

  // The fetch of a frame sent again is reported while its spare frame is
  // still in the region and its slot walk is over
  a_retx_fetched_live :
  assert property (retx_fetched |-> spare_live && !retx_walking)
  else $error("packer: reads reported with no frame being built again");

  // The spare region holds only the frame sent again, and new frames never
  // use it
  a_spare_form :
  assert property (form_rec_valid |-> !form_rec_spare)
  else $error("packer: new frame record addressed to the spare region");
  a_spare_write_live :
  assert property (((|build_wr_en) && build_wr_spare) || ((|fetch_wr_en) && fetch_wr_spare) |->
                   spare_live)
  else $error("packer: spare region written with no frame to send again");
  a_spare_rows :
  assert property (((build_wr_en[0] && build_wr_spare) |-> build_wr_row0 < SPARE_ROWS / 2) and
                   ((build_wr_en[1] && build_wr_spare) |-> build_wr_row1 < SPARE_ROWS / 2) and
                   ((fetch_wr_en[0] && fetch_wr_spare) |-> fetch_wr_row0 < SPARE_ROWS / 2) and
                   ((fetch_wr_en[1] && fetch_wr_spare) |-> fetch_wr_row1 < SPARE_ROWS / 2))
  else $error("packer: write past the spare region");

  // A complete frame sent again goes ahead of new frames, with its own PSN
  a_spare_first :
  assert property (head_offer |-> !spare_ready)
  else $error("packer: new frame offered ahead of a complete frame to send again");
  a_retx_offer :
  assert property (m_frame_valid && m_frame_retx |-> spare_live && m_frame_psn == spare_psn)
  else $error("packer: frame flagged as sent again is not the spare frame");

  // The record writer uses only banks free of payload writes
  a_bank_share :
  assert property ((build_wr_en & fetch_wr_en) == 2'b00);

endmodule

bind mr_packer mr_packer_chk #(
    .DATA_W(DATA_W),
    .SLOT_W(SLOT_W),
    .UNITS(PAYLOAD_BYTES / 16),
    .ROW_W(ROW_W),
    .SPARE_ROWS(SPARE_ROWS),
    .RESP_CREDIT(RESP_CREDIT)
) u_packer_chk (
    .clk(clk),
    .rst(rst),
    .epoch_cur(epoch_cur),
    .m_frm_valid(m_frm_valid),
    .m_frm_ready(m_frm_ready),
    .m_frm_peer(m_frm_peer),
    .m_frm_head_slot(m_frm_head_slot),
    .m_frm_count(m_frm_count),
    .m_frm_resp_records(m_frm_resp_records),
    .m_frm_epoch(m_frm_epoch),
    .m_frm_flush(m_frm_flush),
    .m_walk_valid(m_walk_valid),
    .m_walk_ready(m_walk_ready),
    .m_walk_slot(m_walk_slot),
    .m_walk_last(m_walk_last),
    .m_img_valid(m_img_valid),
    .m_img_ready(m_img_ready),
    .m_img_slot(m_img_slot),
    .img_rvalid(img_rvalid),
    .img_expect(u_build.pipe2_valid && !u_build.pipe2_marker),
    .m_rd_arvalid(m_rd_arvalid),
    .m_rd_arready(m_rd_arready),
    .m_rd_araddr(m_rd_araddr),
    .m_rd_arlen(m_rd_arlen),
    .m_rd_arid(m_rd_arid),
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
    .rec_push(u_form.rec_push),
    .rec_full(!u_form.rec_s_ready),
    .desc_push(u_form.closing),
    .desc_full(!u_form.desc_s_ready),
    .img_push(u_build.pipe2_valid && !u_build.img_direct),
    .img_full(!u_build.img_s_ready),
    .tag_push(u_fetch.tag_free_valid || u_fetch.init_push),
    .tag_full(!u_fetch.tag_s_ready),
    .tag_pop(u_fetch.tag_take),
    .tag_empty(!u_fetch.tag_valid),
    .body_push(u_out.rd_d_valid),
    .body_full(!u_out.body_s_ready),
    .credit_ret_valid(credit_ret_valid),
    .credit_ret_records(credit_ret_records),
    .credit_used(u_form.credit_used_reg[credit_ret_peer[PEER_W-1:0]]),
    .credit_stale(u_form.credit_stale_reg[credit_ret_peer[PEER_W-1:0]]),
    .credit_start(u_form.start),
    .credit_start_used(u_form.credit_used_reg[u_form.pick_peer]),
    .credit_open(peer_open_valid),
    .credit_open_close(u_form.close_valid && u_form.close_peer == peer_open_index[PEER_W-1:0]),
    .pend_dec(u_fetch.dec_valid),
    .pend_count(u_fetch.dec_frame[FRAME_W] ? u_out.spare_pending_reg :
                u_out.pending_reg[u_fetch.dec_frame[FRAME_W-1:0]]),
    .free_units(u_form.free_units_reg),
    .take_joined(u_form.take && u_form.nrec_reg != 7'd0),
    .take_epoch(u_form.cur_epoch),
    .frame_epoch(u_form.frame_epoch_reg),
    .held_offer(u_out.held_offer),
    .build_wr_en(u_build.wr_en),
    .fetch_wr_en(u_fetch.wr_en),
    .s_retx_valid(s_retx_valid),
    .s_retx_ready(s_retx_ready),
    .s_retx_peer(s_retx_peer),
    .s_retx_psn(s_retx_psn),
    .s_retx_head_slot(s_retx_head_slot),
    .s_retx_count(s_retx_count),
    .m_frame_retx(m_frame_retx),
    .retx_fetched(retx_fetched),
    .retx_walking(u_retx.busy),
    .spare_free(u_out.spare_free),
    .spare_live(u_out.spare_live_reg),
    .spare_psn(u_out.spare_psn_reg),
    .spare_ready(u_out.spare_ready),
    .head_offer(u_out.head_offer),
    .cur_spare(u_out.cur_spare_reg),
    .build_wr_spare(u_build.wr_spare),
    .fetch_wr_spare(u_fetch.wr_spare),
    .build_wr_row0(u_build.wr_row[0+:ROW_W-1]),
    .build_wr_row1(u_build.wr_row[ROW_W-1+:ROW_W-1]),
    .fetch_wr_row0(u_fetch.wr_row[0+:ROW_W-1]),
    .fetch_wr_row1(u_fetch.wr_row[ROW_W-1+:ROW_W-1]),
    .form_rec_spare(rec_ext[REC_X_W-2]),
    .form_rec_valid(rec_valid)
);
