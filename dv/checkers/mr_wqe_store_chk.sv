// WQE image checks
module mr_wqe_store_chk #(
    parameter int BANKS = 4,
    parameter int ROW_W = 8
) (
    input logic clk,
    input logic rst,
    input logic s_rd0_valid,
    input logic s_rd0_ready,
    input logic s_rd1_valid,
    input logic s_rd1_ready,
    input logic rd0_rvalid,
    input logic rd1_rvalid,
    input logic [BANKS-1:0] bank_wr_en,
    input logic [BANKS*ROW_W-1:0] bank_wr_row,
    input logic [BANKS-1:0] bank_rd_en,
    input logic [BANKS-1:0] bank_rd_head,
    input logic [BANKS*ROW_W-1:0] bank_rd_row
);

  // Cycles since reset, so that no check compares values from both sides of it
  int settled = 0;
  always @(posedge clk) settled <= rst ? 0 : (settled < 3 ? settled + 1 : settled);

  // Data exactly two cycles after a read accepted out of reset
  a_rd0_latency :
  assert property (@(posedge clk) disable iff (rst || settled <= 2) rd0_rvalid == $past(
      s_rd0_valid && s_rd0_ready && !rst, 2
  ));
  a_rd1_latency :
  assert property (@(posedge clk) disable iff (rst || settled <= 2) rd1_rvalid == $past(
      s_rd1_valid && s_rd1_ready && !rst, 2
  ));

  // Port 1 is never refused
  a_rd1_ready :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) s_rd1_valid |-> s_rd1_ready);

  // No header read meets a write still in the bank's input register, which
  // it would miss because the read port is not registered. Port 0 also reads
  // the three blocks after the header, which can belong to a later WQE still
  // being written, so the other blocks of a WQE are checked at the fetcher.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_read_after_write :
    assert property (@(posedge clk) disable iff (rst || settled <= 1)
        bank_rd_head[b] && $past(bank_wr_en[b] && !rst) |->
        bank_rd_row[b*ROW_W+:ROW_W] != $past(bank_wr_row[b*ROW_W+:ROW_W]));
  end

  // Count the reads that matter to the check above
  c_read_after_write :
  cover property (@(posedge clk) disable iff (rst || $sampled(rst))
      |(bank_rd_head & $past(bank_wr_en)));

endmodule

bind mr_wqe_store mr_wqe_store_chk #(
    .BANKS(BANKS),
    .ROW_W(ROW_W)
) u_wqe_store_chk (
    .clk(clk),
    .rst(rst),
    .s_rd0_valid(s_rd0_valid),
    .s_rd0_ready(s_rd0_ready),
    .s_rd1_valid(s_rd1_valid),
    .s_rd1_ready(s_rd1_ready),
    .rd0_rvalid(rd0_rvalid),
    .rd1_rvalid(rd1_rvalid),
    .bank_wr_en(bank_wr_en),
    .bank_wr_row(bank_wr_row),
    .bank_rd_en(bank_rd_en),
    .bank_rd_head(bank_rd_head),
    .bank_rd_row(bank_rd_row)
);
