// ACK and SACK engine of the reliability engine
module mr_rel_ack #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer OUT_W = 9,
    parameter [23:0] OPEN_PSN = 24'd0
) (
    input wire clk,
    input wire rst,

    input wire              peer_open_valid,
    input wire [PEER_W-1:0] peer_open_index,

    // Acknowledgment fields of every accepted frame
    input  wire              s_ack_valid,
    output wire              s_ack_ready,
    input  wire [PEER_W-1:0] s_ack_peer,
    input  wire [      23:0] s_ack_psn,
    input  wire [      63:0] s_ack_sack,

    // Peer state from the descriptor ring
    output wire [PEER_W-1:0] look_peer,
    input  wire [      23:0] look_base_psn,
    input  wire [ OUT_W-1:0] look_sent_low,

    // Descriptor reads
    output wire              rd_req,
    input  wire              rd_grant,
    output wire [PEER_W-1:0] rd_peer,
    output wire [      23:0] rd_psn,

    // Fast retransmission rounds
    output wire                 fast_valid,
    input  wire                 fast_ready,
    output wire [   PEER_W-1:0] fast_peer,
    output wire [         23:0] fast_psn,
    output wire [         64:0] fast_mask,
    input  wire [NUM_PEERS-1:0] fast_blocked,

    output wire ack_idle,
    output wire cnt_bad_ack,
    output wire cnt_ack_unsent,
    output wire cnt_ack_retired
);

  // ACK engine states
  localparam [2:0] A_IDLE = 3'd0;
  localparam [2:0] A_CALC1 = 3'd1;
  localparam [2:0] A_CALC2 = 3'd2;
  localparam [2:0] A_CUM = 3'd4;
  localparam [2:0] A_SACK = 3'd5;
  localparam [2:0] A_FAST = 3'd6;

  integer              p;

  // Cumulative ACK PSN per peer
  reg     [      23:0] ack_ptr                     [0:NUM_PEERS-1];

  wire    [PEER_W-1:0] open_peer = peer_open_index;

  // ACK engine registers
  reg     [       2:0] ack_state;
  reg     [PEER_W-1:0] ack_peer;
  reg     [      23:0] ack_psn;
  reg     [      23:0] ack_psn_next;
  reg     [      63:0] ack_sack;
  reg     [      23:0] ack_dist;
  reg     [      23:0] ack_ptr_dist;
  reg     [      23:0] ack_ptr_psn;
  reg     [      23:0] ack_base_psn;
  reg     [ OUT_W-1:0] ack_out;
  reg     [      23:0] ack_scan_psn;
  reg     [ OUT_W-1:0] ack_scan_left;
  reg                  bad_ack_reg;
  reg                  ack_unsent_reg;
  reg                  ack_retired_reg;
  reg     [      64:0] fast_mask_reg;
  reg                  fast_go_reg;

  // Lowest set bit of a 64-bit mask
  function [5:0] first_set64;
    input [63:0] mask;
    integer i;
    begin
      first_set64 = 6'd0;
      for (i = 63; i >= 0; i = i - 1) begin
        if (mask[i]) first_set64 = i[5:0];
      end
    end
  endfunction

  // Descriptor read requests
  // The first frame of the cumulative walk is read in the range check cycle,
  // which keeps the ACK to completion latency of a lone frame at 16 cycles.
  wire [5:0] sack_index = first_set64(ack_sack);
  wire calc_rd_req;
  wire [23:0] calc_scan_psn;
  assign rd_req = calc_rd_req || ((ack_state == A_CUM) && (ack_scan_left != {OUT_W{1'b0}})) ||
      ((ack_state == A_SACK) && (ack_sack != 64'd0));
  assign rd_psn = (ack_state == A_CALC2) ? calc_scan_psn :
      (ack_state == A_CUM) ? ack_scan_psn : ack_psn_next + {18'd0, sack_index};
  assign rd_peer = ack_peer;

  assign s_ack_ready = (ack_state == A_IDLE);
  wire ack_take = s_ack_valid && (ack_state == A_IDLE);
  wire ack_abort = peer_open_valid && (open_peer == ack_peer);
  wire ack_valid_psn = (ack_dist[23:OUT_W] == {(24 - OUT_W) {1'b0}}) &&
      (ack_dist[OUT_W-1:0] <= ack_out);
  wire ack_ptr_ok = (ack_ptr_dist[23:OUT_W] == {(24 - OUT_W) {1'b0}}) &&
      (ack_ptr_dist[OUT_W-1:0] <= ack_out);
  wire [OUT_W-1:0] ack_start = ack_ptr_ok ? ack_ptr_dist[OUT_W-1:0] : {OUT_W{1'b0}};
  wire [OUT_W-1:0] ack_span = ack_out - ack_dist[OUT_W-1:0];
  // Compare with both starts side by side, then pick
  wire ack_cum_from_ptr = (ack_dist[OUT_W-1:0] > ack_ptr_dist[OUT_W-1:0]);
  wire ack_cum_from_base = (ack_dist[OUT_W-1:0] != {OUT_W{1'b0}});
  wire ack_cum = ack_ptr_ok ? ack_cum_from_ptr : ack_cum_from_base;
  wire [OUT_W-1:0] ack_cum_left = ack_dist[OUT_W-1:0] - ack_start;
  assign calc_scan_psn = ack_ptr_ok ? ack_ptr_psn : ack_base_psn;
  assign calc_rd_req   = (ack_state == A_CALC2) && !ack_abort && ack_valid_psn && ack_cum;

  // Read the peer state in the handshake cycle. An ACK that meets the opening
  // of its peer reads it again a cycle later, after the clear.
  wire ack_open_hit = peer_open_valid && (open_peer == s_ack_peer);
  wire [PEER_W-1:0] calc_peer = (ack_state == A_IDLE) ? s_ack_peer : ack_peer;
  wire [23:0] calc_psn = (ack_state == A_IDLE) ? s_ack_psn : ack_psn;
  assign look_peer = calc_peer;

  // SACK bits at or beyond the sent PSN are ignored, and the ACK counted
  reg [63:0] sack_window;
  integer b;
  always @(*) begin
    for (b = 0; b < 64; b = b + 1) begin
      sack_window[b] = ({2'b00, b[6:0]} + 9'd1) < ack_span;
    end
  end

  wire sack_beyond = ((ack_sack & ~sack_window) != 64'd0);

  // Split a bad ACK PSN by its distance above the sent PSN
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] ack_over = ack_dist - {{(24 - OUT_W) {1'b0}}, ack_out};
  /* verilator lint_on UNUSEDSIGNAL */
  wire ack_bad_psn = (ack_state == A_CALC2) && !ack_abort && !ack_valid_psn;

  always @(posedge clk) begin
    if (rst) begin
      ack_unsent_reg  <= 1'b0;
      ack_retired_reg <= 1'b0;
    end else begin
      ack_unsent_reg  <= ack_bad_psn && !ack_over[23];
      ack_retired_reg <= ack_bad_psn && ack_over[23];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ack_state   <= A_IDLE;
      bad_ack_reg <= 1'b0;
    end else begin
      bad_ack_reg <= 1'b0;
      case (ack_state)
        A_IDLE: begin
          if (s_ack_valid) ack_state <= ack_open_hit ? A_CALC1 : A_CALC2;
        end
        A_CALC1: begin
          ack_state <= ack_abort ? A_IDLE : A_CALC2;
        end
        A_CALC2: begin
          if (ack_abort) begin
            ack_state <= A_IDLE;
          end else if (!ack_valid_psn) begin
            bad_ack_reg <= 1'b1;
            ack_state   <= A_IDLE;
          end else begin
            bad_ack_reg <= sack_beyond;
            ack_state   <= A_CUM;
          end
        end
        A_CUM: begin
          if (ack_abort) ack_state <= A_IDLE;
          else if ((ack_scan_left == {OUT_W{1'b0}}) ||
                   ((ack_scan_left == {{(OUT_W - 1) {1'b0}}, 1'b1}) && rd_grant))
            ack_state <= A_SACK;
        end
        A_SACK: begin
          if (ack_abort) ack_state <= A_IDLE;
          else if (ack_sack == 64'd0) ack_state <= fast_go_reg ? A_FAST : A_IDLE;
        end
        A_FAST: begin
          if (ack_abort || fast_ready) ack_state <= A_IDLE;
        end
        default: ack_state <= A_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (ack_take) begin
      ack_peer <= s_ack_peer;
      ack_psn  <= s_ack_psn;
      ack_sack <= s_ack_sack;
    end
    if (ack_take || (ack_state == A_CALC1)) begin
      ack_dist <= calc_psn - look_base_psn;
      ack_ptr_dist <= ack_ptr[calc_peer] - look_base_psn;
      ack_ptr_psn <= ack_ptr[calc_peer];
      ack_base_psn <= look_base_psn;
      // Frames from the base to the sent PSN, at most 256
      ack_out <= look_sent_low - look_base_psn[OUT_W-1:0];
      ack_psn_next <= calc_psn + 24'd1;
    end
    case (ack_state)
      A_CALC2: begin
        ack_scan_psn <= rd_grant ? calc_scan_psn + 24'd1 : calc_scan_psn;
        ack_scan_left <= !ack_cum ? {OUT_W{1'b0}} : rd_grant ? ack_cum_left - 1'b1 : ack_cum_left;
        ack_sack <= ack_sack & sack_window;
      end
      A_CUM: begin
        if (rd_grant) begin
          ack_scan_psn  <= ack_scan_psn + 24'd1;
          ack_scan_left <= ack_scan_left - 1'b1;
        end
      end
      A_SACK: begin
        if (rd_grant) ack_sack[sack_index] <= 1'b0;
      end
      default: ;
    endcase
  end

  // Move the cumulative pointer when the ACK passes it
  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst || (peer_open_valid && (open_peer == p[PEER_W-1:0]))) begin
        ack_ptr[p] <= OPEN_PSN;
      end else if ((ack_state == A_CALC2) && ack_valid_psn && (ack_peer == p[PEER_W-1:0]) &&
                   ack_cum) begin
        ack_ptr[p] <= ack_psn;
      end
    end
  end

  // Fast retransmission round
  // Mark the frame at the ACK PSN and every frame below the highest SACK bit
  // whose own bit is clear. The SACK bits are already limited to sent frames.
  reg [63:0] sack_below_top;
  always @(*) begin
    sack_below_top = ack_sack;
    sack_below_top = sack_below_top | (sack_below_top >> 1);
    sack_below_top = sack_below_top | (sack_below_top >> 2);
    sack_below_top = sack_below_top | (sack_below_top >> 4);
    sack_below_top = sack_below_top | (sack_below_top >> 8);
    sack_below_top = sack_below_top | (sack_below_top >> 16);
    sack_below_top = sack_below_top | (sack_below_top >> 32);
    sack_below_top = sack_below_top >> 1;
  end

  always @(posedge clk) begin
    if (ack_state == A_CUM) begin
      fast_mask_reg <= {~ack_sack & sack_below_top, 1'b1};
      fast_go_reg   <= (ack_sack != 64'd0) && !fast_blocked[ack_peer];
    end
  end

  assign fast_valid = (ack_state == A_FAST) && !ack_abort;
  assign fast_peer = ack_peer;
  assign fast_psn = ack_psn;
  assign fast_mask = fast_mask_reg;

  assign ack_idle = (ack_state == A_IDLE);
  assign cnt_bad_ack = bad_ack_reg;
  assign cnt_ack_unsent = ack_unsent_reg;
  assign cnt_ack_retired = ack_retired_reg;

endmodule
