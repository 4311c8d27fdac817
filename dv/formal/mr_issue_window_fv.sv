// Issue window proof harness
module mr_issue_window_fv (
    input wire       clk,
    input wire       rst,
    input wire       s_dec_valid,
    input wire [5:0] s_dec_slot,
    input wire [3:0] s_dec_opcode,
    input wire       s_dec_fence,
    input wire [2:0] s_dec_blocks,
    input wire [7:0] s_dec_dest,
    input wire [7:0] s_dec_status,
    input wire       s_dec_held,
    input wire       m_app_ready,
    input wire       formed_valid,
    input wire [1:0] formed_epoch,
    input wire [6:0] formed_count,
    input wire       retired_valid,
    input wire [1:0] retired_epoch,
    input wire [6:0] retired_count,
    input wire       atomic_commit,
    input wire       peer_hold_valid,
    input wire [7:0] peer_hold_index
);

  // Six slot bits is the least that holds a 7-bit record count
  localparam integer SLOT_W = 6;
  localparam integer RING = 1 << SLOT_W;
  localparam integer CNT_W = SLOT_W + 1;

  wire              s_dec_ready;
  wire              trk_valid;
  wire [SLOT_W-1:0] trk_slot;
  wire [       3:0] trk_opcode;
  wire [       2:0] trk_blocks;
  wire              trk_done;
  wire [       7:0] trk_status;
  wire              m_app_valid;
  wire [SLOT_W-1:0] m_app_slot;
  wire [       7:0] m_app_peer;
  wire [       3:0] m_app_opcode;
  wire [      12:0] m_app_length;
  wire [       1:0] m_app_epoch;
  wire [      15:0] m_app_aseq;
  wire [       1:0] epoch_cur;
  wire              form_next_ok;
  wire              fence_waiting;
  wire [       1:0] peer_held;
  wire              window_idle;

  mr_issue_window #(
      .NUM_PEERS(2),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_dec_valid(s_dec_valid),
      .s_dec_ready(s_dec_ready),
      .s_dec_slot(s_dec_slot),
      .s_dec_opcode(s_dec_opcode),
      .s_dec_fence(s_dec_fence),
      .s_dec_blocks(s_dec_blocks),
      .s_dec_dest(s_dec_dest),
      .s_dec_length(13'd64),
      .s_dec_status(s_dec_status),
      .s_dec_held(s_dec_held),
      .trk_valid(trk_valid),
      .trk_slot(trk_slot),
      .trk_opcode(trk_opcode),
      .trk_blocks(trk_blocks),
      .trk_done(trk_done),
      .trk_status(trk_status),
      .m_app_valid(m_app_valid),
      .m_app_ready(m_app_ready),
      .m_app_slot(m_app_slot),
      .m_app_peer(m_app_peer),
      .m_app_opcode(m_app_opcode),
      .m_app_length(m_app_length),
      .m_app_epoch(m_app_epoch),
      .m_app_aseq(m_app_aseq),
      .epoch_cur(epoch_cur),
      .form_next_ok(form_next_ok),
      .fence_waiting(fence_waiting),
      .formed_valid(formed_valid),
      .formed_epoch(formed_epoch),
      .formed_count(formed_count),
      .retired_valid(retired_valid),
      .retired_epoch(retired_epoch),
      .retired_count(retired_count),
      .atomic_commit(atomic_commit),
      .peer_hold_valid(peer_hold_valid),
      .peer_hold_index(peer_hold_index),
      .peer_held(peer_held),
      .window_idle(window_idle)
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Classify the offered WQE
  wire accept = s_dec_valid && s_dec_ready;
  wire done = (s_dec_status != 8'h00) || (s_dec_opcode == 4'd0);
  wire atomic = !done && ((s_dec_opcode == 4'd3) || (s_dec_opcode == 4'd4));
  wire dispatch = accept && !done;

  // Model the epoch of the last accepted WQE
  reg  [1:0] last;
  wire [1:0] offer_epoch = last + s_dec_fence;
  wire [1:0] after = epoch_cur + 2'd1;

  always @(posedge clk) begin
    if (rst) last <= 2'd0;
    else if (accept) last <= offer_epoch;
  end

  // Model the per-epoch counts
  reg [CNT_W-1:0] unformed [0:3];
  reg [CNT_W-1:0] unretired[0:3];
  integer e;

  wire [CNT_W-1:0] formed_amount = formed_count[CNT_W-1:0];
  wire [CNT_W-1:0] retired_amount = retired_count[CNT_W-1:0];
  wire [CNT_W+1:0] in_flight = unretired[0] + unretired[1] + unretired[2] + unretired[3];

  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < 4; e = e + 1) begin
        unformed[e]  <= {CNT_W{1'b0}};
        unretired[e] <= {CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < 4; e = e + 1) begin
        unformed[e] <= unformed[e] + (dispatch && offer_epoch == e) -
            ((formed_valid && formed_epoch == e) ? formed_amount : {CNT_W{1'b0}});
        unretired[e] <= unretired[e] + (dispatch && offer_epoch == e) -
            ((retired_valid && retired_epoch == e) ? retired_amount : {CNT_W{1'b0}});
      end
    end
  end

  // Keep reports within what was dispatched, formed before retired
  always @(*) begin
    if (!init && !rst) begin
      assume (in_flight < RING || !s_dec_valid);
      if (formed_valid) begin
        assume (formed_epoch == epoch_cur || formed_epoch == after);
        assume (formed_count <= unformed[formed_epoch]);
      end
      if (retired_valid) begin
        assume (retired_epoch == epoch_cur || retired_epoch == after);
        assume (retired_count <= unretired[retired_epoch] - unformed[retired_epoch]);
      end
    end
  end

  // Model open atomics, commits only for open ones
  reg [6:0] atomics_open;

  always @(posedge clk) begin
    if (rst) atomics_open <= 7'd0;
    else atomics_open <= atomics_open + (dispatch && atomic) - atomic_commit;
  end

  always @(*) if (!init && !rst && atomic_commit) assume (atomics_open != 7'd0);

  // Model the dispatched WQEs not yet appended
  wire app_fire = m_app_valid && m_app_ready;
  reg [2:0] app_pending;

  always @(posedge clk) begin
    if (rst) app_pending <= 3'd0;
    else app_pending <= app_pending + dispatch - app_fire;
  end

  // Model per peer the reported WQEs that have not left, as failed or to their queue. Every
  // leaving WQE was reported, and the decoder holds at most six.
  reg [3:0] live[0:1];
  integer q;

  always @(posedge clk) begin
    if (rst) begin
      live[0] <= 4'd0;
      live[1] <= 4'd0;
    end else begin
      for (q = 0; q < 2; q = q + 1)
        live[q] <= live[q] + (peer_hold_valid && peer_hold_index == q) -
            (accept && done && s_dec_held && s_dec_dest == q) -
            (app_fire && dut.app_held && m_app_peer == q);
    end
  end

  always @(*) begin
    if (!init && !rst) begin
      assume (peer_hold_index < 8'd2 && s_dec_dest < 8'd2);
      for (q = 0; q < 2; q = q + 1) begin
        if (peer_hold_valid && peer_hold_index == q) assume (live[q] < 4'd6);
        assume ((accept && done && s_dec_held && s_dec_dest == q) +
                (app_fire && dut.app_held && m_app_peer == q) <= live[q]);
      end
    end
  end

  // Remember the previous cycle
  reg             prev_valid;
  reg             prev_accept;
  reg [SLOT_W-1:0] prev_slot;
  reg [       1:0] prev_epoch_cur;
  reg [CNT_W-1:0] prev_unretired_cur;

  always @(posedge clk) begin
    prev_valid         <= !rst;
    prev_accept        <= accept && !rst;
    prev_slot          <= s_dec_slot;
    prev_epoch_cur     <= epoch_cur;
    prev_unretired_cur <= dut.unretired_cur_reg;
  end

  // Check counts, epochs, tracking and the atomic gate
  always @(posedge clk) begin
    if (!init && !rst) begin
      assert (dut.unformed_cur_reg == unformed[epoch_cur]);
      assert (dut.unformed_next_reg == unformed[after]);
      assert (dut.unretired_cur_reg == unretired[epoch_cur]);
      assert (dut.unretired_next_reg == unretired[after]);
      assert (unretired[epoch_cur + 2'd2] == 0 && unretired[epoch_cur + 2'd3] == 0);
      assert (unformed[epoch_cur] <= unretired[epoch_cur]);
      assert (unformed[after] <= unretired[after]);

      assert (last == epoch_cur || last == after);
      if (accept) assert (offer_epoch == epoch_cur || offer_epoch == after);

      if (prev_valid && epoch_cur != prev_epoch_cur) begin
        assert (epoch_cur == prev_epoch_cur + 2'd1);
        assert (prev_unretired_cur == 0);
      end

      assert (m_app_valid == (app_pending != 3'd0 || dispatch));
      if (live[0] != 4'd0) assert (peer_held[0]);
      if (live[1] != 4'd0) assert (peer_held[1]);

      assert (trk_valid == prev_accept);
      if (trk_valid) assert (trk_slot == prev_slot);

      assert (atomics_open <= 7'd32);
      assert (dut.atomic_open_reg == atomics_open[5:0]);
    end
  end

endmodule
