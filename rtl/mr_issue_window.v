// Issue window: tracking, fence epochs, dispatch
module mr_issue_window #(
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    // Decoded WQEs
    input  wire              s_dec_valid,
    output wire              s_dec_ready,
    input  wire [SLOT_W-1:0] s_dec_slot,
    input  wire [       3:0] s_dec_opcode,
    input  wire              s_dec_fence,
    input  wire [       2:0] s_dec_blocks,
    input  wire [       7:0] s_dec_dest,
    input  wire [      12:0] s_dec_length,
    input  wire [       7:0] s_dec_status,
    input  wire              s_dec_held,

    // Every accepted WQE, to commit
    output wire              trk_valid,
    output wire [SLOT_W-1:0] trk_slot,
    output wire [       3:0] trk_opcode,
    output wire [       2:0] trk_blocks,
    output wire              trk_done,
    output wire [       7:0] trk_status,

    // Dispatch to the lane queues
    output wire              m_app_valid,
    input  wire              m_app_ready,
    output wire [SLOT_W-1:0] m_app_slot,
    output wire [       7:0] m_app_peer,
    output wire [       3:0] m_app_opcode,
    output wire [      12:0] m_app_length,
    output wire [       1:0] m_app_epoch,
    output wire [      15:0] m_app_aseq,

    // Fence epochs
    output wire [1:0] epoch_cur,
    output wire       form_next_ok,
    output wire       fence_waiting,
    input  wire       formed_valid,
    input  wire [1:0] formed_epoch,
    input  wire [6:0] formed_count,
    input  wire       retired_valid,
    input  wire [1:0] retired_epoch,
    input  wire [6:0] retired_count,

    // Atomic sequence gate
    input wire atomic_commit,

    // Peers with a WQE that passed the peer check and has not reached its lane queue
    input  wire                 peer_hold_valid,
    // Destinations are range checked by the decoder
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          7:0] peer_hold_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [NUM_PEERS-1:0] peer_held,

    output wire window_idle
);
  `include "mr_defs.vh"

  localparam integer CNT_W = SLOT_W + 1;
  localparam integer ATOMIC_W = 6;
  localparam [ATOMIC_W-1:0] ATOMIC_LIMIT = MR_ATOMIC_SLOTS[ATOMIC_W-1:0];
  localparam integer APP_W = SLOT_W + MR_NODE_W + MR_OPC_W + MR_LEN_W + MR_FEPOCH_W + MR_ASEQ_W + 1;
  localparam integer PEER_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam integer HELD_W = 4;
  localparam integer APP_ADDR_W = 1;
  localparam integer APP_DEPTH = 2;

  reg [MR_FEPOCH_W-1:0] epoch_cur_reg;
  reg [MR_FEPOCH_W-1:0] epoch_last_reg;
  reg [CNT_W-1:0] unformed_cur_reg;
  reg [CNT_W-1:0] unformed_next_reg;
  reg [CNT_W-1:0] unretired_cur_reg;
  reg [CNT_W-1:0] unretired_next_reg;
  reg [ATOMIC_W-1:0] atomic_open_reg;
  reg [MR_ASEQ_W-1:0] aseq_reg;

  reg trk_valid_reg;
  reg [SLOT_W-1:0] trk_slot_reg;
  reg [3:0] trk_opcode_reg;
  reg [2:0] trk_blocks_reg;
  reg trk_done_reg;
  reg [7:0] trk_status_reg;

  wire app_fifo_ready;
  wire [APP_W-1:0] app_fifo_data;
  wire [APP_ADDR_W:0] app_fifo_count;

  // Classify the offered WQE
  wire dec_failed = (s_dec_status != MR_ST_OK);
  wire dec_done = dec_failed || (s_dec_opcode == MR_OP_NOP);
  wire dec_atomic = !dec_done && ((s_dec_opcode == MR_OP_FADD) || (s_dec_opcode == MR_OP_CAS));
  wire [MR_FEPOCH_W-1:0] dec_epoch = epoch_last_reg + {{(MR_FEPOCH_W - 1) {1'b0}}, s_dec_fence};
  wire next_started = (epoch_last_reg != epoch_cur_reg);

  // Stall a second pending fence and the 33rd open atomic
  wire epoch_stall = s_dec_fence && next_started;
  wire atomic_stall = dec_atomic && (atomic_open_reg == ATOMIC_LIMIT);

  assign s_dec_ready = app_fifo_ready && !epoch_stall && !atomic_stall;

  wire dec_accept = s_dec_valid && s_dec_ready;
  wire dec_dispatch = dec_accept && !dec_done;
  wire dec_in_next = (dec_epoch != epoch_cur_reg);

  // Count dispatched requests per epoch at acceptance
  wire [CNT_W-1:0] add_cur = {{(CNT_W - 1) {1'b0}}, dec_dispatch && !dec_in_next};
  wire [CNT_W-1:0] add_next = {{(CNT_W - 1) {1'b0}}, dec_dispatch && dec_in_next};

  wire [MR_FEPOCH_W-1:0] epoch_next = epoch_cur_reg + 1'b1;
  wire formed_cur = formed_valid && (formed_epoch == epoch_cur_reg);
  wire formed_next = formed_valid && (formed_epoch == epoch_next);
  wire retired_cur = retired_valid && (retired_epoch == epoch_cur_reg);
  wire retired_next = retired_valid && (retired_epoch == epoch_next);

  wire [CNT_W-1:0] formed_amount = {{(CNT_W - MR_REC_CNT_W) {1'b0}}, formed_count};
  wire [CNT_W-1:0] retired_amount = {{(CNT_W - MR_REC_CNT_W) {1'b0}}, retired_count};

  wire [CNT_W-1:0] unformed_cur_next = unformed_cur_reg + add_cur - (formed_cur ? formed_amount : {CNT_W{1'b0}});
  wire [CNT_W-1:0] unformed_next_next = unformed_next_reg + add_next - (formed_next ? formed_amount : {CNT_W{1'b0}});
  wire [CNT_W-1:0] unretired_cur_next = unretired_cur_reg + add_cur - (retired_cur ? retired_amount : {CNT_W{1'b0}});
  wire [CNT_W-1:0] unretired_next_next = unretired_next_reg + add_next - (retired_next ? retired_amount : {CNT_W{1'b0}});

  // Release the next epoch once the current one has nothing unretired
  wire epoch_advance = next_started && (unretired_cur_reg == {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      epoch_cur_reg      <= {MR_FEPOCH_W{1'b0}};
      epoch_last_reg     <= {MR_FEPOCH_W{1'b0}};
      unformed_cur_reg   <= {CNT_W{1'b0}};
      unformed_next_reg  <= {CNT_W{1'b0}};
      unretired_cur_reg  <= {CNT_W{1'b0}};
      unretired_next_reg <= {CNT_W{1'b0}};
    end else begin
      if (dec_accept) epoch_last_reg <= dec_epoch;
      if (epoch_advance) begin
        epoch_cur_reg      <= epoch_next;
        unformed_cur_reg   <= unformed_next_next;
        unretired_cur_reg  <= unretired_next_next;
        unformed_next_reg  <= {CNT_W{1'b0}};
        unretired_next_reg <= {CNT_W{1'b0}};
      end else begin
        unformed_cur_reg   <= unformed_cur_next;
        unretired_cur_reg  <= unretired_cur_next;
        unformed_next_reg  <= unformed_next_next;
        unretired_next_reg <= unretired_next_next;
      end
    end
  end

  // Number atomics and gate them on commits
  wire atomic_take = dec_dispatch && dec_atomic;

  always @(posedge clk) begin
    if (rst) begin
      atomic_open_reg <= {ATOMIC_W{1'b0}};
      aseq_reg <= {MR_ASEQ_W{1'b0}};
    end else begin
      if (atomic_take) aseq_reg <= aseq_reg + 1'b1;
      if (atomic_take && !atomic_commit) atomic_open_reg <= atomic_open_reg + 1'b1;
      else if (!atomic_take && atomic_commit) atomic_open_reg <= atomic_open_reg - 1'b1;
    end
  end

  // Report every accepted WQE to commit
  always @(posedge clk) begin
    if (rst) begin
      trk_valid_reg <= 1'b0;
    end else begin
      trk_valid_reg <= dec_accept;
    end
  end

  always @(posedge clk) begin
    if (dec_accept) begin
      trk_slot_reg   <= s_dec_slot;
      trk_opcode_reg <= s_dec_opcode;
      trk_blocks_reg <= s_dec_blocks;
      trk_done_reg   <= dec_done;
      trk_status_reg <= s_dec_status;
    end
  end

  assign trk_valid  = trk_valid_reg;
  assign trk_slot   = trk_slot_reg;
  assign trk_opcode = trk_opcode_reg;
  assign trk_blocks = trk_blocks_reg;
  assign trk_done   = trk_done_reg;
  assign trk_status = trk_status_reg;

  // Append queue
  wire [MR_ASEQ_W-1:0] app_aseq = dec_atomic ? aseq_reg : {MR_ASEQ_W{1'b0}};
  wire [APP_W-1:0] dispatch_data = {
    s_dec_slot, s_dec_dest, s_dec_opcode, s_dec_length, dec_epoch, app_aseq, s_dec_held
  };

  // Bypass the FIFO while it is empty. m_app_ready comes from registers, so
  // the bypass adds no path back to the decoder.
  wire app_fifo_valid;
  wire app_fifo_push = dec_dispatch && (app_fifo_valid || !m_app_ready);

  mr_fifo #(
      .WIDTH (APP_W),
      .DEPTH (APP_DEPTH),
      .ADDR_W(APP_ADDR_W)
  ) u_app_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(app_fifo_push),
      .s_ready(app_fifo_ready),
      .s_data(dispatch_data),
      .m_valid(app_fifo_valid),
      .m_ready(m_app_ready),
      .m_data(app_fifo_data),
      .count(app_fifo_count)
  );

  wire app_held;

  assign m_app_valid = app_fifo_valid || dec_dispatch;
  assign {m_app_slot, m_app_peer, m_app_opcode, m_app_length, m_app_epoch, m_app_aseq, app_held} =
      app_fifo_valid ? app_fifo_data : dispatch_data;

  // Count per peer the WQEs that passed the peer check and have not reached
  // the lane queues, because they keep the peer busy. A WQE leaving the
  // decoder as failed or leaving for its queue is registered before it is
  // counted, so each count adds registered terms only. A count is a cycle
  // late, so the decoder's report of a WQE marks its peer busy directly.
  reg              leave_done_reg;
  reg [PEER_W-1:0] leave_done_peer_reg;
  reg              leave_sent_reg;
  reg [PEER_W-1:0] leave_sent_peer_reg;

  always @(posedge clk) begin
    if (rst) begin
      leave_done_reg <= 1'b0;
      leave_sent_reg <= 1'b0;
    end else begin
      leave_done_reg <= dec_accept && dec_done && s_dec_held;
      leave_sent_reg <= m_app_valid && m_app_ready && app_held;
    end
    leave_done_peer_reg <= s_dec_dest[PEER_W-1:0];
    leave_sent_peer_reg <= m_app_peer[PEER_W-1:0];
  end

  genvar p;
  generate
    for (p = 0; p < NUM_PEERS; p = p + 1) begin : g_held
      wire enter = peer_hold_valid && (peer_hold_index[PEER_W-1:0] == p);
      wire leave_done = leave_done_reg && (leave_done_peer_reg == p);
      wire leave_sent = leave_sent_reg && (leave_sent_peer_reg == p);
      reg [HELD_W-1:0] held_count_reg;

      always @(posedge clk) begin
        if (rst) held_count_reg <= {HELD_W{1'b0}};
        else
          held_count_reg <= held_count_reg + {{(HELD_W - 1) {1'b0}}, enter} -
              {{(HELD_W - 1) {1'b0}}, leave_done} - {{(HELD_W - 1) {1'b0}}, leave_sent};
      end

      assign peer_held[p] = enter || (held_count_reg != {HELD_W{1'b0}});
    end
  endgenerate

  // Epoch status
  assign epoch_cur = epoch_cur_reg;
  assign fence_waiting = next_started;
  assign form_next_ok = (unformed_cur_reg == {CNT_W{1'b0}});

  assign window_idle = (unretired_cur_reg == {CNT_W{1'b0}}) &&
      (unretired_next_reg == {CNT_W{1'b0}}) &&
      (app_fifo_count == {(APP_ADDR_W + 1) {1'b0}}) && !trk_valid_reg;

endmodule
