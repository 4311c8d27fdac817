// RESP builder assertions
module mr_resp_build_chk #(
    parameter int DATA_W = 512,
    parameter int NUM_PEERS = 32
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 m_frame_valid,
    input logic                 m_frame_ready,
    input logic [          7:0] m_frame_peer,
    input logic [         23:0] m_frame_psn,
    input logic [          6:0] m_frame_records,
    input logic [         12:0] m_frame_bytes,
    input logic                 m_body_valid,
    input logic                 m_body_ready,
    input logic [   DATA_W-1:0] m_body_data,
    input logic                 m_body_last,
    input logic                 s_job_valid,
    input logic                 s_job_ready,
    input logic                 s_job_dup,
    input logic [          7:0] s_job_peer,
    input logic                 blt_pop,
    input logic [          7:0] out_peer,
    input logic [NUM_PEERS-1:0] peer_resp_busy,
    input logic                 rd_pending_reg,
    input logic                 body_fifo_ready
);

  // Handshake stability
  a_frame_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_frame_valid && !m_frame_ready |=> m_frame_valid &&
      $stable(
      {m_frame_peer, m_frame_psn, m_frame_records, m_frame_bytes}
  ));
  a_body_stable :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      m_body_valid && !m_body_ready |=> m_body_valid && $stable(
      {m_body_data, m_body_last}
  ));

  // A body beat read from the buffer always finds room in the body FIFO
  a_body_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      rd_pending_reg |-> body_fifo_ready);

  // An original job always finds room, because its records are within the credit
  a_job_room :
  assert property (@(posedge clk) disable iff (rst || $sampled(rst))
      s_job_valid && !s_job_dup |-> s_job_ready);

  // A job marks its peer busy from the second cycle after it is taken until
  // its built frame is sent or the job is dropped
  int unsigned       jobs_held   [NUM_PEERS];
  logic              job_taken_q;
  logic        [7:0] job_peer_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NUM_PEERS; p++) jobs_held[p] <= 0;
      job_taken_q <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PEERS; p++) begin
        jobs_held[p] <= jobs_held[p] + (s_job_valid && s_job_ready && s_job_peer == p) -
            (blt_pop && out_peer == p);
      end
      job_taken_q <= s_job_valid && s_job_ready;
    end
    job_peer_q <= s_job_peer;
  end

  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_job_busy
    a_job_busy :
    assert property (@(posedge clk) disable iff (rst || $sampled(rst))
        jobs_held[p] > (job_taken_q && job_peer_q == p) |-> peer_resp_busy[p])
    else $error("peer %0d not busy with %0d RESP jobs held", p, jobs_held[p]);
  end

  // Body beats of each frame match its byte count
  int unsigned want_beats [$];
  int unsigned body_beats;

  always @(posedge clk) begin
    if (rst) begin
      want_beats.delete();
      body_beats <= 0;
    end else begin
      if (m_frame_valid && m_frame_ready) want_beats.push_back((m_frame_bytes + 63) / 64);
      if (m_body_valid && m_body_ready) begin
        a_body_owner :
        assert (want_beats.size() != 0)
        else $error("body beat with no frame offered");
        if (m_body_last) begin
          if (want_beats.size() != 0) begin
            a_body_beats :
            assert (body_beats + 1 == want_beats[0])
            else $error("frame body of %0d beats, want %0d", body_beats + 1, want_beats[0]);
            void'(want_beats.pop_front());
          end
          body_beats <= 0;
        end else begin
          body_beats <= body_beats + 1;
        end
      end
    end
  end

endmodule

bind mr_resp_build mr_resp_build_chk #(
    .DATA_W(DATA_W),
    .NUM_PEERS(NUM_PEERS)
) u_resp_build_chk (.*);
