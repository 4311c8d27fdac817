// Retire walker of the reliability engine
module mr_rel_retire #(
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Frames to retire
    input  wire              ret_push_valid,
    input  wire [SLOT_W-1:0] ret_push_head,
    input  wire [       6:0] ret_push_count,
    input  wire [       6:0] ret_push_resp,
    input  wire [       1:0] ret_push_epoch,
    input  wire [       7:0] ret_push_peer,
    input  wire              ret_push_down,
    input  wire              ret_push_retry,
    output wire              ret_room,

    // Frame whose copy is being built
    input wire              hold_valid,
    input wire [SLOT_W-1:0] hold_slot,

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

    // Retired requests and response credit
    output wire       retired_valid,
    output wire [1:0] retired_epoch,
    output wire [6:0] retired_count,
    output wire       credit_ret_valid,
    output wire [7:0] credit_ret_peer,
    output wire [6:0] credit_ret_records,

    // Frames with responses, counted by epoch
    input  wire       held_inc_valid,
    input  wire [1:0] held_inc_epoch,
    input  wire [1:0] epoch_cur,
    output wire       resp_held,

    output wire retire_idle
);
  `include "mr_defs.vh"

  // Retire queue entry
  localparam integer R_HEAD = 0;
  localparam integer R_COUNT = R_HEAD + SLOT_W;
  localparam integer R_RESP = R_COUNT + MR_REC_CNT_W;
  localparam integer R_EPOCH = R_RESP + MR_REC_CNT_W;
  localparam integer R_PEER = R_EPOCH + MR_FEPOCH_W;
  localparam integer R_DOWN = R_PEER + 8;
  localparam integer R_RETRY = R_DOWN + 1;
  localparam integer RET_W = R_RETRY + 1;
  localparam integer RET_ADDR_W = 4;
  localparam integer RET_DEPTH = 1 << RET_ADDR_W;
  localparam integer RET_ROOM_MAX = RET_DEPTH - 4;

  // Walk states
  localparam [1:0] K_IDLE = 2'd0;
  localparam [1:0] K_REQ = 2'd1;
  localparam [1:0] K_BEATS = 2'd2;

  // Retire queue
  wire                ret_direct;
  wire                ret_push_ready;
  wire [   RET_W-1:0] ret_push_data;
  wire                ret_valid;
  wire                ret_pop;
  wire [   RET_W-1:0] ret_data;
  wire [RET_ADDR_W:0] ret_count;

  assign ret_push_data[R_HEAD+:SLOT_W] = ret_push_head;
  assign ret_push_data[R_COUNT+:MR_REC_CNT_W] = ret_push_count;
  assign ret_push_data[R_RESP+:MR_REC_CNT_W] = ret_push_resp;
  assign ret_push_data[R_EPOCH+:MR_FEPOCH_W] = ret_push_epoch;
  assign ret_push_data[R_PEER+:8] = ret_push_peer;
  assign ret_push_data[R_DOWN] = ret_push_down;
  assign ret_push_data[R_RETRY] = ret_push_retry;

  mr_fifo #(
      .WIDTH (RET_W),
      .DEPTH (RET_DEPTH),
      .ADDR_W(RET_ADDR_W)
  ) u_ret_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(ret_push_valid && !ret_direct),
      .s_ready(ret_push_ready),
      .s_data(ret_push_data),
      .m_valid(ret_valid),
      .m_ready(ret_pop),
      .m_data(ret_data),
      .count(ret_count)
  );

  // Leave room for the pushes already in the read pipeline
  assign ret_room = (ret_count <= RET_ROOM_MAX[RET_ADDR_W:0]);

  // Retire walks
  reg [1:0] walk_state;
  reg [SLOT_W-1:0] walk_head;
  reg [6:0] walk_count;
  reg [6:0] walk_resp;
  reg [1:0] walk_epoch;
  reg [7:0] walk_peer;
  reg walk_down;
  reg walk_retry;
  reg retired_valid_reg;
  reg [1:0] retired_epoch_reg;
  reg [6:0] retired_count_reg;
  reg credit_valid_reg;
  reg [7:0] credit_peer_reg;
  reg [6:0] credit_records_reg;

  // Park the retire of the frame whose copy is being built and walk the
  // retires behind it meanwhile. A stopped walker would fill the retire queue,
  // and the ring's landings, which have no ready, need room in it. Slots are
  // unique until their WQEs complete, so the head slot names the frame, and
  // only one copy is held at a time, so one parked entry is enough.
  reg park_valid_reg;
  reg [RET_W-1:0] park_data_reg;

  wire walk_end = (walk_state == K_BEATS) && s_walk_valid && m_done_ready && s_walk_last;
  wire walk_free = (walk_state == K_IDLE) || walk_end;
  wire park_held = hold_valid && (park_data_reg[R_HEAD+:SLOT_W] == hold_slot);
  wire unpark = park_valid_reg && !park_held && walk_free;

  // Start the walk of a retire that finds the queue empty and the walker idle
  assign ret_direct = ret_push_valid && !ret_valid && (walk_state == K_IDLE) && !unpark;
  assign ret_pop = ret_valid && walk_free && !unpark;
  wire queue_take = ret_pop || ret_direct;
  wire [RET_W-1:0] queue_entry = ret_valid ? ret_data : ret_push_data;
  wire queue_held = hold_valid && (queue_entry[R_HEAD+:SLOT_W] == hold_slot) &&
      (queue_entry[R_COUNT+:MR_REC_CNT_W] != 7'd0);
  wire park = queue_take && queue_held;

  wire walk_take = unpark || (queue_take && !queue_held);
  wire [RET_W-1:0] walk_entry = unpark ? park_data_reg : queue_entry;
  wire empty_frame = (walk_entry[R_COUNT+:MR_REC_CNT_W] == 7'd0);

  always @(posedge clk) begin
    if (rst) park_valid_reg <= 1'b0;
    else if (park) park_valid_reg <= 1'b1;
    else if (unpark) park_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (park) park_data_reg <= queue_entry;
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_state <= K_IDLE;
    end else begin
      if (walk_take) walk_state <= empty_frame ? K_IDLE : K_REQ;
      else if (walk_end) walk_state <= K_IDLE;
      else if ((walk_state == K_REQ) && m_walk_ready) walk_state <= K_BEATS;
    end
  end

  always @(posedge clk) begin
    if (walk_take) begin
      walk_head  <= walk_entry[R_HEAD+:SLOT_W];
      walk_count <= walk_entry[R_COUNT+:MR_REC_CNT_W];
      walk_resp  <= walk_entry[R_RESP+:MR_REC_CNT_W];
      walk_epoch <= walk_entry[R_EPOCH+:MR_FEPOCH_W];
      walk_peer  <= walk_entry[R_PEER+:8];
      walk_down  <= walk_entry[R_DOWN];
      walk_retry <= walk_entry[R_RETRY];
    end
  end

  // Report a frame after its last slot
  always @(posedge clk) begin
    if (rst) begin
      retired_valid_reg <= 1'b0;
      credit_valid_reg  <= 1'b0;
    end else begin
      retired_valid_reg <= walk_end;
      credit_valid_reg  <= walk_end && (walk_resp != 7'd0);
    end
  end

  always @(posedge clk) begin
    if (walk_end) begin
      retired_epoch_reg  <= walk_epoch;
      retired_count_reg  <= walk_count;
      credit_peer_reg    <= walk_peer;
      credit_records_reg <= walk_resp;
    end
  end

  // Count frames with responses by epoch tag. A next-epoch PUT may read a
  // buffer that one of these GETs is landing in, so next-epoch formation
  // waits until the released epoch has none left.
  localparam integer HELD_W = 14;
  reg [HELD_W-1:0] held_count[0:3];
  wire held_dec = walk_end && (walk_resp != 7'd0);
  integer e;

  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < 4; e = e + 1) held_count[e] <= {HELD_W{1'b0}};
    end else begin
      for (e = 0; e < 4; e = e + 1) begin
        if ((held_inc_valid && held_inc_epoch == e[1:0]) && !(held_dec && walk_epoch == e[1:0]))
          held_count[e] <= held_count[e] + 1'b1;
        else if (!(held_inc_valid && held_inc_epoch == e[1:0]) && (held_dec && walk_epoch == e[1:0]))
          held_count[e] <= held_count[e] - 1'b1;
      end
    end
  end

  assign resp_held = (held_count[epoch_cur] != {HELD_W{1'b0}});

  assign m_walk_valid = (walk_state == K_REQ);
  assign m_walk_slot = walk_head;
  assign m_walk_count = walk_count;
  assign m_done_valid = (walk_state == K_BEATS) && s_walk_valid;
  assign s_walk_ready = (walk_state == K_BEATS) && m_done_ready;
  assign m_done_slot = s_walk_slot;
  assign m_done_status = !walk_down ? MR_ST_OK :
      walk_retry ? MR_ST_RETRY_EXCEEDED : MR_ST_PEER_DOWN;
  assign retired_valid = retired_valid_reg;
  assign retired_epoch = retired_epoch_reg;
  assign retired_count = retired_count_reg;
  assign credit_ret_valid = credit_valid_reg;
  assign credit_ret_peer = credit_peer_reg;
  assign credit_ret_records = credit_records_reg;

  assign retire_idle = !ret_valid && (walk_state == K_IDLE) && !park_valid_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, ret_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
