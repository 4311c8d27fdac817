// Atomic unit assertions
module mr_atomic_chk #(
    parameter int DATA_W = 512,
    parameter int CTX_W  = 3,
    parameter int HASH_W = 6,
    parameter int TAG_W  = 5
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    head_valid,
    input logic                    issue,
    input logic                    head_granted,
    input logic [  (1<<CTX_W)-1:0] grant_hot,
    input logic [       CTX_W-1:0] free_ctx,
    input logic [      HASH_W-1:0] head_hash,
    input logic                    head_cas,
    input logic [            63:0] head_raddr,
    input logic [            63:0] head_operand_a,
    input logic [            63:0] head_operand_b,
    input logic                    finish,
    input logic [       CTX_W-1:0] done_ctx,
    input logic [(1<<TAG_W)*7-1:0] pend_reg,
    input logic [  (1<<TAG_W)-1:0] push_tag_hot,
    input logic [  (1<<TAG_W)-1:0] finish_tag_hot,
    input logic                    m_rd_arvalid,
    input logic                    m_rd_arready,
    input logic [            63:0] m_rd_araddr,
    input logic [             7:0] m_rd_arid,
    input logic                    m_rd_rvalid,
    input logic [      DATA_W-1:0] m_rd_rdata,
    input logic [             7:0] m_rd_rid,
    input logic                    m_wr_awvalid,
    input logic                    m_wr_awready,
    input logic [            63:0] m_wr_awaddr,
    input logic [             7:0] m_wr_awid,
    input logic                    m_wr_wvalid,
    input logic                    m_wr_wready,
    input logic [      DATA_W-1:0] m_wr_wdata,
    input logic [    DATA_W/8-1:0] m_wr_wstrb,
    input logic                    m_wr_bvalid,
    input logic [             7:0] m_wr_bid
);

  localparam int CTXS = 1 << CTX_W;
  localparam int FRAMES = 1 << TAG_W;
  localparam int BEAT_SHIFT = $clog2(DATA_W / 8);

  // Own record of every context, kept from the issue and the bus
  logic [CTXS-1:0] busy;
  logic [CTXS-1:0] holds;
  logic [HASH_W-1:0] hash[CTXS];
  longint stamp[CTXS];
  longint arrivals;
  logic [63:0] raddr[CTXS];
  logic cas[CTXS];
  logic [63:0] operand_a[CTXS];
  logic [63:0] operand_b[CTXS];
  logic [63:0] old[CTXS];
  int reads[CTXS];
  int beats[CTXS];
  int aws[CTXS];
  int ws[CTXS];
  int bs[CTXS];
  int w_order[$];

  wire ar_take = m_rd_arvalid && m_rd_arready;
  wire aw_take = m_wr_awvalid && m_wr_awready;
  wire w_take = m_wr_wvalid && m_wr_wready;
  wire [CTX_W-1:0] ar_ctx = m_rd_arid[CTX_W-1:0];
  wire [CTX_W-1:0] r_ctx = m_rd_rid[CTX_W-1:0];
  wire [CTX_W-1:0] aw_ctx = m_wr_awid[CTX_W-1:0];
  wire [CTX_W-1:0] b_ctx = m_wr_bid[CTX_W-1:0];

  // Word of a beat at an address
  function automatic logic [63:0] beat_word(logic [DATA_W-1:0] beat, logic [63:0] addr);
    return beat[addr[BEAT_SHIFT-1:3]*64+:64];
  endfunction

  // Value the context must write, and whether it writes at all
  logic [63:0] w_expected;
  logic [DATA_W/8-1:0] w_strb_expected;
  logic w_match;
  logic finish_ok;
  logic issue_hash_free;
  logic [CTXS-1:0] grant_oldest;
  logic lock_clash;

  logic [CTX_W-1:0] w_ctx;
  logic w_known;

  always_comb begin
    w_known = (w_order.size() != 0);
    w_ctx = w_known ? CTX_W'(w_order[0]) : '0;
    w_expected = cas[w_ctx] ? operand_b[w_ctx] : old[w_ctx] + operand_a[w_ctx];
    w_strb_expected = {{(DATA_W / 8 - 8) {1'b0}}, 8'hFF} << (raddr[w_ctx][BEAT_SHIFT-1:3] * 8);
    w_match = (beat_word(m_wr_wdata, raddr[w_ctx]) == w_expected) &&
        (m_wr_wstrb == w_strb_expected);
    finish_ok = busy[done_ctx] && reads[done_ctx] == 1 && beats[done_ctx] == 1 &&
        aws[done_ctx] == ws[done_ctx] && bs[done_ctx] == aws[done_ctx] &&
        aws[done_ctx] == ((!cas[done_ctx] || old[done_ctx] == operand_a[done_ctx]) ? 1 : 0);
    // A head granted at once finds no other atomic of its hash, save one leaving
    issue_hash_free = 1'b1;
    for (int c = 0; c < CTXS; c++) begin
      if (busy[c] && hash[c] == head_hash && !(finish && done_ctx == CTX_W'(c)))
        issue_hash_free = 1'b0;
    end

    // A waiter is granted only when every other atomic of its hash is a younger waiter
    for (int c = 0; c < CTXS; c++) begin
      grant_oldest[c] = busy[c] && !holds[c];
      for (int d = 0; d < CTXS; d++) begin
        if (d != c && busy[d] && hash[d] == hash[c] && (holds[d] || stamp[d] < stamp[c]))
          grant_oldest[c] = 1'b0;
      end
    end

    // No two holders of one hash
    lock_clash = 1'b0;
    for (int c = 0; c < CTXS; c++) begin
      for (int d = c + 1; d < CTXS; d++) begin
        if (holds[c] && holds[d] && hash[c] == hash[d]) lock_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      holds <= '0;
      arrivals <= 0;
      w_order.delete();
    end else begin
      if (issue) begin
        busy[free_ctx] <= 1'b1;
        holds[free_ctx] <= head_granted;
        stamp[free_ctx] <= arrivals;
        arrivals <= arrivals + 1;
        hash[free_ctx] <= head_hash;
        raddr[free_ctx] <= head_raddr;
        cas[free_ctx] <= head_cas;
        operand_a[free_ctx] <= head_operand_a;
        operand_b[free_ctx] <= head_operand_b;
        reads[free_ctx] <= 0;
        beats[free_ctx] <= 0;
        aws[free_ctx] <= 0;
        ws[free_ctx] <= 0;
        bs[free_ctx] <= 0;
      end
      if (ar_take) reads[ar_ctx] <= reads[ar_ctx] + 1;
      if (m_rd_rvalid) begin
        beats[r_ctx] <= beats[r_ctx] + 1;
        old[r_ctx]   <= beat_word(m_rd_rdata, raddr[r_ctx]);
      end
      if (aw_take) begin
        aws[aw_ctx] <= aws[aw_ctx] + 1;
        w_order.push_back(int'(aw_ctx));
      end
      if (w_take && w_order.size() != 0) begin
        ws[w_ctx] <= ws[w_ctx] + 1;
        void'(w_order.pop_front());
      end
      if (m_wr_bvalid) bs[b_ctx] <= bs[b_ctx] + 1;
      for (int c = 0; c < CTXS; c++) if (grant_hot[c]) holds[c] <= 1'b1;
      if (finish) begin
        busy[done_ctx]  <= 1'b0;
        holds[done_ctx] <= 1'b0;
      end
    end
  end

  // Lock hash as documented: bit i is the XOR of RADDR bits 3 + i + HASH_W * k
  function automatic logic [HASH_W-1:0] word_hash(logic [63:0] addr);
    logic [HASH_W-1:0] folded = '0;
    for (int bit_index = 3; bit_index < 64; bit_index++)
    folded[(bit_index-3)%HASH_W] ^= addr[bit_index];
    return folded;
  endfunction

  a_lock_hash :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      issue |-> head_hash == word_hash(head_raddr));

  // Locks: one holder a hash, granted in arrival order
  a_lock_exclusive :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) !lock_clash);
  a_issue_granted :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      issue && head_granted |-> issue_hash_free);
  a_issue_waits :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      issue && !head_granted |-> !issue_hash_free);
  a_issue_free_context :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) issue |-> !busy[free_ctx]);
  for (genvar c = 0; c < CTXS; c++) begin : g_ctx
    a_grant_oldest :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        grant_hot[c] |-> grant_oldest[c]);
  end

  // A held lock never stops the head while a context is free
  a_head_taken :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      head_valid && busy != '1 |-> issue);

  // One read, at most one write and its B for each atomic
  a_read_once :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      ar_take |-> busy[ar_ctx] && holds[ar_ctx] && reads[ar_ctx] == 0 &&
      m_rd_araddr == {raddr[ar_ctx][63:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}});
  a_read_data_once :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_rvalid |-> busy[r_ctx] && reads[r_ctx] == 1 && beats[r_ctx] == 0);
  a_write_once :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      aw_take |-> busy[aw_ctx] && beats[aw_ctx] == 1 && aws[aw_ctx] == 0 &&
      m_wr_awaddr == {raddr[aw_ctx][63:BEAT_SHIFT], {BEAT_SHIFT{1'b0}}});
  a_write_data :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) w_take |-> w_known && w_match);
  a_b_once :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_bvalid |-> busy[b_ctx] && ws[b_ctx] == 1 && bs[b_ctx] == 0)
  else
    $error(
        "atomic: B for context %0d (busy %b, writes %0d, B %0d)",
        b_ctx,
        busy[b_ctx],
        ws[b_ctx],
        bs[b_ctx]
    );
  a_finish :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) finish |-> finish_ok);

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_arvalid && !m_rd_arready |=> m_rd_arvalid && $stable(
      {m_rd_araddr, m_rd_arid}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_awvalid && !m_wr_awready |=> m_wr_awvalid && $stable(
      {m_wr_awaddr, m_wr_awid}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_wvalid && !m_wr_wready |=> m_wr_wvalid && $stable(
      {m_wr_wdata, m_wr_wstrb}
  ));

  // Atomics of a frame are counted in and out without wrapping
  for (genvar t = 0; t < FRAMES; t++) begin : g_frame
    a_pend_underflow :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        finish_tag_hot[t] && !push_tag_hot[t] |-> pend_reg[t*7+:7] != 7'd0);
    a_pend_overflow :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        push_tag_hot[t] && !finish_tag_hot[t] |-> pend_reg[t*7+:7] != 7'h7F);
  end

endmodule

bind mr_atomic mr_atomic_chk #(
    .DATA_W(DATA_W),
    .CTX_W (CTX_W),
    .HASH_W(HASH_W),
    .TAG_W (TAG_W)
) u_atomic_chk (
    .clk(clk),
    .rst(rst),
    .head_valid(head_valid),
    .issue(issue),
    .head_granted(head_granted),
    .grant_hot(grant_hot),
    .free_ctx(free_ctx),
    .head_hash(head_hash),
    .head_cas(head_cas),
    .head_raddr(head_raddr),
    .head_operand_a(head_operand_a),
    .head_operand_b(head_operand_b),
    .finish(finish),
    .done_ctx(done_ctx),
    .pend_reg(pend_reg),
    .push_tag_hot(push_tag_hot),
    .finish_tag_hot(finish_tag_hot),
    .m_rd_arvalid(m_rd_arvalid),
    .m_rd_arready(m_rd_arready),
    .m_rd_araddr(m_rd_araddr),
    .m_rd_arid(m_rd_arid),
    .m_rd_rvalid(m_rd_rvalid),
    .m_rd_rdata(m_rd_rdata),
    .m_rd_rid(m_rd_rid),
    .m_wr_awvalid(m_wr_awvalid),
    .m_wr_awready(m_wr_awready),
    .m_wr_awaddr(m_wr_awaddr),
    .m_wr_awid(m_wr_awid),
    .m_wr_wvalid(m_wr_wvalid),
    .m_wr_wready(m_wr_wready),
    .m_wr_wdata(m_wr_wdata),
    .m_wr_wstrb(m_wr_wstrb),
    .m_wr_bvalid(m_wr_bvalid),
    .m_wr_bid(m_wr_bid)
);
