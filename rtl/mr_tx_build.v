// Record header and inline data writer of the packer
module mr_tx_build #(
    parameter integer DATA_W  = 512,
    parameter integer SLOT_W  = 10,
    parameter integer UNIT_W  = 10,
    parameter integer ROW_W   = 8,
    parameter integer FRAME_W = 5,
    parameter integer REC_W   = 59,
    parameter integer REQ_W   = 97
) (
    input wire clk,
    input wire rst,

    input  wire             s_rec_valid,
    output wire             s_rec_ready,
    input  wire [REC_W-1:0] s_rec_data,

    output wire              m_img_valid,
    input  wire              m_img_ready,
    output wire [SLOT_W-1:0] m_img_slot,
    input  wire              img_rvalid,
    input  wire [    1023:0] img_rdata,

    // Payload buffer write port, one row per bank
    input  wire [            1:0] bank_busy,
    output wire [            1:0] wr_en,
    output wire [2*(ROW_W-1)-1:0] wr_row,
    output wire [   2*DATA_W-1:0] wr_data,
    output wire [ 2*DATA_W/8-1:0] wr_be,
    output wire                   wr_spare,

    // Payload read requests
    output wire             m_req_valid,
    input  wire             m_req_ready,
    output wire [REQ_W-1:0] m_req_data,

    output wire busy
);
  `include "mr_defs.vh"

  localparam integer BEAT_BYTES = DATA_W / 8;
  localparam integer UPR_LG = $clog2(BEAT_BYTES / 16);
  localparam integer REC_BYTES = 112;
  localparam integer WIN_BYTES = 3 * BEAT_BYTES;
  localparam integer META_W = REC_W;
  localparam integer IMG_W = META_W + 1024;
  localparam integer IMG_ADDR_W = 2;

  function automatic [63:0] swap64(input [63:0] v);
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) swap64[8*k+:8] = v[8*(7-k)+:8];
    end
  endfunction

  // Image reads in record order, markers ride the same two-cycle pipe
  wire r_marker = s_rec_data[REC_W-1];
  wire [SLOT_W-1:0] r_slot = s_rec_data[REC_W-1-1-FRAME_W-:SLOT_W];
  wire [IMG_ADDR_W:0] img_count;
  reg pipe1_valid;
  reg pipe2_valid;
  reg pipe2_marker;
  reg [META_W-1:0] pipe1_meta;
  reg [META_W-1:0] pipe2_meta;

  wire [2:0] inflight = {2'd0, pipe1_valid} + {2'd0, pipe2_valid};
  wire space_ok = ({1'b0, img_count} + {{(IMG_ADDR_W - 1) {1'b0}}, inflight}) < (1 << IMG_ADDR_W);

  assign m_img_valid = s_rec_valid && !r_marker && space_ok;
  assign m_img_slot  = r_slot;
  assign s_rec_ready = space_ok && (r_marker || m_img_ready);
  wire rec_accept = s_rec_valid && s_rec_ready;

  always @(posedge clk) begin
    if (rst) begin
      pipe1_valid <= 1'b0;
      pipe2_valid <= 1'b0;
    end else begin
      pipe1_valid <= rec_accept;
      pipe2_valid <= pipe1_valid;
    end
    pipe1_meta   <= s_rec_data;
    pipe2_meta   <= pipe1_meta;
    pipe2_marker <= pipe1_meta[META_W-1];
  end

  wire img_valid;
  wire img_direct;
  wire [IMG_W-1:0] img_in = {pipe2_meta, pipe2_marker ? 1024'd0 : img_rdata};
  wire [IMG_W-1:0] img_fifo_word;
  wire [IMG_W-1:0] img_word = img_valid ? img_fifo_word : img_in;
  wire img_pop;
  wire img_s_ready;
  wire img_lo_valid;
  wire img_lo_s_ready;
  wire [IMG_ADDR_W:0] img_lo_count;

  // Queue the image in two halves that move together. Each half stays
  // under the flop limit, so the queue is built from flip-flops instead of
  // register-file macros that would be used four rows deep.
  mr_fifo #(
      .WIDTH (IMG_W - 512),
      .DEPTH (1 << IMG_ADDR_W),
      .ADDR_W(IMG_ADDR_W)
  ) u_img_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(pipe2_valid && !img_direct),
      .s_ready(img_s_ready),
      .s_data(img_in[IMG_W-1:512]),
      .m_valid(img_valid),
      .m_ready(img_pop),
      .m_data(img_fifo_word[IMG_W-1:512]),
      .count(img_count)
  );

  mr_fifo #(
      .WIDTH (512),
      .DEPTH (1 << IMG_ADDR_W),
      .ADDR_W(IMG_ADDR_W)
  ) u_img_lo_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(pipe2_valid && !img_direct),
      .s_ready(img_lo_s_ready),
      .s_data(img_in[511:0]),
      .m_valid(img_lo_valid),
      .m_ready(img_pop),
      .m_data(img_fifo_word[511:0]),
      .count(img_lo_count)
  );

  // Unpack the record and its image
  wire [META_W-1:0] q_meta = img_word[IMG_W-1-:META_W];
  wire [1023:0] q_img = img_word[1023:0];
  wire q_marker = q_meta[REC_W-1];
  wire [FRAME_W-1:0] q_frame = q_meta[REC_W-2-:FRAME_W];
  wire [SLOT_W-1:0] q_slot = q_meta[REC_W-2-FRAME_W-:SLOT_W];
  wire [3:0] q_opcode = q_meta[UNIT_W+29+:4];
  wire [12:0] q_length = q_meta[UNIT_W+16+:13];
  wire [15:0] q_aseq = q_meta[UNIT_W+:16];
  wire [UNIT_W-1:0] q_unit = q_meta[UNIT_W-1:0];

  wire [15:0] q_rkey = q_img[MR_WQE_RKEY_LSB+:16];
  wire [63:0] q_raddr = q_img[MR_WQE_RADDR_LSB+:64];
  wire [63:0] q_laddr = q_img[MR_WQE_LADDR_LSB+:64];
  wire [63:0] q_opa = q_img[MR_WQE_OPA_LSB+:64];
  wire [63:0] q_opb = q_img[MR_WQE_OPB_LSB+:64];
  wire q_inline = q_img[MR_WQE_FLAGS_LSB+MR_FLAG_INLINE];
  wire q_put = (q_opcode == MR_OP_PUT);
  wire q_atomic = (q_opcode == MR_OP_FADD) || (q_opcode == MR_OP_CAS);
  wire q_slot_field = !q_put;
  wire [11:0] q_len_m1 = q_length[11:0] - 12'd1;
  wire [12:0] q_len_up = q_length + 13'd15;
  wire [8:0] q_pad_units = q_len_up[12:4];
  wire [REQ_W-1:0] q_req_word = {
    q_marker, q_frame, q_laddr, q_length, q_unit + 1'b1, 4'd0 - q_length[3:0]
  };

  // Assemble the record header, big-endian, byte 0 in bits 7:0
  wire [15:0] q_slot16 = q_slot_field ? {{(16 - SLOT_W) {1'b0}}, q_slot} : 16'd0;
  wire [15:0] q_aseq16 = q_atomic ? q_aseq : 16'd0;
  wire [127:0] q_hdr = {
    swap64(q_raddr),
    q_aseq16[7:0],
    q_aseq16[15:8],
    q_slot16[7:0],
    q_slot16[15:8],
    q_rkey[7:0],
    q_rkey[15:8],
    q_len_m1[7:0],
    q_opcode,
    q_len_m1[11:8]
  };

  // Record data carried in the frame body
  reg [REC_BYTES*8-1:0] q_bytes;
  reg [REC_BYTES-1:0] q_be;
  reg [8:0] q_units;
  integer b;
  always @* begin
    q_bytes = {(REC_BYTES * 8) {1'b0}};
    q_bytes[127:0] = q_hdr;
    q_units = 9'd1;
    if (q_put && q_inline) begin
      for (b = 0; b < REC_BYTES - 16; b = b + 1) begin
        if (b < q_length) q_bytes[128+8*b+:8] = q_img[256+8*b+:8];
      end
      q_units = 9'd1 + q_pad_units;
    end else if (q_atomic) begin
      q_bytes[128+:64] = swap64(q_opa);
      q_bytes[192+:64] = (q_opcode == MR_OP_CAS) ? swap64(q_opb) : 64'd0;
      q_units = 9'd2;
    end
    for (b = 0; b < REC_BYTES; b = b + 1) q_be[b] = (b < {q_units, 4'd0});
  end

  // Writer stage
  reg w_valid_reg;
  reg w_marker_reg;
  reg [REC_BYTES*8-1:0] w_bytes_reg;
  reg [REC_BYTES-1:0] w_be_reg;
  reg [ROW_W-1:0] w_row_reg;
  reg [UPR_LG-1:0] w_col_reg;
  reg w_owed_reg;
  reg [REQ_W-1:0] w_req_reg;
  reg [2:0] w_done_reg;
  reg w_spare_reg;

  wire [WIN_BYTES*8-1:0] win_data = {{(WIN_BYTES * 8 - REC_BYTES * 8) {1'b0}}, w_bytes_reg} <<
                                    ({w_col_reg, 7'd0});
  wire [WIN_BYTES-1:0] win_be = {{(WIN_BYTES - REC_BYTES) {1'b0}}, w_be_reg} << ({w_col_reg, 4'd0});

  wire [2:0] row_need;
  assign row_need[0] = |win_be[0+:BEAT_BYTES];
  assign row_need[1] = |win_be[BEAT_BYTES+:BEAT_BYTES];
  assign row_need[2] = |win_be[2*BEAT_BYTES+:BEAT_BYTES];

  wire [ROW_W-1:0] row0 = w_row_reg;
  wire [ROW_W-1:0] row1 = w_row_reg + 1'b1;
  wire [ROW_W-1:0] row2 = w_row_reg + {{(ROW_W - 2) {1'b0}}, 2'd2};
  wire bank0 = row0[0];
  wire bank1 = row1[0];

  wire go0 = w_valid_reg && !w_marker_reg && row_need[0] && !w_done_reg[0] && !bank_busy[bank0];
  wire go1 = w_valid_reg && !w_marker_reg && row_need[1] && !w_done_reg[1] && !bank_busy[bank1];
  wire go2 = w_valid_reg && !w_marker_reg && row_need[2] && !w_done_reg[2] && w_done_reg[0] &&
             !bank_busy[bank0];
  wire [2:0] done_now = w_done_reg | {go2, go1, go0} | ~row_need;
  wire w_written = w_valid_reg && (w_marker_reg || (&done_now));
  wire w_complete = w_written && (!w_owed_reg || m_req_ready);

  // Send the read request of the next record as it loads, while the writer
  // owes none. Its header writes do not touch the payload bytes, and the
  // marker still loads only after every header of the frame is written.
  wire q_present = img_valid || pipe2_valid;
  wire q_req_need = q_marker || (q_put && !q_inline);
  wire w_free = !w_valid_reg || (w_written && !w_owed_reg);
  wire q_req_valid = q_present && q_req_need && w_free;

  // Load the writer straight from the image return when nothing waits
  assign img_pop = img_valid && (!w_valid_reg || w_complete);
  assign img_direct = !img_valid && pipe2_valid && (!w_valid_reg || w_complete);

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      w_done_reg  <= 3'd0;
      w_owed_reg  <= 1'b0;
    end else if (img_pop || img_direct) begin
      w_valid_reg <= 1'b1;
      w_done_reg  <= 3'd0;
      w_owed_reg  <= q_req_need && !(q_req_valid && m_req_ready);
    end else if (w_complete) begin
      w_valid_reg <= 1'b0;
      w_done_reg  <= 3'd0;
      w_owed_reg  <= 1'b0;
    end else begin
      w_done_reg <= w_done_reg | {go2, go1, go0};
      if (m_req_ready) w_owed_reg <= 1'b0;
    end
    if (img_pop || img_direct) begin
      w_marker_reg <= q_marker;
      w_spare_reg <= q_frame[FRAME_W-1];
      w_bytes_reg <= q_bytes;
      w_be_reg <= q_be;
      w_row_reg <= q_unit[UNIT_W-1-:ROW_W];
      w_col_reg <= q_unit[UPR_LG-1:0];
      w_req_reg <= q_req_word;
    end
  end

  // Bank write ports
  wire [DATA_W-1:0] d0 = win_data[0+:DATA_W];
  wire [DATA_W-1:0] d1 = win_data[DATA_W+:DATA_W];
  wire [DATA_W-1:0] d2 = win_data[2*DATA_W+:DATA_W];
  wire [BEAT_BYTES-1:0] e0 = win_be[0+:BEAT_BYTES];
  wire [BEAT_BYTES-1:0] e1 = win_be[BEAT_BYTES+:BEAT_BYTES];
  wire [BEAT_BYTES-1:0] e2 = win_be[2*BEAT_BYTES+:BEAT_BYTES];

  wire use0_a = go0 || go2;
  wire [ROW_W-1:0] row_a = go2 ? row2 : row0;
  wire [DATA_W-1:0] data_a = go2 ? d2 : d0;
  wire [BEAT_BYTES-1:0] be_a = go2 ? e2 : e0;

  // Path a uses the bank of row0, path b the other bank
  assign wr_en[0] = bank0 ? go1 : use0_a;
  assign wr_en[1] = bank0 ? use0_a : go1;
  assign wr_row[0+:ROW_W-1] = bank0 ? row1[ROW_W-1:1] : row_a[ROW_W-1:1];
  assign wr_row[ROW_W-1+:ROW_W-1] = bank0 ? row_a[ROW_W-1:1] : row1[ROW_W-1:1];
  assign wr_data[0+:DATA_W] = bank0 ? d1 : data_a;
  assign wr_data[DATA_W+:DATA_W] = bank0 ? data_a : d1;
  assign wr_be[0+:BEAT_BYTES] = bank0 ? e1 : be_a;
  assign wr_be[BEAT_BYTES+:BEAT_BYTES] = bank0 ? be_a : e1;
  assign wr_spare = w_spare_reg;

  // A request refused at the load is held by the writer until taken
  assign m_req_valid = (w_valid_reg && w_owed_reg) || q_req_valid;
  assign m_req_data = (w_valid_reg && w_owed_reg) ? w_req_reg : q_req_word;

  assign busy = s_rec_valid || pipe1_valid || pipe2_valid || img_valid || w_valid_reg;

  // Status kept for the bound checks
  wire unused_ok = &{1'b0, img_rvalid, img_s_ready, img_lo_s_ready, img_lo_valid, img_lo_count,
      q_len_up[3:0], row_a[0]};

endmodule
