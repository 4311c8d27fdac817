// RESP frame builder of one lane
module mr_resp_build #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer SLOT_W = 10,
    parameter integer RESP_CREDIT = 32
) (
    input wire clk,
    input wire rst,

    input wire       peer_open_valid,
    input wire [7:0] peer_open_index,

    // Response descriptors and jobs from the responder
    input  wire              s_desc_valid,
    output wire              s_desc_ready,
    input  wire [       7:0] s_desc_src,
    input  wire              s_desc_dup,
    input  wire [       3:0] s_desc_opcode,
    input  wire [SLOT_W-1:0] s_desc_slot,
    input  wire [      15:0] s_desc_aseq,
    input  wire [      63:0] s_desc_raddr,
    input  wire [      12:0] s_desc_length,
    input  wire [      15:0] s_desc_rkey,
    input  wire              s_job_valid,
    output wire              s_job_ready,
    input  wire [       7:0] s_job_peer,
    input  wire [      23:0] s_job_psn,
    input  wire [       6:0] s_job_records,
    input  wire              s_job_dup,

    // Memory read client for GET data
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

    // RESP frames to the TX arbiter
    output wire              m_frame_valid,
    input  wire              m_frame_ready,
    output wire [       7:0] m_frame_peer,
    output wire [      23:0] m_frame_psn,
    output wire [       6:0] m_frame_records,
    output wire [      12:0] m_frame_bytes,
    output wire              m_body_valid,
    input  wire              m_body_ready,
    output wire [DATA_W-1:0] m_body_data,
    output wire              m_body_last,

    output wire [NUM_PEERS-1:0] peer_resp_busy,
    output wire                 resp_idle,
    output wire                 cnt_dup_no_space,
    output wire                 cnt_mem_error
);
  `include "mr_defs.vh"

  // Geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer PEER_W = $clog2(NUM_PEERS);
  localparam integer CREDIT_W = $clog2(RESP_CREDIT);
  localparam integer PCNT_W = CREDIT_W + 1;

  // Duplicate pool
  localparam integer POOL_W = 6;
  localparam integer POOL_DEPTH = 1 << POOL_W;
  localparam integer DIDX_W = 16;

  // RESP buffer of four banks, with room for three frames of the largest size
  localparam integer BUF_BEAT_W = 8;
  localparam integer BUF_BEATS = 1 << BUF_BEAT_W;
  localparam integer BANK_SEL_W = 2;
  localparam integer NUM_BANKS = 1 << BANK_SEL_W;
  localparam integer BANK_W = BUF_BEAT_W - BANK_SEL_W;
  localparam integer POS_W = 16;
  localparam integer BUF_BYTES = BUF_BEATS * BEAT_BYTES;

  // Frames being built
  localparam integer FSLOT_W = 3;
  localparam integer FSLOTS = 1 << FSLOT_W;

  // Entry widths
  localparam integer DESC_W = 4 + SLOT_W + MR_ASEQ_W + MR_ADDR_W + MR_LEN_W + MR_KEY_W;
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

  localparam [PCNT_W-1:0] CREDIT_V = RESP_CREDIT[PCNT_W-1:0];
  localparam [POOL_W:0] POOL_FULL_V = POOL_DEPTH[POOL_W:0];
  localparam [POS_W-1:0] BUF_BYTES_V = BUF_BYTES[POS_W-1:0];
  localparam [FSLOT_W:0] FSLOTS_V = FSLOTS[FSLOT_W:0];

  integer                          i;
  integer                          b;
  integer                          k;
  integer                          n;
  integer                          m;
  integer                          q;

  // ------------------------------------------------------------------
  // Descriptor store
  // ------------------------------------------------------------------
  reg     [  NUM_PEERS*PCNT_W-1:0] part_count_reg;
  reg     [  NUM_PEERS*PCNT_W-1:0] part_next;
  reg     [         NUM_PEERS-1:0] part_full_reg;
  reg     [NUM_PEERS*CREDIT_W-1:0] part_wr_reg;
  reg     [NUM_PEERS*CREDIT_W-1:0] part_proc_reg;
  reg     [              POOL_W:0] pool_count_reg;
  reg     [              POOL_W:0] pool_wr_reg;
  reg     [              POOL_W:0] pool_proc_reg;
  reg     [            DIDX_W-1:0] dup_index_reg;
  reg     [       NUM_PEERS*8-1:0] pool_peer_reg;

  wire    [            PEER_W-1:0] desc_peer = s_desc_src[PEER_W-1:0];
  wire    [          CREDIT_W-1:0] desc_part_wr = part_wr_reg[desc_peer*CREDIT_W+:CREDIT_W];
  wire                             pool_full = (pool_count_reg == POOL_FULL_V);

  // Inputs stay closed while in reset
  assign s_desc_ready = !rst && (s_desc_dup || !part_full_reg[desc_peer]);

  // Decide per partition, to keep the source mux off the counter updates
  wire desc_orig = s_desc_valid && !s_desc_dup && !rst;
  wire desc_dup = s_desc_valid && s_desc_dup && !rst;
  wire orig_store = desc_orig && !part_full_reg[desc_peer];
  wire pool_store = desc_dup && !pool_full;
  wire [NUM_PEERS-1:0] desc_hot = {{(NUM_PEERS - 1) {1'b0}}, 1'b1} << desc_peer;
  reg [NUM_PEERS-1:0] part_store;

  always @(*) begin
    for (m = 0; m < NUM_PEERS; m = m + 1) begin
      part_store[m] = desc_orig && desc_hot[m] && !part_full_reg[m];
    end
  end
  wire [DESC_W-1:0] desc_in = {
    s_desc_opcode, s_desc_slot, s_desc_aseq, s_desc_raddr, s_desc_length, s_desc_rkey
  };

  // Register the RAM writes to keep input ports away from the macro pins. A
  // descriptor is read only after its job arrives, several cycles later.
  reg orig_wr_reg;
  reg [PEER_W+CREDIT_W-1:0] orig_wr_addr_reg;
  reg pool_wr_en_reg;
  reg [POOL_W-1:0] pool_wr_addr_reg;
  reg [DESC_W-1:0] desc_wr_data_reg;
  reg [DIDX_W-1:0] desc_wr_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      orig_wr_reg <= 1'b0;
      pool_wr_en_reg <= 1'b0;
    end else begin
      orig_wr_reg <= orig_store;
      pool_wr_en_reg <= pool_store;
    end
  end

  always @(posedge clk) begin
    orig_wr_addr_reg  <= {desc_peer, desc_part_wr};
    pool_wr_addr_reg  <= pool_wr_reg[POOL_W-1:0];
    desc_wr_data_reg  <= desc_in;
    desc_wr_index_reg <= dup_index_reg;
  end

  wire orig_rd_en;
  wire [PEER_W+CREDIT_W-1:0] orig_rd_addr;
  wire [DESC_W-1:0] orig_rd_data;

  mr_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (NUM_PEERS * RESP_CREDIT),
      .ADDR_W(PEER_W + CREDIT_W)
  ) u_desc_ram (
      .clk(clk),
      .wr_en(orig_wr_reg),
      .wr_addr(orig_wr_addr_reg),
      .wr_data(desc_wr_data_reg),
      .rd_en(orig_rd_en),
      .rd_addr(orig_rd_addr),
      .rd_data(orig_rd_data)
  );

  wire                     pool_rd_en;
  wire [       POOL_W-1:0] pool_rd_addr;
  wire [DESC_W+DIDX_W-1:0] pool_rd_data;

  mr_ram_1r1w #(
      .WIDTH (DESC_W + DIDX_W),
      .DEPTH (POOL_DEPTH),
      .ADDR_W(POOL_W)
  ) u_pool_ram (
      .clk(clk),
      .wr_en(pool_wr_en_reg),
      .wr_addr(pool_wr_addr_reg),
      .wr_data({desc_wr_index_reg, desc_wr_data_reg}),
      .rd_en(pool_rd_en),
      .rd_addr(pool_rd_addr),
      .rd_data(pool_rd_data)
  );

  // ------------------------------------------------------------------
  // Jobs
  // ------------------------------------------------------------------
  // Jobs wait in a RAM with room for every original job the credit allows and
  // a pool's worth of duplicates, so the responder waits only on duplicates.
  reg  [   JQ_W:0] jq_wr_reg;
  reg  [   JQ_W:0] jq_rd_reg;
  reg  [ POOL_W:0] dup_jobs_reg;
  reg  [   JQ_W:0] jq_count_reg;
  wire             jq_full = jq_count_reg[JQ_W];
  wire             jq_valid = (jq_count_reg != {(JQ_W + 1) {1'b0}});
  wire             dup_jobs_full = dup_jobs_reg[POOL_W];
  wire             jq_rd;
  wire [JOB_W-1:0] jq_rd_data;
  reg  [      3:0] set_state_reg;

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
      .ADDR_W(JQ_W)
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

  assign jq_rd = (set_state_reg == SET_IDLE) && jq_valid;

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

  wire r2_lo_used;
  wire r2_hi_used;
  wire [BANK_SEL_W-1:0] r2_lo_bank;
  wire [BANK_SEL_W-1:0] r2_hi_bank;
  wire [BANK_SEL_W-1:0] chunk_bank;
  wire arc_ready;
  wire blt_ready;
  wire [4:0] blt_count;
  wire frame_freed;
  wire drop_freed;


  // Current descriptor fields
  wire [3:0] cur_opcode = cur_desc_reg[DESC_W-1-:4];
  wire [SLOT_W-1:0] cur_slot = cur_desc_reg[DESC_W-5-:SLOT_W];
  wire [MR_ASEQ_W-1:0] cur_aseq = cur_desc_reg[MR_KEY_W+MR_LEN_W+MR_ADDR_W+:MR_ASEQ_W];
  wire [MR_ADDR_W-1:0] cur_raddr = cur_desc_reg[MR_KEY_W+MR_LEN_W+:MR_ADDR_W];
  wire [MR_LEN_W-1:0] cur_length = cur_desc_reg[MR_KEY_W+:MR_LEN_W];
  wire [MR_KEY_W-1:0] cur_rkey = cur_desc_reg[MR_KEY_W-1:0];
  wire [11:0] cur_lenm1 = cur_length[11:0] - 12'd1;

  wire [DESC_W-1:0] rd_desc = from_pool_reg ? pool_rd_data[DESC_W-1:0] : orig_rd_data;
  wire [MR_LEN_W-1:0] rd_length = rd_desc[MR_KEY_W+:MR_LEN_W];
  wire [11:0] rd_lenm1 = rd_length[11:0] - 12'd1;
  wire [MR_LEN_W-1:0] rd_padded = {rd_lenm1[11:4] + 9'd1, 4'b0000};
  wire [DIDX_W-1:0] scan_index = pool_rd_data[DESC_W+:DIDX_W];
  wire [DIDX_W-1:0] scan_offset = scan_index - dup_base_reg;
  wire scan_hit = (scan_offset < {{(DIDX_W - MR_REC_CNT_W) {1'b0}}, job_records});
  wire scan_whole = ({{(POOL_W + 1 - MR_REC_CNT_W) {1'b0}}, job_records} == scan_count_reg);

  wire [POS_W-1:0] space_used = rec_end_reg - free_pos_reg;
  wire space_ok = (space_used <= BUF_BYTES_V);
  wire buf_port_free = !(r2_lo_used && (r2_lo_bank == chunk_bank)) &&
      !(r2_hi_used && (r2_hi_bank == chunk_bank));
  wire pad_step = (set_state_reg == SET_PAD) && space_ok && buf_port_free;
  wire head_step = (set_state_reg == SET_HEAD) && space_ok && buf_port_free && arc_ready;
  wire last_rec = (rec_left_reg == 7'd1);
  wire frame_push = head_step && last_rec;
  wire drop_push = (set_state_reg == SET_DROP) && blt_ready;
  wire                     start_ok = (set_state_reg == SET_START) &&
      (fslots_used_reg != FSLOTS_V) &&
      (blt_count < 5'd15);
  wire [POS_W-1:0] round_alloc = (alloc_pos_reg + 16'd63) & ~16'd63;

  // Read the next descriptor while the current header is written
  wire next_read = head_step && !last_rec;
  wire rec_read = (set_state_reg == SET_READ) || next_read;

  assign orig_rd_en = rec_read && !from_pool_reg;
  assign orig_rd_addr = {job_pidx, part_proc_reg[job_pidx*CREDIT_W+:CREDIT_W]};
  assign pool_rd_en = (rec_read && from_pool_reg) ||
      ((set_state_reg == SET_SCAN) && (scan_ptr_reg != pool_wr_reg));
  assign pool_rd_addr = (set_state_reg == SET_SCAN) ? scan_ptr_reg[POOL_W-1:0] :
      pool_proc_reg[POOL_W-1:0];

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
          if (jq_valid) set_state_reg <= SET_JOB;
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
            set_state_reg <= SET_IDLE;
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
          set_state_reg <= (rd_length[3:0] != 4'd0) ? SET_PAD : SET_HEAD;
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
              set_state_reg <= SET_IDLE;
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

  always @(posedge clk) begin
    if (set_state_reg == SET_LATCH) begin
      cur_desc_reg <= rd_desc;
      rec_end_reg  <= pos_reg + 16'd16 + {3'b000, rd_padded};
    end
    if (start_ok) frame_start_reg <= round_alloc;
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

  wire                    set_wr = pad_step || head_step;
  wire [           127:0] set_chunk = (set_state_reg == SET_PAD) ? 128'd0 : hdr_chunk;
  wire [      DATA_W-1:0] set_wr_data = {(DATA_W / 128) {set_chunk}};
  wire [    DATA_W/8-1:0] set_wr_be = {{(DATA_W / 8 - 16) {1'b0}}, 16'hFFFF} << (chunk_sel * 16);

  // ------------------------------------------------------------------
  // Read engine
  // ------------------------------------------------------------------
  wire                    r2_valid_reg;
  wire [  BUF_BEAT_W-1:0] r2_beat_reg;
  wire [    2*DATA_W-1:0] r2_data_reg;
  wire [2*BEAT_BYTES-1:0] r2_be_reg;
  wire [      FSLOTS-1:0] fslot_ready;
  wire [     FSLOT_W-1:0] out_fslot;
  wire                    read_idle;

  mr_resp_read #(
      .DATA_W(DATA_W),
      .FSLOT_W(FSLOT_W),
      .POS_W(POS_W),
      .BUF_BEAT_W(BUF_BEAT_W)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .s_cmd_valid(head_step),
      .s_cmd_ready(arc_ready),
      .s_cmd_close(last_rec),
      .s_cmd_fslot(fslot_reg),
      .s_cmd_raddr(cur_raddr),
      .s_cmd_length(cur_length),
      .s_cmd_pos(pos_reg + 16'd16),
      .m_rd_arvalid(m_rd_arvalid),
      .m_rd_arready(m_rd_arready),
      .m_rd_araddr(m_rd_araddr),
      .m_rd_arlen(m_rd_arlen),
      .m_rd_arid(m_rd_arid),
      .m_rd_rvalid(m_rd_rvalid),
      .m_rd_rready(m_rd_rready),
      .m_rd_rdata(m_rd_rdata),
      .m_rd_rid(m_rd_rid),
      .m_rd_rlast(m_rd_rlast),
      .m_rd_rresp(m_rd_rresp),
      .fslot_free_valid(frame_freed),
      .fslot_free_index(out_fslot),
      .fslot_ready(fslot_ready),
      .m_wr_valid(r2_valid_reg),
      .m_wr_beat(r2_beat_reg),
      .m_wr_data(r2_data_reg),
      .m_wr_be(r2_be_reg),
      .read_idle(read_idle),
      .cnt_mem_error(cnt_mem_error)
  );

  // Bank ports: buffer beat b sits in bank b mod 4, so a read beat uses two banks
  wire [BUF_BEAT_W-1:0] r2_beat_next = r2_beat_reg + 1'b1;
  assign r2_lo_bank = r2_beat_reg[BANK_SEL_W-1:0];
  assign r2_hi_bank = r2_beat_next[BANK_SEL_W-1:0];
  assign r2_lo_used = r2_valid_reg && (r2_be_reg[BEAT_BYTES-1:0] != {BEAT_BYTES{1'b0}});
  assign r2_hi_used = r2_valid_reg && (r2_be_reg[2*BEAT_BYTES-1:BEAT_BYTES] != {BEAT_BYTES{1'b0}});
  reg                 bank_wr_en   [0:NUM_BANKS-1];
  reg  [  BANK_W-1:0] bank_wr_addr [0:NUM_BANKS-1];
  reg  [  DATA_W-1:0] bank_wr_data [0:NUM_BANKS-1];
  reg  [DATA_W/8-1:0] bank_wr_be   [0:NUM_BANKS-1];
  wire                bank_rd_en   [0:NUM_BANKS-1];
  wire [  BANK_W-1:0] bank_rd_addr;
  wire [  DATA_W-1:0] bank_rd_data [0:NUM_BANKS-1];

  always @(*) begin
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      bank_wr_en[k]   = 1'b0;
      bank_wr_addr[k] = chunk_beat[BUF_BEAT_W-1:BANK_SEL_W];
      bank_wr_data[k] = set_wr_data;
      bank_wr_be[k]   = set_wr_be;
    end
    if (set_wr) bank_wr_en[chunk_bank] = 1'b1;
    if (r2_lo_used) begin
      bank_wr_en[r2_lo_bank]   = 1'b1;
      bank_wr_addr[r2_lo_bank] = r2_beat_reg[BUF_BEAT_W-1:BANK_SEL_W];
      bank_wr_data[r2_lo_bank] = r2_data_reg[DATA_W-1:0];
      bank_wr_be[r2_lo_bank]   = r2_be_reg[BEAT_BYTES-1:0];
    end
    if (r2_hi_used) begin
      bank_wr_en[r2_hi_bank]   = 1'b1;
      bank_wr_addr[r2_hi_bank] = r2_beat_next[BUF_BEAT_W-1:BANK_SEL_W];
      bank_wr_data[r2_hi_bank] = r2_data_reg[2*DATA_W-1:DATA_W];
      bank_wr_be[r2_hi_bank]   = r2_be_reg[2*BEAT_BYTES-1:BEAT_BYTES];
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank
      mr_ram_1r1w_be #(
          .WIDTH (DATA_W),
          .DEPTH (BUF_BEATS / NUM_BANKS),
          .ADDR_W(BANK_W)
      ) u_buf_ram (
          .clk(clk),
          .wr_en(bank_wr_en[g]),
          .wr_addr(bank_wr_addr[g]),
          .wr_data(bank_wr_data[g]),
          .wr_be(bank_wr_be[g]),
          .rd_en(bank_rd_en[g]),
          .rd_addr(bank_rd_addr),
          .rd_data(bank_rd_data[g])
      );
    end
  endgenerate

  // ------------------------------------------------------------------
  // Built frames, in job order
  // ------------------------------------------------------------------
  wire             blt_valid;
  wire             blt_pop;
  wire [BLT_W-1:0] blt_head;
  wire [ POOL_W:0] drop_count = scan_count_reg;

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
      .m_valid(blt_valid),
      .m_ready(blt_pop),
      .m_data(blt_head),
      .count(blt_count)
  );

  wire out_drop = blt_head[BLT_W-1];
  assign out_fslot = blt_head[BLT_W-2-:FSLOT_W];
  wire [POS_W-1:0] out_start = blt_head[BLT_W-2-FSLOT_W-:POS_W];
  wire [MR_FRAME_BYTES_W-1:0] out_bytes = blt_head[BLT_W-2-FSLOT_W-POS_W-:MR_FRAME_BYTES_W];
  wire [7:0] out_peer = blt_head[2*MR_REC_CNT_W+1+MR_PSN_W+:8];
  wire [MR_PSN_W-1:0] out_psn = blt_head[2*MR_REC_CNT_W+1+:MR_PSN_W];
  wire [MR_REC_CNT_W-1:0] out_records = blt_head[MR_REC_CNT_W+1+:MR_REC_CNT_W];
  wire out_dup = blt_head[MR_REC_CNT_W];
  wire [MR_REC_CNT_W-1:0] out_free = blt_head[MR_REC_CNT_W-1:0];
  wire [PEER_W-1:0] out_pidx = out_peer[PEER_W-1:0];

  // ------------------------------------------------------------------
  // Frame offer and body stream
  // ------------------------------------------------------------------
  reg body_active_reg;
  reg [BUF_BEAT_W-1:0] body_beat_reg;
  reg [6:0] body_left_reg;
  reg rd_pending_reg;
  reg rd_pending_last_reg;
  reg [BANK_SEL_W-1:0] rd_pending_bank_reg;
  reg drop_pulse_reg;

  wire body_fifo_ready;
  wire [2:0] body_count;
  wire body_out_valid;
  wire [DATA_W:0] body_head;

  assign m_frame_valid = blt_valid && !out_drop && fslot_ready[out_fslot] && !body_active_reg;
  assign m_frame_peer = out_peer;
  assign m_frame_psn = out_psn;
  assign m_frame_records = out_records;
  assign m_frame_bytes = out_bytes;

  wire frame_taken = m_frame_valid && m_frame_ready;
  wire [6:0] out_beats = out_bytes[MR_FRAME_BYTES_W-1:BEAT_SHIFT] +
      {6'd0, out_bytes[BEAT_SHIFT-1:0] != 0};
  wire       body_rd = body_active_reg && (body_left_reg != 7'd0) &&
      ({1'b0, body_count} + {3'b000, rd_pending_reg} < 4'd4);
  wire body_done = m_body_valid && m_body_ready && m_body_last;

  assign frame_freed = body_done;
  assign drop_freed = blt_valid && out_drop && !body_active_reg;
  assign blt_pop = frame_freed || drop_freed;
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank_rd
      assign bank_rd_en[g] = body_rd && (body_beat_reg[BANK_SEL_W-1:0] == g);
    end
  endgenerate
  assign bank_rd_addr = body_beat_reg[BUF_BEAT_W-1:BANK_SEL_W];

  always @(posedge clk) begin
    if (rst) begin
      body_active_reg <= 1'b0;
      body_left_reg <= 7'd0;
      rd_pending_reg <= 1'b0;
      rd_pending_last_reg <= 1'b0;
      drop_pulse_reg <= 1'b0;
    end else begin
      rd_pending_reg <= body_rd;
      rd_pending_last_reg <= body_rd && (body_left_reg == 7'd1);
      drop_pulse_reg <= drop_freed;
      if (frame_taken) begin
        body_active_reg <= 1'b1;
        body_left_reg   <= out_beats;
      end else begin
        if (body_rd) body_left_reg <= body_left_reg - 7'd1;
        if (body_done) body_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_taken) body_beat_reg <= out_start[BEAT_SHIFT+:BUF_BEAT_W];
    else if (body_rd) body_beat_reg <= body_beat_reg + 1'b1;
    rd_pending_bank_reg <= body_beat_reg[BANK_SEL_W-1:0];
  end

  mr_fifo #(
      .WIDTH (DATA_W + 1),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_body_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(rd_pending_reg),
      .s_ready(body_fifo_ready),
      .s_data({rd_pending_last_reg, bank_rd_data[rd_pending_bank_reg]}),
      .m_valid(body_out_valid),
      .m_ready(m_body_ready),
      .m_data(body_head),
      .count(body_count)
  );

  assign m_body_valid = body_out_valid;
  assign m_body_data  = body_head[DATA_W-1:0];
  assign m_body_last  = body_head[DATA_W];

  // ------------------------------------------------------------------
  // Descriptor accounting
  // ------------------------------------------------------------------
  wire pool_freeing = (frame_freed && out_dup) || drop_freed;
  wire [MR_REC_CNT_W-1:0] pool_free_n = pool_freeing ? out_free : {MR_REC_CNT_W{1'b0}};
  wire drop_skip = drop_push;

  always @(*) begin
    for (q = 0; q < NUM_PEERS; q = q + 1) begin
      part_next[q*PCNT_W+:PCNT_W] = part_count_reg[q*PCNT_W+:PCNT_W] +
          {{(PCNT_W - 1) {1'b0}}, part_store[q]} -
          ((frame_freed && !out_dup && out_pidx == q[PEER_W-1:0]) ?
           out_records[PCNT_W-1:0] : {PCNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      part_count_reg <= {(NUM_PEERS * PCNT_W) {1'b0}};
      part_full_reg <= {NUM_PEERS{1'b0}};
      part_wr_reg <= {(NUM_PEERS * CREDIT_W) {1'b0}};
      part_proc_reg <= {(NUM_PEERS * CREDIT_W) {1'b0}};
      pool_peer_reg <= {(NUM_PEERS * 8) {1'b0}};
      pool_count_reg <= {(POOL_W + 1) {1'b0}};
      pool_wr_reg <= {(POOL_W + 1) {1'b0}};
      pool_proc_reg <= {(POOL_W + 1) {1'b0}};
      dup_index_reg <= {DIDX_W{1'b0}};
      free_pos_reg <= {POS_W{1'b0}};
    end else begin
      for (i = 0; i < NUM_PEERS; i = i + 1) begin
        part_count_reg[i*PCNT_W+:PCNT_W] <= part_next[i*PCNT_W+:PCNT_W];
        part_full_reg[i] <= (part_next[i*PCNT_W+:PCNT_W] == CREDIT_V);
        if (part_store[i]) begin
          part_wr_reg[i*CREDIT_W+:CREDIT_W] <= part_wr_reg[i*CREDIT_W+:CREDIT_W] + 1'b1;
        end
        if (rec_read && !from_pool_reg && job_pidx == i[PEER_W-1:0]) begin
          part_proc_reg[i*CREDIT_W+:CREDIT_W] <= part_proc_reg[i*CREDIT_W+:CREDIT_W] + 1'b1;
        end
        pool_peer_reg[i*8+:8] <= pool_peer_reg[i*8+:8] +
            {7'd0, pool_store && desc_hot[i]} -
            ((out_pidx == i[PEER_W-1:0]) ? {1'b0, pool_free_n} : 8'd0);
      end
      pool_count_reg <= pool_count_reg + {{POOL_W{1'b0}}, pool_store} - pool_free_n[POOL_W:0];
      if (pool_store) pool_wr_reg <= pool_wr_reg + 1'b1;
      if (rec_read && from_pool_reg) pool_proc_reg <= pool_proc_reg + 1'b1;
      else if (drop_skip) pool_proc_reg <= pool_proc_reg + drop_count;
      if (desc_dup) dup_index_reg <= dup_index_reg + 1'b1;
      if (frame_freed) begin
        free_pos_reg <= out_start + {{(POS_W - 7 - BEAT_SHIFT) {1'b0}}, out_beats,
                                     {BEAT_SHIFT{1'b0}}};
      end
    end
  end

  // ------------------------------------------------------------------
  // Busy and idle
  // ------------------------------------------------------------------
  reg [NUM_PEERS-1:0] busy;
  always @(*) begin
    for (n = 0; n < NUM_PEERS; n = n + 1) begin
      busy[n] = (part_count_reg[n*PCNT_W+:PCNT_W] != {PCNT_W{1'b0}}) ||
          (pool_peer_reg[n*8+:8] != 8'd0) ||
          ((set_state_reg != SET_IDLE) && job_pidx == n[PEER_W-1:0]);
    end
  end
  assign peer_resp_busy = busy;

  assign resp_idle = !jq_valid && (set_state_reg == SET_IDLE) && !blt_valid && read_idle &&
      !body_active_reg && !body_out_valid && (busy == {NUM_PEERS{1'b0}});

  assign cnt_dup_no_space = drop_pulse_reg;

  // Fields this release does not use
  wire unused_ok = &{
    1'b0,
    peer_open_valid,
    peer_open_index,
    body_fifo_ready,
    rd_lenm1[3:0],
    s_desc_src[7:PEER_W],
    rd_length[MR_LEN_W-1],
    chunk_pos[POS_W-1:BEAT_SHIFT+BUF_BEAT_W],
    chunk_pos[3:0],
    r2_beat_next[0]
  };

endmodule
