// Atomic lock table proof harness
module mr_atomic_fv (
    input wire         clk,
    input wire         rst,
    input wire         s_atom_valid,
    input wire [  1:0] s_atom_tag,
    input wire [  7:0] s_atom_src,
    input wire         s_atom_cas,
    input wire [ 15:0] s_atom_aseq,
    input wire [ 63:0] s_atom_raddr,
    input wire [ 63:0] s_atom_operand_a,
    input wire [ 63:0] s_atom_operand_b,
    input wire         m_rd_arready,
    input wire         m_rd_rvalid,
    input wire [127:0] m_rd_rdata,
    input wire [  7:0] m_rd_rid,
    input wire [  1:0] m_rd_rresp,
    input wire         m_wr_awready,
    input wire         m_wr_wready,
    input wire         m_wr_bvalid,
    input wire [  7:0] m_wr_bid,
    input wire [  1:0] m_wr_bresp,
    input wire         cache_rd_en,
    input wire [  4:0] cache_rd_index
);

  localparam integer DATA_W = 128;
  localparam integer CTX_W = 2;
  localparam integer CTXS = 1 << CTX_W;
  localparam integer HASH_W = 2;
  localparam integer LOCKS = 1 << HASH_W;
  localparam integer TAG_W = 2;

  // Reduced-size unit: four contexts, four locks, two words a beat
  wire                s_atom_ready;
  wire [         3:0] frame_busy;
  wire                m_rd_arvalid;
  wire [        63:0] m_rd_araddr;
  wire [         7:0] m_rd_arlen;
  wire [         7:0] m_rd_arid;
  wire                m_rd_rready;
  wire                m_wr_awvalid;
  wire [        63:0] m_wr_awaddr;
  wire [         7:0] m_wr_awlen;
  wire [         7:0] m_wr_awid;
  wire                m_wr_wvalid;
  wire [  DATA_W-1:0] m_wr_wdata;
  wire [DATA_W/8-1:0] m_wr_wstrb;
  wire                m_wr_wlast;
  wire                m_wr_bready;
  wire [        15:0] cache_rd_aseq;
  wire [        63:0] cache_rd_value;
  wire                atomic_idle;

  mr_atomic #(
      .DATA_W(DATA_W),
      .PEER_W(1),
      .TAG_W (TAG_W),
      .CTX_W (CTX_W),
      .HASH_W(HASH_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_atom_valid(s_atom_valid),
      .s_atom_ready(s_atom_ready),
      .s_atom_tag(s_atom_tag),
      .s_atom_src(s_atom_src),
      .s_atom_cas(s_atom_cas),
      .s_atom_aseq(s_atom_aseq),
      .s_atom_raddr(s_atom_raddr),
      .s_atom_operand_a(s_atom_operand_a),
      .s_atom_operand_b(s_atom_operand_b),
      .frame_busy(frame_busy),
      .m_rd_arvalid(m_rd_arvalid),
      .m_rd_arready(m_rd_arready),
      .m_rd_araddr(m_rd_araddr),
      .m_rd_arlen(m_rd_arlen),
      .m_rd_arid(m_rd_arid),
      .m_rd_rvalid(m_rd_rvalid),
      .m_rd_rready(m_rd_rready),
      .m_rd_rdata(m_rd_rdata),
      .m_rd_rid(m_rd_rid),
      .m_rd_rlast(1'b1),
      .m_rd_rresp(m_rd_rresp),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr(m_wr_awaddr),
      .m_wr_awlen(m_wr_awlen),
      .m_wr_awid(m_wr_awid),
      .m_wr_wvalid(m_wr_wvalid),
      .m_wr_wready(m_wr_wready),
      .m_wr_wdata(m_wr_wdata),
      .m_wr_wstrb(m_wr_wstrb),
      .m_wr_wlast(m_wr_wlast),
      .m_wr_bvalid(m_wr_bvalid),
      .m_wr_bready(m_wr_bready),
      .m_wr_bid(m_wr_bid),
      .m_wr_bresp(m_wr_bresp),
      .cache_rd_en(cache_rd_en),
      .cache_rd_peer(1'b0),
      .cache_rd_index(cache_rd_index),
      .cache_rd_aseq(cache_rd_aseq),
      .cache_rd_value(cache_rd_value),
      .atomic_idle(atomic_idle)
  );

  // Start from reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (rst);

  // Memory side: R and B only for a request that is waiting for one, W after its AW
  reg  [ CTXS-1:0] read_open;
  reg  [ CTXS-1:0] write_open;
  reg              aw_ahead;

  wire [CTX_W-1:0] r_ctx = m_rd_rid[CTX_W-1:0];
  wire [CTX_W-1:0] b_ctx = m_wr_bid[CTX_W-1:0];
  wire [CTX_W-1:0] ar_ctx = m_rd_arid[CTX_W-1:0];
  wire [CTX_W-1:0] aw_ctx = m_wr_awid[CTX_W-1:0];
  wire             ar_take = m_rd_arvalid && m_rd_arready;
  wire             aw_take = m_wr_awvalid && m_wr_awready;
  wire             w_take = m_wr_wvalid && m_wr_wready;

  always @(*) begin
    if (!rst) begin
      if (m_rd_rvalid) assume (read_open[r_ctx] && m_rd_rid[7:CTX_W] == 0);
      if (m_wr_bvalid) assume (write_open[b_ctx] && m_wr_bid[7:CTX_W] == 0);
      if (m_wr_wready) assume (aw_ahead);
    end
  end

  integer c;
  always @(posedge clk) begin
    if (rst) begin
      read_open  <= {CTXS{1'b0}};
      write_open <= {CTXS{1'b0}};
      aw_ahead   <= 1'b0;
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        if (ar_take && ar_ctx == c) read_open[c] <= 1'b1;
        else if (m_rd_rvalid && r_ctx == c) read_open[c] <= 1'b0;
        if (w_take && aw_ctx == c) write_open[c] <= 1'b1;
        else if (m_wr_bvalid && b_ctx == c) write_open[c] <= 1'b0;
      end
      if (aw_take) aw_ahead <= 1'b1;
      else if (w_take) aw_ahead <= 1'b0;
    end
  end

  // Context states
  localparam [2:0] CTX_FREE = 3'd0;
  localparam [2:0] CTX_READ = 3'd1;
  localparam [2:0] CTX_BRESP = 3'd3;
  localparam [2:0] CTX_WAIT = 3'd5;
  localparam [2:0] CTX_LOCKED = 3'd6;

  // Arrival order of the contexts: older[a][b] while a came before b and both are held
  reg [CTXS-1:0] older[0:CTXS-1];
  reg [CTXS-1:0] stays;
  reg [CTXS-1:0] holds;
  reg [CTXS-1:0] same[0:CTXS-1];
  reg pair_clash;
  reg head_clear;
  reg any_free;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < CTXS; i = i + 1) begin
      stays[i] = (dut.ctx_state_reg[i] != CTX_FREE) && !(dut.finish && dut.done_ctx == i);
      holds[i] = (dut.ctx_state_reg[i] != CTX_FREE) && (dut.ctx_state_reg[i] != CTX_WAIT);
    end
    pair_clash = 1'b0;
    head_clear = 1'b1;
    any_free   = 1'b0;
    for (i = 0; i < CTXS; i = i + 1) begin
      if (stays[i] && dut.ctx_hash_reg[i] == dut.head_hash) head_clear = 1'b0;
      if (dut.ctx_state_reg[i] == CTX_FREE) any_free = 1'b1;
      for (j = 0; j < CTXS; j = j + 1) begin
        same[i][j] = (i != j) && (dut.ctx_state_reg[i] != CTX_FREE) &&
            (dut.ctx_state_reg[j] != CTX_FREE) && (dut.ctx_hash_reg[i] == dut.ctx_hash_reg[j]);
        if (same[i][j] && holds[i] && holds[j]) pair_clash = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < CTXS; i = i + 1) older[i] <= {CTXS{1'b0}};
    end else begin
      for (i = 0; i < CTXS; i = i + 1) begin
        for (j = 0; j < CTXS; j = j + 1) begin
          if (dut.issue && dut.free_ctx == j) older[i][j] <= stays[i];
          else if (dut.issue && dut.free_ctx == i) older[i][j] <= 1'b0;
          else if (!stays[i] || !stays[j]) older[i][j] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!init && !rst) begin
      // One holder a lock
      assert (!pair_clash);

      // A head is granted at once only when no other atomic of its hash stays
      if (dut.issue) assert (dut.ctx_state_reg[dut.free_ctx] == CTX_FREE);
      if (dut.issue) assert (dut.head_granted == head_clear);

      for (i = 0; i < CTXS; i = i + 1) begin
        // A waiter is granted only when every other atomic of its hash is a younger waiter
        if (dut.grant_hot[i]) begin
          assert (dut.ctx_state_reg[i] == CTX_WAIT);
          for (j = 0; j < CTXS; j = j + 1) begin
            if (same[i][j]) assert (dut.ctx_state_reg[j] == CTX_WAIT && older[i][j]);
          end
        end

        // Each context waits for exactly the older atomics of its hash
        for (j = 0; j < CTXS; j = j + 1) begin
          assert (dut.ahead_reg[i][j] == (same[i][j] && older[j][i]));
          if (dut.ctx_state_reg[i] == CTX_FREE || dut.ctx_state_reg[j] == CTX_FREE || i == j) begin
            assert (!older[i][j]);
          end else begin
            assert (older[i][j] != older[j][i]);
          end
          if (same[i][j] && holds[j]) assert (older[j][i]);
        end
        if (holds[i]) assert (dut.ahead_reg[i] == {CTXS{1'b0}});
      end

      // A free context never stops the head
      if (dut.head_valid && any_free) assert (dut.issue);

      // Only a reading context has a read or read data in flight
      for (i = 0; i < CTXS; i = i + 1) begin
        assert (dut.ctx_state_reg[i] <= CTX_LOCKED);
        if (read_open[i]) assert (dut.ctx_state_reg[i] == CTX_READ);
        if (write_open[i]) assert (dut.ctx_state_reg[i] == CTX_BRESP);
      end
      if (dut.ar_valid_reg) begin
        assert (dut.ctx_state_reg[dut.ar_ctx_reg] == CTX_READ && !read_open[dut.ar_ctx_reg]);
      end
      if (dut.c1_valid_reg) assert (dut.ctx_state_reg[dut.c1_ctx_reg] == CTX_READ);
      if (dut.c2_valid_reg) assert (dut.ctx_state_reg[dut.c2_ctx_reg] == CTX_READ);

      // Only a context waiting for its B has a write in flight
      if (dut.aw_valid_reg || dut.w_valid_reg || aw_ahead) begin
        assert (dut.ctx_state_reg[dut.aw_ctx_reg] == CTX_BRESP && !write_open[dut.aw_ctx_reg]);
      end
      if (aw_ahead) assert (dut.w_valid_reg && !dut.aw_valid_reg);
      if (dut.aw_valid_reg) assert (dut.w_valid_reg);
    end
  end

endmodule
