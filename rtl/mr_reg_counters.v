// Counter block
module mr_reg_counters (
    input wire clk,
    input wire rst,

    // Events, one bit per 32-bit counter
    // Bits of the byte counter indexes are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [64-1:0] cnt_inc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Memory errors of the cycle, 0 to 2, in place of the MEM_ERRORS bit
    input wire [1:0] cnt_mem_errors,

    // Bytes of each byte counter, low index first
    input wire [6*13-1:0] cnt_bytes,

    // Clear by a register write
    input wire       clear_valid,
    input wire [5:0] clear_index,

    // Register read, sampled in the read channel's first stage
    input  wire        rd_valid,
    input  wire [ 5:0] rd_index,
    output reg  [31:0] rd_data
);
  `include "mr_defs.vh"

  localparam integer NUM_EVENT = MR_CNT_TX_REQ_BYTES;
  localparam integer NUM_BYTE = 6;
  localparam [5:0] FIRST_BYTE = MR_CNT_TX_REQ_BYTES[5:0];
  localparam [5:0] LAST_BYTE = MR_CNT_RX_ACK_BYTES[5:0] + 6'd1;

  integer i;

  // Event counters, a clear wins over an increment. MEM_ERRORS can add two,
  // so it saturates from one below all ones.
  reg [31:0] counter_reg[0:NUM_EVENT-1];
  wire mem_errors_near_full = &counter_reg[MR_CNT_MEM_ERRORS][31:1];
  wire [31:0] mem_errors_sum = counter_reg[MR_CNT_MEM_ERRORS] + {30'd0, cnt_mem_errors};

  always @(posedge clk) begin
    for (i = 0; i < NUM_EVENT; i = i + 1) begin
      if (rst) begin
        counter_reg[i] <= 32'd0;
      end else if (clear_valid && (clear_index == i[5:0])) begin
        counter_reg[i] <= 32'd0;
      end else if (i == MR_CNT_MEM_ERRORS) begin
        if (cnt_mem_errors != 2'd0) begin
          counter_reg[i] <= mem_errors_near_full ? 32'hFFFF_FFFF : mem_errors_sum;
        end
      end else if (cnt_inc[i] && (counter_reg[i] != 32'hFFFF_FFFF)) begin
        counter_reg[i] <= counter_reg[i] + 32'd1;
      end
    end
  end

  // Byte counters. The carry out of the low word reaches the high word a
  // cycle later, so a read of the low word captures the high word with that
  // carry added, and the two words always belong together.
  reg [31:0] bytes_low_reg[0:NUM_BYTE-1];
  reg bytes_carry_reg[0:NUM_BYTE-1];
  reg [31:0] bytes_high_reg[0:NUM_BYTE-1];
  reg [31:0] captured_high_reg[0:NUM_BYTE-1];

  wire [3:0] clear_offset = clear_index[3:0] - FIRST_BYTE[3:0];
  wire clear_bytes = clear_valid && (clear_index >= FIRST_BYTE) && (clear_index <= LAST_BYTE);
  wire [5:0] rd_offset = rd_index - FIRST_BYTE;
  wire rd_bytes = (rd_index >= FIRST_BYTE) && (rd_index <= LAST_BYTE);

  genvar k;
  generate
    for (k = 0; k < NUM_BYTE; k = k + 1) begin : g_bytes
      wire [32:0] low_sum = {1'b0, bytes_low_reg[k]} + {20'd0, cnt_bytes[k*13+:13]};
      wire [31:0] high_next = bytes_high_reg[k] + {31'd0, bytes_carry_reg[k]};
      wire clear = clear_bytes && ((clear_offset == 2 * k) || (clear_offset == 2 * k + 1));
      wire capture = rd_valid && rd_bytes && (rd_offset == 2 * k);

      always @(posedge clk) begin
        if (rst || clear) begin
          bytes_low_reg[k] <= 32'd0;
          bytes_carry_reg[k] <= 1'b0;
          bytes_high_reg[k] <= 32'd0;
          captured_high_reg[k] <= 32'd0;
        end else begin
          bytes_low_reg[k]   <= low_sum[31:0];
          bytes_carry_reg[k] <= low_sum[32];
          bytes_high_reg[k]  <= high_next;
          if (capture) captured_high_reg[k] <= high_next;
        end
      end
    end
  endgenerate

  // Read select, indexes 62 and 63 read as zero
  always @(*) begin
    rd_data = 32'd0;
    if (rd_index < FIRST_BYTE) rd_data = counter_reg[rd_index];
    else if (rd_bytes && !rd_offset[0]) rd_data = bytes_low_reg[rd_offset[3:1]];
    else if (rd_bytes) rd_data = captured_high_reg[rd_offset[3:1]];
  end

endmodule
