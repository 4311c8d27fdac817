// TX arbiter assertions
module mr_tx_arb_chk #(
    parameter integer DATA_W = 512,
    parameter integer NUM_PEERS = 32,
    parameter integer BEATS_W = 14 - $clog2(DATA_W / 8)
) (
    input logic clk,
    input logic rst,

    input logic                s_resp_valid,
    input logic                s_resp_ready,
    input logic [         7:0] s_resp_peer,
    input logic [        23:0] s_resp_psn,
    input logic [         6:0] s_resp_records,
    input logic [        12:0] s_resp_bytes,
    input logic                s_resp_body_valid,
    input logic                s_resp_body_ready,
    input logic [  DATA_W-1:0] s_resp_body_data,
    input logic                s_resp_body_last,
    input logic                s_req_valid,
    input logic                s_req_ready,
    input logic [         7:0] s_req_peer,
    input logic [        23:0] s_req_psn,
    input logic [         6:0] s_req_records,
    input logic [        12:0] s_req_bytes,
    input logic                s_req_body_valid,
    input logic                s_req_body_ready,
    input logic [  DATA_W-1:0] s_req_body_data,
    input logic                s_req_body_last,
    input logic [  DATA_W-1:0] m_axis_tx_tdata,
    input logic [DATA_W/8-1:0] m_axis_tx_tkeep,
    input logic                m_axis_tx_tvalid,
    input logic                m_axis_tx_tready,
    input logic                m_axis_tx_tlast,
    input logic                cnt_tx_req,
    input logic                cnt_tx_resp,
    input logic                cnt_tx_ack,

    input logic [NUM_PEERS-1:0] pending_reg,
    input logic [          3:0] inflight_reg,
    input logic                 accept,
    input logic                 pop,
    input logic                 s2_valid_reg,
    input logic                 fld_s_ready,
    input logic                 fld_valid,
    input logic                 csum_valid,
    input logic                 csum_s_ready,
    input logic                 csum_q_valid,
    input logic                 take_body,
    input logic                 from_resp,
    input logic [  BEATS_W-1:0] body_reg,
    input logic [  BEATS_W-1:0] h_body_beats
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Stream handshake
  a_tx_hold :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(
      m_axis_tx_tdata
  ) && $stable(
      m_axis_tx_tkeep
  ) && $stable(
      m_axis_tx_tlast
  ))
  else $error("tx: beat changed before tready");

  a_tx_keep_full :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tlast |-> &m_axis_tx_tkeep)
  else $error("tx: partial tkeep before the last beat");

  a_tx_keep_last :
  assert property (m_axis_tx_tvalid && m_axis_tx_tlast |->
                   m_axis_tx_tkeep[0] && ((m_axis_tx_tkeep & (m_axis_tx_tkeep + 1'b1)) == '0))
  else $error("tx: last tkeep not contiguous from byte 0");

  a_tx_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !m_axis_tx_tvalid ##1 !m_axis_tx_tvalid)
  else $error("tx: tvalid high in or just after reset");

  // Source handshakes
  a_resp_hold :
  assert property (s_resp_valid && !s_resp_ready |=> s_resp_valid && $stable(
      s_resp_peer
  ) && $stable(
      s_resp_psn
  ) && $stable(
      s_resp_records
  ) && $stable(
      s_resp_bytes
  ))
  else $error("tx: RESP descriptor dropped before ready");

  a_req_hold :
  assert property (s_req_valid && !s_req_ready |=> s_req_valid && $stable(
      s_req_peer
  ) && $stable(
      s_req_psn
  ) && $stable(
      s_req_records
  ) && $stable(
      s_req_bytes
  ))
  else $error("tx: REQ descriptor dropped before ready");

  a_resp_body_hold :
  assert property (s_resp_body_valid && !s_resp_body_ready |=> s_resp_body_valid && $stable(
      s_resp_body_data
  ) && $stable(
      s_resp_body_last
  ))
  else $error("tx: RESP body beat dropped before ready");

  a_req_body_hold :
  assert property (s_req_body_valid && !s_req_body_ready |=> s_req_body_valid && $stable(
      s_req_body_data
  ) && $stable(
      s_req_body_last
  ))
  else $error("tx: REQ body beat dropped before ready");

  // Body last flag on the last body beat of the head frame
  a_body_last :
  assert property (take_body |->
                   ((from_resp ? s_resp_body_last : s_req_body_last) ==
                    (body_reg + 1'b1 == h_body_beats)))
  else $error("tx: body last flag disagrees with the frame length");

  // Priority between sources
  a_req_priority :
  assert property (s_req_valid && s_req_ready |-> !s_resp_valid && (pending_reg == '0))
  else $error("tx: REQ taken while a RESP or ACK waited");

  a_resp_priority :
  assert property (s_resp_valid && s_resp_ready |-> (pending_reg == '0))
  else $error("tx: RESP taken while an ACK waited");

  // Header queues
  a_inflight_bound :
  assert property (inflight_reg <= 4'd8)
  else $error("tx: more frames in flight than header entries");

  a_inflight_underflow :
  assert property (pop |-> (inflight_reg != 4'd0) || accept)
  else $error("tx: in-flight count underflow");

  a_fields_room :
  assert property (s2_valid_reg |-> fld_s_ready)
  else $error("tx: header field queue overflow");

  a_direct_pair :
  assert property (!fld_valid |-> !csum_q_valid)
  else $error("tx: checksum queued without its header fields");

  a_csum_room :
  assert property (csum_valid |-> csum_s_ready)
  else $error("tx: checksum queue overflow");

  a_pop_head :
  assert property (pop |-> (fld_valid && csum_q_valid) || s2_valid_reg)
  else $error("tx: frame popped without its header");

  a_counters :
  assert property ($onehot0({cnt_tx_req, cnt_tx_resp, cnt_tx_ack}))
  else $error("tx: two frame counters in one cycle");

endmodule

bind mr_tx_arb mr_tx_arb_chk #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS)
) u_tx_arb_chk (.*);
