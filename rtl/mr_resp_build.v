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

    // Replay cache of atomic results
    output wire                         cache_rd_en,
    output wire [$clog2(NUM_PEERS)-1:0] cache_rd_peer,
    output wire [                  4:0] cache_rd_index,
    input  wire [                 15:0] cache_rd_aseq,
    input  wire [                 63:0] cache_rd_value,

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
    output wire                 cnt_dup_no_space
);
  `include "mr_defs.vh"

  // Geometry
  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam integer PEER_W = $clog2(NUM_PEERS);

  // Duplicate pool
  localparam integer POOL_W = 6;
  localparam integer DIDX_W = 16;

  // RESP buffer of four banks, with room for three frames of the largest size
  localparam integer BUF_BEAT_W = 8;
  localparam integer BUF_BEATS = 1 << BUF_BEAT_W;
  localparam integer BANK_SEL_W = 2;
  localparam integer NUM_BANKS = 1 << BANK_SEL_W;
  localparam integer BANK_W = BUF_BEAT_W - BANK_SEL_W;
  localparam integer POS_W = 16;

  // Frames being built
  localparam integer FSLOT_W = 3;
  localparam integer FSLOTS = 1 << FSLOT_W;

  localparam integer DESC_W = 4 + SLOT_W + MR_ASEQ_W + MR_ADDR_W + MR_LEN_W + MR_KEY_W;

  integer                 k;

  // ------------------------------------------------------------------
  // Descriptor store
  // ------------------------------------------------------------------
  wire                    rec_rd;
  wire                    rec_rd_pool;
  wire    [   PEER_W-1:0] rec_rd_peer;
  wire    [   DESC_W-1:0] rec_rd_desc;
  wire                    scan_active;
  wire    [     POOL_W:0] scan_ptr;
  wire    [   DIDX_W-1:0] scan_index;
  wire    [     POOL_W:0] pool_wr_reg;
  wire    [     POOL_W:0] pool_proc_reg;
  wire                    drop_skip;
  wire    [     POOL_W:0] drop_count;
  wire                    frame_freed;
  wire                    drop_freed;
  wire                    out_dup;
  wire    [   PEER_W-1:0] out_pidx;
  wire    [          6:0] out_records;
  wire    [          6:0] out_free;
  wire    [NUM_PEERS-1:0] peer_store_busy;

  mr_resp_store #(
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W),
      .RESP_CREDIT(RESP_CREDIT),
      .POOL_W(POOL_W),
      .DIDX_W(DIDX_W),
      .DESC_W(DESC_W)
  ) u_store (
      .clk(clk),
      .rst(rst),
      .s_desc_valid(s_desc_valid),
      .s_desc_ready(s_desc_ready),
      .s_desc_src(s_desc_src[PEER_W-1:0]),
      .s_desc_dup(s_desc_dup),
      .s_desc_opcode(s_desc_opcode),
      .s_desc_slot(s_desc_slot),
      .s_desc_aseq(s_desc_aseq),
      .s_desc_raddr(s_desc_raddr),
      .s_desc_length(s_desc_length),
      .s_desc_rkey(s_desc_rkey),
      .rec_rd(rec_rd),
      .rec_rd_pool(rec_rd_pool),
      .rec_rd_peer(rec_rd_peer),
      .rec_rd_desc(rec_rd_desc),
      .scan_active(scan_active),
      .scan_ptr(scan_ptr),
      .scan_index(scan_index),
      .pool_wr_reg(pool_wr_reg),
      .pool_proc_reg(pool_proc_reg),
      .drop_skip(drop_skip),
      .drop_count(drop_count),
      .frame_freed(frame_freed),
      .drop_freed(drop_freed),
      .out_dup(out_dup),
      .out_pidx(out_pidx),
      .out_records(out_records),
      .out_free(out_free),
      .peer_store_busy(peer_store_busy)
  );

  // ------------------------------------------------------------------
  // Jobs and frame setup
  // ------------------------------------------------------------------
  wire                  r2_lo_used;
  wire                  r2_hi_used;
  wire [BANK_SEL_W-1:0] r2_lo_bank;
  wire [BANK_SEL_W-1:0] r2_hi_bank;
  wire                  set_wr;
  wire [BUF_BEAT_W-1:0] set_wr_beat;
  wire [    DATA_W-1:0] set_wr_data;
  wire [  DATA_W/8-1:0] set_wr_be;
  wire                  cmd_valid;
  wire                  cmd_ready;
  wire                  cmd_close;
  wire                  cmd_skip;
  wire [   FSLOT_W-1:0] cmd_fslot;
  wire [          63:0] cmd_raddr;
  wire [          12:0] cmd_length;
  wire [     POS_W-1:0] cmd_pos;
  wire [     POS_W-1:0] frame_freed_end;
  wire                  blt_valid;
  wire                  blt_pop;
  wire                  out_drop;
  wire [   FSLOT_W-1:0] out_fslot;
  wire [     POS_W-1:0] out_start;
  wire [          12:0] out_bytes;
  wire [           7:0] out_peer;
  wire [          23:0] out_psn;
  wire [ NUM_PEERS-1:0] peer_setup_busy;
  wire                  setup_idle;

  mr_resp_setup #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .PEER_W(PEER_W),
      .SLOT_W(SLOT_W),
      .RESP_CREDIT(RESP_CREDIT),
      .POOL_W(POOL_W),
      .DIDX_W(DIDX_W),
      .DESC_W(DESC_W),
      .POS_W(POS_W),
      .BUF_BEAT_W(BUF_BEAT_W),
      .BANK_SEL_W(BANK_SEL_W),
      .FSLOT_W(FSLOT_W)
  ) u_setup (
      .clk(clk),
      .rst(rst),
      .s_job_valid(s_job_valid),
      .s_job_ready(s_job_ready),
      .s_job_peer(s_job_peer),
      .s_job_psn(s_job_psn),
      .s_job_records(s_job_records),
      .s_job_dup(s_job_dup),
      .rec_rd(rec_rd),
      .rec_rd_pool(rec_rd_pool),
      .rec_rd_peer(rec_rd_peer),
      .rec_rd_desc(rec_rd_desc),
      .scan_active(scan_active),
      .scan_ptr(scan_ptr),
      .scan_index(scan_index),
      .pool_wr_reg(pool_wr_reg),
      .pool_proc_reg(pool_proc_reg),
      .drop_skip(drop_skip),
      .drop_count(drop_count),
      .frame_freed(frame_freed),
      .frame_freed_end(frame_freed_end),
      .r2_lo_used(r2_lo_used),
      .r2_hi_used(r2_hi_used),
      .r2_lo_bank(r2_lo_bank),
      .r2_hi_bank(r2_hi_bank),
      .set_wr(set_wr),
      .set_wr_beat(set_wr_beat),
      .set_wr_data(set_wr_data),
      .set_wr_be(set_wr_be),
      .cache_rd_en(cache_rd_en),
      .cache_rd_peer(cache_rd_peer),
      .cache_rd_index(cache_rd_index),
      .cache_rd_aseq(cache_rd_aseq),
      .cache_rd_value(cache_rd_value),
      .m_cmd_valid(cmd_valid),
      .m_cmd_ready(cmd_ready),
      .m_cmd_close(cmd_close),
      .m_cmd_skip(cmd_skip),
      .m_cmd_fslot(cmd_fslot),
      .m_cmd_raddr(cmd_raddr),
      .m_cmd_length(cmd_length),
      .m_cmd_pos(cmd_pos),
      .m_blt_valid(blt_valid),
      .m_blt_ready(blt_pop),
      .m_blt_drop(out_drop),
      .m_blt_fslot(out_fslot),
      .m_blt_start(out_start),
      .m_blt_bytes(out_bytes),
      .m_blt_peer(out_peer),
      .m_blt_psn(out_psn),
      .m_blt_records(out_records),
      .m_blt_dup(out_dup),
      .m_blt_free(out_free),
      .peer_setup_busy(peer_setup_busy),
      .setup_idle(setup_idle)
  );

  assign out_pidx = out_peer[PEER_W-1:0];

  // ------------------------------------------------------------------
  // Read engine
  // ------------------------------------------------------------------
  wire                    r2_valid_reg;
  wire [  BUF_BEAT_W-1:0] r2_beat_reg;
  wire [    2*DATA_W-1:0] r2_data_reg;
  wire [2*BEAT_BYTES-1:0] r2_be_reg;
  wire [      FSLOTS-1:0] fslot_ready;
  wire                    read_idle;

  mr_resp_read #(
      .DATA_W(DATA_W),
      .FSLOT_W(FSLOT_W),
      .POS_W(POS_W),
      .BUF_BEAT_W(BUF_BEAT_W)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .s_cmd_valid(cmd_valid),
      .s_cmd_ready(cmd_ready),
      .s_cmd_close(cmd_close),
      .s_cmd_skip(cmd_skip),
      .s_cmd_fslot(cmd_fslot),
      .s_cmd_raddr(cmd_raddr),
      .s_cmd_length(cmd_length),
      .s_cmd_pos(cmd_pos),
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
      .read_idle(read_idle)
  );

  // Bank ports: buffer beat b sits in bank b mod 4, so a read beat uses two banks
  wire [BUF_BEAT_W-1:0] r2_beat_next = r2_beat_reg + 1'b1;
  wire [BANK_SEL_W-1:0] set_wr_bank = set_wr_beat[BANK_SEL_W-1:0];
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
      bank_wr_addr[k] = set_wr_beat[BUF_BEAT_W-1:BANK_SEL_W];
      bank_wr_data[k] = set_wr_data;
      bank_wr_be[k]   = set_wr_be;
    end
    if (set_wr) bank_wr_en[set_wr_bank] = 1'b1;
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
          .ADDR_W(BANK_W),
          .IN_REG(1)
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
  // Frame offer and body stream
  // ------------------------------------------------------------------
  // The body of the frame at the head of the built queue is read from the
  // cycle it is offered, before the offer is taken, because the banks return
  // data two cycles after the read. Its beats wait in the body FIFO until
  // the frame has been taken.
  reg body_active_reg;
  reg frame_sent_reg;
  reg [BUF_BEAT_W-1:0] body_beat_reg;
  reg [6:0] body_left_reg;
  reg rd_issued_reg;
  reg rd_issued_last_reg;
  reg [BANK_SEL_W-1:0] rd_issued_bank_reg;
  reg rd_pending_reg;
  reg rd_pending_last_reg;
  reg [BANK_SEL_W-1:0] rd_pending_bank_reg;
  reg drop_pulse_reg;

  wire body_fifo_ready;
  wire [2:0] body_count;
  wire body_out_valid;
  wire [DATA_W:0] body_head;

  wire frame_ready = blt_valid && !out_drop && fslot_ready[out_fslot];
  assign m_frame_valid = frame_ready && !frame_sent_reg;
  assign m_frame_peer = out_peer;
  assign m_frame_psn = out_psn;
  assign m_frame_records = out_records;
  assign m_frame_bytes = out_bytes;

  wire frame_taken = m_frame_valid && m_frame_ready;
  wire [6:0] out_beats = out_bytes[MR_FRAME_BYTES_W-1:BEAT_SHIFT] +
      {6'd0, out_bytes[BEAT_SHIFT-1:0] != 0};

  // Start the body of the offered frame, then read one beat a cycle while
  // the FIFO has room for every beat in flight
  wire body_start = frame_ready && !body_active_reg;
  wire [BUF_BEAT_W-1:0] rd_beat = body_active_reg ? body_beat_reg :
      out_start[BEAT_SHIFT+:BUF_BEAT_W];
  wire [6:0] rd_left = body_active_reg ? body_left_reg : out_beats;
  wire body_room = ({1'b0, body_count} + {3'b000, rd_issued_reg} + {3'b000, rd_pending_reg}) < 4'd4;
  wire body_rd = (body_start || (body_active_reg && body_left_reg != 7'd0)) && body_room;
  wire body_pop = m_body_ready && frame_sent_reg;
  wire body_done = m_body_valid && m_body_ready && m_body_last;

  assign frame_freed = body_done;
  assign drop_freed = blt_valid && out_drop && !body_active_reg;
  assign blt_pop = frame_freed || drop_freed;
  assign frame_freed_end = out_start + {{(POS_W - 7 - BEAT_SHIFT) {1'b0}}, out_beats,
                                        {BEAT_SHIFT{1'b0}}};
  generate
    for (g = 0; g < NUM_BANKS; g = g + 1) begin : g_bank_rd
      assign bank_rd_en[g] = body_rd && (rd_beat[BANK_SEL_W-1:0] == g);
    end
  endgenerate
  assign bank_rd_addr = rd_beat[BUF_BEAT_W-1:BANK_SEL_W];

  always @(posedge clk) begin
    if (rst) begin
      body_active_reg <= 1'b0;
      frame_sent_reg <= 1'b0;
      body_left_reg <= 7'd0;
      rd_issued_reg <= 1'b0;
      rd_issued_last_reg <= 1'b0;
      rd_pending_reg <= 1'b0;
      rd_pending_last_reg <= 1'b0;
      drop_pulse_reg <= 1'b0;
    end else begin
      rd_issued_reg <= body_rd;
      rd_issued_last_reg <= body_rd && (rd_left == 7'd1);
      rd_pending_reg <= rd_issued_reg;
      rd_pending_last_reg <= rd_issued_last_reg;
      drop_pulse_reg <= drop_freed;
      if (body_start) begin
        body_active_reg <= 1'b1;
        body_left_reg   <= out_beats - {6'd0, body_rd};
      end else begin
        if (body_rd) body_left_reg <= body_left_reg - 7'd1;
        if (body_done) body_active_reg <= 1'b0;
      end
      if (frame_taken) frame_sent_reg <= 1'b1;
      else if (body_done) frame_sent_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (body_start || body_rd) body_beat_reg <= rd_beat + {{(BUF_BEAT_W - 1) {1'b0}}, body_rd};
    rd_issued_bank_reg  <= rd_beat[BANK_SEL_W-1:0];
    rd_pending_bank_reg <= rd_issued_bank_reg;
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
      .m_ready(body_pop),
      .m_data(body_head),
      .count(body_count)
  );

  assign m_body_valid = body_out_valid && frame_sent_reg;
  assign m_body_data  = body_head[DATA_W-1:0];
  assign m_body_last  = body_head[DATA_W];

  // ------------------------------------------------------------------
  // Busy and idle
  // ------------------------------------------------------------------
  wire [NUM_PEERS-1:0] busy = peer_store_busy | peer_setup_busy;
  assign peer_resp_busy = busy;

  assign resp_idle = setup_idle && read_idle && !body_active_reg && !body_out_valid &&
      (busy == {NUM_PEERS{1'b0}});

  assign cnt_dup_no_space = drop_pulse_reg;

  // Fields this release does not use
  wire unused_ok = &{
    1'b0,
    peer_open_valid,
    peer_open_index,
    body_fifo_ready,
    s_desc_src[7:PEER_W],
    r2_beat_next[0]
  };

endmodule
