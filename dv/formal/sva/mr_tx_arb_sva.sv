// TX arbiter properties
module mr_tx_arb_sva #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer ACK_BOUND = 400
) (
    input logic              clk,
    input logic              rst,
    input logic              ack_req_valid,
    input logic [       7:0] ack_req_peer,
    input logic              s_resp_valid,
    input logic              s_resp_ready,
    input logic              s_req_valid,
    input logic              s_req_ready,
    input logic              s_resp_body_valid,
    input logic              s_resp_body_ready,
    input logic              s_req_body_valid,
    input logic              s_req_body_ready,
    input logic [DATA_W-1:0] m_axis_tx_tdata,
    input logic              m_axis_tx_tvalid,
    input logic              m_axis_tx_tready,
    input logic              m_axis_tx_tlast,
    input logic              accept,
    input logic              ack_any,
    input logic              room,
    input logic [       1:0] sel_type,
    input logic [       7:0] sel_peer,
    input logic [      12:0] sel_bytes
);

  localparam logic [1:0] TYPE_REQ = 2'd1;
  localparam logic [1:0] TYPE_RESP = 2'd2;
  localparam logic [1:0] TYPE_ACK = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  int checks = 0;
  int failures = 0;

  logic resp_take, req_take, beat;
  assign resp_take = s_resp_valid && s_resp_ready;
  assign req_take = s_req_valid && s_req_ready;
  assign beat = m_axis_tx_tvalid && m_axis_tx_tready;

  // Model chosen frames in order and the beat within the frame on the wire
  typedef struct {
    logic [1:0] kind;
    logic [7:0] peer;
    int beats;
  } frame_t;
  frame_t chosen[$];
  frame_t head;
  int beat_index;
  logic [14:0] next_body[4];
  logic [1:0] body_kind;

  always_comb begin
    head = (chosen.size() > 0) ? chosen[0] : '{2'd0, 8'd0, 0};
    body_kind = m_axis_tx_tdata[0] ? TYPE_RESP : TYPE_REQ;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      chosen.delete();
      beat_index <= 0;
      for (int k = 0; k < 4; k++) next_body[k] <= 15'd0;
    end else begin
      if (beat) begin
        beat_index <= m_axis_tx_tlast ? 0 : beat_index + 1;
        if (m_axis_tx_tlast) void'(chosen.pop_front());
        if (beat_index > 0) next_body[body_kind] <= m_axis_tx_tdata[15:1] + 1'b1;
      end
      if (accept) chosen.push_back('{sel_type, sel_peer, (int'(sel_bytes) + 63) / 64 + 1});
    end
  end

  // Choice order: ACK, then RESP, then REQ
  a_priority :
  assert property ((resp_take |-> !ack_any) and (req_take |-> !ack_any && !s_resp_valid) and
                   (ack_any && room |-> accept && sel_type == TYPE_ACK))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: choice out of priority order");
  end

  // The stream holds a stalled beat
  a_hold :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tready |=>
                   m_axis_tx_tvalid && $stable({m_axis_tx_tlast, m_axis_tx_tdata}))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: stalled beat changed");
  end

  // Each frame goes out whole: header, then its own body beats in order, tlast at its end
  a_header :
  assert property (beat && beat_index == 0 |-> chosen.size() > 0 &&
                   m_axis_tx_tdata[45*8+:8] == head.peer &&
                   m_axis_tx_tdata[42*8+:8] == {4'd1, 2'b00, head.kind})
    checks++;
  else begin
    failures++;
    $error("tx arbiter: header for peer %0d type %0d, expected %0d %0d",
           m_axis_tx_tdata[45*8+:8], m_axis_tx_tdata[42*8+:2], head.peer, head.kind);
  end

  a_body :
  assert property (beat && beat_index > 0 |-> head.kind != TYPE_ACK && body_kind == head.kind &&
                   m_axis_tx_tdata[15:1] == next_body[body_kind])
    checks++;
  else begin
    failures++;
    $error("tx arbiter: body beat %0d of source %0d inside a frame of type %0d",
           m_axis_tx_tdata[15:1], body_kind, head.kind);
  end

  a_last :
  assert property (beat |-> m_axis_tx_tlast == (beat_index + 1 == head.beats))
    checks++;
  else begin
    failures++;
    $error("tx arbiter: tlast on beat %0d of %0d", beat_index, head.beats);
  end

  // Every ACK request is covered by a later frame to its peer. There is one
  // property a peer, because Verilator takes no local variable across a
  // delay range.
  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_ack
    a_ack_covered :
    assert property (ack_req_valid && ack_req_peer == p |->
                     ##[1:ACK_BOUND] (accept && sel_peer == p))
      checks++;
    else begin
      failures++;
      $error("tx arbiter: ACK request of peer %0d not covered within %0d cycles", p, ACK_BOUND);
    end
  end

endmodule

bind mr_tx_arb mr_tx_arb_sva #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS)
) u_tx_arb_sva (
    .*
);
