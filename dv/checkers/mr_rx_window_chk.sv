// Receive window checks
module mr_rx_window_chk #(
    parameter int NUM_PEERS = 32
) (
    input logic clk,
    input logic rst,
    input logic peer_open_valid,
    input logic [7:0] peer_open_index,
    input logic s_cls_valid,
    input logic s_cls_ready,
    input logic cls_rvalid,
    input logic cmp_valid,
    input logic [7:0] cmp_src,
    input logic [23:0] cmp_psn,
    input logic [NUM_PEERS*24-1:0] ack_psn_reg,
    input logic [NUM_PEERS*256-1:0] rcv_reg,
    input logic [NUM_PEERS*256-1:0] cpl_reg,
    input logic p1_accept,
    input logic p1_open_hit,
    input logic [$clog2(NUM_PEERS)-1:0] p1_src_reg,
    input logic [7:0] p1_idx_reg,
    input logic adv_write,
    input logic [$clog2(NUM_PEERS)-1:0] adv_w_src_reg,
    input logic [23:0] adv_w_ack_reg,
    input logic [2:0] adv_step,
    input logic [NUM_PEERS-1:0] stale_reg,
    input logic report_pick_valid,
    input logic [$clog2(NUM_PEERS)-1:0] report_pick_src,
    input logic [$clog2(NUM_PEERS)-1:0] copy_src_reg,
    input logic report_write,
    input logic [$clog2(NUM_PEERS)-1:0] mask_src_reg,
    input logic [23:0] mask_ack_reg,
    input logic [63:0] mask_sack
);

  localparam int SRC_W = $clog2(NUM_PEERS);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  function automatic bit run_completed(logic [NUM_PEERS*256-1:0] cpl, int src, logic [23:0] ack,
                                       int step);
    for (int i = 0; i < step; i++) begin
      if (!cpl[src*256+((ack+i)%256)]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Apply the SACK rule to one source's window: completed bits above the ACK
  // PSN, up to the first received, uncompleted PSN, and none once the frame at
  // the ACK PSN is received
  function automatic logic [63:0] sack_rule(logic [23:0] ack, logic [255:0] rcv, logic [255:0] cpl);
    logic [63:0] sack = '0;
    logic [ 7:0] idx;
    if (rcv[ack[7:0]]) return sack;
    for (int i = 0; i < 64; i++) begin
      idx = ack[7:0] + 8'(i + 1);
      if (rcv[idx] && !cpl[idx]) return sack;
      sack[i] = cpl[idx];
    end
    return sack;
  endfunction

  // Keep the window that the report stages copy, until the mask stage
  logic [23:0] copy_ack, snap_ack;
  logic [255:0] copy_rcv, snap_rcv;
  logic [255:0] copy_cpl, snap_cpl;
  logic [$clog2(NUM_PEERS)-1:0] copy_src, snap_src;

  always_ff @(posedge clk) begin
    copy_src <= copy_src_reg;
    copy_ack <= ack_psn_reg[copy_src_reg*24+:24];
    copy_rcv <= rcv_reg[copy_src_reg*256+:256];
    copy_cpl <= cpl_reg[copy_src_reg*256+:256];
    snap_src <= copy_src;
    snap_ack <= copy_ack;
    snap_rcv <= copy_rcv;
    snap_cpl <= copy_cpl;
  end

  // Classification answers exactly two cycles after the request
  a_cls_latency :
  assert property (s_cls_valid && s_cls_ready |-> ##2 cls_rvalid);
  a_cls_no_extra :
  assert property (disable iff (rst || settled <= 2)
    cls_rvalid |-> $past(s_cls_valid && s_cls_ready, 2));

  // A PSN is accepted only while its received bit is clear
  a_accept_once :
  assert property (p1_accept && !p1_open_hit |-> !rcv_reg[{p1_src_reg, p1_idx_reg}]);

  // The ACK PSN passes completed PSNs only, at most four a cycle
  a_advance_completed :
  assert property (adv_write |-> run_completed(cpl_reg, adv_w_src_reg, adv_w_ack_reg, adv_step));
  a_advance_from_current :
  assert property (adv_write |-> ack_psn_reg[adv_w_src_reg*24+:24] == adv_w_ack_reg);

  // A completion names a received, uncompleted PSN
  a_cmp_received :
  assert property (cmp_valid && !(peer_open_valid && peer_open_index == cmp_src) |->
      rcv_reg[{cmp_src[SRC_W-1:0], cmp_psn[7:0]}] && !cpl_reg[{cmp_src[SRC_W-1:0], cmp_psn[7:0]}]);

  // A report holds the ACK PSN and the SACK rule of the window it copied
  wire [63:0] snap_sack = sack_rule(snap_ack, snap_rcv, snap_cpl);

  a_report_rule :
  assert property (report_write |->
      mask_src_reg == snap_src && mask_ack_reg == snap_ack && mask_sack == snap_sack);

  // The ACK PSN of a source moves only by an advance or an open
  for (genvar s = 0; s < NUM_PEERS; s++) begin : g_src
    a_ack_moves :
    assert property (disable iff (rst || settled <= 1) ack_psn_reg[s*24+:24] != $past(
        ack_psn_reg[s*24+:24]
    ) |-> $past(
        (adv_write && adv_w_src_reg == s) || (peer_open_valid && peer_open_index == s)
    ));

    // A stale report is copied again within one turn of the sources
    a_report_turn :
    assert property (stale_reg[s] |-> ##[0:NUM_PEERS-1]
        ((report_pick_valid && report_pick_src == s) ||
         (peer_open_valid && peer_open_index == s)));
  end

endmodule

bind mr_rx_window mr_rx_window_chk #(
    .NUM_PEERS(NUM_PEERS)
) u_mr_rx_window_chk (
    .clk(clk),
    .rst(rst),
    .peer_open_valid(peer_open_valid),
    .peer_open_index(peer_open_index),
    .s_cls_valid(s_cls_valid),
    .s_cls_ready(s_cls_ready),
    .cls_rvalid(cls_rvalid),
    .cmp_valid(cmp_valid),
    .cmp_src(cmp_src),
    .cmp_psn(cmp_psn),
    .ack_psn_reg(ack_psn_reg),
    .rcv_reg(rcv_reg),
    .cpl_reg(cpl_reg),
    .p1_accept(p1_accept),
    .p1_open_hit(p1_open_hit),
    .p1_src_reg(p1_src_reg),
    .p1_idx_reg(p1_idx_reg),
    .adv_write(adv_write),
    .adv_w_src_reg(adv_w_src_reg),
    .adv_w_ack_reg(adv_w_ack_reg),
    .adv_step(adv_step),
    .stale_reg(stale_reg),
    .report_pick_valid(report_pick_valid),
    .report_pick_src(report_pick_src),
    .copy_src_reg(copy_src_reg),
    .report_write(mask_valid_reg),
    .mask_src_reg(mask_src_reg),
    .mask_ack_reg(mask_ack_reg),
    .mask_sack(mask_sack)
);
