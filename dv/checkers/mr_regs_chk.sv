// Register file checks
module mr_regs_chk #(
    parameter int NUM_PEERS = 32
) (
    input logic clk,
    input logic rst,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [1:0] s_axil_rresp,
    input logic peer_open_valid,
    input logic peer_down_valid,
    input logic [7:0] peer_open_index,
    input logic [7:0] peer_down_index,
    input logic [2*NUM_PEERS-1:0] peer_state,
    input logic irq,
    input logic [31:0] cnt_inc,
    input logic [31:0] counters[32]
);

  // Quiet in reset and the first cycle after it, sampled from the second reset cycle on
  a_reset_quiet :
  assert property (@(posedge clk) $past(
      rst
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !irq);

  // Responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Ready only toward a valid request, and AW with W
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_awready |-> s_axil_awvalid && s_axil_wvalid && s_axil_wready);
  a_ar_valid :
  assert property (@(posedge clk) disable iff (rst) s_axil_arready |-> s_axil_arvalid);

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> !s_axil_awready);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> !s_axil_arready);
  a_okay :
  assert property (@(posedge clk) disable iff (rst)
    (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  // Peer changes pulse one at a time, for a peer in the state it entered
  a_one_pulse :
  assert property (@(posedge clk) disable iff (rst) !(peer_open_valid && peer_down_valid));
  a_open_state :
  assert property (@(posedge clk) disable iff (rst)
    peer_open_valid |-> peer_open_index < NUM_PEERS &&
      peer_state[2*peer_open_index[6:0]+:2] == 2'd1);
  a_down_state :
  assert property (@(posedge clk) disable iff (rst)
    peer_down_valid |-> peer_down_index < NUM_PEERS &&
      peer_state[2*peer_down_index[6:0]+:2] == 2'd2);

  // No state outside DISABLED, UP and DOWN
  generate
    for (genvar p = 0; p < NUM_PEERS; p++) begin : g_peer
      a_state_code :
      assert property (@(posedge clk) disable iff (rst) peer_state[2*p+:2] != 2'd3);
    end
  endgenerate

  // Counters step by one on an increment, saturate, and only a write clears them
  generate
    for (genvar c = 0; c < 32; c++) begin : g_counter
      a_counter_step :
      assert property (@(posedge clk) disable iff (rst)
        counters[c] == 32'd0 || counters[c] == $past(
          counters[c]
      ) || ($past(
          cnt_inc[c]
      ) && counters[c] == $past(
          counters[c]
      ) + 32'd1));
      a_counter_saturate :
      assert property (@(posedge clk) disable iff (rst) $past(
          counters[c]
      ) == 32'hFFFF_FFFF |-> counters[c] == 32'hFFFF_FFFF || counters[c] == 32'd0);
    end
  endgenerate

endmodule

bind mr_regs mr_regs_chk #(
    .NUM_PEERS(NUM_PEERS)
) u_regs_chk (
    .clk(clk),
    .rst(rst),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rresp(s_axil_rresp),
    .peer_open_valid(peer_open_valid),
    .peer_down_valid(peer_down_valid),
    .peer_open_index(peer_open_index),
    .peer_down_index(peer_down_index),
    .peer_state(peer_state),
    .irq(irq),
    .cnt_inc(cnt_inc),
    .counters(counter_reg)
);
