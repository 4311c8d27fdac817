// Frame formation of the packer
module mr_tx_form #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10,
    parameter integer RESP_CREDIT = 32,
    parameter integer UNIT_W = 10,
    parameter integer ROW_W = 8,
    parameter integer FRAME_W = 5,
    parameter integer REC_W = 64
) (
    input wire clk,
    input wire rst,

    input wire [8:0] mtu_units,
    input wire [1:0] epoch_cur,
    input wire       form_next_ok,

    input wire [NUM_PEERS-1:0] peer_up,
    input wire                 peer_open_valid,
    input wire [   PEER_W-1:0] peer_open_index,

    // Scheduler
    input  wire              pick_valid,
    input  wire [PEER_W-1:0] pick_peer,
    input  wire              pick_flush,
    output wire              pick_take,
    output wire              close_valid,
    output wire [PEER_W-1:0] close_peer,
    output wire [      12:0] close_bytes,
    output wire              abort_valid,
    output wire              abort_room,
    output wire [PEER_W-1:0] abort_peer,

    // Queue pops
    output wire              pop_start,
    output wire              pop_hold,
    output wire              pop_take,
    output wire [PEER_W-1:0] pop_peer,
    output wire              pop_linked,
    input  wire              sel_nonempty,
    input  wire [SLOT_W-1:0] cur_slot,
    input  wire [       3:0] cur_opcode,
    input  wire [      12:0] cur_length,
    input  wire [       1:0] cur_epoch,
    input  wire [      15:0] cur_aseq,
    input  wire [       8:0] cur_req_units,
    input  wire [       8:0] cur_resp_units,

    // Records to the frame builder
    output wire             m_rec_valid,
    input  wire             m_rec_ready,
    output wire [REC_W-1:0] m_rec_data,

    // Buffer and frame table
    input  wire              release_valid,
    input  wire [  UNIT_W:0] release_units,
    input  wire              frames_room,
    output wire              alloc_valid,
    input  wire              done_valid,
    input  wire [PEER_W-1:0] done_peer,

    // Descriptors to reliability
    output wire              m_frm_valid,
    input  wire              m_frm_ready,
    output wire [       7:0] m_frm_peer,
    output wire [SLOT_W-1:0] m_frm_head_slot,
    output wire [       6:0] m_frm_count,
    output wire [       6:0] m_frm_resp_records,
    output wire [       1:0] m_frm_epoch,
    output wire              m_frm_flush,
    input  wire [      23:0] m_frm_psn,

    output wire       formed_valid,
    output wire [1:0] formed_epoch,
    output wire [6:0] formed_count,

    // Frame table entry written at the push
    output wire               push_valid,
    output wire [FRAME_W-1:0] push_frame,
    output wire [       23:0] push_psn,
    output wire [ PEER_W-1:0] push_peer,
    output wire [        6:0] push_records,
    output wire [        8:0] push_units,
    output wire [  ROW_W-1:0] push_row,
    output wire [        1:0] push_epoch,

    input wire              credit_ret_valid,
    input wire [PEER_W-1:0] credit_ret_peer,
    input wire [       6:0] credit_ret_records,

    output wire [NUM_PEERS-1:0] peer_frames_busy,
    output wire [NUM_PEERS-1:0] peer_form_hold,
    output wire                 form_idle,
    output wire [          7:0] credit_used_sel
);
  `include "mr_defs.vh"

  localparam integer UNITS = 1 << UNIT_W;
  localparam integer HALF_UNITS = UNITS / 2;
  // A record needs room for its round-up to the row as well
  localparam integer ROW_UNITS = 4;
  localparam integer CR_W = 8;
  // Stale credit covers the frames in the retire queue of reliability (at
  // most 18), each with up to RESP_CREDIT records, over several sessions
  localparam integer STALE_W = CR_W + 2;
  localparam integer DESC_W = 1 + FRAME_W + PEER_W + SLOT_W + 7 + 7 + 2 + 9 + ROW_W;
  localparam integer REC_FIFO_ADDR_W = 3;
  localparam integer DESC_FIFO_ADDR_W = 2;
  localparam integer FRAMES_CNT_W = 7;

  localparam [0:0] S_IDLE = 1'b0;
  localparam [0:0] S_RUN = 1'b1;

  reg [0:0] state_reg;
  reg [PEER_W-1:0] run_peer_reg;
  reg run_flush_reg;
  reg [6:0] nrec_reg;
  reg [6:0] nresp_reg;
  reg [1:0] frame_epoch_reg;
  reg [SLOT_W-1:0] head_slot_reg;
  reg [8:0] mtu_room_reg;
  reg [8:0] resp_room_reg;
  reg [CR_W-1:0] credit_room_reg;
  reg [8:0] sofar_reg;
  reg [UNIT_W:0] free_units_reg;
  reg [UNIT_W:0] held_room_reg;
  reg [ROW_W-1:0] alloc_row_reg;
  reg [FRAME_W-1:0] ftail_reg;
  reg [1:0] epoch_prev_reg;
  reg rec_room_reg;
  reg [CR_W-1:0] credit_used_reg[0:NUM_PEERS-1];
  reg [STALE_W-1:0] credit_stale_reg[0:NUM_PEERS-1];
  reg [FRAMES_CNT_W-1:0] frames_peer_reg[0:NUM_PEERS-1];
  reg [DESC_FIFO_ADDR_W+1:0] unpushed_reg[0:NUM_PEERS-1];

  wire [REC_FIFO_ADDR_W:0] rec_count;
  wire rec_s_ready;
  wire [DESC_FIFO_ADDR_W:0] desc_count;
  wire desc_s_ready;

  // Record classes
  wire cur_resp = (cur_opcode == MR_OP_GET) || (cur_opcode == MR_OP_FADD) ||
                  (cur_opcode == MR_OP_CAS);
  wire [UNIT_W:0] rec_units = {{(UNIT_W - 8) {1'b0}}, cur_req_units} + 1'b1;
  wire [UNIT_W:0] need_units = {{(UNIT_W - 8) {1'b0}}, cur_req_units} + ROW_UNITS[UNIT_W:0];
  wire cur_is_now = (cur_epoch == epoch_cur);
  wire cur_is_next = (cur_epoch == epoch_cur + 2'd1);

  // Fit of the presented record
  wire common_ok = sel_nonempty && (nrec_reg != MR_MAX_RECORDS[6:0]) &&
                   ((nrec_reg == 7'd0) || (cur_epoch == frame_epoch_reg));
  // Let the first record of a frame past the MTU budget. Check 9 bounded it when it was
  // validated, and a lower MTU written since would otherwise stall it for ever.
  wire [9:0] mtu_left = {1'b0, mtu_room_reg} - {1'b0, cur_req_units};
  wire [9:0] resp_left = {1'b0, resp_room_reg} - {1'b0, cur_resp_units};
  wire mtu_ok = (nrec_reg == 7'd0) || (!mtu_left[9] && !resp_left[9]);
  wire room_ok = need_units <= free_units_reg;
  wire rest_ok = mtu_ok && (!cur_resp || credit_room_reg != {CR_W{1'b0}}) &&
                 (cur_is_now || (cur_is_next && form_next_ok && need_units <= held_room_reg));
  wire budget_ok = rest_ok && room_ok;
  wire fit = common_ok && (run_flush_reg || budget_ok);

  wire stall = !run_flush_reg && !rec_room_reg;
  wire decide = (state_reg == S_RUN) && !stall;
  wire take = decide && fit;
  wire finish = decide && !fit;
  wire closing = finish && (nrec_reg != 7'd0);
  wire aborting = finish && (nrec_reg == 7'd0);
  wire take_normal = take && !run_flush_reg;

  wire can_start = desc_count < (1 << DESC_FIFO_ADDR_W);
  wire start = (state_reg == S_IDLE) && pick_valid && can_start && (pick_flush || frames_room);

  assign pick_take = start;
  assign pop_start = start;
  assign pop_hold = (state_reg == S_RUN) && stall;
  assign pop_take = take;
  assign pop_peer = (state_reg == S_IDLE) ? pick_peer : run_peer_reg;
  assign pop_linked = (state_reg == S_RUN) && (nrec_reg != 7'd0);

  assign close_valid = closing && !run_flush_reg;
  assign close_peer = run_peer_reg;
  assign close_bytes = {sofar_reg, 4'd0};
  assign abort_valid = aborting;
  assign abort_room = !run_flush_reg && common_ok && rest_ok;
  assign abort_peer = run_peer_reg;
  assign alloc_valid = closing && !run_flush_reg;

  // Record stream
  wire [UNIT_W-1:0] hdr_unit = {alloc_row_reg, 2'b00} + {{(UNIT_W - 9) {1'b0}}, sofar_reg};
  wire rec_push = take_normal || (closing && !run_flush_reg);
  wire [REC_W-1:0] rec_word = {
    closing, ftail_reg, cur_slot, cur_opcode, cur_length, cur_aseq, hdr_unit
  };

  mr_fifo #(
      .WIDTH (REC_W),
      .DEPTH (1 << REC_FIFO_ADDR_W),
      .ADDR_W(REC_FIFO_ADDR_W)
  ) u_rec_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(rec_push),
      .s_ready(rec_s_ready),
      .s_data(rec_word),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data(m_rec_data),
      .count(rec_count)
  );

  // Formation state
  wire [8:0] roundup = {7'd0, 2'd0 - sofar_reg[1:0]};
  wire [8:0] row_step = (sofar_reg + 9'd3) >> 2;
  wire [UNIT_W:0] take_units = take_normal ? rec_units : {(UNIT_W + 1) {1'b0}};
  wire [UNIT_W:0] pad_units = (closing && !run_flush_reg) ? {{(UNIT_W - 8) {1'b0}}, roundup} :
                                                            {(UNIT_W + 1) {1'b0}};
  wire [UNIT_W:0] back_units = release_valid ? release_units : {(UNIT_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      run_flush_reg <= 1'b0;
      nrec_reg <= 7'd0;
      nresp_reg <= 7'd0;
      sofar_reg <= 9'd0;
      free_units_reg <= UNITS[UNIT_W:0];
      held_room_reg <= HALF_UNITS[UNIT_W:0];
      alloc_row_reg <= {ROW_W{1'b0}};
      ftail_reg <= {FRAME_W{1'b0}};
      epoch_prev_reg <= 2'd0;
      rec_room_reg <= 1'b0;
    end else begin
      epoch_prev_reg <= epoch_cur;
      rec_room_reg   <= rec_count <= (1 << REC_FIFO_ADDR_W) - 2;
      free_units_reg <= free_units_reg - take_units - pad_units + back_units;

      // Next-epoch frames may take only half the buffer
      if (epoch_cur != epoch_prev_reg) held_room_reg <= HALF_UNITS[UNIT_W:0];
      else if (take_normal && !cur_is_now) held_room_reg <= held_room_reg - rec_units;

      if (start) begin
        state_reg <= S_RUN;
        run_peer_reg <= pick_peer;
        run_flush_reg <= pick_flush;
        nrec_reg <= 7'd0;
        nresp_reg <= 7'd0;
        sofar_reg <= 9'd0;
        mtu_room_reg <= mtu_units;
        resp_room_reg <= mtu_units;
        credit_room_reg <= RESP_CREDIT[CR_W-1:0] - credit_used_reg[pick_peer];
      end else if (take) begin
        if (nrec_reg == 7'd0) begin
          frame_epoch_reg <= cur_epoch;
          head_slot_reg   <= cur_slot;
        end
        nrec_reg <= nrec_reg + 7'd1;
        nresp_reg <= nresp_reg + {6'd0, cur_resp};
        sofar_reg <= sofar_reg + rec_units[8:0];
        mtu_room_reg <= mtu_left[9] ? 9'd0 : mtu_left[8:0];
        resp_room_reg <= resp_left[9] ? 9'd0 : resp_left[8:0];
        credit_room_reg <= credit_room_reg - {{(CR_W - 1) {1'b0}}, cur_resp};
      end else if (finish) begin
        state_reg <= S_IDLE;
        if (closing && !run_flush_reg) begin
          ftail_reg <= ftail_reg + 1'b1;
          alloc_row_reg <= alloc_row_reg + row_step[ROW_W-1:0];
        end
      end
    end
  end

  // Descriptor FIFO and push stage
  wire [DESC_W-1:0] desc_word = {
    run_flush_reg,
    ftail_reg,
    run_peer_reg,
    head_slot_reg,
    nrec_reg,
    nresp_reg,
    frame_epoch_reg,
    sofar_reg,
    alloc_row_reg
  };
  wire desc_valid;
  wire [DESC_W-1:0] desc_data;
  wire desc_pop;

  mr_fifo #(
      .WIDTH (DESC_W),
      .DEPTH (1 << DESC_FIFO_ADDR_W),
      .ADDR_W(DESC_FIFO_ADDR_W)
  ) u_desc_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(closing),
      .s_ready(desc_s_ready),
      .s_data(desc_word),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data(desc_data),
      .count(desc_count)
  );

  reg                out_valid_reg;
  reg                out_flush_reg;
  reg                out_drop_reg;
  reg  [FRAME_W-1:0] out_frame_reg;
  reg  [ PEER_W-1:0] out_peer_reg;
  reg  [ SLOT_W-1:0] out_head_reg;
  reg  [        6:0] out_count_reg;
  reg  [        6:0] out_resp_reg;
  reg  [        1:0] out_epoch_reg;
  reg  [        8:0] out_units_reg;
  reg  [  ROW_W-1:0] out_row_reg;

  wire               out_fire = out_valid_reg && m_frm_ready;
  assign desc_pop = desc_valid && (!out_valid_reg || out_fire);

  wire               d_flush;
  wire [FRAME_W-1:0] d_frame;
  wire [ PEER_W-1:0] d_peer;
  wire [ SLOT_W-1:0] d_head;
  wire [        6:0] d_count;
  wire [        6:0] d_resp;
  wire [        1:0] d_epoch;
  wire [        8:0] d_units;
  wire [  ROW_W-1:0] d_row;
  assign {d_flush, d_frame, d_peer, d_head, d_count, d_resp, d_epoch, d_units, d_row} = desc_data;

  // A frame whose peer went down during formation leaves as a flush frame
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else if (desc_pop) begin
      out_valid_reg <= 1'b1;
    end else if (out_fire) begin
      out_valid_reg <= 1'b0;
    end
    if (desc_pop) begin
      out_flush_reg <= d_flush || !peer_up[d_peer];
      out_drop_reg  <= d_flush;
      out_frame_reg <= d_frame;
      out_peer_reg  <= d_peer;
      out_head_reg  <= d_head;
      out_count_reg <= d_count;
      out_resp_reg  <= d_flush ? 7'd0 : d_resp;
      out_epoch_reg <= d_epoch;
      out_units_reg <= d_units;
      out_row_reg   <= d_row;
    end
  end

  assign m_frm_valid = out_valid_reg;
  assign m_frm_peer = {{(8 - PEER_W) {1'b0}}, out_peer_reg};
  assign m_frm_head_slot = out_head_reg;
  assign m_frm_count = out_count_reg;
  assign m_frm_resp_records = out_resp_reg;
  assign m_frm_epoch = out_epoch_reg;
  assign m_frm_flush = out_flush_reg;

  assign formed_valid = out_fire;
  assign formed_epoch = out_epoch_reg;
  assign formed_count = out_count_reg;

  assign push_valid = out_fire && !out_drop_reg;
  assign push_frame = out_frame_reg;
  assign push_psn = m_frm_psn;
  assign push_peer = out_peer_reg;
  assign push_records = out_count_reg;
  assign push_units = out_units_reg;
  assign push_row = out_row_reg;
  assign push_epoch = out_epoch_reg;

  // Response credit and frames per peer
  // A peer opens only after every frame of its old session has reached the
  // retire queue, which returns credit in order, so the old session's returns
  // all come before the new one's. An open moves the credit still used into a
  // stale count, and returns are charged to that count until it is empty.
  integer p;
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst) begin
        credit_used_reg[p]  <= {CR_W{1'b0}};
        credit_stale_reg[p] <= {STALE_W{1'b0}};
      end else if (peer_open_valid && peer_open_index == p[PEER_W-1:0]) begin
        credit_used_reg[p] <= {CR_W{1'b0}};
        credit_stale_reg[p] <= credit_stale_reg[p] + {2'b00, credit_used_reg[p]}
            - ((credit_ret_valid && credit_ret_peer == p[PEER_W-1:0]) ? {3'b000, credit_ret_records} : {STALE_W{1'b0}});
      end else begin
        credit_used_reg[p] <= credit_used_reg[p]
            + ((closing && !run_flush_reg && run_peer_reg == p[PEER_W-1:0]) ? {1'b0, nresp_reg} : {CR_W{1'b0}})
            - ((credit_ret_valid && credit_ret_peer == p[PEER_W-1:0] &&
                credit_stale_reg[p] == {STALE_W{1'b0}}) ? {1'b0, credit_ret_records} : {CR_W{1'b0}});
        credit_stale_reg[p] <= credit_stale_reg[p]
            - ((credit_ret_valid && credit_ret_peer == p[PEER_W-1:0] &&
                credit_stale_reg[p] != {STALE_W{1'b0}}) ? {3'b000, credit_ret_records} : {STALE_W{1'b0}});
      end

      if (rst) begin
        frames_peer_reg[p] <= {FRAMES_CNT_W{1'b0}};
      end else begin
        frames_peer_reg[p] <= frames_peer_reg[p]
            + ((closing && run_peer_reg == p[PEER_W-1:0]) ? {{(FRAMES_CNT_W - 1) {1'b0}}, 1'b1} :
                                                {FRAMES_CNT_W{1'b0}})
            - ((out_fire && out_drop_reg && out_peer_reg == p[PEER_W-1:0]) ?
               {{(FRAMES_CNT_W - 1) {1'b0}}, 1'b1} : {FRAMES_CNT_W{1'b0}})
            - ((done_valid && done_peer == p[PEER_W-1:0]) ? {{(FRAMES_CNT_W - 1) {1'b0}}, 1'b1} :
                                                {FRAMES_CNT_W{1'b0}});
      end
    end
  end

  // Count the frames of each peer closed and not yet pushed to reliability.
  // The window flag of a peer only counts a frame from the cycle after its
  // push, so the peer is held from the scheduler until then.
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst) begin
        unpushed_reg[p] <= {(DESC_FIFO_ADDR_W + 2) {1'b0}};
      end else begin
        unpushed_reg[p] <= unpushed_reg[p]
            + ((closing && run_peer_reg == p[PEER_W-1:0]) ? {{(DESC_FIFO_ADDR_W + 1) {1'b0}}, 1'b1} :
                                                {(DESC_FIFO_ADDR_W + 2) {1'b0}})
            - ((out_fire && out_peer_reg == p[PEER_W-1:0]) ? {{(DESC_FIFO_ADDR_W + 1) {1'b0}}, 1'b1} :
                                                {(DESC_FIFO_ADDR_W + 2) {1'b0}});
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_PEERS; g = g + 1) begin : g_busy
      wire forming = (state_reg == S_RUN) && run_peer_reg == g;
      assign peer_frames_busy[g] = (frames_peer_reg[g] != {FRAMES_CNT_W{1'b0}}) || forming;
      assign peer_form_hold[g]   = forming || (unpushed_reg[g] != {(DESC_FIFO_ADDR_W + 2) {1'b0}});
    end
  endgenerate

  assign form_idle = (state_reg == S_IDLE) && !desc_valid && !out_valid_reg && !m_rec_valid;
  assign credit_used_sel = credit_used_reg[run_peer_reg];

  // Status kept for the bound checks
  wire unused_ok = &{1'b0, rec_s_ready, desc_s_ready, row_step[8]};

endmodule
