// Atomic execution unit of the responder
module mr_atomic #(
    parameter integer DATA_W = 512,
    parameter integer PEER_W = 5,
    parameter integer TAG_W  = 5,
    parameter integer CTX_W  = 3,
    parameter integer HASH_W = 6
) (
    input wire clk,
    input wire rst,

    // Atomics of original frames, in walk order
    input  wire             s_atom_valid,
    output wire             s_atom_ready,
    input  wire [TAG_W-1:0] s_atom_tag,
    input  wire [      7:0] s_atom_src,
    input  wire             s_atom_cas,
    input  wire [     15:0] s_atom_aseq,
    input  wire [     63:0] s_atom_raddr,
    input  wire [     63:0] s_atom_operand_a,
    input  wire [     63:0] s_atom_operand_b,

    // Frames with an atomic queued or executing, by responder frame tag
    output wire [(1 << TAG_W)-1:0] frame_busy,

    // Memory read client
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

    // Memory write client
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

    // Replay cache read port, data two cycles after the read
    input  wire              cache_rd_en,
    input  wire [PEER_W-1:0] cache_rd_peer,
    input  wire [       4:0] cache_rd_index,
    output wire [      15:0] cache_rd_aseq,
    output wire [      63:0] cache_rd_value,

    output wire atomic_idle
);
  `include "mr_defs.vh"

  // Geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer WORD_SEL_W = BEAT_SHIFT - 3;
  localparam integer WORDS = DATA_W / 64;
  localparam integer CTXS = 1 << CTX_W;
  localparam integer FRAMES = 1 << TAG_W;
  localparam integer PEND_W = MR_REC_CNT_W;
  localparam integer CACHE_IDX_W = 5;
  localparam integer CACHE_ADDR_W = PEER_W + CACHE_IDX_W;
  localparam integer CACHE_W = MR_ASEQ_W + 64;
  localparam integer QUEUE_W = TAG_W + PEER_W + 1 + MR_ASEQ_W + MR_ADDR_W + 64 + 64;

  // Context states
  localparam [2:0] CTX_FREE = 3'd0;
  localparam [2:0] CTX_READ = 3'd1;
  localparam [2:0] CTX_WRITE = 3'd2;
  localparam [2:0] CTX_BRESP = 3'd3;
  localparam [2:0] CTX_DONE = 3'd4;
  localparam [2:0] CTX_WAIT = 3'd5;
  localparam [2:0] CTX_LOCKED = 3'd6;

  integer               i;
  integer               k;

  // ------------------------------------------------------------------
  // Atomic queue
  // ------------------------------------------------------------------
  wire                  queue_in_ready;
  wire                  head_valid;
  wire    [QUEUE_W-1:0] head;
  wire    [        2:0] queue_count;
  wire                  issue;

  assign s_atom_ready = !rst && queue_in_ready;
  wire atom_push = s_atom_valid && s_atom_ready;

  mr_fifo #(
      .WIDTH (QUEUE_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(atom_push),
      .s_ready(queue_in_ready),
      .s_data({
        s_atom_tag,
        s_atom_src[PEER_W-1:0],
        s_atom_cas,
        s_atom_aseq,
        s_atom_raddr,
        s_atom_operand_a,
        s_atom_operand_b
      }),
      .m_valid(head_valid),
      .m_ready(issue),
      .m_data(head),
      .count(queue_count)
  );

  wire [    TAG_W-1:0] head_tag;
  wire [   PEER_W-1:0] head_src;
  wire                 head_cas;
  wire [MR_ASEQ_W-1:0] head_aseq;
  wire [MR_ADDR_W-1:0] head_raddr;
  wire [         63:0] head_operand_a;
  wire [         63:0] head_operand_b;

  assign {head_tag, head_src, head_cas, head_aseq, head_raddr, head_operand_a, head_operand_b} =
      head;

  // Fold the word address into the lock hash
  reg [HASH_W-1:0] head_hash;
  always @(*) begin
    head_hash = {HASH_W{1'b0}};
    for (k = 0; k < MR_ADDR_W - 3; k = k + 1) begin
      head_hash[k%HASH_W] = head_hash[k%HASH_W] ^ head_raddr[3+k];
    end
  end

  // ------------------------------------------------------------------
  // Contexts
  // ------------------------------------------------------------------
  reg [          2:0] ctx_state_reg[0:CTXS-1];
  reg [   HASH_W-1:0] ctx_hash_reg [0:CTXS-1];
  reg [    TAG_W-1:0] ctx_tag_reg  [0:CTXS-1];
  reg [   PEER_W-1:0] ctx_src_reg  [0:CTXS-1];
  reg                 ctx_cas_reg  [0:CTXS-1];
  reg [MR_ASEQ_W-1:0] ctx_aseq_reg [0:CTXS-1];
  reg [MR_ADDR_W-1:0] ctx_raddr_reg[0:CTXS-1];
  reg [         63:0] ctx_opa_reg  [0:CTXS-1];
  reg [         63:0] ctx_opb_reg  [0:CTXS-1];
  reg [         63:0] ctx_old_reg  [0:CTXS-1];
  reg [         63:0] ctx_sum_reg  [0:CTXS-1];

  // Pick the lowest free, write-ready and finished contexts
  reg                 free_any;
  reg [    CTX_W-1:0] free_ctx;
  reg                 write_any;
  reg [    CTX_W-1:0] write_ctx;
  reg                 done_any;
  reg [    CTX_W-1:0] done_ctx;

  always @(*) begin
    free_any  = 1'b0;
    free_ctx  = {CTX_W{1'b0}};
    write_any = 1'b0;
    write_ctx = {CTX_W{1'b0}};
    done_any  = 1'b0;
    done_ctx  = {CTX_W{1'b0}};
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (ctx_state_reg[i] == CTX_FREE) begin
        free_any = 1'b1;
        free_ctx = i[CTX_W-1:0];
      end
      if (ctx_state_reg[i] == CTX_WRITE) begin
        write_any = 1'b1;
        write_ctx = i[CTX_W-1:0];
      end
      if (ctx_state_reg[i] == CTX_DONE) begin
        done_any = 1'b1;
        done_ctx = i[CTX_W-1:0];
      end
    end
  end

  // ------------------------------------------------------------------
  // Admission and locks
  // ------------------------------------------------------------------
  // A context holds the lock of its hash from its grant until it finishes.
  // Each context keeps a mask of the older contexts on its hash and is
  // granted once the mask is empty, so grants follow arrival order without a
  // lock table.
  reg  [CTXS-1:0] ahead_reg         [0:CTXS-1];
  reg  [CTXS-1:0] finish_hot;
  reg  [CTXS-1:0] head_ahead;
  reg  [CTXS-1:0] wait_hot;
  reg  [CTXS-1:0] grant_hot;
  reg  [CTXS-1:0] locked_hot;

  wire            finish = done_any;

  // Take the head into any free context, whatever its lock
  assign issue = head_valid && free_any;
  wire head_granted = (head_ahead == {CTXS{1'b0}});

  always @(*) begin
    for (i = 0; i < CTXS; i = i + 1) begin
      finish_hot[i] = finish && (done_ctx == i[CTX_W-1:0]);
      head_ahead[i] = (ctx_state_reg[i] != CTX_FREE) && !finish_hot[i] &&
          (ctx_hash_reg[i] == head_hash);
      wait_hot[i] = (ctx_state_reg[i] == CTX_WAIT);
      grant_hot[i] = wait_hot[i] && (ahead_reg[i] == {CTXS{1'b0}});
      locked_hot[i] = (ctx_state_reg[i] == CTX_LOCKED);
    end
  end

  // Drop finished contexts from every mask
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < CTXS; i = i + 1) ahead_reg[i] <= {CTXS{1'b0}};
    end else begin
      for (i = 0; i < CTXS; i = i + 1) begin
        if (issue && (free_ctx == i[CTX_W-1:0])) ahead_reg[i] <= head_ahead;
        else ahead_reg[i] <= ahead_reg[i] & ~finish_hot;
      end
    end
  end

  // Pick a locked context for the read, round robin
  reg  [ CTXS-1:0] read_above_reg;
  wire [ CTXS-1:0] read_masked = locked_hot & read_above_reg;
  reg  [CTX_W-1:0] read_first_masked;
  reg  [CTX_W-1:0] read_first_any;
  reg  [ CTXS-1:0] read_above_next;

  wire             read_any = (locked_hot != {CTXS{1'b0}});
  wire [CTX_W-1:0] read_ctx = (read_masked != {CTXS{1'b0}}) ? read_first_masked : read_first_any;

  always @(*) begin
    read_first_masked = {CTX_W{1'b0}};
    read_first_any = {CTX_W{1'b0}};
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (read_masked[i]) read_first_masked = i[CTX_W-1:0];
      if (locked_hot[i]) read_first_any = i[CTX_W-1:0];
    end
    for (i = 0; i < CTXS; i = i + 1) read_above_next[i] = (i[CTX_W-1:0] > read_ctx);
  end

  // Start reads only from an empty AR register, to keep the port's ready off the pick
  reg                  ar_valid_reg;
  reg  [MR_ADDR_W-1:0] ar_addr_reg;
  reg  [    CTX_W-1:0] ar_ctx_reg;
  wire                 ar_free = !ar_valid_reg;
  wire                 read_issue = read_any && ar_free;
  wire [MR_ADDR_W-1:0] read_raddr = ctx_raddr_reg[read_ctx];

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg   <= 1'b0;
      read_above_reg <= {CTXS{1'b0}};
    end else begin
      if (read_issue) ar_valid_reg <= 1'b1;
      else if (m_rd_arready) ar_valid_reg <= 1'b0;
      if (read_issue) read_above_reg <= read_above_next;
    end
  end

  // Read the beat holding the word
  always @(posedge clk) begin
    if (read_issue) begin
      ar_addr_reg <= {read_raddr[MR_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      ar_ctx_reg  <= read_ctx;
    end
  end

  assign m_rd_arvalid = ar_valid_reg;
  assign m_rd_araddr  = ar_addr_reg;
  assign m_rd_arlen   = 8'd0;
  assign m_rd_arid    = {{(8 - CTX_W) {1'b0}}, ar_ctx_reg};
  assign m_rd_rready  = !rst;

  // ------------------------------------------------------------------
  // Read data and new value, one 32-bit add or compare a stage
  // ------------------------------------------------------------------
  wire [     CTX_W-1:0] r_ctx = m_rd_rid[CTX_W-1:0];
  wire                  r_take = m_rd_rvalid && !rst;
  wire [WORD_SEL_W-1:0] r_word_sel = ctx_raddr_reg[r_ctx][BEAT_SHIFT-1:3];
  wire [    DATA_W-1:0] r_shifted = m_rd_rdata >> (r_word_sel * 64);

  reg                   c1_valid_reg;
  reg  [     CTX_W-1:0] c1_ctx_reg;
  reg  [          63:0] c1_old_reg;
  reg                   c2_valid_reg;
  reg  [     CTX_W-1:0] c2_ctx_reg;
  reg  [          63:0] c2_old_reg;
  reg  [          31:0] c2_sum_lo_reg;
  reg  [          31:0] c2_opa_hi_reg;
  reg                   c2_cas_reg;
  reg                   c2_carry_reg;
  reg                   c2_eq_lo_reg;

  wire [          63:0] c1_opa = ctx_opa_reg[c1_ctx_reg];
  wire [          32:0] c1_sum_lo = {1'b0, c1_old_reg[31:0]} + {1'b0, c1_opa[31:0]};
  wire [          31:0] c2_sum_hi = c2_old_reg[63:32] + c2_opa_hi_reg + {31'd0, c2_carry_reg};
  wire                  c2_eq = c2_eq_lo_reg && (c2_old_reg[63:32] == c2_opa_hi_reg);
  wire                  c2_write = !c2_cas_reg || c2_eq;

  always @(posedge clk) begin
    if (rst) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= r_take;
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      c1_ctx_reg <= r_ctx;
      c1_old_reg <= r_shifted[63:0];
    end
    if (c1_valid_reg) begin
      c2_ctx_reg    <= c1_ctx_reg;
      c2_old_reg    <= c1_old_reg;
      c2_sum_lo_reg <= c1_sum_lo[31:0];
      c2_carry_reg  <= c1_sum_lo[32];
      c2_eq_lo_reg  <= (c1_old_reg[31:0] == c1_opa[31:0]);
      c2_opa_hi_reg <= c1_opa[63:32];
      c2_cas_reg    <= ctx_cas_reg[c1_ctx_reg];
    end
  end

  // ------------------------------------------------------------------
  // Write of the new value
  // ------------------------------------------------------------------
  reg                   aw_valid_reg;
  reg  [ MR_ADDR_W-1:0] aw_addr_reg;
  reg  [     CTX_W-1:0] aw_ctx_reg;
  reg                   w_valid_reg;
  reg  [          63:0] w_value_reg;
  reg  [     WORDS-1:0] w_word_hot_reg;

  // Start a write only into empty AW and W registers, as for reads

  wire                  aw_free = !aw_valid_reg;

  wire                  w_free = !w_valid_reg;
  wire                  write_issue = write_any && aw_free && w_free;
  wire [ MR_ADDR_W-1:0] write_raddr = ctx_raddr_reg[write_ctx];
  wire [WORD_SEL_W-1:0] write_word_sel = write_raddr[BEAT_SHIFT-1:3];

  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
      w_valid_reg  <= 1'b0;
    end else begin
      if (write_issue) aw_valid_reg <= 1'b1;
      else if (m_wr_awready) aw_valid_reg <= 1'b0;
      if (write_issue) w_valid_reg <= 1'b1;
      else if (m_wr_wready) w_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (write_issue) begin
      aw_addr_reg <= {write_raddr[MR_ADDR_W-1:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}};
      aw_ctx_reg <= write_ctx;
      w_value_reg <= ctx_cas_reg[write_ctx] ? ctx_opb_reg[write_ctx] : ctx_sum_reg[write_ctx];
      w_word_hot_reg <= {{(WORDS - 1) {1'b0}}, 1'b1} << write_word_sel;
    end
  end

  reg [DATA_W/8-1:0] w_strb;
  always @(*) begin
    for (i = 0; i < WORDS; i = i + 1) w_strb[i*8+:8] = {8{w_word_hot_reg[i]}};
  end

  assign m_wr_awvalid = aw_valid_reg;
  assign m_wr_awaddr  = aw_addr_reg;
  assign m_wr_awlen   = 8'd0;
  assign m_wr_awid    = {{(8 - CTX_W) {1'b0}}, aw_ctx_reg};
  assign m_wr_wvalid  = w_valid_reg;
  assign m_wr_wdata   = {WORDS{w_value_reg}};
  assign m_wr_wstrb   = w_strb;
  assign m_wr_wlast   = 1'b1;
  assign m_wr_bready  = !rst;

  wire             b_take = m_wr_bvalid && !rst;
  wire [CTX_W-1:0] b_ctx = m_wr_bid[CTX_W-1:0];

  // ------------------------------------------------------------------
  // Context state
  // ------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < CTXS; i = i + 1) ctx_state_reg[i] <= CTX_FREE;
    end else begin
      if (issue) ctx_state_reg[free_ctx] <= head_granted ? CTX_LOCKED : CTX_WAIT;
      for (i = 0; i < CTXS; i = i + 1) begin
        if (grant_hot[i]) ctx_state_reg[i] <= CTX_LOCKED;
      end
      if (read_issue) ctx_state_reg[read_ctx] <= CTX_READ;
      if (c2_valid_reg) ctx_state_reg[c2_ctx_reg] <= c2_write ? CTX_WRITE : CTX_DONE;
      if (write_issue) ctx_state_reg[write_ctx] <= CTX_BRESP;
      if (b_take) ctx_state_reg[b_ctx] <= CTX_DONE;
      if (finish) ctx_state_reg[done_ctx] <= CTX_FREE;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ctx_hash_reg[free_ctx]  <= head_hash;
      ctx_tag_reg[free_ctx]   <= head_tag;
      ctx_src_reg[free_ctx]   <= head_src;
      ctx_cas_reg[free_ctx]   <= head_cas;
      ctx_aseq_reg[free_ctx]  <= head_aseq;
      ctx_raddr_reg[free_ctx] <= head_raddr;
      ctx_opa_reg[free_ctx]   <= head_operand_a;
      ctx_opb_reg[free_ctx]   <= head_operand_b;
    end
    if (c2_valid_reg) begin
      ctx_old_reg[c2_ctx_reg] <= c2_old_reg;
      ctx_sum_reg[c2_ctx_reg] <= {c2_sum_hi, c2_sum_lo_reg};
    end
  end

  // ------------------------------------------------------------------
  // Replay cache
  // ------------------------------------------------------------------
  wire [CACHE_W-1:0] cache_rd_data;

  // Both ports are registered inside the RAM, so a result written as its
  // context finishes is seen by any read issued from the next cycle on
  mr_ram_1r1w #(
      .WIDTH (CACHE_W),
      .DEPTH (1 << CACHE_ADDR_W),
      .ADDR_W(CACHE_ADDR_W),
      .IN_REG(1)
  ) u_cache (
      .clk(clk),
      .wr_en(finish),
      .wr_addr({ctx_src_reg[done_ctx], ctx_aseq_reg[done_ctx][CACHE_IDX_W-1:0]}),
      .wr_data({ctx_aseq_reg[done_ctx], ctx_old_reg[done_ctx]}),
      .rd_en(cache_rd_en),
      .rd_addr({cache_rd_peer, cache_rd_index}),
      .rd_data(cache_rd_data)
  );

  assign cache_rd_aseq  = cache_rd_data[CACHE_W-1-:MR_ASEQ_W];
  assign cache_rd_value = cache_rd_data[63:0];

  // ------------------------------------------------------------------
  // Atomics outstanding per frame
  // ------------------------------------------------------------------
  reg  [FRAMES*PEND_W-1:0] pend_reg;
  reg  [       FRAMES-1:0] push_tag_hot;
  reg  [       FRAMES-1:0] finish_tag_hot;
  wire [        TAG_W-1:0] finish_tag = ctx_tag_reg[done_ctx];

  always @(*) begin
    for (i = 0; i < FRAMES; i = i + 1) begin
      push_tag_hot[i]   = atom_push && (s_atom_tag == i[TAG_W-1:0]);
      finish_tag_hot[i] = finish && (finish_tag == i[TAG_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_reg <= {(FRAMES * PEND_W) {1'b0}};
    end else begin
      for (i = 0; i < FRAMES; i = i + 1) begin
        pend_reg[i*PEND_W+:PEND_W] <= pend_reg[i*PEND_W+:PEND_W] +
            {{(PEND_W - 1) {1'b0}}, push_tag_hot[i]} - {{(PEND_W - 1) {1'b0}}, finish_tag_hot[i]};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < FRAMES; g = g + 1) begin : g_busy
      assign frame_busy[g] = (pend_reg[g*PEND_W+:PEND_W] != {PEND_W{1'b0}});
    end
  endgenerate

  // Idle when nothing is queued, waiting, executing or on the bus
  reg ctx_all_free;
  always @(*) begin
    ctx_all_free = 1'b1;
    for (i = 0; i < CTXS; i = i + 1) begin
      if (ctx_state_reg[i] != CTX_FREE) ctx_all_free = 1'b0;
    end
  end

  assign atomic_idle = !head_valid && ctx_all_free && !ar_valid_reg && !aw_valid_reg &&
      !w_valid_reg && !c1_valid_reg && !c2_valid_reg;

  // Fields this unit does not use, errors being counted by the memory port
  wire unused_ok = &{1'b0, queue_count, m_rd_rlast, m_rd_rid[7:CTX_W], m_rd_rresp,
      m_wr_bid[7:CTX_W], m_wr_bresp, r_shifted[DATA_W-1:64], write_raddr[2:0],
      read_raddr[BEAT_SHIFT-1:0], s_atom_src[7:PEER_W], 1'b0};

endmodule
