// TX arbiter property testbench
`timescale 1ns / 1ps

module tb_tx_arb_sva;

  localparam integer DATA_W = 512;
  localparam integer NUM_PEERS = 2;
  localparam integer CYCLES = 30000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic                   s_req_retx = 1'b0;
  logic                   m_sent_valid;
  logic [            7:0] m_sent_peer;
  logic [           23:0] m_sent_psn;
  logic                   m_sent_retx;
  logic                   peer_open_valid;
  logic [            7:0] peer_open_index;
  logic [  NUM_PEERS-1:0] peer_up = '1;
  logic [  NUM_PEERS-1:0] peer_busy;
  logic [            7:0] cfg_node_id;
  logic [           47:0] cfg_mac;
  logic [           31:0] cfg_ip;
  logic [           15:0] cfg_udp_port;
  logic [8*NUM_PEERS-1:0] peer_epoch;
  logic [            7:0] peer_addr_index;
  logic [           47:0] peer_addr_mac;
  logic [           31:0] peer_addr_ip;
  logic                   ack_req_valid;
  logic [            7:0] ack_req_peer;
  logic [            7:0] ack_rd_peer;
  logic [           23:0] ack_rd_psn;
  logic [           63:0] ack_rd_sack;
  logic                   throttle;
  logic                   s_resp_valid;
  logic                   s_resp_ready;
  logic [            7:0] s_resp_peer;
  logic [           23:0] s_resp_psn;
  logic [            6:0] s_resp_records;
  logic [           12:0] s_resp_bytes;
  logic                   s_resp_body_valid;
  logic                   s_resp_body_ready;
  logic [     DATA_W-1:0] s_resp_body_data;
  logic                   s_resp_body_last;
  logic                   s_req_valid;
  logic                   s_req_ready;
  logic [            7:0] s_req_peer;
  logic [           23:0] s_req_psn;
  logic [            6:0] s_req_records;
  logic [           12:0] s_req_bytes;
  logic                   s_req_body_valid;
  logic                   s_req_body_ready;
  logic [     DATA_W-1:0] s_req_body_data;
  logic                   s_req_body_last;
  logic [     DATA_W-1:0] m_axis_tx_tdata;
  logic [   DATA_W/8-1:0] m_axis_tx_tkeep;
  logic                   m_axis_tx_tvalid;
  logic                   m_axis_tx_tready;
  logic                   m_axis_tx_tlast;
  logic                   tx_idle;
  logic                   cnt_tx_req;
  logic                   cnt_tx_resp;
  logic                   cnt_tx_ack;
  logic                   cnt_tx_throttle;
  logic [           12:0] cnt_tx_bytes;

  mr_tx_arb #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS)
  ) dut (
      .*
  );

  int offer_pct;
  int resp_pct;
  int ack_pct;
  int ready_pct;
  int sent[4];
  int req_phase;
  logic [14:0] req_seq, resp_seq;

  // Sample handshakes on the rising edge
  logic resp_took, req_took, resp_body_took, req_body_took;

  always @(posedge clk) begin
    resp_took <= s_resp_valid && s_resp_ready;
    req_took <= s_req_valid && s_req_ready;
    resp_body_took <= s_resp_body_valid && s_resp_body_ready;
    req_body_took <= s_req_body_valid && s_req_body_ready;
    if (!rst && cnt_tx_req) sent[1]++;
    if (!rst && cnt_tx_resp) sent[2]++;
    if (!rst && cnt_tx_ack) sent[3]++;
  end

  // Offer frames, ACK requests and numbered body beats
  task automatic drive();
    if (!s_resp_valid || resp_took) begin
      s_resp_valid = ($urandom_range(99) < resp_pct);
      s_resp_peer = 8'($urandom_range(NUM_PEERS - 1));
      s_resp_psn = $urandom;
      s_resp_records = 7'($urandom_range(1, 8));
      s_resp_bytes = 13'($urandom_range(0, 512));
    end
    if (!s_req_valid || req_took) begin
      s_req_valid = ($urandom_range(99) < offer_pct);
      s_req_peer = 8'($urandom_range(NUM_PEERS - 1));
      s_req_psn = $urandom;
      s_req_records = 7'($urandom_range(1, 8));
      s_req_bytes = 13'($urandom_range(16, 512));
    end
    if (resp_body_took) resp_seq++;
    if (req_body_took) req_seq++;
    if (!s_resp_body_valid || resp_body_took) s_resp_body_valid = ($urandom_range(99) < 80);
    if (!s_req_body_valid || req_body_took) s_req_body_valid = ($urandom_range(99) < 80);
    s_resp_body_data = {{(DATA_W - 16) {1'b0}}, resp_seq, 1'b1};
    s_req_body_data = {{(DATA_W - 16) {1'b0}}, req_seq, 1'b0};
    ack_req_valid = ($urandom_range(99) < ack_pct);
    ack_req_peer = 8'($urandom_range(NUM_PEERS - 1));
    m_axis_tx_tready = ($urandom_range(99) < ready_pct);
    peer_addr_mac = {16'h0200, 24'd0, peer_addr_index};
    peer_addr_ip = {24'h0a0000, peer_addr_index};
    ack_rd_psn = $urandom;
    peer_open_valid = ($urandom_range(199) == 0);
    peer_open_index = 8'($urandom_range(NUM_PEERS - 1));
    ack_rd_sack = {$urandom, $urandom};
    throttle = ($urandom_range(9) == 0);
  endtask

  // Drive on the falling edge
  always @(negedge clk) if (!rst) drive();

  task automatic run(string name, int offer_rate, int resp_rate, int ack_rate, int ready_rate,
                     int cycles);
    offer_pct = offer_rate;
    resp_pct  = resp_rate;
    ack_pct   = ack_rate;
    ready_pct = ready_rate;
    $display("phase %s: REQ offers %0d%%, RESP offers %0d%%, ACK requests %0d%%, MAC ready %0d%%",
             name, offer_rate, resp_rate, ack_rate, ready_rate);
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d REQ, %0d RESP, %0d ACK frames sent", name, sent[1], sent[2], sent[3]);
  endtask

  initial begin
    cfg_node_id = 8'd7;
    cfg_mac = 48'h02_00_00_00_00_07;
    cfg_ip = 32'h0a00_0007;
    cfg_udp_port = 16'd4791;
    peer_epoch = {8'd2, 8'd1};
    s_resp_valid = 1'b0;
    s_req_valid = 1'b0;
    s_resp_body_valid = 1'b0;
    s_req_body_valid = 1'b0;
    s_resp_body_last = 1'b0;
    s_req_body_last = 1'b0;
    ack_req_valid = 1'b0;
    peer_open_valid = 1'b0;
    peer_open_index = 8'd0;
    m_axis_tx_tready = 1'b0;
    req_seq = 15'd0;
    resp_seq = 15'd0;
    foreach (sent[k]) sent[k] = 0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst = 1'b0;

    // Data with ACKs, ACK storms, a slow MAC, then mostly REQ frames
    run("data", 60, 60, 5, 90, CYCLES / 4);
    run("acks", 30, 30, 60, 90, CYCLES / 4);
    run("slow mac", 60, 60, 20, 60, CYCLES / 4);
    run("requests", 60, 3, 2, 90, CYCLES / 4);
    req_phase = sent[1];

    // Drain
    offer_pct = 0;
    resp_pct  = 0;
    ack_pct   = 0;
    ready_pct = 100;
    while (!tx_idle) @(posedge clk);
    repeat (4) @(posedge clk);

    $display("checks: %0d, failures: %0d", dut.u_tx_arb_sva.checks, dut.u_tx_arb_sva.failures);
    if (dut.u_tx_arb_sva.failures == 0 && dut.u_tx_arb_sva.checks > 0 && req_phase > 100 &&
        sent[2] > 0 && sent[3] > 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
