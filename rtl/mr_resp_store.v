// Descriptor store of the RESP builder
module mr_resp_store #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10,
    parameter integer RESP_CREDIT = 32,
    parameter integer POOL_W = 6,
    parameter integer DIDX_W = 16,
    parameter integer DESC_W = 123
) (
    input wire clk,
    input wire rst,

    // Response descriptors from the responder
    input  wire              s_desc_valid,
    output wire              s_desc_ready,
    input  wire [PEER_W-1:0] s_desc_src,
    input  wire              s_desc_dup,
    input  wire [       3:0] s_desc_opcode,
    input  wire [SLOT_W-1:0] s_desc_slot,
    input  wire [      15:0] s_desc_aseq,
    input  wire [      63:0] s_desc_raddr,
    input  wire [      12:0] s_desc_length,
    input  wire [      15:0] s_desc_rkey,

    // Record reads of the frame setup
    input  wire              rec_rd,
    input  wire              rec_rd_pool,
    input  wire [PEER_W-1:0] rec_rd_peer,
    output wire [DESC_W-1:0] rec_rd_desc,

    // Duplicate pool scan
    input  wire              scan_active,
    input  wire [  POOL_W:0] scan_ptr,
    output wire [DIDX_W-1:0] scan_index,
    output reg  [  POOL_W:0] pool_wr_reg,
    output reg  [  POOL_W:0] pool_proc_reg,
    input  wire              drop_skip,
    input  wire [  POOL_W:0] drop_count,

    // Descriptors freed by a sent or dropped frame
    input wire              frame_freed,
    input wire              drop_freed,
    input wire              out_dup,
    input wire [PEER_W-1:0] out_pidx,
    input wire [       6:0] out_records,
    input wire [       6:0] out_free,

    output wire [NUM_PEERS-1:0] peer_store_busy
);
  `include "mr_defs.vh"

  localparam integer CREDIT_W = $clog2(RESP_CREDIT);
  localparam integer PCNT_W = CREDIT_W + 1;
  localparam integer POOL_DEPTH = 1 << POOL_W;

  localparam [PCNT_W-1:0] CREDIT_V = RESP_CREDIT[PCNT_W-1:0];
  localparam [POOL_W:0] POOL_FULL_V = POOL_DEPTH[POOL_W:0];

  integer                          i;
  integer                          m;
  integer                          n;
  integer                          q;

  // Partition and pool state
  reg     [  NUM_PEERS*PCNT_W-1:0] part_count_reg;
  reg     [  NUM_PEERS*PCNT_W-1:0] part_next;
  reg     [         NUM_PEERS-1:0] part_full_reg;
  reg     [NUM_PEERS*CREDIT_W-1:0] part_wr_reg;
  reg     [NUM_PEERS*CREDIT_W-1:0] part_proc_reg;
  reg     [              POOL_W:0] pool_count_reg;
  reg     [            DIDX_W-1:0] dup_index_reg;
  reg     [       NUM_PEERS*8-1:0] pool_peer_reg;

  wire    [            PEER_W-1:0] desc_peer = s_desc_src;
  wire    [          CREDIT_W-1:0] desc_part_wr = part_wr_reg[desc_peer*CREDIT_W+:CREDIT_W];
  wire                             pool_full = (pool_count_reg == POOL_FULL_V);

  // Inputs stay closed while in reset
  assign s_desc_ready = !rst && (s_desc_dup || !part_full_reg[desc_peer]);

  // Decide per partition, to keep the source mux off the counter updates
  wire desc_orig = s_desc_valid && !s_desc_dup && !rst;
  wire desc_dup = s_desc_valid && s_desc_dup && !rst;
  wire pool_store = desc_dup && !pool_full;
  wire [NUM_PEERS-1:0] desc_hot = {{(NUM_PEERS - 1) {1'b0}}, 1'b1} << desc_peer;
  reg [NUM_PEERS-1:0] part_store;

  always @(*) begin
    for (m = 0; m < NUM_PEERS; m = m + 1) begin
      part_store[m] = desc_orig && desc_hot[m] && !part_full_reg[m];
    end
  end
  wire orig_store = desc_orig && !part_full_reg[desc_peer];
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

  // Both ports are registered inside the RAM, so a record read returns two
  // cycles after the request, one cycle later than a read of the pool
  mr_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (NUM_PEERS * RESP_CREDIT),
      .ADDR_W(PEER_W + CREDIT_W),
      .IN_REG(1)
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

  // Record and scan reads
  assign orig_rd_en   = rec_rd && !rec_rd_pool;
  assign orig_rd_addr = {rec_rd_peer, part_proc_reg[rec_rd_peer*CREDIT_W+:CREDIT_W]};
  assign pool_rd_en   = (rec_rd && rec_rd_pool) || (scan_active && (scan_ptr != pool_wr_reg));
  assign pool_rd_addr = scan_active ? scan_ptr[POOL_W-1:0] : pool_proc_reg[POOL_W-1:0];

  assign rec_rd_desc  = rec_rd_pool ? pool_rd_data[DESC_W-1:0] : orig_rd_data;
  assign scan_index   = pool_rd_data[DESC_W+:DIDX_W];

  // Descriptor accounting
  wire pool_freeing = (frame_freed && out_dup) || drop_freed;
  wire [MR_REC_CNT_W-1:0] pool_free_n = pool_freeing ? out_free : {MR_REC_CNT_W{1'b0}};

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
    end else begin
      for (i = 0; i < NUM_PEERS; i = i + 1) begin
        part_count_reg[i*PCNT_W+:PCNT_W] <= part_next[i*PCNT_W+:PCNT_W];
        part_full_reg[i] <= (part_next[i*PCNT_W+:PCNT_W] == CREDIT_V);
        if (part_store[i]) begin
          part_wr_reg[i*CREDIT_W+:CREDIT_W] <= part_wr_reg[i*CREDIT_W+:CREDIT_W] + 1'b1;
        end
        if (rec_rd && !rec_rd_pool && rec_rd_peer == i[PEER_W-1:0]) begin
          part_proc_reg[i*CREDIT_W+:CREDIT_W] <= part_proc_reg[i*CREDIT_W+:CREDIT_W] + 1'b1;
        end
        pool_peer_reg[i*8+:8] <= pool_peer_reg[i*8+:8] +
            {7'd0, pool_store && desc_hot[i]} -
            ((out_pidx == i[PEER_W-1:0]) ? {1'b0, pool_free_n} : 8'd0);
      end
      pool_count_reg <= pool_count_reg + {{POOL_W{1'b0}}, pool_store} - pool_free_n[POOL_W:0];
      if (pool_store) pool_wr_reg <= pool_wr_reg + 1'b1;
      if (rec_rd && rec_rd_pool) pool_proc_reg <= pool_proc_reg + 1'b1;
      else if (drop_skip) pool_proc_reg <= pool_proc_reg + drop_count;
      if (desc_dup) dup_index_reg <= dup_index_reg + 1'b1;
    end
  end

  // Peers with stored descriptors
  reg [NUM_PEERS-1:0] busy;
  always @(*) begin
    for (n = 0; n < NUM_PEERS; n = n + 1) begin
      busy[n] = (part_count_reg[n*PCNT_W+:PCNT_W] != {PCNT_W{1'b0}}) ||
          (pool_peer_reg[n*8+:8] != 8'd0);
    end
  end
  assign peer_store_busy = busy;

  // Record counts wider than a partition count
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, out_records};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
