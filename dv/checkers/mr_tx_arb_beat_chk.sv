// TX arbiter header patch assertions
module mr_tx_arb_beat_chk #(
    parameter integer NUM_PEERS = 32,
    parameter logic [23:0] OPEN_PSN = 24'd0
) (
    input logic clk,
    input logic rst,

    input logic        peer_open_valid,
    input logic [ 7:0] peer_open_index,
    input logic [ 7:0] ack_rd_peer,
    input logic [23:0] ack_rd_psn,
    input logic [63:0] ack_rd_sack,
    input logic        take_head,
    input logic [ 7:0] h_peer,
    input logic [23:0] h_ack_psn,
    input logic [63:0] h_sack
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Follow the window read, whose state shows a cycle after ack_rd_peer
  logic [7:0] rd_peer_q;
  logic       rd_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= 1'b1;
      rd_peer_q  <= ack_rd_peer;
    end
  end

  // ACK state after an open. A header takes the last window state read for
  // its peer since the peer last opened, or the open state (OPEN_PSN and an
  // empty SACK) while no such read has landed. A read issued in or before
  // the open cycle shows the old session.
  logic                 rd_open_q;
  logic                 rd_new;
  logic [NUM_PEERS-1:0] state_known;
  logic [         23:0] state_psn   [NUM_PEERS];
  logic [         63:0] state_sack  [NUM_PEERS];
  logic                 want_known;
  logic [         23:0] want_psn;
  logic [         63:0] want_sack;

  assign rd_new = rd_valid_q && rd_peer_q < NUM_PEERS && !rd_open_q &&
      !(peer_open_valid && peer_open_index == rd_peer_q);

  always_comb begin
    want_known = 1'b0;
    want_psn   = 24'd0;
    want_sack  = 64'd0;
    if (h_peer < NUM_PEERS) begin
      if (peer_open_valid && peer_open_index == h_peer) begin
        want_known = 1'b1;
        want_psn   = OPEN_PSN;
      end else if (rd_new && rd_peer_q == h_peer) begin
        want_known = 1'b1;
        want_psn   = ack_rd_psn;
        want_sack  = ack_rd_sack;
      end else begin
        want_known = state_known[h_peer];
        want_psn   = state_psn[h_peer];
        want_sack  = state_sack[h_peer];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_open_q   <= 1'b0;
      state_known <= '0;
    end else begin
      rd_open_q <= peer_open_valid && peer_open_index == ack_rd_peer;
      for (int q = 0; q < NUM_PEERS; q++) begin
        if (peer_open_valid && peer_open_index == q) begin
          state_known[q] <= 1'b1;
          state_psn[q]   <= OPEN_PSN;
          state_sack[q]  <= 64'd0;
        end else if (rd_new && rd_peer_q == q) begin
          state_known[q] <= 1'b1;
          state_psn[q]   <= ack_rd_psn;
          state_sack[q]  <= ack_rd_sack;
        end
      end
    end
  end

  a_ack_state_open :
  assert property (take_head && want_known |-> h_ack_psn == want_psn && h_sack == want_sack)
  else
    $error(
        "tx: header to peer %0d bound with ACK PSN %06h, want %06h of its current session",
        $sampled(
            h_peer
        ),
        $sampled(
            h_ack_psn
        ),
        $sampled(
            want_psn
        )
    );
endmodule

bind mr_tx_arb_beat mr_tx_arb_beat_chk #(
    .NUM_PEERS(NUM_PEERS),
    .OPEN_PSN (OPEN_PSN)
) u_tx_arb_beat_chk (.*);
