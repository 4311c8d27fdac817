// Payload buffer, frame table and REQ frame stream
module mr_tx_out #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer UNIT_W = 10,
    parameter integer ROW_W = 8,
    parameter integer FRAME_W = 5,
    parameter integer SPARE_ROWS = 80
) (
    input wire clk,
    input wire rst,

    input wire [          1:0] epoch_cur,
    input wire [NUM_PEERS-1:0] peer_up,

    // Frame table events
    input  wire               alloc_valid,
    output wire               frames_room,
    input  wire               push_valid,
    input  wire [FRAME_W-1:0] push_frame,
    input  wire [       23:0] push_psn,
    input  wire [ PEER_W-1:0] push_peer,
    input  wire [        6:0] push_records,
    input  wire [        8:0] push_units,
    input  wire [  ROW_W-1:0] push_row,
    input  wire [        1:0] push_epoch,
    input  wire               issued_valid,
    input  wire [  FRAME_W:0] issued_frame,
    input  wire               inc_valid,
    input  wire [  FRAME_W:0] inc_frame,
    input  wire               dec_valid,
    input  wire [  FRAME_W:0] dec_frame,

    // Frame sent again, built in the spare region
    input  wire              spare_start_valid,
    input  wire [PEER_W-1:0] spare_start_peer,
    input  wire [      23:0] spare_start_psn,
    input  wire [       6:0] spare_start_records,
    input  wire              spare_push_valid,
    input  wire [       8:0] spare_push_units,
    output wire              spare_free,
    output wire              spare_fetched,

    // Buffer writes: fetch has the bank, build writes only to a free bank
    input wire [            1:0] fetch_wr_en,
    input wire [2*(ROW_W-1)-1:0] fetch_wr_row,
    input wire [   2*DATA_W-1:0] fetch_wr_data,
    input wire [ 2*DATA_W/8-1:0] fetch_wr_be,
    input wire                   fetch_wr_spare,
    input wire [            1:0] build_wr_en,
    input wire [2*(ROW_W-1)-1:0] build_wr_row,
    input wire [   2*DATA_W-1:0] build_wr_data,
    input wire [ 2*DATA_W/8-1:0] build_wr_be,
    input wire                   build_wr_spare,

    output wire              release_valid,
    output wire [  UNIT_W:0] release_units,
    output wire              done_valid,
    output wire [PEER_W-1:0] done_peer,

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
    output wire              m_frame_retx,

    output wire                 table_empty,
    output wire                 held_offer,
    output wire [NUM_PEERS-1:0] spare_busy
);

  localparam integer FRAMES = 1 << FRAME_W;
  localparam integer BANK_AW = ROW_W - 1;
  localparam integer INFO_W = 24 + 7 + 9 + ROW_W;
  localparam integer BODY_ADDR_W = 2;
  localparam integer PEND_W = 8;
  localparam integer SPARE_AW = $clog2(SPARE_ROWS / 2);

  localparam [1:0] S_WAIT = 2'd0;
  localparam [1:0] S_OFFER = 2'd1;
  localparam [1:0] S_BODY = 2'd2;

  // Frame table
  reg  [ FRAMES-1:0] pushed_reg;
  reg  [ FRAMES-1:0] issued_reg;
  reg  [ PEND_W-1:0] pending_reg[0:FRAMES-1];
  reg  [ PEER_W-1:0] peer_reg   [0:FRAMES-1];
  reg  [        1:0] epoch_reg  [0:FRAMES-1];
  reg  [  FRAME_W:0] count_reg;
  reg  [FRAME_W-1:0] head_reg;
  reg  [        1:0] state_reg;
  wire [ INFO_W-1:0] info;

  mr_ram_1r1w #(
      .WIDTH (INFO_W),
      .DEPTH (FRAMES),
      .ADDR_W(FRAME_W)
  ) u_info (
      .clk(clk),
      .wr_en(push_valid),
      .wr_addr(push_frame),
      .wr_data({push_psn, push_records, push_units, push_row}),
      .rd_en(1'b1),
      .rd_addr(head_reg),
      .rd_data(info)
  );

  wire [     23:0] i_psn;
  wire [      6:0] i_records;
  wire [      8:0] i_units;
  wire [ROW_W-1:0] i_row;
  assign {i_psn, i_records, i_units, i_row} = info;
  wire [8:0] i_rows_wide = (i_units + 9'd3) >> 2;
  wire [7:0] i_rows = i_rows_wide[7:0];

  wire head_ready = (count_reg != {(FRAME_W + 1) {1'b0}}) && pushed_reg[head_reg] &&
                    issued_reg[head_reg] && (pending_reg[head_reg] == {PEND_W{1'b0}});
  wire head_down = !peer_up[peer_reg[head_reg]];
  wire head_now = (epoch_reg[head_reg] == epoch_cur);

  // Spare frame, from the retransmit request until it is sent or dropped
  reg spare_live_reg;
  reg spare_pushed_reg;
  reg spare_issued_reg;
  reg spare_dead_reg;
  reg [PEND_W-1:0] spare_pending_reg;
  reg [PEER_W-1:0] spare_peer_reg;
  reg [23:0] spare_psn_reg;
  reg [6:0] spare_records_reg;
  reg [8:0] spare_units_reg;

  wire spare_ready = spare_live_reg && spare_pushed_reg && spare_issued_reg &&
                     (spare_pending_reg == {PEND_W{1'b0}});
  wire [8:0] spare_rows_wide = (spare_units_reg + 9'd3) >> 2;
  wire [7:0] spare_rows = spare_rows_wide[7:0];

  // Body reads, a row arrives in rd_d_* in the cycle after its read
  reg [ROW_W-1:0] row_reg;
  wire [2*BANK_AW-1:0] bank_row;
  reg [7:0] rows_left_reg;
  reg rd_d_valid;
  reg rd_d_bank;
  reg rd_d_spare;
  reg rd_d_last;
  wire [BODY_ADDR_W:0] body_count;
  wire body_s_ready;
  wire [DATA_W-1:0] bank_data0;
  wire [DATA_W-1:0] bank_data1;

  wire body_room = ({1'b0, body_count} + {{BODY_ADDR_W{1'b0}}, rd_d_valid}) < (1 << BODY_ADDR_W);
  wire body_read = (state_reg == S_BODY) && body_room;
  wire body_end = body_read && (rows_left_reg == 8'd1);
  // The info read holds the head entry unless the head moved or the entry was
  // written in the read cycle
  reg info_ok_reg;
  // A complete spare frame goes first at the frame boundary. Its epoch was
  // released when it was first sent, so it is never held.
  reg cur_spare_reg;
  wire spare_go = (state_reg == S_WAIT) && spare_ready;
  wire spare_discard = spare_go && (spare_dead_reg || !peer_up[spare_peer_reg]);
  wire spare_offer = spare_go && !spare_discard;
  wire head_go = (state_reg == S_WAIT) && !spare_ready && head_ready && info_ok_reg;
  wire discard = head_go && head_down;
  wire head_offer = head_go && !head_down && head_now;
  wire offer = head_offer || spare_offer;
  wire [7:0] head_peer = {{(8 - PEER_W) {1'b0}}, peer_reg[head_reg]};
  wire [7:0] spare_peer = {{(8 - PEER_W) {1'b0}}, spare_peer_reg};

  always @(posedge clk) begin
    if (rst) cur_spare_reg <= 1'b0;
    else if (offer) cur_spare_reg <= spare_offer;
  end
  wire finish = (body_end && !cur_spare_reg) || discard;
  wire spare_finish = (body_end && cur_spare_reg) || spare_discard;

  reg [7:0] f_peer_reg;
  reg [23:0] f_psn_reg;
  reg [6:0] f_records_reg;
  reg [8:0] f_units_reg;
  reg f_retx_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_WAIT;
    end else begin
      case (state_reg)
        S_WAIT: begin
          if (offer && m_frame_ready) state_reg <= S_BODY;
          else if (offer) state_reg <= S_OFFER;
        end
        S_OFFER: if (m_frame_ready) state_reg <= S_BODY;
        default: if (body_end) state_reg <= S_WAIT;
      endcase
    end

    if (spare_offer) begin
      f_peer_reg <= spare_peer;
      f_psn_reg <= spare_psn_reg;
      f_records_reg <= spare_records_reg;
      f_units_reg <= spare_units_reg;
      f_retx_reg <= 1'b1;
      row_reg <= {ROW_W{1'b0}};
      rows_left_reg <= spare_rows;
    end else if (head_offer) begin
      f_peer_reg <= head_peer;
      f_psn_reg <= i_psn;
      f_records_reg <= i_records;
      f_units_reg <= i_units;
      f_retx_reg <= 1'b0;
      row_reg <= i_row;
      rows_left_reg <= i_rows;
    end else if (body_read) begin
      row_reg <= row_reg + 1'b1;
      rows_left_reg <= rows_left_reg - 8'd1;
    end
  end

  // Keep a copy of the bank row for each bank of both regions, so that one
  // register drives the read address of eight macros and the read needs no
  // input register. The copies are equal, so synthesis is told to keep them
  // apart.
  wire [2*SPARE_AW-1:0] spare_row;
  genvar copy;
  generate
    for (copy = 0; copy < 4; copy = copy + 1) begin : g_row_copy
      reg [BANK_AW-1:0] row_copy_reg;

      // Step to the next bank row after a read of bank 1
      (* keep *)
      always @(posedge clk) begin
        if (spare_offer) row_copy_reg <= {BANK_AW{1'b0}};
        else if (head_offer) row_copy_reg <= i_row[ROW_W-1:1];
        else if (body_read) row_copy_reg <= row_copy_reg + {{(BANK_AW - 1) {1'b0}}, row_reg[0]};
      end

      if (copy < 2) begin : g_main
        assign bank_row[copy*BANK_AW+:BANK_AW] = row_copy_reg;
      end else begin : g_spare
        assign spare_row[(copy-2)*SPARE_AW+:SPARE_AW] = row_copy_reg[SPARE_AW-1:0];
        wire unused_row = &{1'b0, row_copy_reg[BANK_AW-1:SPARE_AW]};
      end
    end
  endgenerate

  // Offer in the cycle the head qualifies, then hold the latched copy
  assign m_frame_valid = (state_reg == S_OFFER) || offer;
  assign m_frame_peer = (state_reg == S_OFFER) ? f_peer_reg : spare_offer ? spare_peer : head_peer;
  assign m_frame_psn = (state_reg == S_OFFER) ? f_psn_reg : spare_offer ? spare_psn_reg : i_psn;
  assign m_frame_records = (state_reg == S_OFFER) ? f_records_reg :
                           spare_offer ? spare_records_reg : i_records;
  assign m_frame_bytes = (state_reg == S_OFFER) ? {f_units_reg, 4'd0} :
                         spare_offer ? {spare_units_reg, 4'd0} : {i_units, 4'd0};
  assign m_frame_retx = (state_reg == S_OFFER) ? f_retx_reg : spare_offer;

  assign release_valid = finish;
  assign release_units = {{(UNIT_W - 9) {1'b0}}, i_rows, 2'b00};
  assign done_valid = finish;
  assign done_peer = peer_reg[head_reg];
  assign held_offer = (head_offer || (state_reg == S_OFFER && !cur_spare_reg)) &&
                      (epoch_reg[head_reg] != epoch_cur);

  // Table bookkeeping
  integer f;
  always @(posedge clk) begin
    if (rst) info_ok_reg <= 1'b0;
    else info_ok_reg <= !finish && !(push_valid && push_frame == head_reg);
    if (rst) begin
      count_reg <= {(FRAME_W + 1) {1'b0}};
      head_reg  <= {FRAME_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{FRAME_W{1'b0}}, alloc_valid} - {{FRAME_W{1'b0}}, finish};
      if (finish) head_reg <= head_reg + 1'b1;
    end
    for (f = 0; f < FRAMES; f = f + 1) begin
      if (rst || (finish && head_reg == f[FRAME_W-1:0])) begin
        pushed_reg[f]  <= 1'b0;
        issued_reg[f]  <= 1'b0;
        pending_reg[f] <= {PEND_W{1'b0}};
      end else begin
        if (push_valid && push_frame == f[FRAME_W-1:0]) pushed_reg[f] <= 1'b1;
        if (issued_valid && issued_frame == {1'b0, f[FRAME_W-1:0]}) issued_reg[f] <= 1'b1;
        pending_reg[f] <= pending_reg[f]
            + ((inc_valid && inc_frame == {1'b0, f[FRAME_W-1:0]}) ? {{(PEND_W - 1) {1'b0}}, 1'b1} : {PEND_W{1'b0}})
            - ((dec_valid && dec_frame == {1'b0, f[FRAME_W-1:0]}) ? {{(PEND_W - 1) {1'b0}}, 1'b1} : {PEND_W{1'b0}});
      end
      if (push_valid && push_frame == f[FRAME_W-1:0]) begin
        peer_reg[f]  <= push_peer;
        epoch_reg[f] <= push_epoch;
      end
    end
  end

  // Track the spare frame. Its peer going down at any time before it is
  // offered drops it, even if the peer is up again by then.
  always @(posedge clk) begin
    if (rst || spare_finish) begin
      spare_live_reg <= 1'b0;
      spare_pushed_reg <= 1'b0;
      spare_issued_reg <= 1'b0;
      spare_dead_reg <= 1'b0;
      spare_pending_reg <= {PEND_W{1'b0}};
    end else if (spare_start_valid) begin
      spare_live_reg <= 1'b1;
      spare_pushed_reg <= 1'b0;
      spare_issued_reg <= 1'b0;
      spare_dead_reg <= 1'b0;
      spare_pending_reg <= {PEND_W{1'b0}};
    end else begin
      if (spare_push_valid) spare_pushed_reg <= 1'b1;
      if (issued_valid && issued_frame[FRAME_W]) spare_issued_reg <= 1'b1;
      if (spare_live_reg && !peer_up[spare_peer_reg]) spare_dead_reg <= 1'b1;
      spare_pending_reg <= spare_pending_reg
          + ((inc_valid && inc_frame[FRAME_W]) ? {{(PEND_W - 1) {1'b0}}, 1'b1} : {PEND_W{1'b0}})
          - ((dec_valid && dec_frame[FRAME_W]) ? {{(PEND_W - 1) {1'b0}}, 1'b1} : {PEND_W{1'b0}});
    end
    if (spare_start_valid) begin
      spare_peer_reg <= spare_start_peer;
      spare_psn_reg <= spare_start_psn;
      spare_records_reg <= spare_start_records;
    end
    if (spare_push_valid) spare_units_reg <= spare_push_units;
  end

  assign spare_free = !spare_live_reg;

  // Report once a spare frame has its every record and payload beat in the
  // buffer. Reliability holds the frame's retire until then, because a read
  // address taken by the memory port may still wait for the bus, and the
  // buffers must not be read after the WQEs complete.
  reg spare_reported_reg;

  always @(posedge clk) begin
    if (rst || spare_start_valid) spare_reported_reg <= 1'b0;
    else if (spare_ready) spare_reported_reg <= 1'b1;
  end

  assign spare_fetched = spare_ready && !spare_reported_reg;

  genvar g;
  generate
    for (g = 0; g < NUM_PEERS; g = g + 1) begin : g_spare_busy
      assign spare_busy[g] = spare_live_reg && (spare_peer_reg == g);
    end
  endgenerate

  assign frames_room = (count_reg != FRAMES[FRAME_W:0]);
  assign table_empty = (count_reg == {(FRAME_W + 1) {1'b0}});

  // Payload buffer, two banks by row parity, and two spare banks that only
  // the frame sent again uses
  wire [1:0] bank_rd;
  wire [1:0] spare_rd;
  assign bank_rd[0]  = body_read && !cur_spare_reg && !row_reg[0];
  assign bank_rd[1]  = body_read && !cur_spare_reg && row_reg[0];
  assign spare_rd[0] = body_read && cur_spare_reg && !row_reg[0];
  assign spare_rd[1] = body_read && cur_spare_reg && row_reg[0];

  wire [1:0] main_fetch_en = fetch_wr_en & {2{!fetch_wr_spare}};
  wire [1:0] main_build_en = build_wr_en & {2{!build_wr_spare}};
  wire [1:0] spare_fetch_en = fetch_wr_en & {2{fetch_wr_spare}};
  wire [1:0] spare_build_en = build_wr_en & {2{build_wr_spare}};
  wire [DATA_W-1:0] spare_data0;
  wire [DATA_W-1:0] spare_data1;

  mr_ram_1r1w_be #(
      .WIDTH (DATA_W),
      .DEPTH (1 << BANK_AW),
      .ADDR_W(BANK_AW)
  ) u_bank0 (
      .clk(clk),
      .wr_en(main_fetch_en[0] || main_build_en[0]),
      .wr_addr(fetch_wr_en[0] ? fetch_wr_row[0+:BANK_AW] : build_wr_row[0+:BANK_AW]),
      .wr_data(fetch_wr_en[0] ? fetch_wr_data[0+:DATA_W] : build_wr_data[0+:DATA_W]),
      .wr_be(fetch_wr_en[0] ? fetch_wr_be[0+:DATA_W/8] : build_wr_be[0+:DATA_W/8]),
      .rd_en(bank_rd[0]),
      .rd_addr(bank_row[0+:BANK_AW]),
      .rd_data(bank_data0)
  );

  mr_ram_1r1w_be #(
      .WIDTH (DATA_W),
      .DEPTH (1 << BANK_AW),
      .ADDR_W(BANK_AW)
  ) u_bank1 (
      .clk(clk),
      .wr_en(main_fetch_en[1] || main_build_en[1]),
      .wr_addr(fetch_wr_en[1] ? fetch_wr_row[BANK_AW+:BANK_AW] : build_wr_row[BANK_AW+:BANK_AW]),
      .wr_data(fetch_wr_en[1] ? fetch_wr_data[DATA_W+:DATA_W] : build_wr_data[DATA_W+:DATA_W]),
      .wr_be(fetch_wr_en[1] ? fetch_wr_be[DATA_W/8+:DATA_W/8] : build_wr_be[DATA_W/8+:DATA_W/8]),
      .rd_en(bank_rd[1]),
      .rd_addr(bank_row[BANK_AW+:BANK_AW]),
      .rd_data(bank_data1)
  );

  mr_ram_1r1w_be #(
      .WIDTH (DATA_W),
      .DEPTH (SPARE_ROWS / 2),
      .ADDR_W(SPARE_AW)
  ) u_spare0 (
      .clk(clk),
      .wr_en(spare_fetch_en[0] || spare_build_en[0]),
      .wr_addr(fetch_wr_en[0] ? fetch_wr_row[0+:SPARE_AW] : build_wr_row[0+:SPARE_AW]),
      .wr_data(fetch_wr_en[0] ? fetch_wr_data[0+:DATA_W] : build_wr_data[0+:DATA_W]),
      .wr_be(fetch_wr_en[0] ? fetch_wr_be[0+:DATA_W/8] : build_wr_be[0+:DATA_W/8]),
      .rd_en(spare_rd[0]),
      .rd_addr(spare_row[0+:SPARE_AW]),
      .rd_data(spare_data0)
  );

  mr_ram_1r1w_be #(
      .WIDTH (DATA_W),
      .DEPTH (SPARE_ROWS / 2),
      .ADDR_W(SPARE_AW)
  ) u_spare1 (
      .clk(clk),
      .wr_en(spare_fetch_en[1] || spare_build_en[1]),
      .wr_addr(fetch_wr_en[1] ? fetch_wr_row[BANK_AW+:SPARE_AW] : build_wr_row[BANK_AW+:SPARE_AW]),
      .wr_data(fetch_wr_en[1] ? fetch_wr_data[DATA_W+:DATA_W] : build_wr_data[DATA_W+:DATA_W]),
      .wr_be(fetch_wr_en[1] ? fetch_wr_be[DATA_W/8+:DATA_W/8] : build_wr_be[DATA_W/8+:DATA_W/8]),
      .rd_en(spare_rd[1]),
      .rd_addr(spare_row[SPARE_AW+:SPARE_AW]),
      .rd_data(spare_data1)
  );

  always @(posedge clk) begin
    if (rst) begin
      rd_d_valid <= 1'b0;
    end else begin
      rd_d_valid <= body_read;
    end
    rd_d_bank  <= row_reg[0];
    rd_d_spare <= cur_spare_reg;
    rd_d_last  <= body_end;
  end

  // Pass a row straight from the bank while the body queue is empty
  wire body_q_valid;
  wire [DATA_W:0] body_q_data;
  wire [DATA_W-1:0] main_data = rd_d_bank ? bank_data1 : bank_data0;
  wire [DATA_W-1:0] spare_data = rd_d_bank ? spare_data1 : spare_data0;
  wire [DATA_W:0] rd_d_data = {rd_d_last, rd_d_spare ? spare_data : main_data};
  wire body_direct = !body_q_valid;

  mr_fifo #(
      .WIDTH (DATA_W + 1),
      .DEPTH (1 << BODY_ADDR_W),
      .ADDR_W(BODY_ADDR_W)
  ) u_body_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(rd_d_valid && !(body_direct && m_body_ready)),
      .s_ready(body_s_ready),
      .s_data(rd_d_data),
      .m_valid(body_q_valid),
      .m_ready(m_body_ready),
      .m_data(body_q_data),
      .count(body_count)
  );

  assign m_body_valid = body_q_valid || rd_d_valid;
  assign {m_body_last, m_body_data} = body_direct ? rd_d_data : body_q_data;

  // Status kept for the bound checks
  wire unused_ok = &{1'b0, i_rows_wide[8], spare_rows_wide[8], body_s_ready};

endmodule
