// Timing wheel checks
module mr_timer_wheel_chk #(
    parameter int NUM_PEERS = 32,
    parameter int PEER_W = 5,
    parameter int STEP_W = 4
) (
    input logic clk,
    input logic rst,
    input logic [23:0] cfg_rto,
    input logic arm_valid,
    input logic [PEER_W-1:0] arm_peer,
    input logic disarm_valid,
    input logic [PEER_W-1:0] disarm_peer,
    input logic m_exp_valid,
    input logic m_exp_ready,
    input logic [PEER_W-1:0] m_exp_peer,
    input logic wheel_idle,
    input logic [NUM_PEERS-1:0] armed_reg,
    input logic [NUM_PEERS-1:0] pending_reg
);

  // An expiry is seen at most eight steps after its deadline
  localparam int LATE_MAX = 8 << STEP_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || $sampled(rst));

  // Handshake stability
  a_exp_hold :
  assert property (m_exp_valid && !m_exp_ready |=> m_exp_valid && $stable(m_exp_peer));

  // First cycle of each presented expiry
  logic held_reg;
  logic exp_new;

  always @(posedge clk) held_reg <= !rst && m_exp_valid && !m_exp_ready;
  assign exp_new = m_exp_valid && !held_reg;

  // Per-peer events, decoded outside the generate loop so that each assertion samples its own
  logic [NUM_PEERS-1:0] arm_hit;
  logic [NUM_PEERS-1:0] disarm_hit;
  logic [NUM_PEERS-1:0] exp_hit;

  always_comb begin
    for (int p = 0; p < NUM_PEERS; p++) begin
      arm_hit[p] = arm_valid && (arm_peer == p);
      disarm_hit[p] = disarm_valid && (disarm_peer == p);
      exp_hit[p] = exp_new && (m_exp_peer == p);
    end
  end

  // Deadlines as the ports set them: cycles since the last arm, its RTO and the cycles
  // in which the expiry port was stalled
  logic [NUM_PEERS-1:0] live;
  logic [NUM_PEERS-1:0][31:0] age;
  logic [NUM_PEERS-1:0][31:0] rto;
  logic [NUM_PEERS-1:0][31:0] stalled;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PEERS; p++) begin
      if (rst) begin
        live[p] <= 1'b0;
        age[p] <= '0;
        rto[p] <= '0;
        stalled[p] <= '0;
      end else if (arm_hit[p]) begin
        live[p] <= 1'b1;
        age[p] <= 32'd1;
        rto[p] <= {8'd0, cfg_rto};
        stalled[p] <= {31'd0, !m_exp_ready};
      end else begin
        if (disarm_hit[p] || exp_hit[p]) live[p] <= 1'b0;
        age[p] <= age[p] + 32'd1;
        stalled[p] <= stalled[p] + {31'd0, !m_exp_ready};
      end
    end
  end

  for (genvar p = 0; p < NUM_PEERS; p++) begin : g_peer
    a_exp_armed :
    assert property (exp_hit[p] |-> live[p]);
    a_exp_not_early :
    assert property (exp_hit[p] |-> age[p] >= rto[p]);
    a_exp_in_time :
    assert property (live[p] |-> age[p] <= rto[p] + LATE_MAX + stalled[p]);
  end

  // A pending expiry has left the armed set
  a_armed_not_pending :
  assert property ((armed_reg & pending_reg) == '0);

  a_idle_empty :
  assert property (wheel_idle |-> live == '0 && !m_exp_valid);

endmodule

bind mr_timer_wheel mr_timer_wheel_chk #(
    .NUM_PEERS(NUM_PEERS),
    .PEER_W(PEER_W),
    .STEP_W(STEP_W)
) u_timer_wheel_chk (
    .clk(clk),
    .rst(rst),
    .cfg_rto(cfg_rto),
    .arm_valid(arm_valid),
    .arm_peer(arm_peer),
    .disarm_valid(disarm_valid),
    .disarm_peer(disarm_peer),
    .m_exp_valid(m_exp_valid),
    .m_exp_ready(m_exp_ready),
    .m_exp_peer(m_exp_peer),
    .wheel_idle(wheel_idle),
    .armed_reg(armed_reg),
    .pending_reg(pending_reg)
);
