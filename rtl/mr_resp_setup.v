// Frame setup of the RESP builder
module mr_resp_setup #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10,
    parameter integer RESP_CREDIT = 32,
    parameter integer POOL_W = 6,
    parameter integer DIDX_W = 16,
    parameter integer DESC_W = 123,
    parameter integer POS_W = 16,
    parameter integer BUF_BEAT_W = 8,
    parameter integer BANK_SEL_W = 2,
    parameter integer FSLOT_W = 3
) (
    input wire clk,
    input wire rst,

    // Jobs from the responder
    input  wire        s_job_valid,
    output wire        s_job_ready,
    input  wire [ 7:0] s_job_peer,
    input  wire [23:0] s_job_psn,
    input  wire [ 6:0] s_job_records,
    input  wire        s_job_dup,

    // Descriptor store, data two cycles after the read (one from the pool)
    output wire              rec_rd,
    output wire              rec_rd_pool,
    output wire [PEER_W-1:0] rec_rd_peer,
    input  wire [DESC_W-1:0] rec_rd_desc,
    output wire              scan_active,
    output wire [  POOL_W:0] scan_ptr,
    input  wire [DIDX_W-1:0] scan_index,
    input  wire [  POOL_W:0] pool_wr_reg,
    input  wire [  POOL_W:0] pool_proc_reg,
    output wire              drop_skip,
    output wire [  POOL_W:0] drop_count,

    // Replay cache of atomic results, data two cycles after the read
    output wire              cache_rd_en,
    output wire [PEER_W-1:0] cache_rd_peer,
    output wire [       4:0] cache_rd_index,
    input  wire [      15:0] cache_rd_aseq,
    input  wire [      63:0] cache_rd_value,

    // Buffer space and frame slots freed by a sent frame
    input wire             frame_freed,
    input wire [POS_W-1:0] frame_freed_end,

    // Buffer banks taken by the read engine in this cycle
    input wire                  r2_lo_used,
    input wire                  r2_hi_used,
    input wire [BANK_SEL_W-1:0] r2_lo_bank,
    input wire [BANK_SEL_W-1:0] r2_hi_bank,

    // Buffer writes of record headers and pad chunks
    output wire                  set_wr,
    output wire [BUF_BEAT_W-1:0] set_wr_beat,
    output wire [    DATA_W-1:0] set_wr_data,
    output wire [  DATA_W/8-1:0] set_wr_be,

    // Read commands, one a record
    output wire               m_cmd_valid,
    input  wire               m_cmd_ready,
    output wire               m_cmd_close,
    output wire               m_cmd_skip,
    output wire [FSLOT_W-1:0] m_cmd_fslot,
    output wire [       63:0] m_cmd_raddr,
    output wire [       12:0] m_cmd_length,
    output wire [  POS_W-1:0] m_cmd_pos,

    // Built frames and dropped jobs, in job order
    output wire               m_blt_valid,
    input  wire               m_blt_ready,
    output wire               m_blt_drop,
    output wire [FSLOT_W-1:0] m_blt_fslot,
    output wire [  POS_W-1:0] m_blt_start,
    output wire [       12:0] m_blt_bytes,
    output wire [        7:0] m_blt_peer,
    output wire [       23:0] m_blt_psn,
    output wire [        6:0] m_blt_records,
    output wire               m_blt_dup,
    output wire [        6:0] m_blt_free,

    output wire [NUM_PEERS-1:0] peer_setup_busy,
    output wire                 setup_idle
);
  `include "mr_defs.vh"

  // Geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer BUF_BEATS = 1 << BUF_BEAT_W;
  localparam integer BUF_BYTES = BUF_BEATS * BEAT_BYTES;
  localparam integer FSLOTS = 1 << FSLOT_W;

  // Entry widths
  localparam integer JQ_W = $clog2(NUM_PEERS * RESP_CREDIT + (1 << POOL_W));
  localparam integer JOB_W = 8 + MR_PSN_W + MR_REC_CNT_W + 1;
  localparam integer BLT_W = 1 + FSLOT_W + POS_W + MR_FRAME_BYTES_W + 8 + MR_PSN_W +
      MR_REC_CNT_W + 1 + MR_REC_CNT_W;

  // Setup states
  localparam [3:0] SET_IDLE = 4'd0;
  localparam [3:0] SET_SCAN = 4'd1;
  localparam [3:0] SET_SCAN_WAIT = 4'd2;
  localparam [3:0] SET_DROP = 4'd3;
  localparam [3:0] SET_START = 4'd4;
  localparam [3:0] SET_READ = 4'd5;
  localparam [3:0] SET_LATCH = 4'd6;
  localparam [3:0] SET_PAD = 4'd7;
  localparam [3:0] SET_HEAD = 4'd8;
  localparam [3:0] SET_JOB = 4'd9;
  localparam [3:0] SET_CACHE = 4'd10;
  localparam [3:0] SET_JOB_WAIT = 4'd11;
  localparam [3:0] SET_VALUE = 4'd12;

  localparam [POS_W-1:0] BUF_BYTES_V = BUF_BYTES[POS_W-1:0];
  localparam [FSLOT_W:0] FSLOTS_V = FSLOTS[FSLOT_W:0];

  integer             b;
  integer             n;

  // ------------------------------------------------------------------
  // Jobs
  // ------------------------------------------------------------------
  // Jobs wait in a RAM with room for every original job the credit allows and
  // a pool's worth of duplicates, so the responder waits only on duplicates.
  reg     [   JQ_W:0] jq_wr_reg;
  reg     [   JQ_W:0] jq_rd_reg;
  reg     [ POOL_W:0] dup_jobs_reg;
  reg     [   JQ_W:0] jq_count_reg;
  wire                jq_full = jq_count_reg[JQ_W];
  wire                jq_valid = (jq_count_reg != {(JQ_W + 1) {1'b0}});
  wire                dup_jobs_full = dup_jobs_reg[POOL_W];
  wire                jq_rd;
  wire    [JOB_W-1:0] jq_rd_data;
  reg     [      3:0] set_state_reg;

  assign s_job_ready = !rst && !jq_full && (!s_job_dup || !dup_jobs_full);

  wire jq_push = s_job_valid && s_job_ready;
  wire dup_job_taken = (set_state_reg == SET_JOB) && jq_rd_data[0];

  always @(posedge clk) begin
    if (rst) begin
      jq_wr_reg <= {(JQ_W + 1) {1'b0}};
      jq_rd_reg <= {(JQ_W + 1) {1'b0}};
      jq_count_reg <= {(JQ_W + 1) {1'b0}};
      dup_jobs_reg <= {(POOL_W + 1) {1'b0}};
    end else begin
      if (jq_push) jq_wr_reg <= jq_wr_reg + 1'b1;
      if (jq_rd) jq_rd_reg <= jq_rd_reg + 1'b1;
      if (jq_push && !jq_rd) jq_count_reg <= jq_count_reg + 1'b1;
      else if (jq_rd && !jq_push) jq_count_reg <= jq_count_reg - 1'b1;
      dup_jobs_reg <= dup_jobs_reg + {{POOL_W{1'b0}}, jq_push && s_job_dup} -
          {{POOL_W{1'b0}}, dup_job_taken};
    end
  end

  mr_ram_1r1w #(
      .WIDTH (JOB_W),
      .DEPTH (1 << JQ_W),
      .ADDR_W(JQ_W),
      .IN_REG(1)
  ) u_job_ram (
      .clk(clk),
      .wr_en(jq_push),
      .wr_addr(jq_wr_reg[JQ_W-1:0]),
      .wr_data({s_job_peer, s_job_psn, s_job_records, s_job_dup}),
      .rd_en(jq_rd),
      .rd_addr(jq_rd_reg[JQ_W-1:0]),
      .rd_data(jq_rd_data)
  );

  // Job being built
  reg  [             7:0] job_peer;
  reg  [    MR_PSN_W-1:0] job_psn;
  reg  [MR_REC_CNT_W-1:0] job_records;
  wire [      PEER_W-1:0] job_pidx = job_peer[PEER_W-1:0];

  // The job RAM answers two cycles after the read, so the next job is read as
  // the current one ends
  wire                    job_end;

  assign jq_rd = jq_valid && ((set_state_reg == SET_IDLE) || job_end);

  always @(posedge clk) begin
    if (set_state_reg == SET_JOB) {job_peer, job_psn, job_records} <= jq_rd_data[JOB_W-1:1];
  end

  // ------------------------------------------------------------------
  // Frame setup: record headers, pad chunks and read commands
  // ------------------------------------------------------------------
  reg [POOL_W:0] scan_count_reg;
  reg [POOL_W:0] scan_ptr_reg;
  reg [DIDX_W-1:0] dup_base_reg;
  reg [POS_W-1:0] alloc_pos_reg;
  reg [POS_W-1:0] free_pos_reg;
  reg [POS_W-1:0] pos_reg;
  reg [POS_W-1:0] frame_start_reg;
  reg [POS_W-1:0] rec_end_reg;
  reg [MR_REC_CNT_W-1:0] rec_left_reg;
  reg [MR_FRAME_BYTES_W-1:0] frame_bytes_reg;
  reg [FSLOT_W-1:0] fslot_reg;
  reg [FSLOT_W:0] fslots_used_reg;
  reg from_pool_reg;
  reg [DESC_W-1:0] cur_desc_reg;

  wire [BANK_SEL_W-1:0] chunk_bank;
  wire blt_ready;
  wire [4:0] blt_count;

  // Current descriptor fields
  wire [3:0] cur_opcode = cur_desc_reg[DESC_W-1-:4];
  wire [SLOT_W-1:0] cur_slot = cur_desc_reg[DESC_W-5-:SLOT_W];
  wire [MR_ASEQ_W-1:0] cur_aseq = cur_desc_reg[MR_KEY_W+MR_LEN_W+MR_ADDR_W+:MR_ASEQ_W];
  wire [MR_ADDR_W-1:0] cur_raddr = cur_desc_reg[MR_KEY_W+MR_LEN_W+:MR_ADDR_W];
  wire [MR_LEN_W-1:0] cur_length = cur_desc_reg[MR_KEY_W+:MR_LEN_W];
  wire [MR_KEY_W-1:0] cur_rkey = cur_desc_reg[MR_KEY_W-1:0];
  wire [11:0] cur_lenm1 = cur_length[11:0] - 12'd1;

  wire [3:0] cur_opcode_rd = rec_rd_desc[DESC_W-1-:4];
  wire rd_atomic = (cur_opcode_rd == MR_OP_FADD) || (cur_opcode_rd == MR_OP_CAS);
  wire [4:0] rd_aseq_index = rec_rd_desc[MR_KEY_W+MR_LEN_W+MR_ADDR_W+:5];
  wire cur_atomic = (cur_opcode == MR_OP_FADD) || (cur_opcode == MR_OP_CAS);
  wire [MR_LEN_W-1:0] rd_length = rec_rd_desc[MR_KEY_W+:MR_LEN_W];
  wire [11:0] rd_lenm1 = rd_length[11:0] - 12'd1;
  wire [MR_LEN_W-1:0] rd_padded = {rd_lenm1[11:4] + 9'd1, 4'b0000};
  wire [DIDX_W-1:0] scan_offset = scan_index - dup_base_reg;
  wire scan_hit = (scan_offset < {{(DIDX_W - MR_REC_CNT_W) {1'b0}}, job_records});
  wire scan_whole = ({{(POOL_W + 1 - MR_REC_CNT_W) {1'b0}}, job_records} == scan_count_reg);

  wire [POS_W-1:0] space_used = rec_end_reg - free_pos_reg;
  wire space_ok = (space_used <= BUF_BYTES_V);
  wire buf_port_free = !(r2_lo_used && (r2_lo_bank == chunk_bank)) &&
      !(r2_hi_used && (r2_hi_bank == chunk_bank));
  wire pad_step = (set_state_reg == SET_PAD) && space_ok && buf_port_free;
  wire head_step = (set_state_reg == SET_HEAD) && space_ok && buf_port_free && m_cmd_ready;
  wire last_rec = (rec_left_reg == 7'd1);
  wire frame_push = head_step && last_rec;
  wire drop_push = (set_state_reg == SET_DROP) && blt_ready;
  assign job_end = frame_push || drop_push;
  wire                     start_ok = (set_state_reg == SET_START) &&
      (fslots_used_reg != FSLOTS_V) &&
      (blt_count < 5'd15);
  wire [POS_W-1:0] round_alloc = (alloc_pos_reg + 16'd63) & ~16'd63;

  // Read the first descriptor as the frame starts, and each next one while the
  // current one is latched, because the read takes two cycles
  wire next_read = (set_state_reg == SET_LATCH) && !last_rec;
  wire rec_read = start_ok || next_read;

  assign rec_rd = rec_read;
  assign rec_rd_pool = from_pool_reg;
  assign rec_rd_peer = job_pidx;
  assign scan_active = (set_state_reg == SET_SCAN);
  assign scan_ptr = scan_ptr_reg;

  always @(posedge clk) begin
    if (rst) begin
      set_state_reg <= SET_IDLE;
      scan_count_reg <= {(POOL_W + 1) {1'b0}};
      scan_ptr_reg <= {(POOL_W + 1) {1'b0}};
      dup_base_reg <= {DIDX_W{1'b0}};
      alloc_pos_reg <= {POS_W{1'b0}};
      pos_reg <= {POS_W{1'b0}};
      rec_left_reg <= {MR_REC_CNT_W{1'b0}};
      frame_bytes_reg <= {MR_FRAME_BYTES_W{1'b0}};
      fslot_reg <= {FSLOT_W{1'b0}};
      from_pool_reg <= 1'b0;
    end else begin
      case (set_state_reg)
        SET_IDLE: begin
          if (jq_valid) set_state_reg <= SET_JOB_WAIT;
        end
        SET_JOB_WAIT: begin
          set_state_reg <= SET_JOB;
        end
        SET_JOB: begin
          from_pool_reg  <= jq_rd_data[0];
          scan_count_reg <= {(POOL_W + 1) {1'b0}};
          scan_ptr_reg   <= pool_proc_reg;
          set_state_reg  <= jq_rd_data[0] ? SET_SCAN : SET_START;
        end
        SET_SCAN: begin
          if (scan_whole) set_state_reg <= SET_START;
          else if (scan_ptr_reg == pool_wr_reg) set_state_reg <= SET_DROP;
          else set_state_reg <= SET_SCAN_WAIT;
        end
        SET_SCAN_WAIT: begin
          if (scan_hit) begin
            scan_count_reg <= scan_count_reg + 1'b1;
            scan_ptr_reg   <= scan_ptr_reg + 1'b1;
            set_state_reg  <= SET_SCAN;
          end else begin
            set_state_reg <= SET_DROP;
          end
        end
        SET_DROP: begin
          if (drop_push) begin
            dup_base_reg  <= dup_base_reg + {{(DIDX_W - MR_REC_CNT_W) {1'b0}}, job_records};
            set_state_reg <= jq_valid ? SET_JOB_WAIT : SET_IDLE;
          end
        end
        SET_START: begin
          if (start_ok) begin
            pos_reg <= round_alloc;
            rec_left_reg <= job_records;
            frame_bytes_reg <= {MR_FRAME_BYTES_W{1'b0}};
            set_state_reg <= SET_READ;
          end
        end
        SET_READ: begin
          set_state_reg <= SET_LATCH;
        end
        SET_LATCH: begin
          if (rd_atomic) set_state_reg <= SET_CACHE;
          else set_state_reg <= (rd_length[3:0] != 4'd0) ? SET_PAD : SET_HEAD;
        end
        SET_CACHE: begin
          set_state_reg <= SET_VALUE;
        end
        SET_VALUE: begin
          set_state_reg <= SET_PAD;
        end
        SET_PAD: begin
          if (pad_step) set_state_reg <= SET_HEAD;
        end
        SET_HEAD: begin
          if (head_step) begin
            pos_reg <= rec_end_reg;
            rec_left_reg <= rec_left_reg - 7'd1;
            frame_bytes_reg <= frame_bytes_reg + rec_end_reg[MR_FRAME_BYTES_W-1:0] -
                pos_reg[MR_FRAME_BYTES_W-1:0];
            if (last_rec) begin
              alloc_pos_reg <= rec_end_reg;
              fslot_reg <= fslot_reg + 1'b1;
              if (from_pool_reg) begin
                dup_base_reg <= dup_base_reg + {{(DIDX_W - MR_REC_CNT_W) {1'b0}}, job_records};
              end
              set_state_reg <= jq_valid ? SET_JOB_WAIT : SET_IDLE;
            end else begin
              set_state_reg <= SET_LATCH;
            end
          end
        end
        default: set_state_reg <= SET_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fslots_used_reg <= {(FSLOT_W + 1) {1'b0}};
    end else if (start_ok && !frame_freed) begin
      fslots_used_reg <= fslots_used_reg + 1'b1;
    end else if (frame_freed && !start_ok) begin
      fslots_used_reg <= fslots_used_reg - 1'b1;
    end
  end

  // Free buffer space up to the end of each sent frame
  always @(posedge clk) begin
    if (rst) begin
      free_pos_reg <= {POS_W{1'b0}};
    end else if (frame_freed) begin
      free_pos_reg <= frame_freed_end;
    end
  end

  always @(posedge clk) begin
    if (set_state_reg == SET_LATCH) begin
      cur_desc_reg <= rec_rd_desc;
      rec_end_reg  <= pos_reg + 16'd16 + {3'b000, rd_padded};
    end
    if (start_ok) frame_start_reg <= round_alloc;
  end

  // Take the atomic result from the replay cache, or zero for a stale entry
  reg [63:0] atom_value_reg;

  assign cache_rd_en = (set_state_reg == SET_LATCH) && rd_atomic;
  assign cache_rd_peer = job_pidx;
  assign cache_rd_index = rd_aseq_index;

  always @(posedge clk) begin
    if (set_state_reg == SET_VALUE) begin
      atom_value_reg <= (cache_rd_aseq == cur_aseq) ? cache_rd_value : 64'd0;
    end
  end

  // Buffer writes of the setup
  wire [     POS_W-1:0] chunk_pos = (set_state_reg == SET_PAD) ? rec_end_reg - 16'd16 : pos_reg;
  wire [BUF_BEAT_W-1:0] chunk_beat = chunk_pos[BEAT_SHIFT+:BUF_BEAT_W];
  assign chunk_bank = chunk_beat[BANK_SEL_W-1:0];
  wire [  1:0] chunk_sel = chunk_pos[5:4];
  reg  [127:0] hdr_chunk;
  wire [ 15:0] cur_slot16 = {{(16 - SLOT_W) {1'b0}}, cur_slot};

  always @(*) begin
    hdr_chunk = 128'd0;
    hdr_chunk[7:0] = {cur_opcode, cur_lenm1[11:8]};
    hdr_chunk[15:8] = cur_lenm1[7:0];
    hdr_chunk[23:16] = cur_rkey[15:8];
    hdr_chunk[31:24] = cur_rkey[7:0];
    hdr_chunk[39:32] = cur_slot16[15:8];
    hdr_chunk[47:40] = cur_slot16[7:0];
    hdr_chunk[55:48] = cur_aseq[15:8];
    hdr_chunk[63:56] = cur_aseq[7:0];
    for (b = 0; b < 8; b = b + 1) hdr_chunk[64+b*8+:8] = cur_raddr[(7-b)*8+:8];
  end

  reg [63:0] atom_value_be;
  always @(*) begin
    for (b = 0; b < 8; b = b + 1) atom_value_be[b*8+:8] = atom_value_reg[(7-b)*8+:8];
  end

  wire [127:0] pad_chunk = cur_atomic ? {64'd0, atom_value_be} : 128'd0;
  wire [127:0] set_chunk = (set_state_reg == SET_PAD) ? pad_chunk : hdr_chunk;
  assign set_wr = pad_step || head_step;
  assign set_wr_beat = chunk_beat;
  assign set_wr_data = {(DATA_W / 128) {set_chunk}};
  assign set_wr_be = {{(DATA_W / 8 - 16) {1'b0}}, 16'hFFFF} << (chunk_sel * 16);

  // Read commands
  assign m_cmd_valid = head_step;
  assign m_cmd_close = last_rec;
  assign m_cmd_skip = cur_atomic;
  assign m_cmd_fslot = fslot_reg;
  assign m_cmd_raddr = cur_raddr;
  assign m_cmd_length = cur_length;
  assign m_cmd_pos = pos_reg + 16'd16;

  // ------------------------------------------------------------------
  // Built frames, in job order
  // ------------------------------------------------------------------
  wire [BLT_W-1:0] blt_head;

  assign drop_skip  = drop_push;
  assign drop_count = scan_count_reg;

  mr_fifo #(
      .WIDTH (BLT_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_built_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(frame_push || drop_push),
      .s_ready(blt_ready),
      .s_data({
        drop_push,
        fslot_reg,
        frame_start_reg,
        frame_push ? frame_bytes_reg + rec_end_reg[MR_FRAME_BYTES_W-1:0] -
            pos_reg[MR_FRAME_BYTES_W-1:0] : {MR_FRAME_BYTES_W{1'b0}},
        job_peer,
        job_psn,
        job_records,
        from_pool_reg,
        drop_push ? drop_count[MR_REC_CNT_W-1:0] : job_records
      }),
      .m_valid(m_blt_valid),
      .m_ready(m_blt_ready),
      .m_data(blt_head),
      .count(blt_count)
  );

  assign m_blt_drop = blt_head[BLT_W-1];
  assign m_blt_fslot = blt_head[BLT_W-2-:FSLOT_W];
  assign m_blt_start = blt_head[BLT_W-2-FSLOT_W-:POS_W];
  assign m_blt_bytes = blt_head[BLT_W-2-FSLOT_W-POS_W-:MR_FRAME_BYTES_W];
  assign m_blt_peer = blt_head[2*MR_REC_CNT_W+1+MR_PSN_W+:8];
  assign m_blt_psn = blt_head[2*MR_REC_CNT_W+1+:MR_PSN_W];
  assign m_blt_records = blt_head[MR_REC_CNT_W+1+:MR_REC_CNT_W];
  assign m_blt_dup = blt_head[MR_REC_CNT_W];
  assign m_blt_free = blt_head[MR_REC_CNT_W-1:0];

  // Count the duplicate jobs of each peer from the job queue to their built
  // entry. The store marks a peer busy only while it holds descriptors, and a
  // duplicate whose records were all dropped holds none.
  localparam integer DCNT_W = POOL_W + 2;
  localparam [NUM_PEERS-1:0] PEER_ONE = {{(NUM_PEERS - 1) {1'b0}}, 1'b1};
  wire dup_join = jq_push && s_job_dup;
  wire dup_leave = m_blt_valid && m_blt_ready && m_blt_dup;
  wire [NUM_PEERS-1:0] join_hot = dup_join ? PEER_ONE << s_job_peer[PEER_W-1:0] : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] leave_hot = dup_leave ? PEER_ONE << m_blt_peer[PEER_W-1:0] :
      {NUM_PEERS{1'b0}};
  reg [NUM_PEERS*DCNT_W-1:0] dup_count_reg;
  integer d;

  always @(posedge clk) begin
    if (rst) begin
      dup_count_reg <= {(NUM_PEERS * DCNT_W) {1'b0}};
    end else begin
      for (d = 0; d < NUM_PEERS; d = d + 1) begin
        dup_count_reg[d*DCNT_W+:DCNT_W] <= dup_count_reg[d*DCNT_W+:DCNT_W] +
            {{(DCNT_W - 1) {1'b0}}, join_hot[d]} - {{(DCNT_W - 1) {1'b0}}, leave_hot[d]};
      end
    end
  end

  // Busy and idle. The busy vector is registered because the register file
  // reads it in another unit, and the peer decoder has a high fan-out. It
  // follows the job a cycle late, while the stored descriptors of the job
  // keep its peer busy in the store.
  reg [NUM_PEERS-1:0] busy;
  reg [NUM_PEERS-1:0] busy_reg;

  always @(*) begin
    for (n = 0; n < NUM_PEERS; n = n + 1) begin
      busy[n] = ((set_state_reg != SET_IDLE) && job_pidx == n[PEER_W-1:0]) ||
          (dup_count_reg[n*DCNT_W+:DCNT_W] != {DCNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (rst) busy_reg <= {NUM_PEERS{1'b0}};
    else busy_reg <= busy;
  end

  assign peer_setup_busy = busy_reg;
  assign setup_idle = !jq_valid && (set_state_reg == SET_IDLE) && !m_blt_valid;

  // Fields this release does not use
  wire unused_ok = &{
    1'b0,
    rd_lenm1[3:0],
    rd_length[MR_LEN_W-1],
    chunk_pos[POS_W-1:BEAT_SHIFT+BUF_BEAT_W],
    chunk_pos[3:0]
  };

endmodule
