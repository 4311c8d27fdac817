// Retransmit formation of the packer
module mr_tx_retx #(
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10,
    parameter integer UNIT_W = 10,
    parameter integer FID_W  = 6,
    parameter integer REC_W  = 64
) (
    input wire clk,
    input wire rst,

    // Frames to send again
    input  wire              s_retx_valid,
    output wire              s_retx_ready,
    input  wire [PEER_W-1:0] s_retx_peer,
    input  wire [      23:0] s_retx_psn,
    input  wire [SLOT_W-1:0] s_retx_head_slot,
    input  wire [       6:0] s_retx_count,

    // Spare frame in the payload buffer
    input  wire              spare_free,
    output wire              start_valid,
    output wire [PEER_W-1:0] start_peer,
    output wire [      23:0] start_psn,
    output wire [       6:0] start_records,
    output wire              push_valid,
    output wire [       8:0] push_units,

    // Walk of the frame's slots
    output wire              m_rwalk_valid,
    input  wire              m_rwalk_ready,
    output wire [SLOT_W-1:0] m_rwalk_slot,
    output wire [       6:0] m_rwalk_count,
    input  wire              s_rwalk_valid,
    output wire              s_rwalk_ready,
    input  wire [SLOT_W-1:0] s_rwalk_slot,
    input  wire              s_rwalk_last,
    input  wire [       3:0] s_rwalk_opcode,
    input  wire [      12:0] s_rwalk_length,
    input  wire [      15:0] s_rwalk_aseq,
    input  wire [       8:0] s_rwalk_req_units,

    // Records to the frame builder
    output wire             m_rec_valid,
    input  wire             m_rec_ready,
    output wire [REC_W-1:0] m_rec_data,

    output wire busy
);

  localparam [FID_W-1:0] SPARE_FRAME = {1'b1, {(FID_W - 1) {1'b0}}};

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_WALK = 2'd1;
  localparam [1:0] S_MARK = 2'd2;

  reg  [       1:0] state_reg;
  reg               walk_req_reg;
  reg  [SLOT_W-1:0] head_reg;
  reg  [       6:0] count_reg;
  reg  [       8:0] sofar_reg;
  reg               rec_valid_reg;
  reg  [ REC_W-1:0] rec_data_reg;

  wire              accept = s_retx_valid && s_retx_ready;
  wire              rec_free = !rec_valid_reg || m_rec_ready;
  wire              step = s_rwalk_valid && s_rwalk_ready;
  wire              mark = (state_reg == S_MARK) && rec_free;

  assign s_retx_ready  = (state_reg == S_IDLE) && spare_free;
  assign start_valid   = accept;
  assign start_peer    = s_retx_peer;
  assign start_psn     = s_retx_psn;
  assign start_records = s_retx_count;

  // Request the walk of the frame's slots
  assign m_rwalk_valid = walk_req_reg;
  assign m_rwalk_slot  = head_reg;
  assign m_rwalk_count = count_reg;
  assign s_rwalk_ready = (state_reg == S_WALK) && rec_free;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      walk_req_reg <= 1'b0;
      sofar_reg <= 9'd0;
    end else begin
      if (accept) walk_req_reg <= 1'b1;
      else if (m_rwalk_ready) walk_req_reg <= 1'b0;

      case (state_reg)
        S_IDLE: begin
          if (accept) begin
            state_reg <= S_WALK;
            sofar_reg <= 9'd0;
          end
        end
        S_WALK: begin
          if (step) begin
            sofar_reg <= sofar_reg + s_rwalk_req_units + 9'd1;
            if (s_rwalk_last) state_reg <= S_MARK;
          end
        end
        default: begin
          if (mark) state_reg <= S_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      head_reg  <= s_retx_head_slot;
      count_reg <= s_retx_count;
    end
  end

  // Lay the records out from the start of the spare region, then close the
  // frame with a marker
  wire [UNIT_W-1:0] unit = {{(UNIT_W - 9) {1'b0}}, sofar_reg};
  wire [REC_W-1:0] rec_word = {
    1'b0, SPARE_FRAME, s_rwalk_slot, s_rwalk_opcode, s_rwalk_length, s_rwalk_aseq, unit
  };
  wire [REC_W-1:0] mark_word = {1'b1, SPARE_FRAME, {SLOT_W{1'b0}}, 4'd0, 13'd0, 16'd0, unit};

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= 1'b0;
    end else if (step || mark) begin
      rec_valid_reg <= 1'b1;
    end else if (m_rec_ready) begin
      rec_valid_reg <= 1'b0;
    end
    if (step) rec_data_reg <= rec_word;
    else if (mark) rec_data_reg <= mark_word;
  end

  assign m_rec_valid = rec_valid_reg;
  assign m_rec_data = rec_data_reg;
  assign push_valid = mark;
  assign push_units = sofar_reg;
  assign busy = (state_reg != S_IDLE) || rec_valid_reg;

endmodule
