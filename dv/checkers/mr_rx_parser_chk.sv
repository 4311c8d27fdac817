// RX parser checks
module mr_rx_parser_chk #(
    parameter int DATA_W = 512,
    parameter int ROWS   = 256,
    parameter int PTR_W  = 9
) (
    input logic clk,
    input logic rst,

    input logic [DATA_W-1:0] s_axis_rx_tdata,
    input logic [DATA_W/8-1:0] s_axis_rx_tkeep,
    input logic s_axis_rx_tvalid,
    input logic s_axis_rx_tready,
    input logic s_axis_rx_tlast,

    input logic m_cls_valid,
    input logic m_cls_ready,
    input logic [39:0] m_cls_payload,
    input logic m_rchk_valid,
    input logic m_rchk_ready,
    input logic [31:0] m_rchk_payload,
    input logic m_ack_valid,
    input logic m_ack_ready,
    input logic [96:0] m_ack_payload,
    input logic m_req_valid,
    input logic m_req_ready,
    input logic [52:0] m_req_payload,
    input logic m_resp_valid,
    input logic m_resp_ready,
    input logic [51:0] m_resp_payload,
    input logic m_req_body_valid,
    input logic m_req_body_ready,
    input logic [DATA_W:0] m_req_body_payload,
    input logic m_resp_body_valid,
    input logic m_resp_body_ready,
    input logic [DATA_W:0] m_resp_body_payload,
    input logic [31:0] cnt_inc,

    input logic [PTR_W-1:0] wr_ptr_reg,
    input logic [PTR_W-1:0] commit_ptr_reg,
    input logic [PTR_W-1:0] rd_ptr_reg,
    input logic d4_valid_reg,
    input logic verdict_valid,
    input logic frame_commit,
    input logic cf_ready,
    input logic cls_rvalid,
    input logic cls_res_ready,
    input logic rchk_rvalid,
    input logic rchk_res_ready,
    input logic rd_pending_reg,
    input logic bf_ready
);

  localparam logic [31:0] PARSER_COUNTERS = 32'h003A_1FFF;
  localparam logic [31:0] FRAME_OUTCOMES = 32'h0038_03FF | (32'h1 << 21);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Check the MAC stream handshake
  a_tready_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> !s_axis_rx_tready);
  a_rx_hold :
  assert property (s_axis_rx_tvalid && !s_axis_rx_tready |=> s_axis_rx_tvalid && $stable(
      {s_axis_rx_tdata, s_axis_rx_tkeep, s_axis_rx_tlast}
  ));

  // Outputs hold valid and payload until taken
  a_cls_hold :
  assert property (m_cls_valid && !m_cls_ready |=> m_cls_valid && $stable(m_cls_payload));
  a_rchk_hold :
  assert property (m_rchk_valid && !m_rchk_ready |=> m_rchk_valid && $stable(m_rchk_payload));
  a_ack_hold :
  assert property (m_ack_valid && !m_ack_ready |=> m_ack_valid && $stable(m_ack_payload));
  a_req_hold :
  assert property (m_req_valid && !m_req_ready |=> m_req_valid && $stable(m_req_payload));
  a_resp_hold :
  assert property (m_resp_valid && !m_resp_ready |=> m_resp_valid && $stable(m_resp_payload));
  a_req_body_hold :
  assert property (m_req_body_valid && !m_req_body_ready |=> m_req_body_valid && $stable(
      m_req_body_payload
  ));
  a_resp_body_hold :
  assert property (m_resp_body_valid && !m_resp_body_ready |=> m_resp_body_valid && $stable(
      m_resp_body_payload
  ));

  // Buffer pointers stay ordered and within the buffer
  wire [PTR_W-1:0] used_rows = wr_ptr_reg - rd_ptr_reg;
  wire [PTR_W-1:0] committed_rows = commit_ptr_reg - rd_ptr_reg;

  a_buffer_bound :
  assert property (used_rows <= ROWS);
  a_commit_order :
  assert property (committed_rows <= used_rows);

  // A drop decision never meets a body write
  a_decision_apart :
  assert property (verdict_valid |-> !d4_valid_reg);

  // A dropped frame rewinds the write pointer and commits no row
  a_drop_rewinds :
  assert property (verdict_valid && !frame_commit |=> wr_ptr_reg == commit_ptr_reg && $stable(
      commit_ptr_reg
  ));

  // Internal queues never overflow
  a_commit_fifo :
  assert property (frame_commit |-> cf_ready);
  a_cls_fifo :
  assert property (cls_rvalid |-> cls_res_ready);
  a_rchk_fifo :
  assert property (rchk_rvalid |-> rchk_res_ready);
  a_body_fifo :
  assert property (rd_pending_reg |-> bf_ready);

  // Check counter events, one frame outcome a cycle
  a_cnt_bits :
  assert property ((cnt_inc & ~PARSER_COUNTERS) == 32'd0);
  a_cnt_one_outcome :
  assert property ($onehot0(cnt_inc & FRAME_OUTCOMES & ~(32'h1C00)));

endmodule

bind mr_rx_parser mr_rx_parser_chk #(
    .DATA_W(DATA_W),
    .ROWS  (ROWS),
    .PTR_W (PTR_W)
) u_mr_rx_parser_chk (
    .clk(clk),
    .rst(rst),
    .s_axis_rx_tdata(s_axis_rx_tdata),
    .s_axis_rx_tkeep(s_axis_rx_tkeep),
    .s_axis_rx_tvalid(s_axis_rx_tvalid),
    .s_axis_rx_tready(s_axis_rx_tready),
    .s_axis_rx_tlast(s_axis_rx_tlast),
    .m_cls_valid(m_cls_valid),
    .m_cls_ready(m_cls_ready),
    .m_cls_payload({m_cls_key_fail, m_cls_key_index, m_cls_src, m_cls_psn}),
    .m_rchk_valid(m_rchk_valid),
    .m_rchk_ready(m_rchk_ready),
    .m_rchk_payload({m_rchk_peer, m_rchk_psn}),
    .m_ack_valid(m_ack_valid),
    .m_ack_ready(m_ack_ready),
    .m_ack_payload({m_ack_peer, m_ack_psn, m_ack_sack, m_ack_throttle}),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_payload({m_req_src, m_req_psn, m_req_records, m_req_bytes, m_req_dup}),
    .m_resp_valid(m_resp_valid),
    .m_resp_ready(m_resp_ready),
    .m_resp_payload({m_resp_src, m_resp_psn, m_resp_records, m_resp_bytes}),
    .m_req_body_valid(m_req_body_valid),
    .m_req_body_ready(m_req_body_ready),
    .m_req_body_payload({m_req_body_last, m_req_body_data}),
    .m_resp_body_valid(m_resp_body_valid),
    .m_resp_body_ready(m_resp_body_ready),
    .m_resp_body_payload({m_resp_body_last, m_resp_body_data}),
    .cnt_inc(cnt_inc),
    .wr_ptr_reg(wr_ptr_reg),
    .commit_ptr_reg(commit_ptr_reg),
    .rd_ptr_reg(rd_ptr),
    .d4_valid_reg(d4_valid_reg),
    .verdict_valid(verdict_valid),
    .frame_commit(frame_commit),
    .cf_ready(u_deliver.cf_ready),
    .cls_rvalid(cls_rvalid),
    .cls_res_ready(u_deliver.cls_res_ready),
    .rchk_rvalid(rchk_rvalid),
    .rchk_res_ready(u_deliver.rchk_res_ready),
    .rd_pending_reg(u_deliver.rd_pending_reg),
    .bf_ready(u_deliver.bf_ready)
);
