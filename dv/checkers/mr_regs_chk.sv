// Register file and counter block checks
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
    input logic irq
);

  // Quiet in reset and the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) rst || $past(
      rst
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !irq);

  // Responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Ready only toward a valid request, and AW with W
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    s_axil_awready |-> s_axil_awvalid && s_axil_wvalid && s_axil_wready);
  a_ar_valid :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      s_axil_arready |-> s_axil_arvalid);

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      s_axil_bvalid |-> !s_axil_awready);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      s_axil_rvalid |-> !s_axil_arready);
  a_okay :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  // Peer changes pulse one at a time, for a peer in the state it entered
  a_one_pulse :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      !(peer_open_valid && peer_down_valid));
  a_open_state :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    peer_open_valid |-> peer_open_index < NUM_PEERS &&
      peer_state[2*peer_open_index[6:0]+:2] == 2'd1);
  a_down_state :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    peer_down_valid |-> peer_down_index < NUM_PEERS &&
      peer_state[2*peer_down_index[6:0]+:2] == 2'd2);

  // No state outside DISABLED, UP and DOWN
  generate
    for (genvar p = 0; p < NUM_PEERS; p++) begin : g_peer
      a_state_code :
      assert property (@(posedge clk) disable iff (rst || $sampled(rst))
          peer_state[2*p+:2] != 2'd3);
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
    .irq(irq)
);

// Counter block checks
module mr_reg_counters_chk #(
    parameter int NUM_EVENT = 50,
    parameter int NUM_BYTE  = 6
) (
    input logic clk,
    input logic rst,
    input logic [63:0] cnt_inc,
    input logic [1:0] cnt_mem_errors,
    input logic [6*13-1:0] cnt_bytes,
    input logic [31:0] counters[NUM_EVENT],
    input logic [31:0] bytes_low[NUM_BYTE],
    input logic bytes_carry[NUM_BYTE],
    input logic [31:0] bytes_high[NUM_BYTE],
    input logic [31:0] captured_high[NUM_BYTE],
    input logic rd_valid,
    input logic [5:0] rd_index
);
  `include "mr_defs.vh"

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  // Counters add their increment, MEM_ERRORS its count of 0 to 2, and
  // saturate at all ones, or they read zero after a clear
  generate
    for (genvar c = 0; c < NUM_EVENT; c++) begin : g_counter
      logic [ 1:0] add;
      logic [32:0] sum;
      logic [31:0] next;
      assign add  = (c == MR_CNT_MEM_ERRORS) ? cnt_mem_errors : {1'b0, cnt_inc[c]};
      assign sum  = {1'b0, counters[c]} + 33'(add);
      assign next = sum[32] ? 32'hFFFF_FFFF : sum[31:0];

      a_counter_step :
      assert property (@(posedge clk) disable iff (rst || settled <= 1)
        counters[c] == 32'd0 || counters[c] == $past(
          next
      ));
      a_counter_saturate :
      assert property (@(posedge clk) disable iff (rst || settled <= 1) $past(
          counters[c]
      ) == 32'hFFFF_FFFF |-> counters[c] == 32'hFFFF_FFFF || counters[c] == 32'd0);
    end
  endgenerate

  // MEM_ERRORS comes as a count of at most two, never as an event bit
  a_mem_errors_count :
  assert property (@(posedge clk) disable iff (rst) cnt_mem_errors != 2'd3 &&
      !cnt_inc[MR_CNT_MEM_ERRORS]);

  // Byte counters add their bytes modulo 2^64, or read zero after a clear
  generate
    for (genvar k = 0; k < NUM_BYTE; k++) begin : g_bytes
      logic [63:0] total;
      assign total = {bytes_high[k] + 32'(bytes_carry[k]), bytes_low[k]};
      a_bytes_step :
      assert property (@(posedge clk) disable iff (rst || settled <= 1)
        total == 64'd0 || total == $past(
          total
      ) + 64'($past(
          cnt_bytes[13*k+:13]
      )));

      // A read of the low word captures the high word that belongs to it
      a_bytes_capture :
      assert property (@(posedge clk) disable iff (rst || settled <= 1)
        rd_valid && rd_index == 6'(50 + 2 * k) |=> captured_high[k] == $past(
          total[63:32]
      ));
    end
  endgenerate

endmodule

bind mr_reg_counters mr_reg_counters_chk #(
    .NUM_EVENT(NUM_EVENT),
    .NUM_BYTE (NUM_BYTE)
) u_counters_chk (
    .clk(clk),
    .rst(rst),
    .cnt_inc(cnt_inc),
    .cnt_mem_errors(cnt_mem_errors),
    .cnt_bytes(cnt_bytes),
    .counters(counter_reg),
    .bytes_low(bytes_low_reg),
    .bytes_carry(bytes_carry_reg),
    .bytes_high(bytes_high_reg),
    .captured_high(captured_high_reg),
    .rd_valid(rd_valid),
    .rd_index(rd_index)
);
