// Memory port properties
module mr_axi_port_sva #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 4,
    parameter integer NUM_WR = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic [         NUM_RD-1:0] s_rd_arvalid,
    input logic [         NUM_RD-1:0] s_rd_arready,
    input logic [      NUM_RD*64-1:0] s_rd_araddr,
    input logic [       NUM_RD*8-1:0] s_rd_arlen,
    input logic [       NUM_RD*8-1:0] s_rd_arid,
    input logic [         NUM_RD-1:0] s_rd_rvalid,
    input logic [         NUM_RD-1:0] s_rd_rready,
    input logic [         DATA_W-1:0] s_rd_rdata,
    input logic [                7:0] s_rd_rid,
    input logic [         NUM_WR-1:0] s_wr_awvalid,
    input logic [         NUM_WR-1:0] s_wr_awready,
    input logic [      NUM_WR*64-1:0] s_wr_awaddr,
    input logic [       NUM_WR*8-1:0] s_wr_awlen,
    input logic [       NUM_WR*8-1:0] s_wr_awid,
    input logic [         NUM_WR-1:0] s_wr_wvalid,
    input logic [         NUM_WR-1:0] s_wr_wready,
    input logic [  NUM_WR*DATA_W-1:0] s_wr_wdata,
    input logic [         NUM_WR-1:0] s_wr_wlast,
    input logic [         NUM_WR-1:0] s_wr_bvalid,
    input logic [         NUM_WR-1:0] s_wr_bready,
    input logic [                7:0] s_wr_bid,
    input logic [                9:0] m_axi_awid,
    input logic [               63:0] m_axi_awaddr,
    input logic [                7:0] m_axi_awlen,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [         DATA_W-1:0] m_axi_wdata,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [                9:0] m_axi_bid,
    input logic [                1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic [                9:0] m_axi_arid,
    input logic [               63:0] m_axi_araddr,
    input logic [                7:0] m_axi_arlen,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [                9:0] m_axi_rid,
    input logic [         DATA_W-1:0] m_axi_rdata,
    input logic [                1:0] m_axi_rresp,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic                       resp_enable,
    input logic [                1:0] cnt_mem_errors
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  int checks = 0;
  int failures = 0;

  logic [NUM_RD-1:0] c_ar, c_r;
  logic [NUM_WR-1:0] c_aw, c_w, c_b;
  logic m_ar, m_aw, m_w, m_r, m_b;
  assign c_ar = s_rd_arvalid & s_rd_arready;
  assign c_r  = s_rd_rvalid & s_rd_rready;
  assign c_aw = s_wr_awvalid & s_wr_awready;
  assign c_w  = s_wr_wvalid & s_wr_wready;
  assign c_b  = s_wr_bvalid & s_wr_bready;
  assign m_ar = m_axi_arvalid && m_axi_arready;
  assign m_aw = m_axi_awvalid && m_axi_awready;
  assign m_w  = m_axi_wvalid && m_axi_wready;
  assign m_r  = m_axi_rvalid && m_axi_rready;
  assign m_b  = m_axi_bvalid && m_axi_bready;

  function automatic int index_of(logic [3:0] onehot);
    for (int k = 0; k < 4; k++) if (onehot[k]) return k;
    return 0;
  endfunction

  // Model granted requests, W bursts and beats in order
  logic [81:0] ar_sent[$];
  logic [81:0] aw_sent[$];
  int w_owner[$];
  logic [DATA_W:0] w_beats[$];
  int reads_open[int];
  logic [81:0] ar_front, aw_front;
  logic [DATA_W:0] w_front;
  int owner_front;
  int ar_client, aw_client, w_client;

  assign ar_client = index_of(4'(c_ar));
  assign aw_client = index_of(4'(c_aw));
  assign w_client = index_of(4'(c_w));
  always_comb begin
    ar_front = (ar_sent.size() > 0) ? ar_sent[0] : '0;
    aw_front = (aw_sent.size() > 0) ? aw_sent[0] : '0;
    w_front = (w_beats.size() > 0) ? w_beats[0] : '0;
    owner_front = (w_owner.size() > 0) ? w_owner[0] : -1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_sent.delete();
      aw_sent.delete();
      w_owner.delete();
      w_beats.delete();
      reads_open.delete();
    end else begin
      if (m_ar) begin
        void'(ar_sent.pop_front());
        reads_open[m_axi_arid] = (reads_open.exists(m_axi_arid) ? reads_open[m_axi_arid] : 0) +
            m_axi_arlen + 1;
      end
      if (c_ar != 0)
        ar_sent.push_back({2'(ar_client), s_rd_arid[ar_client*8+:8],
                           s_rd_araddr[ar_client*64+:64], s_rd_arlen[ar_client*8+:8]});
      if (m_r && reads_open.exists(m_axi_rid)) reads_open[m_axi_rid] = reads_open[m_axi_rid] - 1;
      if (m_aw) void'(aw_sent.pop_front());
      if (c_aw != 0) begin
        aw_sent.push_back({2'(aw_client), s_wr_awid[aw_client*8+:8],
                           s_wr_awaddr[aw_client*64+:64], s_wr_awlen[aw_client*8+:8]});
        w_owner.push_back(aw_client);
      end
      if (m_w) void'(w_beats.pop_front());
      if (c_w != 0) begin
        w_beats.push_back({s_wr_wlast[w_client], s_wr_wdata[w_client*DATA_W+:DATA_W]});
        if (s_wr_wlast[w_client]) void'(w_owner.pop_front());
      end
    end
  end

  // Grants are one-hot
  a_onehot :
  assert property ($onehot0(c_ar) && $onehot0(c_aw) && $onehot0(s_wr_wready))
    checks++;
  else begin
    failures++;
    $error("memory port: grants %b %b %b", c_ar, c_aw, s_wr_wready);
  end

  // Master side holds its requests
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen}))
    checks++;
  else begin
    failures++;
    $error("memory port: AR changed while waiting");
  end

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen}))
    checks++;
  else begin
    failures++;
    $error("memory port: AW changed while waiting");
  end

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable({m_axi_wdata, m_axi_wlast}))
    checks++;
  else begin
    failures++;
    $error("memory port: W changed while waiting");
  end

  // Every client AR goes out once, in grant order, with its client in the ID
  a_ar_order :
  assert property (m_ar |-> ar_sent.size() > 0 &&
                   {m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_front)
    checks++;
  else begin
    failures++;
    $error("memory port: AR %h not the granted %h", m_axi_arid, ar_front[81:72]);
  end

  a_ar_count :
  assert property (ar_sent.size() <= 1 && aw_sent.size() <= 1 && w_beats.size() <= 1)
    checks++;
  else begin
    failures++;
    $error("memory port: requests pile up in the port");
  end

  // R beats reach only the client named by the ID
  a_r_route :
  assert property (s_rd_rvalid == ((m_axi_rvalid && resp_enable) ?
                                   NUM_RD'(1) << m_axi_rid[9:8] : '0) &&
                   c_r == (m_r ? NUM_RD'(1) << m_axi_rid[9:8] : '0))
    checks++;
  else begin
    failures++;
    $error("memory port: R of ID %h routed to %b", m_axi_rid, s_rd_rvalid);
  end

  a_r_issued :
  assert property (c_r != 0 |-> reads_open.exists(m_axi_rid) && reads_open[m_axi_rid] > 0 &&
                   s_rd_rid == m_axi_rid[7:0] && s_rd_rdata == m_axi_rdata)
    checks++;
  else begin
    failures++;
    $error("memory port: R of ID %h without an open read", m_axi_rid);
  end

  // Every AW goes out once, and W follows AW order from the granted client
  a_aw_order :
  assert property (m_aw |-> aw_sent.size() > 0 &&
                   {m_axi_awid, m_axi_awaddr, m_axi_awlen} == aw_front)
    checks++;
  else begin
    failures++;
    $error("memory port: AW %h not the granted %h", m_axi_awid, aw_front[81:72]);
  end

  a_w_owner :
  assert property (c_w != 0 |-> w_client == owner_front)
    checks++;
  else begin
    failures++;
    $error("memory port: W from client %0d while client %0d owns the burst", w_client,
           owner_front);
  end

  a_w_data :
  assert property (m_w |-> w_beats.size() > 0 && {m_axi_wlast, m_axi_wdata} == w_front)
    checks++;
  else begin
    failures++;
    $error("memory port: W beat changed on its way out");
  end

  // B reaches the client named by the ID
  a_b_route :
  assert property (s_wr_bvalid == ((m_axi_bvalid && resp_enable) ?
                                   NUM_WR'(1) << m_axi_bid[9:8] : '0) &&
                   c_b == (m_b ? NUM_WR'(1) << m_axi_bid[9:8] : '0) &&
                   (s_wr_bvalid == 0 || s_wr_bid == m_axi_bid[7:0]))
    checks++;
  else begin
    failures++;
    $error("memory port: B of ID %h routed to %b", m_axi_bid, s_wr_bvalid);
  end

  // Every R beat and B response other than OKAY is counted a cycle later
  a_mem_errors :
  assert property (cnt_mem_errors == $past(
      2'(m_r && m_axi_rresp != 2'b00) + 2'(m_b && m_axi_bresp != 2'b00)
  ))
    checks++;
  else begin
    failures++;
    $error("memory port: %0d memory errors counted", cnt_mem_errors);
  end

endmodule

bind mr_axi_port mr_axi_port_sva #(
    .DATA_W(DATA_W),
    .NUM_RD(NUM_RD),
    .NUM_WR(NUM_WR)
) u_axi_port_sva (
    .*
);
