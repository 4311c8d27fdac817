// RESP record parser of the landing unit
module mr_land_parse #(
    parameter integer DATA_W  = 512,
    parameter integer SLOT_W  = 10,
    parameter integer CHUNK_W = 2,
    parameter integer NIN_W   = 8
) (
    input wire clk,
    input wire rst,

    // Accepted RESP frames
    input  wire              s_resp_valid,
    output wire              s_resp_ready,
    input  wire [       6:0] s_resp_records,
    input  wire [      12:0] s_resp_bytes,
    input  wire              s_resp_body_valid,
    output wire              s_resp_body_ready,
    input  wire [DATA_W-1:0] s_resp_body_data,
    input  wire              s_resp_body_last,
    input  wire              frame_room,

    // WQE image read port 1
    output wire              m_img_valid,
    input  wire              m_img_ready,
    output wire [SLOT_W-1:0] m_img_slot,
    input  wire              img_rvalid,
    input  wire [     255:0] img_rdata,

    // Record commands
    output wire               m_cmd_valid,
    input  wire               m_cmd_ready,
    output wire               m_cmd_get,
    output wire               m_cmd_atomic,
    output wire               m_cmd_last,
    output wire [       12:0] m_cmd_len,
    output wire [CHUNK_W-1:0] m_cmd_chunk,
    output wire [  NIN_W-1:0] m_cmd_beats,
    output wire [        4:0] m_cmd_index,

    // Record data beats, repeated where two records share a beat
    output wire              m_data_valid,
    input  wire              m_data_ready,
    output wire [DATA_W-1:0] m_data_beat,

    // Local addresses of GET records
    output wire        m_laddr_valid,
    input  wire        m_laddr_ready,
    output wire [63:0] m_laddr,

    output wire       parse_idle,
    output wire [1:0] img_inflight
);
  `include "mr_defs.vh"

  localparam integer CPOS_W = MR_FRAME_BYTES_W - 4;
  localparam integer BEAT_IDX_W = CPOS_W - CHUNK_W;

  // Parser states
  localparam [1:0] P_IDLE = 2'd0;
  localparam [1:0] P_HDR = 2'd1;
  localparam [1:0] P_DATA = 2'd2;
  localparam [1:0] P_DRAIN = 2'd3;

  // Command word fields
  localparam integer C_GET = 0;
  localparam integer C_ATOMIC = 1;
  localparam integer C_LAST = 2;
  localparam integer C_LEN = 3;
  localparam integer C_CHUNK = C_LEN + MR_LEN_W;
  localparam integer C_NIN = C_CHUNK + CHUNK_W;
  localparam integer C_ASEQ = C_NIN + NIN_W;
  localparam integer CMD_W = C_ASEQ + 5;

  // Record commands
  wire cmd_push;
  wire cmd_push_ready;
  wire [CMD_W-1:0] cmd_push_data;
  wire [CMD_W-1:0] cmd_data;
  wire [3:0] cmd_count;

  mr_fifo #(
      .WIDTH (CMD_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_cmd_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(cmd_push),
      .s_ready(cmd_push_ready),
      .s_data(cmd_push_data),
      .m_valid(m_cmd_valid),
      .m_ready(m_cmd_ready),
      .m_data(cmd_data),
      .count(cmd_count)
  );

  assign m_cmd_get = cmd_data[C_GET];
  assign m_cmd_atomic = cmd_data[C_ATOMIC];
  assign m_cmd_last = cmd_data[C_LAST];
  assign m_cmd_len = cmd_data[C_LEN+:MR_LEN_W];
  assign m_cmd_chunk = cmd_data[C_CHUNK+:CHUNK_W];
  assign m_cmd_beats = cmd_data[C_NIN+:NIN_W];
  assign m_cmd_index = cmd_data[C_ASEQ+:5];

  // Record data beats
  wire data_push;
  wire data_push_ready;
  wire [3:0] data_count;

  mr_fifo #(
      .WIDTH (DATA_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_data_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(data_push),
      .s_ready(data_push_ready),
      .s_data(s_resp_body_data),
      .m_valid(m_data_valid),
      .m_ready(m_data_ready),
      .m_data(m_data_beat),
      .count(data_count)
  );

  // Local addresses from the WQE image
  wire laddr_push_ready;
  wire [3:0] laddr_count;

  mr_fifo #(
      .WIDTH (64),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_laddr_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(img_rvalid),
      .s_ready(laddr_push_ready),
      .s_data(img_rdata[MR_WQE_LADDR_LSB+:64]),
      .m_valid(m_laddr_valid),
      .m_ready(m_laddr_ready),
      .m_data(m_laddr),
      .count(laddr_count)
  );

  // Parser
  reg [1:0] parse_state_reg;
  reg [6:0] rec_left_reg;
  reg [CPOS_W-1:0] chunk_pos_reg;
  reg [BEAT_IDX_W-1:0] beat_idx_reg;
  reg [BEAT_IDX_W-1:0] data_last_beat_reg;
  reg data_keep_reg;
  reg data_end_stays_reg;
  reg [1:0] img_inflight_reg;

  // Decode the header at the chunk pointer
  wire [127:0] hdr_chunk = s_resp_body_data[chunk_pos_reg[CHUNK_W-1:0]*128+:128];
  wire [3:0] hdr_opcode = hdr_chunk[7:4];
  wire [MR_LEN_W-1:0] hdr_len = {1'b0, hdr_chunk[3:0], hdr_chunk[15:8]} + 1'b1;
  wire [15:0] hdr_slot = {hdr_chunk[39:32], hdr_chunk[47:40]};
  wire [15:0] hdr_aseq = {hdr_chunk[55:48], hdr_chunk[63:56]};
  wire hdr_is_get = (hdr_opcode == MR_OP_GET);
  wire hdr_is_atomic = (hdr_opcode == MR_OP_FADD) || (hdr_opcode == MR_OP_CAS);
  wire [CPOS_W-1:0] hdr_data_chunks = hdr_is_atomic ? {{(CPOS_W - 1) {1'b0}}, 1'b1} :
      hdr_len[MR_LEN_W-1:4] + {{(CPOS_W - 1) {1'b0}}, (hdr_len[3:0] != 4'd0)};
  wire [CPOS_W-1:0] hdr_first_chunk = chunk_pos_reg + 1'b1;
  wire [CPOS_W-1:0] hdr_last_chunk = chunk_pos_reg + hdr_data_chunks;
  wire [CPOS_W-1:0] hdr_next_chunk = hdr_last_chunk + 1'b1;
  wire [BEAT_IDX_W-1:0] hdr_first_beat = hdr_first_chunk[CPOS_W-1:CHUNK_W];
  wire [BEAT_IDX_W-1:0] hdr_last_beat = hdr_last_chunk[CPOS_W-1:CHUNK_W];
  wire hdr_keeps_data = hdr_is_get || hdr_is_atomic;
  wire hdr_data_here = (hdr_first_beat == beat_idx_reg);
  wire hdr_ends_here = (hdr_last_beat == beat_idx_reg);
  wire hdr_more = (rec_left_reg != 7'd1);
  wire hdr_next_in_last = (hdr_next_chunk[CPOS_W-1:CHUNK_W] == hdr_last_beat) && hdr_more;

  // Room for the record in every queue it feeds
  wire img_room = ({2'b00, img_inflight_reg} + laddr_count) < 4'd7;
  wire hdr_room = cmd_push_ready && (!hdr_keeps_data || !hdr_data_here || data_push_ready) &&
      (!hdr_is_get || img_room);
  wire                  hdr_go_pre = (parse_state_reg == P_HDR) && (rec_left_reg != 7'd0) &&
      s_resp_body_valid && hdr_room;
  assign m_img_valid = hdr_go_pre && hdr_is_get;
  assign m_img_slot  = hdr_slot[SLOT_W-1:0];
  wire hdr_go = hdr_go_pre && (!hdr_is_get || m_img_ready);

  wire                  data_go = (parse_state_reg == P_DATA) && s_resp_body_valid &&
      (!data_keep_reg || data_push_ready);
  wire data_at_end = (beat_idx_reg == data_last_beat_reg);
  wire drain_go = ((parse_state_reg == P_DRAIN) ||
                   ((parse_state_reg == P_HDR) && (rec_left_reg == 7'd0))) && s_resp_body_valid;

  // Pop the input beat unless the next header sits in it
  wire body_pop = (hdr_go && !(hdr_ends_here && hdr_next_in_last)) ||
      (data_go && !(data_at_end && data_end_stays_reg)) || drain_go;
  assign s_resp_body_ready = body_pop;

  // Frame acceptance
  assign s_resp_ready = (parse_state_reg == P_IDLE) && frame_room &&
      ((s_resp_records != 7'd0) || cmd_push_ready);
  wire frame_take = s_resp_valid && s_resp_ready;

  // Commands and data pushes
  wire empty_frame_cmd = frame_take && (s_resp_records == 7'd0);
  assign cmd_push = hdr_go || empty_frame_cmd;
  assign cmd_push_data[C_GET] = !empty_frame_cmd && hdr_is_get;
  assign cmd_push_data[C_ATOMIC] = !empty_frame_cmd && hdr_is_atomic;
  assign cmd_push_data[C_LAST] = empty_frame_cmd || !hdr_more;
  assign cmd_push_data[C_LEN+:MR_LEN_W] = hdr_len;
  assign cmd_push_data[C_CHUNK+:CHUNK_W] = hdr_first_chunk[CHUNK_W-1:0];
  assign cmd_push_data[C_NIN+:NIN_W] = {1'b0, hdr_last_beat - hdr_first_beat} + 1'b1;
  assign cmd_push_data[C_ASEQ+:5] = hdr_aseq[4:0];
  assign data_push = (hdr_go && hdr_keeps_data && hdr_data_here) || (data_go && data_keep_reg);

  // Parser state
  always @(posedge clk) begin
    if (rst) begin
      parse_state_reg <= P_IDLE;
    end else begin
      case (parse_state_reg)
        P_IDLE: begin
          if (frame_take) begin
            if (s_resp_bytes == {MR_FRAME_BYTES_W{1'b0}}) parse_state_reg <= P_IDLE;
            else if (s_resp_records == 7'd0) parse_state_reg <= P_DRAIN;
            else parse_state_reg <= P_HDR;
          end
        end
        P_HDR: begin
          if (drain_go && s_resp_body_last) parse_state_reg <= P_IDLE;
          else if (drain_go) parse_state_reg <= P_DRAIN;
          else if (hdr_go) begin
            if (!hdr_ends_here) parse_state_reg <= P_DATA;
            else if (!hdr_more && s_resp_body_last && body_pop) parse_state_reg <= P_IDLE;
            else if (!hdr_more) parse_state_reg <= P_DRAIN;
          end
        end
        P_DATA: begin
          if (data_go && data_at_end) begin
            if (rec_left_reg != 7'd0) parse_state_reg <= P_HDR;
            else if (s_resp_body_last) parse_state_reg <= P_IDLE;
            else parse_state_reg <= P_DRAIN;
          end
        end
        default: begin
          if (drain_go && s_resp_body_last) parse_state_reg <= P_IDLE;
        end
      endcase
    end
  end

  // Record and beat positions
  always @(posedge clk) begin
    if (rst) begin
      rec_left_reg <= 7'd0;
      chunk_pos_reg <= {CPOS_W{1'b0}};
      beat_idx_reg <= {BEAT_IDX_W{1'b0}};
      data_last_beat_reg <= {BEAT_IDX_W{1'b0}};
      data_keep_reg <= 1'b0;
      data_end_stays_reg <= 1'b0;
    end else if (frame_take) begin
      rec_left_reg  <= s_resp_records;
      chunk_pos_reg <= {CPOS_W{1'b0}};
      beat_idx_reg  <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (hdr_go) begin
        rec_left_reg <= rec_left_reg - 1'b1;
        chunk_pos_reg <= hdr_next_chunk;
        data_last_beat_reg <= hdr_last_beat;
        data_keep_reg <= hdr_keeps_data;
        data_end_stays_reg <= hdr_next_in_last;
      end
      if (body_pop) beat_idx_reg <= beat_idx_reg + 1'b1;
    end
  end

  // Image reads in flight
  wire img_fire = m_img_valid && m_img_ready;
  always @(posedge clk) begin
    if (rst) img_inflight_reg <= 2'd0;
    else img_inflight_reg <= img_inflight_reg + {1'b0, img_fire} - {1'b0, img_rvalid};
  end

  assign img_inflight = img_inflight_reg;
  assign parse_idle   = (parse_state_reg == P_IDLE);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{1'b0, cmd_count, data_count, laddr_count, laddr_push_ready,
      hdr_slot[15:SLOT_W], hdr_aseq[15:5], img_rdata, hdr_chunk[127:64], hdr_chunk[31:16]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
