// In-order completion commit
module mr_commit #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire        cfg_enable,
    input wire [63:0] cfg_cq_base,
    input wire [ 3:0] cfg_cq_size_log2,
    input wire [ 3:0] cfg_sq_size_log2,
    input wire [15:0] cq_head,
    input wire        sq_ring_reset,
    input wire        cq_ring_reset,
    input wire [15:0] cfg_irq_count,
    input wire [15:0] cfg_irq_time,

    // Every accepted WQE
    input wire              trk_valid,
    input wire [SLOT_W-1:0] trk_slot,
    input wire [       3:0] trk_opcode,
    input wire [       2:0] trk_blocks,
    input wire              trk_done,
    input wire [       7:0] trk_status,

    // Slots done by the retire walk
    input  wire              s_done_valid,
    output wire              s_done_ready,
    input  wire [SLOT_W-1:0] s_done_slot,
    input  wire [       7:0] s_done_status,

    // Atomic results by sequence mod 32
    input wire        result_valid,
    input wire [ 4:0] result_index,
    input wire [63:0] result_value,

    // Memory write client for CQEs
    output wire                m_wr_awvalid,
    input  wire                m_wr_awready,
    output wire [        63:0] m_wr_awaddr,
    output wire [         7:0] m_wr_awlen,
    output wire [         7:0] m_wr_awid,
    output wire                m_wr_wvalid,
    input  wire                m_wr_wready,
    output wire [  DATA_W-1:0] m_wr_wdata,
    output wire [DATA_W/8-1:0] m_wr_wstrb,
    output wire                m_wr_wlast,
    input  wire                m_wr_bvalid,
    output wire                m_wr_bready,
    input  wire [         7:0] m_wr_bid,
    input  wire [         1:0] m_wr_bresp,

    output wire [15:0] sq_head,
    output wire [15:0] cq_tail,
    output wire        irq_event,
    output wire        atomic_commit,
    output wire        cnt_cq_full_stall,
    output wire        commit_idle
);
  `include "mr_defs.vh"

  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer CQE_W = MR_CQE_BYTES * 8;
  localparam integer LANES = DATA_W / CQE_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer LAST_LANE_INDEX = LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_INDEX[LANE_W-1:0];
  localparam integer STRB_W = DATA_W / 8;
  localparam integer CQE_STRB_W = MR_CQE_BYTES;
  localparam integer BEAT_SHIFT = $clog2(STRB_W);
  localparam integer OFFSET_W = MR_PTR_W + 4;
  localparam integer PAGE_SHIFT = 12;

  // Order ring entry
  localparam integer ORD_W = SLOT_W + MR_OPC_W + 3 + 1 + 1 + MR_STATUS_W;
  localparam integer HEAD_DEPTH = 4;
  localparam integer HEAD_ADDR_W = 2;
  localparam [HEAD_ADDR_W+1:0] HEAD_LIMIT = HEAD_DEPTH[HEAD_ADDR_W+1:0];

  // Beat queue entry: address, data, strobes, then CQE count, blocks and atomics
  localparam integer NUM_W = LANE_W + 1;
  localparam integer SUM_W = LANE_W + 3;
  localparam integer INFO_W = NUM_W + SUM_W + NUM_W;
  localparam integer BEAT_W = MR_ADDR_W + DATA_W + STRB_W + INFO_W;
  localparam integer BEAT_DEPTH = 4;
  localparam integer BEAT_ADDR_W = 2;
  localparam [BEAT_ADDR_W+1:0] BEAT_LIMIT = BEAT_DEPTH[BEAT_ADDR_W+1:0];
  localparam integer RESP_DEPTH = 32;
  localparam integer RESP_ADDR_W = 5;
  localparam integer PEND_W = 6;

  // Derived ring sizes, registered because they only change while idle
  reg [MR_PTR_W:0] cq_size_reg;
  reg [MR_PTR_W-1:0] cq_size_m1_reg;
  reg [31:0] cq_base_hi_inc_reg;

  always @(posedge clk) begin
    cq_size_reg <= {{MR_PTR_W{1'b0}}, 1'b1} << cfg_cq_size_log2;
    cq_size_m1_reg <= ({{(MR_PTR_W - 1) {1'b0}}, 1'b1} << cfg_cq_size_log2) - 1'b1;
    cq_base_hi_inc_reg <= cfg_cq_base[63:32] + 1'b1;
  end

  // Record WQEs in ring order
  wire trk_atomic = !trk_done && ((trk_opcode == MR_OP_FADD) || (trk_opcode == MR_OP_CAS));

  reg [SLOT_W:0] order_wr_reg;
  reg [SLOT_W:0] order_rd_reg;
  reg order_pending_reg;
  wire [ORD_W-1:0] order_rd_data;
  wire [HEAD_ADDR_W:0] head_count;
  wire order_empty = (order_wr_reg == order_rd_reg);
  wire order_issue = !order_empty &&
      (({1'b0, head_count} + {{HEAD_ADDR_W{1'b0}}, order_pending_reg}) < HEAD_LIMIT);

  always @(posedge clk) begin
    if (rst) begin
      order_wr_reg <= {(SLOT_W + 1) {1'b0}};
      order_rd_reg <= {(SLOT_W + 1) {1'b0}};
      order_pending_reg <= 1'b0;
    end else begin
      if (trk_valid) order_wr_reg <= order_wr_reg + 1'b1;
      if (order_issue) order_rd_reg <= order_rd_reg + 1'b1;
      order_pending_reg <= order_issue;
    end
  end

  mr_ram_1r1w #(
      .WIDTH (ORD_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_order_ram (
      .clk(clk),
      .wr_en(trk_valid),
      .wr_addr(order_wr_reg[SLOT_W-1:0]),
      .wr_data({trk_slot, trk_opcode, trk_blocks, trk_atomic, trk_done, trk_status}),
      .rd_en(order_issue),
      .rd_addr(order_rd_reg[SLOT_W-1:0]),
      .rd_data(order_rd_data)
  );

  // Head entries ahead of the retire stage
  wire             head_valid;
  wire             head_fifo_ready;
  wire             retire;
  wire [ORD_W-1:0] head_data;

  mr_fifo #(
      .WIDTH (ORD_W),
      .DEPTH (HEAD_DEPTH),
      .ADDR_W(HEAD_ADDR_W)
  ) u_head_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(order_pending_reg),
      .s_ready(head_fifo_ready),
      .s_data(order_rd_data),
      .m_valid(head_valid),
      .m_ready(retire),
      .m_data(head_data),
      .count(head_count)
  );

  wire [     SLOT_W-1:0] head_slot;
  wire [   MR_OPC_W-1:0] head_opcode;
  wire [            2:0] head_blocks;
  wire                   head_atomic;
  wire                   head_trk_done;
  wire [MR_STATUS_W-1:0] head_trk_status;
  assign {head_slot, head_opcode, head_blocks, head_atomic, head_trk_done, head_trk_status} = head_data;

  // Done flags and status by slot
  reg [SLOTS-1:0] done_reg;
  wire done_take = s_done_valid && s_done_ready;

  assign s_done_ready = 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= {SLOTS{1'b0}};
    end else begin
      if (done_take) done_reg[s_done_slot] <= 1'b1;
      if (retire) done_reg[head_slot] <= 1'b0;
    end
  end

  wire [MR_STATUS_W-1:0] status_rd_data;

  mr_ram_1r1w #(
      .WIDTH (MR_STATUS_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_status_ram (
      .clk(clk),
      .wr_en(done_take),
      .wr_addr(s_done_slot),
      .wr_data(s_done_status),
      .rd_en(retire),
      .rd_addr(head_slot),
      .rd_data(status_rd_data)
  );

  // Retire the head when done, with ring space and beat queue room
  wire [BEAT_ADDR_W:0] beat_count;
  reg s_valid_reg;
  reg cq_full_reg;
  // Retire a head in the cycle its done mark arrives. An atomic waits a cycle,
  // because its result may follow the done mark by one cycle.
  wire done_at_head = done_take && (s_done_slot == head_slot) && !head_atomic;
  wire head_done = head_trk_done || done_reg[head_slot] || done_at_head;
  wire beat_room = ({1'b0, beat_count} + {{BEAT_ADDR_W{1'b0}}, s_valid_reg}) < BEAT_LIMIT;

  assign retire = head_valid && head_done && !cq_full_reg && beat_room;
  assign cnt_cq_full_stall = head_valid && head_done && cq_full_reg;

  // Atomic results, indexed by commit order of atomics
  reg  [ 4:0] atomic_index_reg;
  wire [63:0] result_rd_data;

  always @(posedge clk) begin
    if (rst) begin
      atomic_index_reg <= 5'd0;
    end else if (retire && head_atomic) begin
      atomic_index_reg <= atomic_index_reg + 1'b1;
    end
  end

  mr_ram_1r1w #(
      .WIDTH (64),
      .DEPTH (MR_ATOMIC_SLOTS),
      .ADDR_W(5)
  ) u_result_ram (
      .clk(clk),
      .wr_en(result_valid),
      .wr_addr(result_index),
      .wr_data(result_value),
      .rd_en(retire),
      .rd_addr(atomic_index_reg),
      .rd_data(result_rd_data)
  );

  // Allocate CQ positions at retire
  reg  [MR_PTR_W-1:0] cq_alloc_reg;
  wire [MR_PTR_W-1:0] cq_used = cq_alloc_reg - cq_head;

  always @(posedge clk) begin
    if (rst || cq_ring_reset) begin
      cq_alloc_reg <= {MR_PTR_W{1'b0}};
      cq_full_reg  <= 1'b0;
    end else begin
      if (retire) cq_alloc_reg <= cq_alloc_reg + 1'b1;
      cq_full_reg <= retire ? (cq_used == cq_size_m1_reg) : ({1'b0, cq_used} == cq_size_reg);
    end
  end

  // Format stage
  reg [SLOT_W-1:0] s_slot_reg;
  reg [MR_OPC_W-1:0] s_opcode_reg;
  reg [2:0] s_blocks_reg;
  reg s_atomic_reg;
  reg s_trk_done_reg;
  reg [MR_STATUS_W-1:0] s_trk_status_reg;
  reg [MR_PTR_W-1:0] s_pos_reg;
  reg s_forward_reg;
  reg [63:0] s_forward_value_reg;
  reg s_status_forward_reg;
  reg [MR_STATUS_W-1:0] s_status_forward_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      s_valid_reg <= 1'b0;
    end else begin
      s_valid_reg <= retire;
    end
  end

  // Take a result or status written in the retire cycle directly, because the RAM returns the old word
  always @(posedge clk) begin
    if (retire) begin
      s_slot_reg                 <= head_slot;
      s_opcode_reg               <= head_opcode;
      s_blocks_reg               <= head_blocks;
      s_atomic_reg               <= head_atomic;
      s_trk_done_reg             <= head_trk_done;
      s_trk_status_reg           <= head_trk_status;
      s_pos_reg                  <= cq_alloc_reg;
      s_forward_reg              <= result_valid && (result_index == atomic_index_reg);
      s_forward_value_reg        <= result_value;
      s_status_forward_reg       <= done_at_head;
      s_status_forward_value_reg <= s_done_status;
    end
  end

  wire [MR_STATUS_W-1:0] s_status = s_trk_done_reg ? s_trk_status_reg :
      s_status_forward_reg ? s_status_forward_value_reg : status_rd_data;
  wire [63:0] s_result_raw = s_forward_reg ? s_forward_value_reg : result_rd_data;
  wire [63:0] s_result = (s_atomic_reg && (s_status == MR_ST_OK)) ? s_result_raw : 64'd0;
  wire s_phase = !s_pos_reg[cfg_cq_size_log2];

  wire [CQE_W-1:0] s_cqe;
  assign s_cqe[63:0] = s_result;
  assign s_cqe[79:64] = {{(16 - SLOT_W) {1'b0}}, s_slot_reg};
  assign s_cqe[87:80] = {4'd0, s_opcode_reg};
  assign s_cqe[95:88] = s_status;
  assign s_cqe[CQE_W-1:96] = {{(CQE_W - 97) {1'b0}}, s_phase};

  // Beat address from the ring offset, split so no add is wider than 32 bits
  wire [MR_PTR_W-1:0] s_ring_pos = s_pos_reg & cq_size_m1_reg;
  wire [OFFSET_W-1:0] s_offset = {s_ring_pos, 4'd0};
  wire [20:0] s_page_sum = {1'b0, cfg_cq_base[31:PAGE_SHIFT]} +
      {{(21 - OFFSET_W + PAGE_SHIFT) {1'b0}}, s_offset[OFFSET_W-1:PAGE_SHIFT]};
  wire [31:0] s_addr_hi = s_page_sum[20] ? cq_base_hi_inc_reg : cfg_cq_base[63:32];
  wire [63:0] s_addr = {
    s_addr_hi, s_page_sum[19:0], s_offset[PAGE_SHIFT-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}
  };

  // Merge consecutive CQEs into one beat
  wire [LANE_W-1:0] s_lane = s_pos_reg[LANE_W-1:0];
  wire [DATA_W-1:0] s_lane_data = {{(DATA_W - CQE_W) {1'b0}}, s_cqe} << (s_lane * CQE_W);
  wire [STRB_W-1:0] s_lane_strb = {{(STRB_W - CQE_STRB_W) {1'b0}}, {CQE_STRB_W{1'b1}}} <<
      (s_lane * CQE_STRB_W);

  reg acc_valid_reg;
  reg [63:0] acc_addr_reg;
  reg [DATA_W-1:0] acc_data_reg;
  reg [STRB_W-1:0] acc_strb_reg;
  reg [NUM_W-1:0] acc_num_reg;
  reg [SUM_W-1:0] acc_blocks_reg;
  reg [NUM_W-1:0] acc_atomics_reg;

  wire [63:0] merge_addr = acc_valid_reg ? acc_addr_reg : s_addr;
  wire [DATA_W-1:0] merge_data = (acc_valid_reg ? acc_data_reg : {DATA_W{1'b0}}) | s_lane_data;
  wire [STRB_W-1:0] merge_strb = (acc_valid_reg ? acc_strb_reg : {STRB_W{1'b0}}) | s_lane_strb;
  wire [NUM_W-1:0] merge_num = (acc_valid_reg ? acc_num_reg : {NUM_W{1'b0}}) + 1'b1;
  wire [SUM_W-1:0] merge_blocks = (acc_valid_reg ? acc_blocks_reg : {SUM_W{1'b0}}) +
      {{(SUM_W - 3) {1'b0}}, s_blocks_reg};
  wire [NUM_W-1:0] merge_atomics = (acc_valid_reg ? acc_atomics_reg : {NUM_W{1'b0}}) +
      {{(NUM_W - 1) {1'b0}}, s_atomic_reg};

  // Send the beat when it is full or nothing retires behind it, to keep CQE latency low
  wire beat_close = s_valid_reg && ((s_lane == LAST_LANE) || !retire);
  wire beat_hold = s_valid_reg && !beat_close;

  always @(posedge clk) begin
    if (rst) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= beat_hold;
    end
  end

  always @(posedge clk) begin
    if (beat_hold) begin
      acc_addr_reg    <= merge_addr;
      acc_data_reg    <= merge_data;
      acc_strb_reg    <= merge_strb;
      acc_num_reg     <= merge_num;
      acc_blocks_reg  <= merge_blocks;
      acc_atomics_reg <= merge_atomics;
    end
  end

  // Beat queue toward the write client
  wire beat_valid;
  wire beat_fifo_ready;
  wire beat_pop;
  wire [BEAT_W-1:0] beat_data;
  wire [63:0] beat_addr;
  wire [DATA_W-1:0] beat_wdata;
  wire [STRB_W-1:0] beat_wstrb;
  wire [INFO_W-1:0] beat_info;

  mr_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (BEAT_DEPTH),
      .ADDR_W(BEAT_ADDR_W)
  ) u_beat_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(beat_close),
      .s_ready(beat_fifo_ready),
      .s_data({merge_addr, merge_data, merge_strb, merge_num, merge_blocks, merge_atomics}),
      .m_valid(beat_valid),
      .m_ready(beat_pop),
      .m_data(beat_data),
      .count(beat_count)
  );

  assign {beat_addr, beat_wdata, beat_wstrb, beat_info} = beat_data;

  // AW and W of the head beat, each sent once
  reg  aw_sent_reg;
  reg  w_sent_reg;
  wire resp_ready;
  wire aw_take = m_wr_awvalid && m_wr_awready;
  wire w_take = m_wr_wvalid && m_wr_wready;
  wire aw_done = aw_sent_reg || aw_take;
  wire w_done = w_sent_reg || w_take;

  assign beat_pop = beat_valid && aw_done && w_done;

  always @(posedge clk) begin
    if (rst) begin
      aw_sent_reg <= 1'b0;
      w_sent_reg  <= 1'b0;
    end else begin
      aw_sent_reg <= beat_valid && aw_done && !beat_pop;
      w_sent_reg  <= beat_valid && w_done && !beat_pop;
    end
  end

  assign m_wr_awvalid = beat_valid && !aw_sent_reg && resp_ready;
  assign m_wr_awaddr = beat_addr;
  assign m_wr_awlen = 8'd0;
  assign m_wr_awid = 8'd0;
  assign m_wr_wvalid = beat_valid && !w_sent_reg && (aw_sent_reg || resp_ready);
  assign m_wr_wdata = beat_wdata;
  assign m_wr_wstrb = beat_wstrb;
  assign m_wr_wlast = 1'b1;

  // Beats waiting for B, in order on the single write ID
  wire resp_valid;
  wire [INFO_W-1:0] resp_info;
  wire [RESP_ADDR_W:0] resp_count;

  mr_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (RESP_DEPTH),
      .ADDR_W(RESP_ADDR_W)
  ) u_resp_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(aw_take),
      .s_ready(resp_ready),
      .s_data(beat_info),
      .m_valid(resp_valid),
      .m_ready(m_wr_bready && m_wr_bvalid),
      .m_data(resp_info),
      .count(resp_count)
  );

  assign m_wr_bready = resp_valid;

  wire b_take = m_wr_bvalid && m_wr_bready;
  wire [NUM_W-1:0] b_num;
  wire [SUM_W-1:0] b_blocks;
  wire [NUM_W-1:0] b_atomics;
  assign {b_num, b_blocks, b_atomics} = resp_info;

  // Ring pointers move after B
  reg [MR_PTR_W-1:0] sq_head_reg;
  reg [MR_PTR_W-1:0] cq_tail_reg;

  always @(posedge clk) begin
    if (rst || sq_ring_reset) begin
      sq_head_reg <= {MR_PTR_W{1'b0}};
    end else if (b_take) begin
      sq_head_reg <= sq_head_reg + {{(MR_PTR_W - SUM_W) {1'b0}}, b_blocks};
    end
  end

  always @(posedge clk) begin
    if (rst || cq_ring_reset) begin
      cq_tail_reg <= {MR_PTR_W{1'b0}};
    end else if (b_take) begin
      cq_tail_reg <= cq_tail_reg + {{(MR_PTR_W - NUM_W) {1'b0}}, b_num};
    end
  end

  assign sq_head = sq_head_reg;
  assign cq_tail = cq_tail_reg;

  // One atomic_commit pulse per atomic CQE
  reg [PEND_W-1:0] atomic_pending_reg;
  wire atomic_pulse = (atomic_pending_reg != {PEND_W{1'b0}});
  wire [PEND_W-1:0] b_atomic_add = b_take ? {{(PEND_W - NUM_W) {1'b0}}, b_atomics} : {PEND_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      atomic_pending_reg <= {PEND_W{1'b0}};
    end else begin
      atomic_pending_reg <= atomic_pending_reg + b_atomic_add - {{(PEND_W - 1) {1'b0}}, atomic_pulse};
    end
  end

  assign atomic_commit = atomic_pulse;

  // Interrupt moderation by count and by time
  reg [16:0] irq_count_reg;
  reg [15:0] irq_time_reg;
  reg irq_timing_reg;
  reg irq_event_reg;
  wire [16:0] irq_count_sum = irq_count_reg + (b_take ? {{(17 - NUM_W) {1'b0}}, b_num} : 17'd0);
  wire irq_by_count = (cfg_irq_count != 16'd0) && (irq_count_sum >= {1'b0, cfg_irq_count});
  wire irq_by_time = irq_timing_reg && (cfg_irq_time != 16'd0) && (irq_time_reg >= cfg_irq_time);
  wire irq_fire = irq_by_count || irq_by_time;

  always @(posedge clk) begin
    if (rst) begin
      irq_count_reg  <= 17'd0;
      irq_time_reg   <= 16'd0;
      irq_timing_reg <= 1'b0;
      irq_event_reg  <= 1'b0;
    end else begin
      irq_event_reg <= irq_fire;
      if (irq_fire) begin
        irq_count_reg  <= 17'd0;
        irq_timing_reg <= 1'b0;
        irq_time_reg   <= 16'd0;
      end else begin
        irq_count_reg <= (cfg_irq_count != 16'd0) ? irq_count_sum : 17'd0;
        if (irq_timing_reg) begin
          if (irq_time_reg != 16'hFFFF) irq_time_reg <= irq_time_reg + 1'b1;
        end else if (b_take) begin
          irq_timing_reg <= 1'b1;
          irq_time_reg   <= 16'd1;
        end
      end
    end
  end

  assign irq_event = irq_event_reg;

  assign commit_idle = order_empty && !order_pending_reg && !head_valid && !s_valid_reg &&
      !acc_valid_reg && !beat_valid && !resp_valid && !atomic_pulse;

  // Completions drain with the engine disabled, the CQ base is 4 KB aligned and the port counts B errors
  wire unused_inputs = &{1'b0, cfg_enable, cfg_cq_base[PAGE_SHIFT-1:0], cfg_sq_size_log2,
                         m_wr_bid, m_wr_bresp, resp_count, head_fifo_ready, beat_fifo_ready,
                         s_offset[BEAT_SHIFT-1:0]};

endmodule
