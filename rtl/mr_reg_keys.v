// Key table registers
module mr_reg_keys (
    input wire clk,
    input wire rst,

    // Register write, applied in this cycle
    input wire        wr_valid,
    input wire [ 3:0] wr_index,
    input wire [ 4:0] wr_word,
    input wire [31:0] wr_data,
    input wire [ 3:0] wr_strb,

    // Register read
    input  wire [ 3:0] rd_index,
    input  wire [ 4:0] rd_word,
    output reg  [31:0] rd_data,

    output wire [   16-1:0] key_valid,
    output wire [16*12-1:0] key_tag,
    output wire [ 16*5-1:0] key_rights,
    output wire [16*64-1:0] key_base,
    output wire [16*32-1:0] key_length
);
  `include "mr_defs.vh"

  integer i;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) begin
        merge[b*8+:8] = strb[b] ? data[b*8+:8] : old_value[b*8+:8];
      end
    end
  endfunction

  // Windows, each word written on its own
  reg [63:0] key_base_reg  [0:MR_NUM_KEYS-1];
  reg [31:0] key_length_reg[0:MR_NUM_KEYS-1];
  reg [11:0] key_tag_reg   [0:MR_NUM_KEYS-1];
  reg [ 4:0] key_rights_reg[0:MR_NUM_KEYS-1];
  reg        key_valid_reg [0:MR_NUM_KEYS-1];

  always @(posedge clk) begin
    for (i = 0; i < MR_NUM_KEYS; i = i + 1) begin
      if (rst) begin
        key_base_reg[i] <= 64'd0;
        key_length_reg[i] <= 32'd0;
        key_tag_reg[i] <= 12'd0;
        key_rights_reg[i] <= 5'd0;
        key_valid_reg[i] <= 1'b0;
      end else if (wr_valid && (wr_index == i[3:0])) begin
        case (wr_word)
          MR_KEY_BASE_LO_WORD:
          key_base_reg[i][31:0] <= merge(key_base_reg[i][31:0], wr_data, wr_strb);
          MR_KEY_BASE_HI_WORD:
          key_base_reg[i][63:32] <= merge(key_base_reg[i][63:32], wr_data, wr_strb);
          MR_KEY_LENGTH_WORD: key_length_reg[i] <= merge(key_length_reg[i], wr_data, wr_strb);
          MR_KEY_ACCESS_WORD: begin
            if (wr_strb[0]) key_tag_reg[i][7:0] <= wr_data[7:0];
            if (wr_strb[1]) key_tag_reg[i][11:8] <= wr_data[11:8];
            if (wr_strb[2]) key_rights_reg[i] <= wr_data[20:16];
            if (wr_strb[3]) key_valid_reg[i] <= wr_data[31];
          end
          default: ;
        endcase
      end
    end
  end

  // Read select
  always @(*) begin
    case (rd_word)
      MR_KEY_BASE_LO_WORD: rd_data = key_base_reg[rd_index][31:0];
      MR_KEY_BASE_HI_WORD: rd_data = key_base_reg[rd_index][63:32];
      MR_KEY_LENGTH_WORD: rd_data = key_length_reg[rd_index];
      MR_KEY_ACCESS_WORD:
      rd_data = {
        key_valid_reg[rd_index], 10'd0, key_rights_reg[rd_index], 4'd0, key_tag_reg[rd_index]
      };
      default: rd_data = 32'd0;
    endcase
  end

  genvar k;
  generate
    for (k = 0; k < MR_NUM_KEYS; k = k + 1) begin : g_key
      assign key_valid[k] = key_valid_reg[k];
      assign key_tag[k*12+:12] = key_tag_reg[k];
      assign key_rights[k*5+:5] = key_rights_reg[k];
      assign key_base[k*64+:64] = key_base_reg[k];
      assign key_length[k*32+:32] = key_length_reg[k];
    end
  endgenerate

endmodule
