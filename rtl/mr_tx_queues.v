// Per-peer slot queues of the packer
module mr_tx_queues #(
    parameter integer QUEUE_LIMIT = 128,
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [15:0] cfg_hold,
    input wire [ 8:0] mtu_units,

    input wire              peer_open_valid,
    input wire [PEER_W-1:0] peer_open_index,

    // Destinations that take new frames
    input wire [NUM_PEERS-1:0] peer_up,
    input wire [NUM_PEERS-1:0] rel_window_open,

    input  wire              s_app_valid,
    output wire              s_app_ready,
    input  wire [SLOT_W-1:0] s_app_slot,
    input  wire [PEER_W-1:0] s_app_peer,
    input  wire [       3:0] s_app_opcode,
    input  wire [      12:0] s_app_length,
    input  wire [       1:0] s_app_epoch,
    input  wire [      15:0] s_app_aseq,

    // Pop side, driven by formation
    input  wire              pop_start,
    input  wire              pop_hold,
    input  wire              pop_take,
    input  wire [PEER_W-1:0] pop_peer,
    input  wire              pop_linked,
    output wire              sel_nonempty,
    output wire [SLOT_W-1:0] cur_slot,
    output wire [       3:0] cur_opcode,
    output wire [      12:0] cur_length,
    output wire [       1:0] cur_epoch,
    output wire [      15:0] cur_aseq,
    output wire [       8:0] cur_req_units,
    output wire [       8:0] cur_resp_units,

    output wire [NUM_PEERS-1:0] nonempty,
    output wire [NUM_PEERS-1:0] full,
    output wire [NUM_PEERS-1:0] expired,
    output wire                 append_busy,

    input  wire              s_walk_valid,
    output wire              s_walk_ready,
    input  wire [SLOT_W-1:0] s_walk_slot,
    input  wire [       6:0] s_walk_count,
    output wire              m_walk_valid,
    input  wire              m_walk_ready,
    output wire [SLOT_W-1:0] m_walk_slot,
    output wire              m_walk_last,

    // Walks of frames to send again, with each slot's side information
    input  wire              s_rwalk_valid,
    output wire              s_rwalk_ready,
    input  wire [SLOT_W-1:0] s_rwalk_slot,
    input  wire [       6:0] s_rwalk_count,
    output wire              m_rwalk_valid,
    input  wire              m_rwalk_ready,
    output wire [SLOT_W-1:0] m_rwalk_slot,
    output wire              m_rwalk_last,
    output wire [       3:0] m_rwalk_opcode,
    output wire [      12:0] m_rwalk_length,
    output wire [       1:0] m_rwalk_epoch,
    output wire [      15:0] m_rwalk_aseq,
    output wire [       8:0] m_rwalk_req_units
);
  `include "mr_defs.vh"

  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer CNT_W = SLOT_W + 1;
  localparam integer SUM_W = SLOT_W + 9;
  localparam integer APP_W = SLOT_W + PEER_W + 4 + 13 + 2 + 16;
  localparam integer SIDE_W = 4 + 13 + 2 + 16 + 9 + 9;
  localparam integer APP_ADDR_W = 2;

  // Append FIFO
  wire                app_valid;
  wire [   APP_W-1:0] app_data;
  wire [APP_ADDR_W:0] app_count;

  // Bound the slots that wait unformed for open destinations. Without a
  // bound, a later doorbell's requests join the same frames as an earlier
  // one's, so both complete together and the host cannot refill the ring in
  // time. Slots of a destination that takes no frames are left out, so that
  // it never holds up dispatch to the others.
  reg  [   CNT_W-1:0] open_wait_reg;
  wire                app_fifo_ready;
  wire                admit = (open_wait_reg < QUEUE_LIMIT[CNT_W-1:0]);
  assign s_app_ready = app_fifo_ready && admit;

  mr_fifo #(
      .WIDTH (APP_W),
      .DEPTH (1 << APP_ADDR_W),
      .ADDR_W(APP_ADDR_W)
  ) u_app_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_app_valid && admit),
      .s_ready(app_fifo_ready),
      .s_data({s_app_slot, s_app_peer, s_app_opcode, s_app_length, s_app_epoch, s_app_aseq}),
      .m_valid(app_valid),
      .m_ready(1'b1),
      .m_data(app_data),
      .count(app_count)
  );

  wire app_push = s_app_valid && s_app_ready;

  wire [SLOT_W-1:0] a_slot = app_data[APP_W-1-:SLOT_W];

  // Copy the head slot for each group of its loads. The FIFO is popped in
  // every cycle it holds a slot, so its head is always the slot of the last
  // push. The read address of the formation copy, the heads and tails of each
  // eight peers and the RAM writes each take their own copy, so that no copy
  // drives more than a few loads. The copies are equal, so synthesis is told
  // to keep them apart.
  localparam integer PEER_GROUP_LOG2 = 3;
  localparam integer PEER_GROUPS = (NUM_PEERS + (1 << PEER_GROUP_LOG2) - 1) >> PEER_GROUP_LOG2;
  localparam integer SLOT_COPIES = 2 + 2 * PEER_GROUPS;
  localparam integer COPY_READ = 0;
  localparam integer COPY_WRITE = 1;
  localparam integer COPY_HEAD = 2;
  localparam integer COPY_TAIL = 2 + PEER_GROUPS;

  wire app_fifo_push = s_app_valid && admit && app_fifo_ready;
  wire [SLOT_COPIES*SLOT_W-1:0] slot_copies;

  genvar copy;
  generate
    for (copy = 0; copy < SLOT_COPIES; copy = copy + 1) begin : g_slot_copy
      reg [SLOT_W-1:0] slot_copy_reg;

      (* keep *)
      always @(posedge clk) begin
        if (app_fifo_push) slot_copy_reg <= s_app_slot;
      end

      assign slot_copies[copy*SLOT_W+:SLOT_W] = slot_copy_reg;
    end
  endgenerate

  wire [SLOT_W-1:0] a_slot_read = slot_copies[COPY_READ*SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] a_slot_write = slot_copies[COPY_WRITE*SLOT_W+:SLOT_W];
  wire [PEER_W-1:0] a_peer = app_data[APP_W-SLOT_W-1-:PEER_W];
  wire [3:0] a_opcode = app_data[31+:4];
  wire [12:0] a_length = app_data[18+:13];
  wire [1:0] a_epoch = app_data[17:16];
  wire [15:0] a_aseq = app_data[15:0];

  // Padded data of the record in 16-byte units
  wire [12:0] a_len_up = a_length + 13'd15;
  wire [8:0] a_pad_units = a_len_up[12:4];
  wire a_atomic = (a_opcode == MR_OP_FADD) || (a_opcode == MR_OP_CAS);
  wire [8:0] a_req_units = (a_opcode == MR_OP_PUT) ? a_pad_units : (a_atomic ? 9'd1 : 9'd0);
  wire [8:0] a_resp_units = (a_opcode == MR_OP_GET) ? a_pad_units : (a_atomic ? 9'd1 : 9'd0);

  // Per-peer list state
  reg [SLOT_W-1:0] head_reg[0:NUM_PEERS-1];
  reg [SLOT_W-1:0] tail_reg[0:NUM_PEERS-1];
  reg [CNT_W-1:0] count_reg[0:NUM_PEERS-1];
  reg [SUM_W-1:0] req_sum_reg[0:NUM_PEERS-1];
  reg [SUM_W-1:0] resp_sum_reg[0:NUM_PEERS-1];
  reg [15:0] timer_reg[0:NUM_PEERS-1];
  reg [NUM_PEERS-1:0] full_reg;

  wire pop_same = pop_take && app_valid && (pop_peer == a_peer);
  wire [CNT_W-1:0] a_count = count_reg[a_peer];
  // Link behind the tail while it is queued, or while it is the last slot of
  // the frame in formation, so that the walk copy holds every frame link
  wire a_link = app_valid && ((a_count != {CNT_W{1'b0}}) || (pop_linked && pop_peer == a_peer));
  wire              a_first = app_valid && ((a_count == {CNT_W{1'b0}}) ||
                                            (pop_same && a_count == {{(CNT_W - 1) {1'b0}}, 1'b1}));

  // Next-slot RAM copies and side info
  reg [SLOT_W-1:0] rd_addr;
  reg [SLOT_W-1:0] cur_slot_reg;
  wire [SLOT_W-1:0] next_ram;
  wire [SLOT_W-1:0] walk_ram;
  wire [SIDE_W-1:0] side_ram;
  reg [SLOT_W-1:0] walk_rd_addr;
  reg walk_rd_en;

  mr_ram_1r1w #(
      .WIDTH (SLOT_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_next_form (
      .clk(clk),
      .wr_en(a_link),
      .wr_addr(tail_reg[a_peer]),
      .wr_data(a_slot_write),
      .rd_en(1'b1),
      .rd_addr(rd_addr),
      .rd_data(next_ram)
  );

  mr_ram_1r1w #(
      .WIDTH (SLOT_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_next_walk (
      .clk(clk),
      .wr_en(a_link),
      .wr_addr(tail_reg[a_peer]),
      .wr_data(a_slot_write),
      .rd_en(walk_rd_en),
      .rd_addr(walk_rd_addr),
      .rd_data(walk_ram)
  );

  mr_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_side (
      .clk(clk),
      .wr_en(app_valid),
      .wr_addr(a_slot_write),
      .wr_data({a_opcode, a_length, a_epoch, a_aseq, a_req_units, a_resp_units}),
      .rd_en(1'b1),
      .rd_addr(rd_addr),
      .rd_data(side_ram)
  );

  // Forward writes the registered read missed. A read sees writes up to the
  // cycle before it, so the write of the read cycle and of the current cycle
  // are bypassed. A slot is linked once while it is queued.
  reg              link_d_valid;
  reg [SLOT_W-1:0] link_d_addr;
  reg [SLOT_W-1:0] link_d_data;
  reg              side_d_valid;
  reg [SLOT_W-1:0] side_d_addr;
  reg [SIDE_W-1:0] side_d_data;

  always @(posedge clk) begin
    if (rst) begin
      link_d_valid <= 1'b0;
      side_d_valid <= 1'b0;
    end else begin
      link_d_valid <= a_link;
      side_d_valid <= app_valid;
    end
    link_d_addr <= tail_reg[a_peer];
    link_d_data <= a_slot_write;
    side_d_addr <= a_slot_write;
    side_d_data <= {a_opcode, a_length, a_epoch, a_aseq, a_req_units, a_resp_units};
  end

  wire [SLOT_W-1:0] next_eff = (a_link && tail_reg[a_peer] == cur_slot_reg) ? a_slot_read :
                               (link_d_valid && link_d_addr == cur_slot_reg) ? link_d_data :
                               next_ram;
  wire [SIDE_W-1:0] side_eff = (side_d_valid && side_d_addr == cur_slot_reg) ? side_d_data :
                               side_ram;

  // Read address of the formation copy. An append to the empty queue of the
  // selected peer replaces the candidate, whose link was never written.
  always @* begin
    if (a_first && a_peer == pop_peer) rd_addr = a_slot_read;
    else if (pop_start) rd_addr = head_reg[pop_peer];
    else if (pop_hold) rd_addr = cur_slot_reg;
    else rd_addr = next_eff;
  end

  always @(posedge clk) begin
    cur_slot_reg <= rd_addr;
  end

  assign cur_slot = cur_slot_reg;
  assign {cur_opcode, cur_length, cur_epoch, cur_aseq, cur_req_units, cur_resp_units} = side_eff;
  assign sel_nonempty = (count_reg[pop_peer] != {CNT_W{1'b0}});

  // Update list state
  integer p;
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst) begin
        count_reg[p] <= {CNT_W{1'b0}};
        req_sum_reg[p] <= {SUM_W{1'b0}};
        resp_sum_reg[p] <= {SUM_W{1'b0}};
        timer_reg[p] <= 16'd0;
        full_reg[p] <= 1'b0;
      end else begin
        count_reg[p] <= count_reg[p]
            + ((app_valid && a_peer == p[PEER_W-1:0]) ? {{(CNT_W - 1) {1'b0}}, 1'b1} : {CNT_W{1'b0}})
            - ((pop_take && pop_peer == p[PEER_W-1:0]) ? {{(CNT_W - 1) {1'b0}}, 1'b1} : {CNT_W{1'b0}});
        req_sum_reg[p] <= req_sum_reg[p]
            + ((app_valid && a_peer == p[PEER_W-1:0]) ? {{(SUM_W - 9) {1'b0}}, a_req_units} : {SUM_W{1'b0}})
            - ((pop_take && pop_peer == p[PEER_W-1:0]) ? {{(SUM_W - 9) {1'b0}}, cur_req_units} : {SUM_W{1'b0}});
        resp_sum_reg[p] <= resp_sum_reg[p]
            + ((app_valid && a_peer == p[PEER_W-1:0]) ? {{(SUM_W - 9) {1'b0}}, a_resp_units} : {SUM_W{1'b0}})
            - ((pop_take && pop_peer == p[PEER_W-1:0]) ? {{(SUM_W - 9) {1'b0}}, cur_resp_units} : {SUM_W{1'b0}});

        // Restart the hold time when a new entry becomes head
        if (peer_open_valid && peer_open_index == p[PEER_W-1:0]) timer_reg[p] <= 16'd0;
        else if ((a_first && a_peer == p[PEER_W-1:0]) ||
                 (pop_take && pop_peer == p[PEER_W-1:0] && count_reg[p] > {{(CNT_W - 2) {1'b0}}, 2'd1}))
          timer_reg[p] <= cfg_hold;
        else if (timer_reg[p] != 16'd0) timer_reg[p] <= timer_reg[p] - 16'd1;

        full_reg[p] <= (count_reg[p] >= MR_MAX_RECORDS[CNT_W-1:0]) ||
                       (req_sum_reg[p] >= {{(SUM_W - 9) {1'b0}}, mtu_units}) ||
                       (resp_sum_reg[p] >= {{(SUM_W - 9) {1'b0}}, mtu_units});
      end

      if (a_first && a_peer == p[PEER_W-1:0])
        head_reg[p] <= slot_copies[(COPY_HEAD+(p>>PEER_GROUP_LOG2))*SLOT_W+:SLOT_W];
      else if (pop_take && pop_peer == p[PEER_W-1:0]) head_reg[p] <= next_eff;
      if (app_valid && a_peer == p[PEER_W-1:0])
        tail_reg[p] <= slot_copies[(COPY_TAIL+(p>>PEER_GROUP_LOG2))*SLOT_W+:SLOT_W];
    end
  end

  // Sample the open state of one destination a cycle
  localparam integer SCAN_LAST_I = NUM_PEERS - 1;
  localparam [PEER_W-1:0] SCAN_LAST = SCAN_LAST_I[PEER_W-1:0];
  reg [   PEER_W-1:0] scan_reg;
  reg [   PEER_W-1:0] scan_peer_reg;
  reg                 scan_open_reg;
  reg [NUM_PEERS-1:0] open_reg;

  always @(posedge clk) begin
    if (rst) begin
      scan_reg <= {PEER_W{1'b0}};
      scan_peer_reg <= {PEER_W{1'b0}};
      scan_open_reg <= 1'b1;
    end else begin
      scan_reg <= (scan_reg == SCAN_LAST) ? {PEER_W{1'b0}} : scan_reg + 1'b1;
      scan_peer_reg <= scan_reg;
      scan_open_reg <= peer_up[scan_reg] && rel_window_open[scan_reg];
    end
  end

  // Move the scanned destination's queue in or out of the count when its
  // sampled state changes. Appends and pops count by the state after the
  // change, and the append FIFO counts as open.
  wire flip = (scan_open_reg != open_reg[scan_peer_reg]);
  wire [CNT_W-1:0] scan_count = count_reg[scan_peer_reg];
  wire a_open = (flip && a_peer == scan_peer_reg) ? scan_open_reg : open_reg[a_peer];
  wire pop_open = (flip && pop_peer == scan_peer_reg) ? scan_open_reg : open_reg[pop_peer];
  wire app_closed = app_valid && !a_open;
  wire pop_open_take = pop_take && pop_open;
  wire [1:0] wait_dec = {1'b0, app_closed} + {1'b0, pop_open_take};
  wire [CNT_W-1:0] wait_flip = !flip ? {CNT_W{1'b0}} : scan_open_reg ? scan_count : -scan_count;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {NUM_PEERS{1'b1}};
      open_wait_reg <= {CNT_W{1'b0}};
    end else begin
      if (flip) open_reg[scan_peer_reg] <= scan_open_reg;
      open_wait_reg <= open_wait_reg + wait_flip + {{(CNT_W - 1) {1'b0}}, app_push} -
          {{(CNT_W - 2) {1'b0}}, wait_dec};
    end
  end

  // Flag a peer from the append FIFO output, so that a slot appended to an
  // empty queue can be picked in the next cycle. Its hold time starts only
  // with the count, so the stale timer is masked unless the hold is zero.
  wire hold_zero = (cfg_hold == 16'd0);

  genvar g;
  generate
    for (g = 0; g < NUM_PEERS; g = g + 1) begin : g_flags
      wire queued = (count_reg[g] != {CNT_W{1'b0}});
      wire app_here = app_valid && (a_peer == g);
      assign nonempty[g] = queued || app_here;
      assign expired[g]  = (timer_reg[g] == 16'd0) && (queued || !app_here || hold_zero);
    end
  endgenerate

  assign full = full_reg;
  assign append_busy = app_valid;

  // Walk port on the second copy, shared by retire walks and retransmit
  // walks. A walk runs to its end once accepted, and the two take turns
  // when both wait.
  reg               walk_active_reg;
  reg               walk_retx_reg;
  reg               walk_last_retx_reg;
  reg  [       6:0] walk_left_reg;
  reg  [SLOT_W-1:0] walk_slot_reg;

  wire              pick_retx = s_rwalk_valid && (!s_walk_valid || !walk_last_retx_reg);
  wire              walk_accept_rel = s_walk_valid && s_walk_ready;
  wire              walk_accept_retx = s_rwalk_valid && s_rwalk_ready;
  wire              walk_accept = walk_accept_rel || walk_accept_retx;
  wire              walk_out_ready = walk_retx_reg ? m_rwalk_ready : m_walk_ready;
  wire              walk_step = walk_active_reg && walk_out_ready;
  wire              walk_last = (walk_left_reg == 7'd1);

  assign s_walk_ready  = !walk_active_reg && !pick_retx;
  assign s_rwalk_ready = !walk_active_reg && pick_retx;
  assign m_walk_valid  = walk_active_reg && !walk_retx_reg;
  assign m_walk_slot   = walk_slot_reg;
  assign m_walk_last   = walk_last;
  assign m_rwalk_valid = walk_active_reg && walk_retx_reg;
  assign m_rwalk_slot  = walk_slot_reg;
  assign m_rwalk_last  = walk_last;

  always @* begin
    walk_rd_en   = 1'b0;
    walk_rd_addr = walk_ram;
    if (walk_accept) begin
      walk_rd_en   = 1'b1;
      walk_rd_addr = walk_accept_retx ? s_rwalk_slot : s_walk_slot;
    end else if (walk_step && !walk_last) begin
      walk_rd_en   = 1'b1;
      walk_rd_addr = walk_ram;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_active_reg <= 1'b0;
      walk_retx_reg <= 1'b0;
      walk_last_retx_reg <= 1'b0;
      walk_left_reg <= 7'd0;
    end else if (walk_accept) begin
      walk_active_reg <= 1'b1;
      walk_retx_reg <= walk_accept_retx;
      walk_last_retx_reg <= walk_accept_retx;
      walk_left_reg <= walk_accept_retx ? s_rwalk_count : s_walk_count;
    end else if (walk_step) begin
      walk_left_reg <= walk_left_reg - 7'd1;
      if (walk_last) walk_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (walk_accept) walk_slot_reg <= walk_accept_retx ? s_rwalk_slot : s_walk_slot;
    else if (walk_step) walk_slot_reg <= walk_ram;
  end

  // Side information of the walked slot, read at the walk address
  wire [SIDE_W-1:0] walk_side;
  wire [       8:0] walk_resp_units;

  mr_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_side_walk (
      .clk(clk),
      .wr_en(app_valid),
      .wr_addr(a_slot_write),
      .wr_data({a_opcode, a_length, a_epoch, a_aseq, a_req_units, a_resp_units}),
      .rd_en(walk_rd_en),
      .rd_addr(walk_rd_addr),
      .rd_data(walk_side)
  );

  assign {m_rwalk_opcode, m_rwalk_length, m_rwalk_epoch, m_rwalk_aseq, m_rwalk_req_units,
          walk_resp_units} = walk_side;

  // Status kept for the bound checks
  wire unused_ok = &{1'b0, app_count, a_len_up[3:0], a_slot, walk_resp_units};

endmodule
