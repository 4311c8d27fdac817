// Responder assertions
module mr_responder_chk #(
    parameter int DATA_W = 512,
    parameter int NUM_PEERS = 32
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_req_valid,
    input logic                 s_req_ready,
    input logic [          7:0] s_req_src,
    input logic [         23:0] s_req_psn,
    input logic                 m_wr_awvalid,
    input logic                 m_wr_awready,
    input logic [         63:0] m_wr_awaddr,
    input logic [          7:0] m_wr_awlen,
    input logic [          7:0] m_wr_awid,
    input logic                 m_wr_wvalid,
    input logic                 m_wr_wready,
    input logic [   DATA_W-1:0] m_wr_wdata,
    input logic                 m_wr_wlast,
    input logic                 m_desc_valid,
    input logic                 m_desc_ready,
    input logic [         63:0] m_desc_raddr,
    input logic [         12:0] m_desc_length,
    input logic                 m_job_valid,
    input logic                 m_job_ready,
    input logic [          7:0] m_job_peer,
    input logic [         23:0] m_job_psn,
    input logic [          6:0] m_job_records,
    input logic [NUM_PEERS-1:0] peer_req_busy
);

  // Handshake stability
  property hold_until_ready(logic valid, logic ready, logic [127:0] payload);
    @(posedge clk) disable iff (rst || $sampled(rst)) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_stable :
  assert property (hold_until_ready(
      m_wr_awvalid, m_wr_awready, {m_wr_awaddr, m_wr_awlen, m_wr_awid}
  ));
  a_w_stable :
  assert property (hold_until_ready(m_wr_wvalid, m_wr_wready, {m_wr_wdata[127:0]}));
  a_w_last_stable :
  assert property (hold_until_ready(m_wr_wvalid, m_wr_wready, {127'd0, m_wr_wlast}));
  a_desc_stable :
  assert property (hold_until_ready(m_desc_valid, m_desc_ready, {m_desc_raddr, m_desc_length}));
  a_job_stable :
  assert property (hold_until_ready(
      m_job_valid, m_job_ready, {m_job_peer, m_job_psn, m_job_records}
  ));

  // A job at the port was taken from the request port at least two cycles before, so its peer
  // shows busy until the builder takes it
  localparam int PEER_W = $clog2(NUM_PEERS);
  a_job_peer_busy :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_job_valid |-> peer_req_busy[m_job_peer[PEER_W-1:0]]);

  // Burst rules
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_awvalid |-> m_wr_awaddr[5:0] == 6'd0);
  a_aw_len :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_awvalid |-> m_wr_awlen <= 8'd63);
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_wr_awvalid |-> ({1'b0, m_wr_awaddr[11:6]} + {1'b0, m_wr_awlen[5:0]}) <= 7'd63);

  // W beats of each burst equal AWLEN + 1
  int unsigned aw_lens [$];
  int unsigned w_count;

  always @(posedge clk) begin
    if (rst) begin
      aw_lens.delete();
      w_count <= 0;
    end else begin
      if (m_wr_awvalid && m_wr_awready) aw_lens.push_back(m_wr_awlen);
      if (m_wr_wvalid && m_wr_wready) begin
        a_w_before_aw :
        assert (aw_lens.size() != 0 || (m_wr_awvalid && m_wr_awready))
        else $error("W beat ahead of its AW");
        if (m_wr_wlast) begin
          if (aw_lens.size() != 0) begin
            a_w_count :
            assert (w_count + 1 == aw_lens[0] + 1)
            else $error("burst of %0d W beats for AWLEN %0d", w_count + 1, aw_lens[0]);
            void'(aw_lens.pop_front());
          end
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
          a_w_over :
          assert (aw_lens.size() == 0 || w_count < aw_lens[0])
          else $error("W burst longer than AWLEN + 1");
        end
      end
    end
  end

endmodule

bind mr_responder mr_responder_chk #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS)
) u_responder_chk (.*);
