// Memory port proof harness
module mr_axi_port_fv (
    input wire         clk,
    input wire         rst,
    input wire [  3:0] s_rd_arvalid,
    input wire [255:0] s_rd_araddr,
    input wire [ 31:0] s_rd_arlen,
    input wire [ 31:0] s_rd_arid,
    input wire [  3:0] s_rd_rready,
    input wire [  3:0] s_wr_awvalid,
    input wire [255:0] s_wr_awaddr,
    input wire [ 31:0] s_wr_awlen,
    input wire [ 31:0] s_wr_awid,
    input wire [  3:0] s_wr_wvalid,
    input wire [ 63:0] s_wr_wdata,
    input wire [  7:0] s_wr_wstrb,
    input wire [  3:0] s_wr_wlast,
    input wire [  3:0] s_wr_bready,
    input wire         m_axi_awready,
    input wire         m_axi_wready,
    input wire [  9:0] m_axi_bid,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_arready,
    input wire [  9:0] m_axi_rid,
    input wire [ 15:0] m_axi_rdata,
    input wire [  1:0] m_axi_rresp,
    input wire         m_axi_rlast,
    input wire         m_axi_rvalid,
    input wire         pick
);

  localparam integer DATA_W = 16;

  wire [ 3:0] s_rd_arready;
  wire [ 3:0] s_rd_rvalid;
  wire [15:0] s_rd_rdata;
  wire [ 7:0] s_rd_rid;
  wire        s_rd_rlast;
  wire [ 1:0] s_rd_rresp;
  wire [ 3:0] s_wr_awready;
  wire [ 3:0] s_wr_wready;
  wire [ 3:0] s_wr_bvalid;
  wire [ 7:0] s_wr_bid;
  wire [ 1:0] s_wr_bresp;
  wire [ 9:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [ 7:0] m_axi_awlen;
  wire [ 2:0] m_axi_awsize;
  wire [ 1:0] m_axi_awburst;
  wire        m_axi_awvalid;
  wire [15:0] m_axi_wdata;
  wire [ 1:0] m_axi_wstrb;
  wire        m_axi_wlast;
  wire        m_axi_wvalid;
  wire        m_axi_bready;
  wire [ 9:0] m_axi_arid;
  wire [63:0] m_axi_araddr;
  wire [ 7:0] m_axi_arlen;
  wire [ 2:0] m_axi_arsize;
  wire [ 1:0] m_axi_arburst;
  wire        m_axi_arvalid;
  wire        m_axi_rready;
  wire        port_idle;
  wire [ 1:0] cnt_mem_errors;

  mr_axi_port #(
      .DATA_W(DATA_W),
      .NUM_RD(4),
      .NUM_WR(4)
  ) dut (
      .*
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Handshakes on both sides
  wire [3:0] c_ar = s_rd_arvalid & s_rd_arready;
  wire [3:0] c_aw = s_wr_awvalid & s_wr_awready;
  wire [3:0] c_w = s_wr_wvalid & s_wr_wready;
  wire [3:0] c_wl = c_w & s_wr_wlast;
  wire [3:0] c_r = s_rd_rvalid & s_rd_rready;
  wire [3:0] c_b = s_wr_bvalid & s_wr_bready;
  wire m_ar = m_axi_arvalid && m_axi_arready;
  wire m_aw = m_axi_awvalid && m_axi_awready;
  wire m_w = m_axi_wvalid && m_axi_wready;
  wire m_r = m_axi_rvalid && m_axi_rready;
  wire m_b = m_axi_bvalid && m_axi_bready;

  function [1:0] index_of(input [3:0] onehot);
    index_of = onehot[3] ? 2'd3 : onehot[2] ? 2'd2 : onehot[1] ? 2'd1 : 2'd0;
  endfunction

  // Count transfers on both sides
  reg [4:0] ar_in, ar_out, aw_in, aw_out, w_bursts;
  reg [7:0] w_in, w_out;

  always @(posedge clk) begin
    if (rst) begin
      ar_in    <= 5'd0;
      ar_out   <= 5'd0;
      aw_in    <= 5'd0;
      aw_out   <= 5'd0;
      w_bursts <= 5'd0;
      w_in     <= 8'd0;
      w_out    <= 8'd0;
    end else begin
      ar_in    <= ar_in + (c_ar != 4'd0);
      ar_out   <= ar_out + m_ar;
      aw_in    <= aw_in + (c_aw != 4'd0);
      aw_out   <= aw_out + m_aw;
      w_bursts <= w_bursts + (c_wl != 4'd0);
      w_in     <= w_in + (c_w != 4'd0);
      w_out    <= w_out + m_w;
    end
  end

  // Follow one chosen read address
  reg        ar_marked, ar_sent;
  reg [ 4:0] ar_index;
  reg [ 9:0] ar_id;
  reg [63:0] ar_addr;
  reg [ 7:0] ar_len;
  wire [1:0] ar_client = index_of(c_ar);

  always @(posedge clk) begin
    if (rst) begin
      ar_marked <= 1'b0;
      ar_sent   <= 1'b0;
    end else begin
      if (c_ar != 4'd0 && pick && !ar_marked) begin
        ar_marked <= 1'b1;
        ar_index  <= ar_in;
        ar_id     <= {ar_client, s_rd_arid[ar_client*8+:8]};
        ar_addr   <= s_rd_araddr[ar_client*64+:64];
        ar_len    <= s_rd_arlen[ar_client*8+:8];
      end
      if (ar_marked && m_ar && ar_out == ar_index) ar_sent <= 1'b1;
    end
  end

  // Follow one chosen write address and its burst
  reg        aw_marked, aw_sent, aw_data_done;
  reg [ 4:0] aw_index;
  reg [ 1:0] aw_client;
  reg [ 9:0] aw_id;
  reg [63:0] aw_addr;
  reg [ 7:0] aw_len;
  wire [1:0] aw_grant = index_of(c_aw);

  always @(posedge clk) begin
    if (rst) begin
      aw_marked    <= 1'b0;
      aw_sent      <= 1'b0;
      aw_data_done <= 1'b0;
    end else begin
      if (c_aw != 4'd0 && pick && !aw_marked) begin
        aw_marked <= 1'b1;
        aw_index  <= aw_in;
        aw_client <= aw_grant;
        aw_id     <= {aw_grant, s_wr_awid[aw_grant*8+:8]};
        aw_addr   <= s_wr_awaddr[aw_grant*64+:64];
        aw_len    <= s_wr_awlen[aw_grant*8+:8];
      end
      if (aw_marked && m_aw && aw_out == aw_index) aw_sent <= 1'b1;
      if (aw_marked && c_wl != 4'd0 && w_bursts == aw_index) aw_data_done <= 1'b1;
    end
  end

  // Follow one chosen write beat
  reg        w_marked, w_sent;
  reg [ 7:0] w_index;
  reg [15:0] w_data;
  reg [ 1:0] w_strb;
  reg        w_last;
  wire [1:0] w_client = index_of(c_w);

  always @(posedge clk) begin
    if (rst) begin
      w_marked <= 1'b0;
      w_sent   <= 1'b0;
    end else begin
      if (c_w != 4'd0 && pick && !w_marked) begin
        w_marked <= 1'b1;
        w_index  <= w_in;
        w_data   <= s_wr_wdata[w_client*16+:16];
        w_strb   <= s_wr_wstrb[w_client*2+:2];
        w_last   <= s_wr_wlast[w_client];
      end
      if (w_marked && m_w && w_out == w_index) w_sent <= 1'b1;
    end
  end

  // Remember the previous cycle
  reg [ 1:0] prev_errors;
  reg        prev_live;
  reg        prev_ar_wait, prev_aw_wait, prev_w_wait;
  reg [81:0] prev_ar, prev_aw;
  reg [18:0] prev_w;

  always @(posedge clk) begin
    prev_errors  <= {1'b0, m_r && (m_axi_rresp != 2'b00)} + {1'b0, m_b && (m_axi_bresp != 2'b00)};
    prev_live    <= !rst;
    prev_ar_wait <= m_axi_arvalid && !m_axi_arready;
    prev_aw_wait <= m_axi_awvalid && !m_axi_awready;
    prev_w_wait  <= m_axi_wvalid && !m_axi_wready;
    prev_ar      <= {m_axi_arid, m_axi_araddr, m_axi_arlen};
    prev_aw      <= {m_axi_awid, m_axi_awaddr, m_axi_awlen};
    prev_w       <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  end

  wire [1:0] r_client = m_axi_rid[9:8];
  wire [1:0] b_client = m_axi_bid[9:8];

  always @(posedge clk) begin
    if (!init && !rst) begin
      // Grants are one-hot and nothing is lost or duplicated
      assert ((c_ar & (c_ar - 1'b1)) == 4'd0);
      assert ((c_aw & (c_aw - 1'b1)) == 4'd0);
      assert ((s_wr_wready & (s_wr_wready - 1'b1)) == 4'd0);
      assert (ar_in - ar_out <= 5'd1);
      assert (aw_in - aw_out <= 5'd1);
      assert (w_in - w_out <= 8'd1);
      assert (aw_in - w_bursts <= 5'd16);

      // Master side holds its requests
      if (prev_live && prev_ar_wait) assert (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen} == prev_ar);
      if (prev_live && prev_aw_wait) assert (m_axi_awvalid && {m_axi_awid, m_axi_awaddr, m_axi_awlen} == prev_aw);
      if (prev_live && prev_w_wait) assert (m_axi_wvalid && {m_axi_wdata, m_axi_wstrb, m_axi_wlast} == prev_w);

      // The chosen AR goes out once, unchanged, with its client in the ID
      if (ar_marked && !ar_sent) assert (ar_index - ar_out <= 5'd1);
      if (ar_marked && !ar_sent && m_ar && ar_out == ar_index)
        assert (m_axi_arid == ar_id && m_axi_araddr == ar_addr && m_axi_arlen == ar_len);

      // R beats reach only the client named by the ID
      assert (s_rd_rvalid == ((m_axi_rvalid && dut.resp_enable) ? (4'd1 << r_client) : 4'd0));
      assert (c_r == (m_r ? (4'd1 << r_client) : 4'd0));
      if (s_rd_rvalid != 4'd0)
        assert (s_rd_rid == m_axi_rid[7:0] && s_rd_rdata == m_axi_rdata && s_rd_rlast == m_axi_rlast);

      // The chosen AW goes out once, unchanged, and its W beats come from its client
      if (aw_marked && !aw_sent) assert (aw_index - aw_out <= 5'd1);
      if (aw_marked && !aw_sent && m_aw && aw_out == aw_index)
        assert (m_axi_awid == aw_id && m_axi_awaddr == aw_addr && m_axi_awlen == aw_len);
      if (aw_marked && !aw_data_done) assert (aw_index - w_bursts <= 5'd16);
      if (aw_marked && !aw_data_done && w_bursts == aw_index && s_wr_wready != 4'd0)
        assert (s_wr_wready == (4'd1 << aw_client));

      // The chosen W beat goes out once, unchanged
      if (w_marked && !w_sent) assert (w_index - w_out <= 8'd1);
      if (w_marked && !w_sent && m_w && w_out == w_index)
        assert (m_axi_wdata == w_data && m_axi_wstrb == w_strb && m_axi_wlast == w_last);

      // B reaches the client named by the ID
      assert (s_wr_bvalid == ((m_axi_bvalid && dut.resp_enable) ? (4'd1 << b_client) : 4'd0));
      assert (c_b == (m_b ? (4'd1 << b_client) : 4'd0));
      if (s_wr_bvalid != 4'd0) assert (s_wr_bid == m_axi_bid[7:0]);

      // Every R beat and B response other than OKAY is counted a cycle later
      assert (cnt_mem_errors == prev_errors);
    end
  end

endmodule
