// RX record walk
module mr_rx_walk #(
    parameter integer DATA_W = 512
) (
    input wire clk,
    input wire rst,

    // Body beats of one frame
    input wire              s_valid,
    input wire              s_first,
    input wire              s_last,
    input wire [DATA_W-1:0] s_data,
    input wire [       6:0] s_last_bytes,
    input wire [       3:0] frame_type,

    // Walk result
    output wire [8:0] rec_count,
    output wire       rec_bad
);
  `include "mr_defs.vh"

  localparam integer GRANULES = DATA_W / 128;
  localparam integer POS_W = 9;
  localparam integer CNT_W = 9;
  localparam [POS_W-1:0] TWO = 2;
  localparam [POS_W-1:0] GRANULES_B = GRANULES[POS_W-1:0];
  localparam [11:0] ATOMIC_LENGTH_M1 = 12'd7;

  // Size every granule as if it held a record header
  reg     [GRANULES*POS_W-1:0] next_pos;
  reg     [      GRANULES-1:0] op_bad;
  reg     [      GRANULES-1:0] present;
  reg     [         POS_W-1:0] size;
  reg     [               3:0] opcode;
  reg     [               7:0] pad_units;
  reg                          atomic_bad;
  integer                      g;

  always @* begin
    size = {POS_W{1'b0}};
    opcode = 4'd0;
    pad_units = 8'd0;
    atomic_bad = 1'b0;
    for (g = 0; g < GRANULES; g = g + 1) begin
      opcode = s_data[128*g+4+:4];
      pad_units = {s_data[128*g+:4], s_data[128*g+12+:4]};
      atomic_bad = ({s_data[128*g+:4], s_data[128*g+8+:8]} != ATOMIC_LENGTH_M1);
      op_bad[g] = 1'b1;
      size = {{(POS_W - 1) {1'b0}}, 1'b1};
      if (frame_type == MR_FT_REQ) begin
        case (opcode)
          MR_OP_PUT: begin
            op_bad[g] = 1'b0;
            size = {1'b0, pad_units} + TWO;
          end
          MR_OP_GET: op_bad[g] = 1'b0;
          MR_OP_FADD, MR_OP_CAS: begin
            op_bad[g] = atomic_bad;
            size = TWO;
          end
          default:   op_bad[g] = 1'b1;
        endcase
      end else if (frame_type == MR_FT_RESP) begin
        case (opcode)
          MR_OP_GET: begin
            op_bad[g] = 1'b0;
            size = {1'b0, pad_units} + TWO;
          end
          MR_OP_FADD, MR_OP_CAS: begin
            op_bad[g] = atomic_bad;
            size = TWO;
          end
          default: op_bad[g] = 1'b1;
        endcase
      end
      next_pos[g*POS_W+:POS_W] = size + g[POS_W-1:0];
      present[g] = !s_last || ({g[2:0], 4'd0} < s_last_bytes);
    end
  end

  reg                      w_valid_reg;
  reg                      w_first_reg;
  reg                      w_last_reg;
  reg                      w_partial_reg;
  reg [               2:0] w_granules_reg;
  reg [GRANULES*POS_W-1:0] w_next_pos_reg;
  reg [      GRANULES-1:0] w_op_bad_reg;
  reg [      GRANULES-1:0] w_present_reg;

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= s_valid;
    end
    w_first_reg    <= s_first;
    w_last_reg     <= s_last;
    w_partial_reg  <= s_last && (s_last_bytes[3:0] != 4'd0);
    w_granules_reg <= s_last ? s_last_bytes[6:4] : GRANULES[2:0];
    w_next_pos_reg <= next_pos;
    w_op_bad_reg   <= op_bad;
    w_present_reg  <= present;
  end

  // Follow the header chain through the beat
  reg     [POS_W-1:0] walk_pos_reg;
  reg     [CNT_W-1:0] walk_count_reg;
  reg                 walk_bad_reg;

  reg     [POS_W-1:0] pos;
  reg     [CNT_W-1:0] found;
  reg                 bad;
  reg     [      1:0] slot;
  integer             k;

  always @* begin
    pos   = w_first_reg ? {POS_W{1'b0}} : walk_pos_reg;
    found = w_first_reg ? {CNT_W{1'b0}} : walk_count_reg;
    bad   = w_first_reg ? 1'b0 : walk_bad_reg;
    slot  = 2'd0;
    for (k = 0; k < GRANULES; k = k + 1) begin
      slot = pos[1:0];
      if ((pos < GRANULES_B) && w_present_reg[slot]) begin
        found = found + 1'b1;
        bad   = bad | w_op_bad_reg[slot];
        pos   = w_next_pos_reg[slot*POS_W+:POS_W];
      end
    end
    if (w_last_reg && (w_partial_reg || pos != {{(POS_W - 3) {1'b0}}, w_granules_reg})) begin
      bad = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_pos_reg   <= {POS_W{1'b0}};
      walk_count_reg <= {CNT_W{1'b0}};
      walk_bad_reg   <= 1'b0;
    end else if (w_valid_reg) begin
      walk_pos_reg   <= pos - GRANULES_B;
      walk_count_reg <= found;
      walk_bad_reg   <= bad;
    end
  end

  assign rec_count = walk_count_reg;
  assign rec_bad   = walk_bad_reg;

endmodule
