// Lane counter event checks
module mr_lane_counters_chk (
    input logic clk,
    input logic rst,
    input logic [63:0] cnt_inc,
    input logic [1:0] cnt_mem_errors,
    input logic [6*13-1:0] cnt_bytes,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [1:0] m_axi_bresp
);
  `include "mr_defs.vh"

  logic [12:0] tx_bytes[3];
  logic [12:0] rx_bytes[3];
  logic [2:0] tx_type;
  logic [2:0] rx_type;
  logic bad_psn;

  assign tx_type = cnt_inc[MR_CNT_TX_ACK:MR_CNT_TX_REQ];
  assign rx_type = cnt_inc[MR_CNT_RX_ACK:MR_CNT_RX_REQ];
  assign bad_psn = cnt_inc[MR_CNT_RX_ACK_UNSENT] || cnt_inc[MR_CNT_RX_ACK_RETIRED];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      tx_bytes[k] = cnt_bytes[13*k+:13];
      rx_bytes[k] = cnt_bytes[13*(k+3)+:13];
    end
  end

  // Every accepted or sent frame has exactly one type
  a_rx_one_type :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) $onehot0(rx_type));
  a_rx_frames_typed :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      cnt_inc[MR_CNT_RX_FRAMES] == (rx_type != 3'd0));
  a_tx_one_type :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) $onehot0(tx_type));

  // THROTTLE is counted with its frame
  a_rx_throttle :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    cnt_inc[MR_CNT_RX_THROTTLE] |-> cnt_inc[MR_CNT_RX_FRAMES]);
  a_tx_throttle :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    cnt_inc[MR_CNT_TX_THROTTLE] |-> tx_type != 3'd0);

  // Bytes come with their frame, within the frame length limits
  generate
    for (genvar k = 0; k < 3; k++) begin : g_type
      a_tx_bytes :
      assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        tx_type[k] ? (tx_bytes[k] >= 13'd64 && tx_bytes[k] <= 13'd5184) : tx_bytes[k] == 13'd0);
      a_rx_bytes :
      assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        rx_type[k] ? (rx_bytes[k] >= 13'd64 && rx_bytes[k] <= 13'd5184) : rx_bytes[k] == 13'd0);
    end
  endgenerate

  // Each out-of-range ACK PSN is one bad ACK on one side of the range
  a_bad_psn_side :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    !(cnt_inc[MR_CNT_RX_ACK_UNSENT] && cnt_inc[MR_CNT_RX_ACK_RETIRED]));
  a_bad_psn_counted :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      bad_psn |-> cnt_inc[MR_CNT_RX_BAD_ACK]);

  // Memory errors of the lane's master come as a count, one for each R beat
  // and B response other than OKAY, never as an event bit
  logic [1:0] errors_seen;
  assign errors_seen = 2'(m_axi_rvalid && m_axi_rready && (m_axi_rresp != 2'b00)) +
      2'(m_axi_bvalid && m_axi_bready && (m_axi_bresp != 2'b00));

  a_mem_errors_count :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      cnt_mem_errors == $past(errors_seen) && !cnt_inc[MR_CNT_MEM_ERRORS]);

  // Count frames handed on to be sent again and frames sent again
  longint unsigned handed;
  longint unsigned resent;

  always_ff @(posedge clk) begin
    if (rst) begin
      handed <= 0;
      resent <= 0;
    end else begin
      handed <= handed + 64'(cnt_inc[MR_CNT_RETX_TIMEOUT]) + 64'(cnt_inc[MR_CNT_RETX_SACK]);
      resent <= resent + 64'(cnt_inc[MR_CNT_RETRANSMITS]);
    end
  end

  // A frame is sent again only after it was handed on with one cause
  a_retx_one_cause :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    !(cnt_inc[MR_CNT_RETX_TIMEOUT] && cnt_inc[MR_CNT_RETX_SACK]));
  a_retx_caused :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) resent <= handed);

endmodule

bind mr_lane mr_lane_counters_chk u_lane_counters_chk (
    .clk(clk),
    .rst(rst),
    .cnt_inc(cnt_inc),
    .cnt_mem_errors(cnt_mem_errors),
    .cnt_bytes(cnt_bytes),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp(m_axi_bresp)
);
