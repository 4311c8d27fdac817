// RESP builder assertions
module mr_resp_build_chk #(
    parameter int DATA_W = 512
) (
    input logic              clk,
    input logic              rst,
    input logic              m_frame_valid,
    input logic              m_frame_ready,
    input logic [       7:0] m_frame_peer,
    input logic [      23:0] m_frame_psn,
    input logic [       6:0] m_frame_records,
    input logic [      12:0] m_frame_bytes,
    input logic              m_body_valid,
    input logic              m_body_ready,
    input logic [DATA_W-1:0] m_body_data,
    input logic              m_body_last,
    input logic              s_job_valid,
    input logic              s_job_ready,
    input logic              s_job_dup,
    input logic              rd_pending_reg,
    input logic              body_fifo_ready
);

  // Handshake stability
  a_frame_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_frame_valid && !m_frame_ready |=> m_frame_valid &&
      $stable(
      {m_frame_peer, m_frame_psn, m_frame_records, m_frame_bytes}
  ));
  a_body_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_body_valid && !m_body_ready |=> m_body_valid && $stable(
      {m_body_data, m_body_last}
  ));

  // A body beat read from the buffer always finds room in the body FIFO
  a_body_room :
  assert property (@(posedge clk) disable iff (rst) rd_pending_reg |-> body_fifo_ready);

  // An original job always finds room, because its records are within the credit
  a_job_room :
  assert property (@(posedge clk) disable iff (rst) s_job_valid && !s_job_dup |-> s_job_ready);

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

bind mr_resp_build mr_resp_build_chk #(.DATA_W(DATA_W)) u_resp_build_chk (.*);
