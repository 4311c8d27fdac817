// RESP landing checks
module mr_resp_land_chk #(
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst,
    input logic m_wr_awvalid,
    input logic m_wr_awready,
    input logic [63:0] m_wr_awaddr,
    input logic [7:0] m_wr_awlen,
    input logic [7:0] m_wr_awid,
    input logic m_wr_wvalid,
    input logic m_wr_wready,
    input logic [DATA_W-1:0] m_wr_wdata,
    input logic [DATA_W/8-1:0] m_wr_wstrb,
    input logic m_wr_wlast,
    input logic m_img_valid,
    input logic m_img_ready,
    input logic [9:0] m_img_slot,
    input logic res_push,
    input logic res_push_ready,
    input logic awq_push,
    input logic awq_push_ready,
    input logic frame_push,
    input logic frame_push_ready,
    input logic b_fire,
    input logic [3:0] b_seq,
    input logic [127:0] outstanding_flat
);

  // Handshake stability
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_awvalid && !m_wr_awready |=>
      m_wr_awvalid && $stable(
      m_wr_awaddr
  ) && $stable(
      m_wr_awlen
  ) && $stable(
      m_wr_awid
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) m_wr_wvalid && !m_wr_wready |=>
      m_wr_wvalid && $stable(
      m_wr_wdata
  ) && $stable(
      m_wr_wstrb
  ) && $stable(
      m_wr_wlast
  ));
  a_img_hold :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) m_img_valid && !m_img_ready |=>
      m_img_valid && $stable(
      m_img_slot
  ));

  // Bursts are aligned, at most 64 beats and inside one 4 KB page
  a_aw_shape :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) m_wr_awvalid |->
      m_wr_awaddr[5:0] == 6'd0 && m_wr_awlen <= 8'd63 &&
      ({6'd0, m_wr_awaddr[11:6]} + m_wr_awlen) <= 12'd63);

  // Queues are pushed only with room
  a_result_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) res_push |-> res_push_ready);
  a_aw_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst)) awq_push |-> awq_push_ready);
  a_frame_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      frame_push |-> frame_push_ready);

  // A B response always has an outstanding burst of its frame
  a_b_known :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      b_fire |-> outstanding_flat[b_seq*8+:8] != 8'd0);

  // W beats of each burst match its AW, in AW order
  int lengths[$];
  int beat;
  always @(posedge clk) begin
    if (rst) begin
      lengths.delete();
      beat <= 0;
    end else begin
      if (m_wr_awvalid && m_wr_awready) lengths.push_back(m_wr_awlen + 1);
      if (m_wr_wvalid && m_wr_wready) begin
        if (lengths.size() != 0) begin
          a_wlast :
          assert (m_wr_wlast == (beat + 1 == lengths[0]))
          else $error("wlast at beat %0d of a %0d-beat burst", beat + 1, lengths[0]);
          if (m_wr_wlast) begin
            void'(lengths.pop_front());
            beat <= 0;
          end else begin
            beat <= beat + 1;
          end
        end
      end
    end
  end

endmodule

bind mr_resp_land mr_resp_land_chk #(
    .DATA_W(DATA_W)
) u_resp_land_chk (
    .clk(clk),
    .rst(rst),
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
    .m_img_valid(m_img_valid),
    .m_img_ready(m_img_ready),
    .m_img_slot(m_img_slot[9:0]),
    .res_push(res_push),
    .res_push_ready(res_push_ready),
    .awq_push(awq_push),
    .awq_push_ready(awq_push_ready),
    .frame_push(frame_push),
    .frame_push_ready(frame_push_ready),
    .b_fire(b_fire),
    .b_seq(b_seq),
    .outstanding_flat(outstanding_flat)
);
