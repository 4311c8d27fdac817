// Per-source receive window
module mr_rx_window #(
    parameter integer NUM_PEERS = 32,
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input wire clk,
    input wire rst,

    input wire       peer_open_valid,
    input wire [7:0] peer_open_index,

    // Classification of a committed REQ frame
    input  wire        s_cls_valid,
    output wire        s_cls_ready,
    input  wire [ 7:0] s_cls_src,
    input  wire [23:0] s_cls_psn,
    input  wire        s_cls_key_fail,
    input  wire [ 6:0] s_cls_key_index,
    output wire        cls_rvalid,
    output wire [ 1:0] cls_result,

    // Frame completion from the responder
    input wire        cmp_valid,
    input wire [ 7:0] cmp_src,
    input wire [23:0] cmp_psn,

    // Acknowledgment state for the TX header
    input  wire [ 7:0] ack_rd_peer,
    output wire [23:0] ack_rd_psn,
    output wire [63:0] ack_rd_sack,

    // ACK requests, released once the source's ACK state has settled
    input  wire       s_ackreq_valid,
    input  wire [7:0] s_ackreq_peer,
    output wire       m_ackreq_valid,
    output wire [7:0] m_ackreq_peer,

    output wire [NUM_PEERS-1:0] src_busy
);
  `include "mr_defs.vh"

  localparam [1:0] MR_CLS_ACCEPT = 2'd0;
  localparam [1:0] MR_CLS_EXECUTING = 2'd1;
  localparam [1:0] MR_CLS_DUPLICATE = 2'd2;
  localparam [1:0] MR_CLS_OUT_OF_WINDOW = 2'd3;

  localparam integer SRC_W = (NUM_PEERS > 1) ? $clog2(NUM_PEERS) : 1;
  localparam integer WIN = MR_RX_WINDOW;
  localparam integer IDX_W = 8;
  localparam integer BUSY_W = IDX_W + 1;
  localparam integer ADV_STEP = 4;

  // Hold the window state
  reg [NUM_PEERS*MR_PSN_W-1:0] ack_psn_reg;
  reg [NUM_PEERS*MR_PSN_W-1:0] ack_psn_next;
  reg [NUM_PEERS*WIN-1:0] rcv_reg;
  reg [NUM_PEERS*WIN-1:0] rcv_next;
  reg [NUM_PEERS*WIN-1:0] cpl_reg;
  reg [NUM_PEERS*WIN-1:0] cpl_next;
  reg [NUM_PEERS*BUSY_W-1:0] busy_reg;
  reg [NUM_PEERS*BUSY_W-1:0] busy_next;
  reg [NUM_PEERS-1:0] dirty_reg;
  reg [NUM_PEERS-1:0] dirty_next;

  wire [SRC_W-1:0] open_src = peer_open_index[SRC_W-1:0];
  wire [SRC_W-1:0] cmp_idx_src = cmp_src[SRC_W-1:0];
  wire [IDX_W-1:0] cmp_idx = cmp_psn[IDX_W-1:0];


  // Read the source state
  reg p1_valid_reg;
  reg [SRC_W-1:0] p1_src_reg;
  reg [IDX_W-1:0] p1_idx_reg;
  reg [MR_PSN_W-IDX_W-1:0] p1_dist_hi_reg;
  reg p1_rcv_reg;
  reg p1_cpl_reg;
  reg p1_key_fail_reg;

  wire [SRC_W-1:0] cls_src = s_cls_src[SRC_W-1:0];
  wire [IDX_W-1:0] cls_idx = s_cls_psn[IDX_W-1:0];
  wire [MR_PSN_W-1:0] cls_ack = ack_psn_reg[cls_src*MR_PSN_W+:MR_PSN_W];
  wire cls_rcv_raw = rcv_reg[{cls_src, cls_idx}];
  wire cls_cpl_raw = cpl_reg[{cls_src, cls_idx}];
  wire [MR_PSN_W-1:0] cls_dist = s_cls_psn - cls_ack;

  // Mark source bits above the peer count unused
  wire unused_bits = ^{peer_open_index[7:SRC_W], s_cls_src[7:SRC_W], cmp_src[7:SRC_W],
      cmp_psn[MR_PSN_W-1:IDX_W], ack_rd_peer[7:SRC_W], cls_dist[IDX_W-1:0]};

  // Classify and set the received bit
  wire p1_in_window = (p1_dist_hi_reg == 0);
  wire p1_behind = &p1_dist_hi_reg;
  wire p1_open_hit = peer_open_valid && (open_src == p1_src_reg);
  // A new frame refused by a key check is classified as new but never marked
  wire p1_accept = p1_valid_reg && p1_in_window && !p1_cpl_reg && !p1_rcv_reg && !p1_key_fail_reg;
  reg [1:0] p1_result;

  always @* begin
    if (p1_in_window) begin
      if (p1_cpl_reg) p1_result = MR_CLS_DUPLICATE;
      else if (p1_rcv_reg) p1_result = MR_CLS_EXECUTING;
      else p1_result = MR_CLS_ACCEPT;
    end else if (p1_behind) begin
      p1_result = MR_CLS_DUPLICATE;
    end else begin
      p1_result = MR_CLS_OUT_OF_WINDOW;
    end
  end

  // Forward an accept still in stage 2 to a request of the same PSN slot
  wire cls_fwd = p1_accept && !p1_open_hit && (p1_src_reg == cls_src) && (p1_idx_reg == cls_idx);

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= s_cls_valid;
    end
    p1_src_reg <= cls_src;
    p1_idx_reg <= cls_idx;
    p1_dist_hi_reg <= cls_dist[MR_PSN_W-1:IDX_W];
    p1_rcv_reg <= cls_rcv_raw || cls_fwd;
    p1_cpl_reg <= cls_cpl_raw;
    p1_key_fail_reg <= s_cls_key_fail;
  end

  reg       cls_rvalid_reg;
  reg [1:0] cls_result_reg;

  always @(posedge clk) begin
    if (rst) begin
      cls_rvalid_reg <= 1'b0;
    end else begin
      cls_rvalid_reg <= p1_valid_reg;
    end
    cls_result_reg <= p1_result;
  end

  assign s_cls_ready = 1'b1;
  assign cls_rvalid  = cls_rvalid_reg;
  assign cls_result  = cls_result_reg;

  // Pick a source to advance that is not already in flight
  reg                     adv_r_valid_reg;
  reg     [    SRC_W-1:0] adv_r_src_reg;
  reg                     adv_w_valid_reg;
  reg     [    SRC_W-1:0] adv_w_src_reg;
  reg     [ MR_PSN_W-1:0] adv_w_ack_reg;
  reg     [ ADV_STEP-1:0] adv_w_run_reg;

  reg     [NUM_PEERS-1:0] pick_mask;
  reg                     pick_valid;
  reg     [    SRC_W-1:0] pick_src;
  integer                 p;

  always @* begin
    pick_mask = dirty_reg;
    if (adv_r_valid_reg) pick_mask[adv_r_src_reg] = 1'b0;
    if (adv_w_valid_reg) pick_mask[adv_w_src_reg] = 1'b0;
    pick_valid = 1'b0;
    pick_src   = {SRC_W{1'b0}};
    for (p = NUM_PEERS - 1; p >= 0; p = p - 1) begin
      if (pick_mask[p]) begin
        pick_valid = 1'b1;
        pick_src   = p[SRC_W-1:0];
      end
    end
  end

  // Read the ACK PSN and the completed bits from it
  wire [MR_PSN_W-1:0] adv_r_ack = ack_psn_reg[adv_r_src_reg*MR_PSN_W+:MR_PSN_W];
  reg [ADV_STEP-1:0] adv_r_run;
  integer j;

  always @* begin
    for (j = 0; j < ADV_STEP; j = j + 1) begin
      adv_r_run[j] = cpl_reg[{adv_r_src_reg, adv_r_ack[IDX_W-1:0]+j[IDX_W-1:0]}];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      adv_r_valid_reg <= 1'b0;
      adv_w_valid_reg <= 1'b0;
    end else begin
      adv_r_valid_reg <= pick_valid && !(peer_open_valid && open_src == pick_src);
      adv_w_valid_reg <= adv_r_valid_reg && !(peer_open_valid && open_src == adv_r_src_reg);
    end
    adv_r_src_reg <= pick_src;
    adv_w_src_reg <= adv_r_src_reg;
    adv_w_ack_reg <= adv_r_ack;
    adv_w_run_reg <= adv_r_run;
  end

  // Measure the completed run
  reg [2:0] adv_step;
  always @* begin
    if (!adv_w_run_reg[0]) adv_step = 3'd0;
    else if (!adv_w_run_reg[1]) adv_step = 3'd1;
    else if (!adv_w_run_reg[2]) adv_step = 3'd2;
    else if (!adv_w_run_reg[3]) adv_step = 3'd3;
    else adv_step = 3'd4;
  end

  wire adv_write = adv_w_valid_reg && !(peer_open_valid && open_src == adv_w_src_reg);
  wire [MR_PSN_W-1:0] adv_new_ack = adv_w_ack_reg + {{(MR_PSN_W - 3) {1'b0}}, adv_step};

  // Apply advance, accept, completion and open, in that order
  reg [IDX_W-1:0] clr_idx;
  integer k;
  integer q;
  always @* begin
    clr_idx = {IDX_W{1'b0}};
    ack_psn_next = ack_psn_reg;
    rcv_next = rcv_reg;
    cpl_next = cpl_reg;
    busy_next = busy_reg;
    dirty_next = dirty_reg;

    if (pick_valid) dirty_next[pick_src] = 1'b0;

    if (adv_write) begin
      ack_psn_next[adv_w_src_reg*MR_PSN_W+:MR_PSN_W] = adv_new_ack;
      for (k = 0; k < ADV_STEP; k = k + 1) begin
        clr_idx = adv_w_ack_reg[IDX_W-1:0] + k[IDX_W-1:0];
        if (k < adv_step) begin
          rcv_next[{adv_w_src_reg, clr_idx}] = 1'b0;
          cpl_next[{adv_w_src_reg, clr_idx}] = 1'b0;
        end
      end
      if (adv_step == ADV_STEP[2:0]) dirty_next[adv_w_src_reg] = 1'b1;
    end

    if (p1_accept && !p1_open_hit) begin
      rcv_next[{p1_src_reg, p1_idx_reg}] = 1'b1;
    end

    if (cmp_valid) begin
      cpl_next[{cmp_idx_src, cmp_idx}] = 1'b1;
      dirty_next[cmp_idx_src] = 1'b1;
    end

    for (q = 0; q < NUM_PEERS; q = q + 1) begin
      busy_next[q*BUSY_W+:BUSY_W] = busy_reg[q*BUSY_W+:BUSY_W]
          + {{(BUSY_W - 1) {1'b0}}, (p1_accept && !p1_open_hit && p1_src_reg == q[SRC_W-1:0])}
          - {{(BUSY_W - 1) {1'b0}}, (cmp_valid && cmp_idx_src == q[SRC_W-1:0])};
    end

    if (peer_open_valid) begin
      ack_psn_next[open_src*MR_PSN_W+:MR_PSN_W] = OPEN_PSN;
      rcv_next[open_src*WIN+:WIN] = {WIN{1'b0}};
      cpl_next[open_src*WIN+:WIN] = {WIN{1'b0}};
      busy_next[open_src*BUSY_W+:BUSY_W] = {BUSY_W{1'b0}};
      dirty_next[open_src] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ack_psn_reg <= {NUM_PEERS{OPEN_PSN}};
      rcv_reg <= {(NUM_PEERS * WIN) {1'b0}};
      cpl_reg <= {(NUM_PEERS * WIN) {1'b0}};
      busy_reg <= {(NUM_PEERS * BUSY_W) {1'b0}};
      dirty_reg <= {NUM_PEERS{1'b0}};
    end else begin
      ack_psn_reg <= ack_psn_next;
      rcv_reg <= rcv_next;
      cpl_reg <= cpl_next;
      busy_reg <= busy_next;
      dirty_reg <= dirty_next;
    end
  end

  // Report the ACK state of each source from a snapshot of its window.
  // Completed bits are reported only below the oldest received, uncompleted
  // PSN, and none once the frame at the ACK PSN is received, so that a clear
  // bit below a set one names a PSN not received even though frames complete
  // out of order.
  reg [NUM_PEERS*MR_PSN_W-1:0] report_psn_reg;
  reg [NUM_PEERS*MR_SACK_W-1:0] report_sack_reg;
  reg [NUM_PEERS-1:0] stale_reg;
  reg [NUM_PEERS-1:0] ack_stale_reg;
  reg [NUM_PEERS-1:0] ack_owed_reg;

  // Pick a stale source, round robin from the last one taken
  wire report_pick_valid;
  wire [SRC_W-1:0] report_pick_src;
  wire [NUM_PEERS-1:0] report_pick_onehot;

  mr_rr_pick #(
      .N(NUM_PEERS),
      .INDEX_W(SRC_W)
  ) u_report_pick (
      .clk(clk),
      .rst(rst),
      .req(stale_reg),
      .advance(1'b1),
      .grant_valid(report_pick_valid),
      .grant_index(report_pick_src),
      .grant_onehot(report_pick_onehot)
  );

  // Copy the window of the picked source
  reg copy_valid_reg;
  reg [SRC_W-1:0] copy_src_reg;
  reg copy_ack_change_reg;

  reg shift_valid_reg;
  reg [SRC_W-1:0] shift_src_reg;
  reg shift_ack_change_reg;
  reg [MR_PSN_W-1:0] shift_ack_reg;
  reg [WIN-1:0] shift_cpl_reg;
  reg [WIN-1:0] shift_rcv_reg;

  always @(posedge clk) begin
    if (rst) begin
      copy_valid_reg  <= 1'b0;
      shift_valid_reg <= 1'b0;
    end else begin
      copy_valid_reg  <= report_pick_valid && !(peer_open_valid && open_src == report_pick_src);
      shift_valid_reg <= copy_valid_reg && !(peer_open_valid && open_src == copy_src_reg);
    end
    copy_src_reg <= report_pick_src;
    copy_ack_change_reg <= ack_stale_reg[report_pick_src];
    shift_src_reg <= copy_src_reg;
    shift_ack_change_reg <= copy_ack_change_reg;
    shift_ack_reg <= ack_psn_reg[copy_src_reg*MR_PSN_W+:MR_PSN_W];
    shift_cpl_reg <= cpl_reg[copy_src_reg*WIN+:WIN];
    shift_rcv_reg <= rcv_reg[copy_src_reg*WIN+:WIN];
  end

  // Rotate the copy to start at the ACK PSN
  wire [IDX_W-1:0] shift_base = shift_ack_reg[IDX_W-1:0];
  wire [2*WIN-1:0] shift_cpl_twice = {shift_cpl_reg, shift_cpl_reg} >> shift_base;
  wire [2*WIN-1:0] shift_rcv_twice = {shift_rcv_reg, shift_rcv_reg} >> shift_base;
  wire unused_shift = ^{shift_cpl_twice[2*WIN-1:WIN], shift_rcv_twice[2*WIN-1:MR_SACK_W]};

  reg mask_valid_reg;
  reg [SRC_W-1:0] mask_src_reg;
  reg [MR_PSN_W-1:0] mask_ack_reg;
  reg [MR_SACK_W:1] mask_done_reg;
  reg [MR_SACK_W-1:0] mask_held_reg;
  reg mask_far_reg;
  reg mask_head_reg;

  always @(posedge clk) begin
    if (rst) begin
      mask_valid_reg <= 1'b0;
    end else begin
      mask_valid_reg <= shift_valid_reg && !(peer_open_valid && open_src == shift_src_reg);
    end
    mask_src_reg  <= shift_src_reg;
    mask_ack_reg  <= shift_ack_reg;
    mask_done_reg <= shift_cpl_twice[MR_SACK_W:1];
    mask_held_reg <= shift_rcv_twice[MR_SACK_W-1:0];
    mask_far_reg  <= |shift_cpl_twice[WIN-1:MR_SACK_W+1];
    mask_head_reg <= shift_cpl_twice[0];
  end

  // Mask the completed bits at and above the first blocking PSN. The frame at
  // the ACK PSN blocks once received, because a completed one there is about
  // to be passed by the advance and is no hole.
  reg [MR_SACK_W-1:0] mask_blocked;
  always @* begin
    mask_blocked = mask_held_reg & ~{mask_done_reg[MR_SACK_W-1:1], 1'b0};
    mask_blocked = mask_blocked | (mask_blocked << 1);
    mask_blocked = mask_blocked | (mask_blocked << 2);
    mask_blocked = mask_blocked | (mask_blocked << 4);
    mask_blocked = mask_blocked | (mask_blocked << 8);
    mask_blocked = mask_blocked | (mask_blocked << 16);
    mask_blocked = mask_blocked | (mask_blocked << 32);
  end

  wire [MR_SACK_W-1:0] mask_sack = mask_done_reg[MR_SACK_W:1] & ~mask_blocked;

  // Flag a report that leaves out a completed PSN, past the SACK bits or behind a received
  // frame. One whose frame at the ACK PSN has completed is left alone, because the advance
  // that follows writes a newer report.
  wire mask_left_out = !mask_head_reg &&
      (mask_far_reg || (|(mask_done_reg[MR_SACK_W:1] & mask_blocked)));

  // Mark sources whose report misses a change, and write the report
  wire adv_moved = adv_write && (adv_step != 3'd0);
  wire accept_hit = p1_accept && !p1_open_hit;
  integer u;

  always @(posedge clk) begin
    if (rst) begin
      report_psn_reg <= {NUM_PEERS{OPEN_PSN}};
      report_sack_reg <= {(NUM_PEERS * MR_SACK_W) {1'b0}};
      stale_reg <= {NUM_PEERS{1'b0}};
      ack_stale_reg <= {NUM_PEERS{1'b0}};
      ack_owed_reg <= {NUM_PEERS{1'b0}};
    end else begin
      for (u = 0; u < NUM_PEERS; u = u + 1) begin
        if (report_pick_onehot[u]) begin
          stale_reg[u] <= 1'b0;
          ack_stale_reg[u] <= 1'b0;
        end
        if (mask_valid_reg && mask_src_reg == u[SRC_W-1:0]) begin
          report_psn_reg[u*MR_PSN_W+:MR_PSN_W] <= mask_ack_reg;
          report_sack_reg[u*MR_SACK_W+:MR_SACK_W] <= mask_sack;
        end
        if ((accept_hit && p1_src_reg == u[SRC_W-1:0])
            || (cmp_valid && cmp_idx_src == u[SRC_W-1:0])
            || (adv_moved && adv_w_src_reg == u[SRC_W-1:0])) begin
          stale_reg[u] <= 1'b1;
        end
        if ((cmp_valid && cmp_idx_src == u[SRC_W-1:0])
            || (adv_moved && adv_w_src_reg == u[SRC_W-1:0])) begin
          ack_stale_reg[u] <= 1'b1;
        end
        if (adv_moved && adv_w_src_reg == u[SRC_W-1:0]) ack_owed_reg[u] <= 1'b0;
        if (mask_valid_reg && mask_src_reg == u[SRC_W-1:0] && mask_left_out) begin
          ack_owed_reg[u] <= 1'b1;
        end
        if (peer_open_valid && open_src == u[SRC_W-1:0]) begin
          report_psn_reg[u*MR_PSN_W+:MR_PSN_W] <= OPEN_PSN;
          report_sack_reg[u*MR_SACK_W+:MR_SACK_W] <= {MR_SACK_W{1'b0}};
          stale_reg[u] <= 1'b0;
          ack_stale_reg[u] <= 1'b0;
          ack_owed_reg[u] <= 1'b0;
        end
      end
    end
  end

  // Hold each ACK request until the report of its source holds every
  // completion and advance. The ACK is built from the report that TX reads
  // afterwards, so an early release would send a stale ACK PSN and lose the
  // acknowledgment. A source whose report left a completed PSN out gets one
  // more request at its next advance, because the frame that fills the hole
  // may carry GET or atomic records and raise no request of its own.
  reg [NUM_PEERS-1:0] want_reg;
  reg [NUM_PEERS-1:0] unsettled;
  reg [NUM_PEERS-1:0] release_mask;
  reg release_valid;
  reg [SRC_W-1:0] release_src;
  reg ackreq_valid_reg;
  reg [SRC_W-1:0] ackreq_src_reg;
  integer r;

  always @* begin
    unsettled = dirty_reg;
    if (adv_r_valid_reg) unsettled[adv_r_src_reg] = 1'b1;
    if (adv_w_valid_reg) unsettled[adv_w_src_reg] = 1'b1;
    if (cmp_valid) unsettled[cmp_idx_src] = 1'b1;
    unsettled = unsettled | ack_stale_reg;
    if (copy_valid_reg && copy_ack_change_reg) unsettled[copy_src_reg] = 1'b1;
    if (shift_valid_reg && shift_ack_change_reg) unsettled[shift_src_reg] = 1'b1;
    release_mask  = want_reg & ~unsettled;
    release_valid = 1'b0;
    release_src   = {SRC_W{1'b0}};
    for (r = NUM_PEERS - 1; r >= 0; r = r - 1) begin
      if (release_mask[r]) begin
        release_valid = 1'b1;
        release_src   = r[SRC_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      want_reg <= {NUM_PEERS{1'b0}};
      ackreq_valid_reg <= 1'b0;
    end else begin
      if (release_valid) want_reg[release_src] <= 1'b0;
      if (s_ackreq_valid && ({24'd0, s_ackreq_peer} < NUM_PEERS))
        want_reg[s_ackreq_peer[SRC_W-1:0]] <= 1'b1;
      if (adv_moved && ack_owed_reg[adv_w_src_reg]) want_reg[adv_w_src_reg] <= 1'b1;
      if (peer_open_valid) want_reg[open_src] <= 1'b0;
      ackreq_valid_reg <= release_valid && !(peer_open_valid && open_src == release_src);
    end
    ackreq_src_reg <= release_src;
  end

  assign m_ackreq_valid = ackreq_valid_reg;
  assign m_ackreq_peer  = {{(8 - SRC_W) {1'b0}}, ackreq_src_reg};

  // Read the report for TX
  wire [SRC_W-1:0] rd_src = ack_rd_peer[SRC_W-1:0];
  reg [MR_PSN_W-1:0] ack_rd_psn_reg;
  reg [MR_SACK_W-1:0] ack_rd_sack_reg;

  always @(posedge clk) begin
    ack_rd_psn_reg  <= report_psn_reg[rd_src*MR_PSN_W+:MR_PSN_W];
    ack_rd_sack_reg <= report_sack_reg[rd_src*MR_SACK_W+:MR_SACK_W];
  end

  assign ack_rd_psn  = ack_rd_psn_reg;
  assign ack_rd_sack = ack_rd_sack_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_PEERS; g = g + 1) begin : g_busy
      assign src_busy[g] = (busy_reg[g*BUSY_W+:BUSY_W] != {BUSY_W{1'b0}});
    end
  endgenerate

endmodule
