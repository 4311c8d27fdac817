// TX arbiter proof harness
module mr_tx_arb_fv #(
    // Set to bound the ACK latency: the MAC and bodies never stall, bodies fit one beat
    parameter integer LIVE = 0
) (
    input wire         clk,
    input wire         rst,
    input wire [ 15:0] peer_epoch,
    input wire [ 47:0] peer_addr_mac,
    input wire [ 31:0] peer_addr_ip,
    input wire         ack_req_valid,
    input wire [  7:0] ack_req_peer,
    input wire [ 23:0] ack_rd_psn,
    input wire [ 63:0] ack_rd_sack,
    input wire         throttle,
    input wire         s_resp_valid,
    input wire [  7:0] s_resp_peer,
    input wire [ 23:0] s_resp_psn,
    input wire [  6:0] s_resp_records,
    input wire [ 12:0] s_resp_bytes,
    input wire         s_resp_body_valid,
    input wire         s_req_valid,
    input wire [  7:0] s_req_peer,
    input wire [ 23:0] s_req_psn,
    input wire [  6:0] s_req_records,
    input wire [ 12:0] s_req_bytes,
    input wire         s_req_body_valid,
    input wire         m_axis_tx_tready,
    input wire         pick
);

  localparam integer DATA_W = 512;
  localparam integer ACK_BOUND = 16;
  localparam [1:0] TYPE_REQ = 2'd1;
  localparam [1:0] TYPE_RESP = 2'd2;
  localparam [1:0] TYPE_ACK = 2'd3;

  reg  [14:0] req_beats, resp_beats;
  wire [DATA_W-1:0] s_resp_body_data = {{(DATA_W - 16) {1'b0}}, resp_beats, 1'b1};
  wire [DATA_W-1:0] s_req_body_data = {{(DATA_W - 16) {1'b0}}, req_beats, 1'b0};

  wire [       7:0] peer_addr_index;
  wire [       7:0] ack_rd_peer;
  wire              s_resp_ready;
  wire              s_resp_body_ready;
  wire              s_req_ready;
  wire              s_req_body_ready;
  wire [DATA_W-1:0] m_axis_tx_tdata;
  wire [      63:0] m_axis_tx_tkeep;
  wire              m_axis_tx_tvalid;
  wire              m_axis_tx_tlast;
  wire              tx_idle;
  wire              cnt_tx_req;
  wire              cnt_tx_resp;
  wire              cnt_tx_ack;

  mr_tx_arb #(
      .DATA_W(DATA_W),
      .NUM_PEERS(2)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_node_id(8'd7),
      .cfg_mac(48'h02_00_00_00_00_07),
      .cfg_ip(32'h0a00_0007),
      .cfg_udp_port(16'd4791),
      .peer_epoch(peer_epoch),
      .peer_addr_index(peer_addr_index),
      .peer_addr_mac(peer_addr_mac),
      .peer_addr_ip(peer_addr_ip),
      .ack_req_valid(ack_req_valid),
      .ack_req_peer(ack_req_peer),
      .ack_rd_peer(ack_rd_peer),
      .ack_rd_psn(ack_rd_psn),
      .ack_rd_sack(ack_rd_sack),
      .throttle(throttle),
      .s_resp_valid(s_resp_valid),
      .s_resp_ready(s_resp_ready),
      .s_resp_peer(s_resp_peer),
      .s_resp_psn(s_resp_psn),
      .s_resp_records(s_resp_records),
      .s_resp_bytes(s_resp_bytes),
      .s_resp_body_valid(s_resp_body_valid),
      .s_resp_body_ready(s_resp_body_ready),
      .s_resp_body_data(s_resp_body_data),
      .s_resp_body_last(1'b0),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_peer(s_req_peer),
      .s_req_psn(s_req_psn),
      .s_req_records(s_req_records),
      .s_req_bytes(s_req_bytes),
      .s_req_body_valid(s_req_body_valid),
      .s_req_body_ready(s_req_body_ready),
      .s_req_body_data(s_req_body_data),
      .s_req_body_last(1'b0),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .tx_idle(tx_idle),
      .cnt_tx_req(cnt_tx_req),
      .cnt_tx_resp(cnt_tx_resp),
      .cnt_tx_ack(cnt_tx_ack)
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Keep peers and frame sizes legal
  always @(*) begin
    if (!init && !rst) begin
      assume (ack_req_peer < 8'd2 && s_resp_peer < 8'd2 && s_req_peer < 8'd2);
      assume (s_resp_bytes <= 13'd5120 && s_req_bytes <= 13'd5120);
      if (LIVE != 0) begin
        assume (m_axis_tx_tready && s_resp_body_valid && s_req_body_valid);
        assume (s_resp_bytes <= 13'd64 && s_req_bytes <= 13'd64);
      end
    end
  end

  // Number body beats per source
  wire resp_body_take = s_resp_body_valid && s_resp_body_ready;
  wire req_body_take = s_req_body_valid && s_req_body_ready;

  always @(posedge clk) begin
    if (rst) begin
      req_beats  <= 15'd0;
      resp_beats <= 15'd0;
    end else begin
      req_beats  <= req_beats + req_body_take;
      resp_beats <= resp_beats + resp_body_take;
    end
  end

  // Frames chosen and frames sent
  wire resp_take = s_resp_valid && s_resp_ready;
  wire req_take = s_req_valid && s_req_ready;
  wire accept = dut.accept;
  wire beat = m_axis_tx_tvalid && m_axis_tx_tready;
  wire frame_end = beat && m_axis_tx_tlast;
  reg [7:0] accepted, sent;

  always @(posedge clk) begin
    if (rst) begin
      accepted <= 8'd0;
      sent     <= 8'd0;
    end else begin
      accepted <= accepted + accept;
      sent     <= sent + frame_end;
    end
  end

  // Follow one chosen frame onto the wire
  reg        marked;
  reg        mark_out;
  reg [ 7:0] mark_index;
  reg [ 1:0] mark_type;
  reg [ 7:0] mark_peer;
  reg [ 7:0] mark_beats;
  reg [ 7:0] mark_beat;
  reg [14:0] mark_body;

  wire [13:0] sel_last_byte = {1'b0, dut.sel_bytes} + 14'd63;
  wire mark_on_wire = marked && !mark_out && (sent == mark_index);
  wire [14:0] beat_body = m_axis_tx_tdata[15:1];

  always @(posedge clk) begin
    if (rst) begin
      marked   <= 1'b0;
      mark_out <= 1'b0;
    end else begin
      if (accept && pick && !marked) begin
        marked     <= 1'b1;
        mark_index <= accepted;
        mark_type  <= dut.sel_type;
        mark_peer  <= dut.sel_peer;
        mark_beats <= sel_last_byte[13:6] + 1'b1;
        mark_beat  <= 8'd0;
      end
      if (mark_on_wire && beat) begin
        mark_beat <= mark_beat + 1'b1;
        if (mark_beat == 8'd1) mark_body <= beat_body;
        if (m_axis_tx_tlast) mark_out <= 1'b1;
      end
    end
  end

  // Follow one ACK request until a later frame to its peer is chosen
  reg        ack_marked;
  reg        ack_covered;
  reg [ 7:0] ack_peer;
  reg [ 7:0] ack_wait;

  always @(posedge clk) begin
    if (rst) begin
      ack_marked  <= 1'b0;
      ack_covered <= 1'b0;
      ack_wait    <= 8'd0;
    end else if (!ack_marked) begin
      if (ack_req_valid && pick) begin
        ack_marked <= 1'b1;
        ack_peer   <= ack_req_peer;
      end
    end else if (!ack_covered) begin
      if (accept && dut.sel_peer == ack_peer) ack_covered <= 1'b1;
      else ack_wait <= ack_wait + 1'b1;
    end
  end

  // Remember the output beat
  reg          prev_live;
  reg          prev_stall;
  reg [DATA_W:0] prev_beat;

  always @(posedge clk) begin
    prev_live  <= !rst;
    prev_stall <= m_axis_tx_tvalid && !m_axis_tx_tready;
    prev_beat  <= {m_axis_tx_tlast, m_axis_tx_tdata};
  end

  always @(posedge clk) begin
    if (!init && !rst) begin
      // Choice order: ACK, then RESP, then REQ
      if (resp_take) assert (!dut.ack_any);
      if (req_take) assert (!dut.ack_any && !s_resp_valid);
      if (dut.ack_any && dut.room) assert (accept && dut.sel_type == TYPE_ACK);
      assert (!(resp_take && req_take));
      assert (accepted - sent <= 8'd9);

      // The stream holds a stalled beat
      if (prev_live && prev_stall) assert (m_axis_tx_tvalid && {m_axis_tx_tlast, m_axis_tx_tdata} == prev_beat);

      // The chosen frame goes out whole: its header, then its own body beats in order
      if (marked && !mark_out) assert (mark_index - sent <= 8'd9);
      if (mark_on_wire && beat) begin
        assert (m_axis_tx_tlast == (mark_beat + 1'b1 == mark_beats));
        if (mark_beat == 8'd0) begin
          assert (m_axis_tx_tdata[45*8+:8] == mark_peer);
          assert (m_axis_tx_tdata[42*8+:8] == {4'd1, 2'b00, mark_type});
        end else begin
          assert (m_axis_tx_tdata[0] == (mark_type == TYPE_RESP));
          assert (mark_type != TYPE_ACK);
          if (mark_beat > 8'd1) assert (beat_body == mark_body + mark_beat - 8'd1);
        end
      end

      // An ACK request is covered in time
      if (LIVE != 0) assert (ack_wait <= ACK_BOUND);
    end
  end

endmodule
