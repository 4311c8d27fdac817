// WQE image, banked by slot
module mr_wqe_store #(
    parameter integer DATA_W = 512,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [3:0] cfg_sq_size_log2,

    // Write from the fetcher
    input wire                  img_wr_valid,
    input wire [    SLOT_W-1:0] img_wr_slot,
    input wire [    DATA_W-1:0] img_wr_data,
    input wire [DATA_W/256-1:0] img_wr_block_en,

    // Read port 0: four blocks from the slot (formation)
    input  wire              s_rd0_valid,
    output wire              s_rd0_ready,
    input  wire [SLOT_W-1:0] s_rd0_slot,
    output wire              rd0_rvalid,
    output wire [    1023:0] rd0_rdata,

    // Read port 1: header block only (response landing)
    input  wire              s_rd1_valid,
    output wire              s_rd1_ready,
    input  wire [SLOT_W-1:0] s_rd1_slot,
    output wire              rd1_rvalid,
    output wire [     255:0] rd1_rdata
);
  `include "mr_defs.vh"

  // Two banks for every block of a beat, so a beat and a four-block read each touch a bank once
  localparam integer BLOCKS_PER_BEAT = DATA_W / MR_BLOCK_W;
  localparam integer BANKS = 2 * BLOCKS_PER_BEAT;
  localparam integer BANK_W = $clog2(BANKS);
  localparam integer LANE_W = BANK_W - 1;
  localparam integer ROW_W = SLOT_W - BANK_W;
  localparam integer ROWS = 1 << ROW_W;
  localparam integer WQE_BLOCKS = 4;
  localparam [BANK_W:0] WQE_LIMIT = WQE_BLOCKS[BANK_W:0];

  wire [SLOT_W-1:0] ring_mask = ~({SLOT_W{1'b1}} << cfg_sq_size_log2);

  // Port 1 has every bank it needs, port 0 waits
  assign s_rd1_ready = 1'b1;
  assign s_rd0_ready = !s_rd1_valid;

  wire                  rd0_accept = s_rd0_valid && !s_rd1_valid;
  wire                  rd1_accept = s_rd1_valid;

  wire [    SLOT_W-1:0] rd0_slot = s_rd0_slot & ring_mask;
  wire [    SLOT_W-1:0] rd1_slot = s_rd1_slot & ring_mask;
  wire [    SLOT_W-1:0] wr_slot = img_wr_slot & ring_mask;

  // Read pipeline, rvalid three cycles after the request: the banks register
  // their inputs, then read, then the rotated blocks are registered
  reg                   rd0_stage1_reg;
  reg                   rd1_stage1_reg;
  reg                   rd0_stage2_reg;
  reg                   rd1_stage2_reg;
  reg  [    BANK_W-1:0] rd0_bank_reg;
  reg  [    BANK_W-1:0] rd1_bank_reg;
  reg  [    BANK_W-1:0] rd0_bank2_reg;
  reg  [    BANK_W-1:0] rd1_bank2_reg;
  reg                   rd0_valid_reg;
  reg                   rd1_valid_reg;
  reg  [        1023:0] rd0_data_reg;
  reg  [         255:0] rd1_data_reg;

  wire [MR_BLOCK_W-1:0] bank_rd_data                             [0:BANKS-1];

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = b;

      // Write the block of the beat that falls in this bank
      wire [BANK_W-1:0] wr_lane_full = BANK - wr_slot[BANK_W-1:0];
      wire wr_lane_hit = !wr_lane_full[BANK_W-1];
      wire [LANE_W-1:0] wr_lane = wr_lane_full[LANE_W-1:0];
      wire wr_en = img_wr_valid && wr_lane_hit && img_wr_block_en[wr_lane];
      wire [ROW_W-1:0] wr_row = wr_slot[SLOT_W-1:BANK_W];

      // Read row for port 0, one past the slot's row for banks below the slot's bank
      wire [BANK_W-1:0] rd0_offset = BANK - rd0_slot[BANK_W-1:0];
      // Constant for bank 0, which never takes the next row
      /* verilator lint_off CMPCONST */
      wire rd0_next_row = (BANK < rd0_slot[BANK_W-1:0]);
      /* verilator lint_on CMPCONST */
      wire [ROW_W-1:0] rd0_row = (rd0_slot[SLOT_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, rd0_next_row}) &
          ring_mask[SLOT_W-1:BANK_W];
      wire rd1_hit = rd1_accept && (rd1_slot[BANK_W-1:0] == BANK);
      wire [ROW_W-1:0] rd_row = rd1_hit ? rd1_slot[SLOT_W-1:BANK_W] : rd0_row;
      wire rd_en = rd1_hit || (rd0_accept && ({1'b0, rd0_offset} < WQE_LIMIT));

      mr_ram_1r1w #(
          .WIDTH (MR_BLOCK_W),
          .DEPTH (ROWS),
          .ADDR_W(ROW_W),
          .IN_REG(1)
      ) u_bank (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_row),
          .wr_data(img_wr_data[wr_lane*MR_BLOCK_W+:MR_BLOCK_W]),
          .rd_en(rd_en),
          .rd_addr(rd_row),
          .rd_data(bank_rd_data[b])
      );
    end
  endgenerate

  // Rotate banks so that block k of the WQE lands in field k
  integer k;
  reg [1023:0] rd0_rotated;
  reg [BANK_W-1:0] rd0_bank;

  always @(*) begin
    for (k = 0; k < WQE_BLOCKS; k = k + 1) begin
      rd0_bank = rd0_bank2_reg + k[BANK_W-1:0];
      rd0_rotated[k*MR_BLOCK_W+:MR_BLOCK_W] = bank_rd_data[rd0_bank];
    end
  end

  always @(posedge clk) begin
    if (rd0_accept) rd0_bank_reg <= rd0_slot[BANK_W-1:0];
    if (rd1_accept) rd1_bank_reg <= rd1_slot[BANK_W-1:0];
    rd0_bank2_reg <= rd0_bank_reg;
    rd1_bank2_reg <= rd1_bank_reg;
    if (rd0_stage2_reg) rd0_data_reg <= rd0_rotated;
    if (rd1_stage2_reg) rd1_data_reg <= bank_rd_data[rd1_bank2_reg];
  end

  always @(posedge clk) begin
    if (rst) begin
      rd0_stage1_reg <= 1'b0;
      rd1_stage1_reg <= 1'b0;
      rd0_stage2_reg <= 1'b0;
      rd1_stage2_reg <= 1'b0;
      rd0_valid_reg  <= 1'b0;
      rd1_valid_reg  <= 1'b0;
    end else begin
      rd0_stage1_reg <= rd0_accept;
      rd1_stage1_reg <= rd1_accept;
      rd0_stage2_reg <= rd0_stage1_reg;
      rd1_stage2_reg <= rd1_stage1_reg;
      rd0_valid_reg  <= rd0_stage2_reg;
      rd1_valid_reg  <= rd1_stage2_reg;
    end
  end

  assign rd0_rvalid = rd0_valid_reg;
  assign rd0_rdata  = rd0_data_reg;
  assign rd1_rvalid = rd1_valid_reg;
  assign rd1_rdata  = rd1_data_reg;

endmodule
