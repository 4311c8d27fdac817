// Descriptor ring checks
module mr_rel_ring_chk #(
    parameter int NUM_PEERS = 32,
    parameter int OUT_W = 9
) (
    input logic clk,
    input logic rst,
    input logic dq_valid,
    input logic desc_wr_en,
    input logic frm_to_ring,
    input logic [1:0] dq_state,
    input logic [1:0] dq_new_state,
    input logic dq_write,
    input logic rchk_answer,
    input logic land_retire,
    input logic land_done_valid,
    input logic land_push_ready,
    input logic [NUM_PEERS*OUT_W-1:0] out_flat,
    input logic [NUM_PEERS*OUT_W-1:0] answered_flat,
    input logic [NUM_PEERS*24-1:0] sent_out_flat,
    input logic ack_retire,
    input logic retx_res_send,
    input logic [23:0] dq_psn,
    input logic [23:0] dq_base_psn,
    input logic [23:0] dq_sent_psn
);

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_OPEN = 2'd1;
  localparam logic [1:0] ST_ANSWERED = 2'd2;
  localparam logic [1:0] ST_RETIRED = 2'd3;

  // Descriptor moves: open to answered or retired, answered to retired, retired to free
  a_state_move :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) dq_write |->
      (dq_state == ST_OPEN && dq_new_state != ST_OPEN) ||
      (dq_state == ST_ANSWERED && (dq_new_state == ST_RETIRED || dq_new_state == ST_FREE)) ||
      (dq_state == ST_RETIRED && dq_new_state == ST_FREE));

  // A retire leaves open or answered, so no frame retires twice
  a_retire_once :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      (dq_write && !rchk_answer && dq_new_state != ST_FREE)
      |-> dq_state inside {ST_OPEN, ST_ANSWERED});

  a_one_writer :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) !(frm_to_ring && dq_valid));

  a_land_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      land_done_valid |-> land_push_ready);

  // Base never passes next and at most 256 frames are outstanding
  genvar p;
  generate
    for (p = 0; p < NUM_PEERS; p = p + 1) begin : g_peer
      a_out_bound :
      assert property (@(posedge clk) disable iff (rst || $sampled(rst))
          out_flat[p*OUT_W+:OUT_W] <= 256);
      a_answered_bound :
      assert property (@(posedge clk) disable iff (rst || $sampled(rst))
          answered_flat[p*OUT_W+:OUT_W] <= out_flat[p*OUT_W+:OUT_W]);
      // The sent PSN stays between the base and the next PSN
      a_sent_bound :
      assert property (@(posedge clk) disable iff (rst || $sampled(rst))
          sent_out_flat[p*24+:24] <= 24'(out_flat[p*OUT_W+:OUT_W]));
    end
  endgenerate

  // Only sent frames retire with OK, take a RESP or are sent again. A down
  // scan may retire frames above the sent PSN, with PEER_DOWN.
  logic [23:0] dq_offset;
  logic [23:0] dq_sent_offset;
  assign dq_offset = dq_psn - dq_base_psn;
  assign dq_sent_offset = dq_sent_psn - dq_base_psn;

  a_retire_below_sent :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) (ack_retire || land_retire) |->
      dq_offset < dq_sent_offset);
  a_answer_below_sent :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      rchk_answer |-> dq_offset < dq_sent_offset);
  a_retx_below_sent :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      retx_res_send |-> dq_offset < dq_sent_offset);

  a_land_underflow :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      land_retire |-> dq_state == ST_ANSWERED);

endmodule

bind mr_rel_ring mr_rel_ring_chk #(
    .NUM_PEERS(NUM_PEERS),
    .OUT_W(OUT_W)
) u_ring_chk (
    .clk(clk),
    .rst(rst),
    .dq_valid(dq_valid),
    .desc_wr_en(desc_wr_en),
    .frm_to_ring(frm_to_ring),
    .dq_state(dq_state),
    .dq_new_state(dq_new_state),
    .dq_write(dq_write),
    .rchk_answer(rchk_answer),
    .land_retire(land_retire),
    .land_done_valid(land_done_valid),
    .land_push_ready(land_push_ready),
    .out_flat(out_flat),
    .answered_flat(answered_flat),
    .sent_out_flat(sent_out_flat),
    .ack_retire(ack_retire),
    .retx_res_send(retx_res_send),
    .dq_psn(dq_psn),
    .dq_base_psn(dq_base_psn),
    .dq_sent_psn(dq_sent_psn)
);
