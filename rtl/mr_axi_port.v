// AXI4 memory master of one lane
module mr_axi_port #(
    parameter integer DATA_W = 512,
    parameter integer NUM_RD = 4,
    parameter integer NUM_WR = 4
) (
    input wire clk,
    input wire rst,

    // Read clients, client k in field k
    input  wire [   NUM_RD-1:0] s_rd_arvalid,
    output wire [   NUM_RD-1:0] s_rd_arready,
    input  wire [NUM_RD*64-1:0] s_rd_araddr,
    input  wire [ NUM_RD*8-1:0] s_rd_arlen,
    input  wire [ NUM_RD*8-1:0] s_rd_arid,
    output wire [   NUM_RD-1:0] s_rd_rvalid,
    input  wire [   NUM_RD-1:0] s_rd_rready,
    output wire [   DATA_W-1:0] s_rd_rdata,
    output wire [          7:0] s_rd_rid,
    output wire                 s_rd_rlast,
    output wire [          1:0] s_rd_rresp,

    // Write clients, client k in field k
    input  wire [         NUM_WR-1:0] s_wr_awvalid,
    output wire [         NUM_WR-1:0] s_wr_awready,
    input  wire [      NUM_WR*64-1:0] s_wr_awaddr,
    input  wire [       NUM_WR*8-1:0] s_wr_awlen,
    input  wire [       NUM_WR*8-1:0] s_wr_awid,
    input  wire [         NUM_WR-1:0] s_wr_wvalid,
    output wire [         NUM_WR-1:0] s_wr_wready,
    input  wire [  NUM_WR*DATA_W-1:0] s_wr_wdata,
    input  wire [NUM_WR*DATA_W/8-1:0] s_wr_wstrb,
    input  wire [         NUM_WR-1:0] s_wr_wlast,
    output wire [         NUM_WR-1:0] s_wr_bvalid,
    input  wire [         NUM_WR-1:0] s_wr_bready,
    output wire [                7:0] s_wr_bid,
    output wire [                1:0] s_wr_bresp,

    // AXI4 master
    output wire [         9:0] m_axi_awid,
    output wire [        63:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    output wire [  DATA_W-1:0] m_axi_wdata,
    output wire [DATA_W/8-1:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    input  wire [         9:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    output wire [         9:0] m_axi_arid,
    output wire [        63:0] m_axi_araddr,
    output wire [         7:0] m_axi_arlen,
    output wire [         2:0] m_axi_arsize,
    output wire [         1:0] m_axi_arburst,
    output wire                m_axi_arvalid,
    input  wire                m_axi_arready,
    input  wire [         9:0] m_axi_rid,
    input  wire [  DATA_W-1:0] m_axi_rdata,
    input  wire [         1:0] m_axi_rresp,
    input  wire                m_axi_rlast,
    input  wire                m_axi_rvalid,
    output wire                m_axi_rready,

    output wire       port_idle,
    output wire [1:0] cnt_mem_errors
);
  `include "mr_defs.vh"

  localparam integer RD_W = (NUM_RD > 1) ? $clog2(NUM_RD) : 1;
  localparam integer WR_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1;
  localparam integer BEAT_LOG2 = $clog2(DATA_W / 8);
  localparam [2:0] BEAT_SIZE = BEAT_LOG2[2:0];
  localparam [MR_CLIENT_W:0] RD_CLIENTS = NUM_RD[MR_CLIENT_W:0];
  localparam [MR_CLIENT_W:0] WR_CLIENTS = NUM_WR[MR_CLIENT_W:0];
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam integer OUTSTANDING_W = 12;
  localparam integer WORDER_DEPTH = 16;
  localparam integer WORDER_ADDR_W = 4;

  // Keep response readies low in reset and in the cycle after it
  reg  resp_enable_reg;
  wire resp_enable = resp_enable_reg && !rst;

  always @(posedge clk) begin
    if (rst) begin
      resp_enable_reg <= 1'b0;
    end else begin
      resp_enable_reg <= 1'b1;
    end
  end

  // Arbitrate read addresses
  reg               ar_valid_reg;
  reg  [       9:0] ar_id_reg;
  reg  [      63:0] ar_addr_reg;
  reg  [       7:0] ar_len_reg;
  wire              ar_slot_free = !ar_valid_reg || m_axi_arready;
  wire              ar_any;
  wire [  RD_W-1:0] ar_pick;
  wire [NUM_RD-1:0] ar_onehot;
  wire              ar_take = ar_slot_free && ar_any;

  mr_rr_pick #(
      .N(NUM_RD),
      .INDEX_W(RD_W)
  ) u_ar_pick (
      .clk(clk),
      .rst(rst),
      .req(s_rd_arvalid),
      .advance(ar_take),
      .grant_valid(ar_any),
      .grant_index(ar_pick),
      .grant_onehot(ar_onehot)
  );

  assign s_rd_arready = ar_slot_free ? ar_onehot : {NUM_RD{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_take) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_id_reg   <= {{(MR_CLIENT_W - RD_W) {1'b0}}, ar_pick, s_rd_arid[ar_pick*8+:8]};
      ar_addr_reg <= s_rd_araddr[ar_pick*64+:64];
      ar_len_reg  <= s_rd_arlen[ar_pick*8+:8];
    end
  end

  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = ar_len_reg;
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arvalid = ar_valid_reg && !rst;

  // Route read data by the client bits of the ID
  wire [MR_CLIENT_W-1:0] r_client = m_axi_rid[MR_AXI_ID_W-1:MR_LOCAL_ID_W];
  wire r_known = ({1'b0, r_client} < RD_CLIENTS);
  reg [NUM_RD-1:0] r_route;
  integer i;

  always @(*) begin
    for (i = 0; i < NUM_RD; i = i + 1) begin
      r_route[i] = m_axi_rvalid && resp_enable && (r_client == i[MR_CLIENT_W-1:0]);
    end
  end

  // Take and drop data of an unknown client, so the bus never hangs
  assign s_rd_rvalid = r_route;
  assign m_axi_rready = resp_enable && (r_known ? s_rd_rready[r_client[RD_W-1:0]] : 1'b1);
  assign s_rd_rdata = m_axi_rdata;
  assign s_rd_rid = m_axi_rid[MR_LOCAL_ID_W-1:0];
  assign s_rd_rlast = m_axi_rlast;
  assign s_rd_rresp = m_axi_rresp;

  // Arbitrate write addresses while the W order queue has room
  reg               aw_valid_reg;
  reg  [       9:0] aw_id_reg;
  reg  [      63:0] aw_addr_reg;
  reg  [       7:0] aw_len_reg;
  wire              worder_s_ready;
  wire              aw_slot_free = (!aw_valid_reg || m_axi_awready) && worder_s_ready;
  wire              aw_any;
  wire [  WR_W-1:0] aw_pick;
  wire [NUM_WR-1:0] aw_onehot;
  wire              aw_take = aw_slot_free && aw_any;

  mr_rr_pick #(
      .N(NUM_WR),
      .INDEX_W(WR_W)
  ) u_aw_pick (
      .clk(clk),
      .rst(rst),
      .req(s_wr_awvalid),
      .advance(aw_take),
      .grant_valid(aw_any),
      .grant_index(aw_pick),
      .grant_onehot(aw_onehot)
  );

  assign s_wr_awready = aw_slot_free ? aw_onehot : {NUM_WR{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_take) begin
      aw_valid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_id_reg   <= {{(MR_CLIENT_W - WR_W) {1'b0}}, aw_pick, s_wr_awid[aw_pick*8+:8]};
      aw_addr_reg <= s_wr_awaddr[aw_pick*64+:64];
      aw_len_reg  <= s_wr_awlen[aw_pick*8+:8];
    end
  end

  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = aw_len_reg;
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awvalid = aw_valid_reg && !rst;

  // Pass write data in AW order
  wire                   worder_valid;
  wire [       WR_W-1:0] worder_client;
  wire [WORDER_ADDR_W:0] worder_count;
  reg                    w_valid_reg;
  reg  [     DATA_W-1:0] w_data_reg;
  reg  [   DATA_W/8-1:0] w_strb_reg;
  reg                    w_last_reg;
  wire                   w_slot_free = !w_valid_reg || m_axi_wready;
  wire                   w_open = w_slot_free && worder_valid;
  wire                   w_take = w_open && s_wr_wvalid[worder_client];
  wire                   w_done = w_take && s_wr_wlast[worder_client];

  mr_fifo #(
      .WIDTH (WR_W),
      .DEPTH (WORDER_DEPTH),
      .ADDR_W(WORDER_ADDR_W)
  ) u_worder (
      .clk(clk),
      .rst(rst),
      .s_valid(aw_take),
      .s_ready(worder_s_ready),
      .s_data(aw_pick),
      .m_valid(worder_valid),
      .m_ready(w_done),
      .m_data(worder_client),
      .count(worder_count)
  );

  reg [NUM_WR-1:0] w_ready_vec;
  integer j;

  always @(*) begin
    for (j = 0; j < NUM_WR; j = j + 1) begin
      w_ready_vec[j] = w_open && (worder_client == j[WR_W-1:0]);
    end
  end

  assign s_wr_wready = w_ready_vec;

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else if (w_take) begin
      w_valid_reg <= 1'b1;
    end else if (m_axi_wready) begin
      w_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      w_data_reg <= s_wr_wdata[worder_client*DATA_W+:DATA_W];
      w_strb_reg <= s_wr_wstrb[worder_client*(DATA_W/8)+:DATA_W/8];
    end
  end

  // Reset the last flag, because it is an output the memory sees
  always @(posedge clk) begin
    if (rst) begin
      w_last_reg <= 1'b0;
    end else if (w_take) begin
      w_last_reg <= s_wr_wlast[worder_client];
    end
  end

  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg;
  assign m_axi_wlast  = w_last_reg;
  assign m_axi_wvalid = w_valid_reg && !rst;

  // Route write responses by the client bits of the ID
  wire [MR_CLIENT_W-1:0] b_client = m_axi_bid[MR_AXI_ID_W-1:MR_LOCAL_ID_W];
  wire b_known = ({1'b0, b_client} < WR_CLIENTS);
  reg [NUM_WR-1:0] b_route;
  integer n;

  always @(*) begin
    for (n = 0; n < NUM_WR; n = n + 1) begin
      b_route[n] = m_axi_bvalid && resp_enable && (b_client == n[MR_CLIENT_W-1:0]);
    end
  end

  assign s_wr_bvalid = b_route;
  assign m_axi_bready = resp_enable && (b_known ? s_wr_bready[b_client[WR_W-1:0]] : 1'b1);
  assign s_wr_bid = m_axi_bid[MR_LOCAL_ID_W-1:0];
  assign s_wr_bresp = m_axi_bresp;

  wire unused_count = &{1'b0, worder_count};

  // Count bursts from grant to the last response
  reg [OUTSTANDING_W-1:0] rd_outstanding_reg;
  reg [OUTSTANDING_W-1:0] wr_outstanding_reg;
  wire rd_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire wr_end = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (rst) begin
      rd_outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else if (ar_take && !rd_end) begin
      rd_outstanding_reg <= rd_outstanding_reg + 1'b1;
    end else if (rd_end && !ar_take) begin
      rd_outstanding_reg <= rd_outstanding_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else if (aw_take && !wr_end) begin
      wr_outstanding_reg <= wr_outstanding_reg + 1'b1;
    end else if (wr_end && !aw_take) begin
      wr_outstanding_reg <= wr_outstanding_reg - 1'b1;
    end
  end

  assign port_idle = (rd_outstanding_reg == {OUTSTANDING_W{1'b0}}) &&
      (wr_outstanding_reg == {OUTSTANDING_W{1'b0}});

  // Count R beats and B responses other than OKAY
  wire r_error = m_axi_rvalid && m_axi_rready && (m_axi_rresp != RESP_OKAY);
  wire b_error = m_axi_bvalid && m_axi_bready && (m_axi_bresp != RESP_OKAY);
  reg [1:0] mem_errors_reg;

  always @(posedge clk) begin
    if (rst) begin
      mem_errors_reg <= 2'd0;
    end else begin
      mem_errors_reg <= {r_error && b_error, r_error != b_error};
    end
  end

  assign cnt_mem_errors = mem_errors_reg;

endmodule
