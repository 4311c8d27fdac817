// Fetcher checks
module mr_sq_fetch_chk #(
    parameter int DATA_W = 512,
    parameter int SLOT_W = 10
) (
    input logic clk,
    input logic rst,
    input logic [3:0] cfg_sq_size_log2,
    input logic [15:0] sq_head,
    input logic m_rd_arvalid,
    input logic m_rd_arready,
    input logic [63:0] m_rd_araddr,
    input logic [7:0] m_rd_arlen,
    input logic m_rd_rvalid,
    input logic m_rd_rready,
    input logic m_rd_rlast,
    input logic m_wqe_valid,
    input logic m_wqe_ready,
    input logic [SLOT_W-1:0] m_wqe_slot,
    input logic [255:0] m_wqe_header,
    input logic [15:0] ar_end,
    input logic ar_current,
    input logic desc_valid,
    input logic beat_last,
    input logic [DATA_W/256-1:0] lane_push,
    input logic [DATA_W/256-1:0] lane_ready,
    input logic [6:0] reserved,
    input logic img_wr_valid,
    input logic [SLOT_W-1:0] img_wr_slot,
    input logic [DATA_W/256-1:0] img_wr_block_en
);

  localparam int BEAT_BYTES = DATA_W / 8;

  // Quiet in reset and the cycle after
  a_ar_reset :
  assert property (@(posedge clk) $past(rst) |-> !m_rd_arvalid && !m_rd_rready && !m_wqe_valid);

  // AR holds until accepted
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_rd_arvalid && !m_rd_arready |=> m_rd_arvalid && $stable(
      m_rd_araddr
  ) && $stable(
      m_rd_arlen
  ));

  // Bursts are beat aligned and stay inside a 4 KB page
  a_ar_page :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_rd_arvalid |-> (m_rd_araddr % BEAT_BYTES == 0) &&
      ((m_rd_araddr >> 12) == ((m_rd_araddr + (m_rd_arlen + 1) * BEAT_BYTES - 1) >> 12)));

  // Never fetch beyond head plus ring size
  a_ar_window :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_rd_arvalid && m_rd_arready && ar_current |->
      (16'(ar_end - sq_head) <= (17'd1 << cfg_sq_size_log2)));

  // Every beat belongs to a burst, and RLAST marks its end
  a_r_desc :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_rd_rvalid && m_rd_rready |-> desc_valid);
  a_r_last :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_rd_rvalid && m_rd_rready && desc_valid |-> m_rd_rlast == beat_last);

  // Header queues are never pushed when full, and reservations stay in range
  a_lane_space :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      (lane_push & ~lane_ready) == '0);
  a_reserved :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) reserved <= 7'd64);

  // Header holds until taken
  a_wqe_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_wqe_valid && !m_wqe_ready |=> m_wqe_valid && $stable(
      m_wqe_slot
  ) && $stable(
      m_wqe_header
  ));

  // A header is offered only once every block of its WQE has been written in
  // an earlier cycle. The image registers its write port and not its read
  // port, so a block written in the cycle of the offer would be missed by a
  // read in the next cycle.
  function automatic logic wqe_written(
      input logic [3:0] size_log2, input logic [SLOT_W-1:0] slot, input logic [7:0] field,
      input logic wr_valid, input logic [SLOT_W-1:0] wr_slot,
      input logic [DATA_W/256-1:0] wr_block_en);
    logic [SLOT_W-1:0] mask;
    logic [SLOT_W-1:0] blocks;
    logic [SLOT_W-1:0] offset;
    mask = ~({SLOT_W{1'b1}} << size_log2);
    blocks = (field >= 8'd1 && field <= 8'd4) ? SLOT_W'(field) : SLOT_W'(1);
    wqe_written = 1'b0;
    for (int j = 0; j < DATA_W / 256; j++) begin
      offset = (wr_slot + SLOT_W'(j) - slot) & mask;
      if (wr_valid && wr_block_en[j] && offset < blocks) wqe_written = 1'b1;
    end
  endfunction

  a_wqe_written :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
    m_wqe_valid |-> !wqe_written(
      cfg_sq_size_log2, m_wqe_slot, m_wqe_header[16+:8], img_wr_valid, img_wr_slot, img_wr_block_en
  ));

endmodule

bind mr_sq_fetch mr_sq_fetch_chk #(
    .DATA_W(DATA_W),
    .SLOT_W(SLOT_W)
) u_sq_fetch_chk (
    .clk(clk),
    .rst(rst),
    .cfg_sq_size_log2(cfg_sq_size_log2),
    .sq_head(sq_head),
    .m_rd_arvalid(m_rd_arvalid),
    .m_rd_arready(m_rd_arready),
    .m_rd_araddr(m_rd_araddr),
    .m_rd_arlen(m_rd_arlen),
    .m_rd_rvalid(m_rd_rvalid),
    .m_rd_rready(m_rd_rready),
    .m_rd_rlast(m_rd_rlast),
    .m_wqe_valid(m_wqe_valid),
    .m_wqe_ready(m_wqe_ready),
    .m_wqe_slot(m_wqe_slot),
    .m_wqe_header(m_wqe_header),
    .ar_end(ar_end_reg),
    .ar_current(ar_current),
    .desc_valid(desc_valid),
    .beat_last(beat_last),
    .lane_push(hdr_found & {(DATA_W / 256) {wr_valid_reg}}),
    .lane_ready(lane_ready),
    .reserved(reserved_reg),
    .img_wr_valid(img_wr_valid),
    .img_wr_slot(img_wr_slot),
    .img_wr_block_en(img_wr_block_en)
);
