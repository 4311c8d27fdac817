// Retransmission of the reliability engine
module mr_rel_retx #(
    parameter integer NUM_PEERS = 32,
    parameter integer PEER_W = 5,
    parameter integer SLOT_W = 10
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_rto,
    input wire [23:0] cfg_probe,
    input wire [ 3:0] cfg_retry_limit,

    input wire              peer_open_valid,
    input wire [PEER_W-1:0] peer_open_index,
    input wire              peer_down_valid,
    input wire [PEER_W-1:0] peer_down_index,

    // Deadline events of the ring
    input wire              tmr_sent_valid,
    input wire [PEER_W-1:0] tmr_sent_peer,
    input wire              tmr_adv_valid,
    input wire [PEER_W-1:0] tmr_adv_peer,

    // Ring state of the peers being looked up
    output wire [PEER_W-1:0] exp_look_peer,
    input  wire [      23:0] exp_look_base_psn,
    input  wire              exp_look_any_sent,
    output wire [PEER_W-1:0] adv_look_peer,
    input  wire              adv_look_any_sent,

    // Deadline wheel
    output wire              arm_valid,
    output wire [PEER_W-1:0] arm_peer,
    output wire [      23:0] arm_time,
    output wire              disarm_valid,
    output wire [PEER_W-1:0] disarm_peer,
    input  wire              s_exp_valid,
    output wire              s_exp_ready,
    input  wire [PEER_W-1:0] s_exp_peer,

    // Fast retransmission rounds of the ACK engine
    input  wire                 fast_valid,
    output wire                 fast_ready,
    input  wire [   PEER_W-1:0] fast_peer,
    input  wire [         23:0] fast_psn,
    input  wire [         64:0] fast_mask,
    output wire [NUM_PEERS-1:0] fast_blocked,

    // Descriptor reads
    output wire              rd_req,
    input  wire              rd_grant,
    output wire [PEER_W-1:0] rd_peer,
    output wire [      23:0] rd_psn,
    output wire              rd_timeout,

    // Read results: res_send when the frame was still open
    input wire              res_valid,
    input wire              res_send,
    input wire [PEER_W-1:0] res_peer,
    input wire [      23:0] res_psn,
    input wire [SLOT_W-1:0] res_head,
    input wire [       6:0] res_count,
    input wire              res_timeout,

    // Frames to send again
    output wire              m_retx_valid,
    input  wire              m_retx_ready,
    output wire [       7:0] m_retx_peer,
    output wire [      23:0] m_retx_psn,
    output wire [SLOT_W-1:0] m_retx_head_slot,
    output wire [       6:0] m_retx_count,

    // Build hold of the frame whose copy the packer has taken
    input  wire              retx_fetched,
    output wire              hold_valid,
    output wire [SLOT_W-1:0] hold_slot,

    output wire                 hw_down_valid,
    output wire [          7:0] hw_down_index,
    output wire [NUM_PEERS-1:0] retry_exceeded,
    output wire [NUM_PEERS-1:0] retx_busy,
    output wire                 retx_idle,
    output wire                 cnt_timeout,
    output wire                 cnt_retx_timeout,
    output wire                 cnt_retx_sack
);

  // Round queue entry
  localparam integer Q_PEER = 0;
  localparam integer Q_PSN = Q_PEER + PEER_W;
  localparam integer Q_MASK = Q_PSN + 24;
  localparam integer Q_TIMEOUT = Q_MASK + 65;
  localparam integer Q_PROBE = Q_TIMEOUT + 1;
  localparam integer Q_W = Q_PROBE + 1;
  localparam integer Q_ADDR_W = 2;
  localparam integer Q_DEPTH = 1 << Q_ADDR_W;

  integer p;

  wire [NUM_PEERS-1:0] one_peer = {{(NUM_PEERS - 1) {1'b0}}, 1'b1};
  wire [NUM_PEERS-1:0] open_mask = peer_open_valid ? (one_peer << peer_open_index) :
      {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] down_mask = peer_down_valid ? (one_peer << peer_down_index) :
      {NUM_PEERS{1'b0}};

  // Lowest set bit of a peer mask
  function [PEER_W-1:0] first_peer;
    input [NUM_PEERS-1:0] mask;
    integer i;
    begin
      first_peer = {PEER_W{1'b0}};
      for (i = NUM_PEERS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) first_peer = i[PEER_W-1:0];
      end
    end
  endfunction

  // Peers that are up
  reg [NUM_PEERS-1:0] live_reg;
  always @(posedge clk) begin
    if (rst) live_reg <= {NUM_PEERS{1'b0}};
    else live_reg <= (live_reg & ~down_mask) | open_mask;
  end

  // Expiry stage
  reg               exp_valid_reg;
  reg  [PEER_W-1:0] exp_peer_reg;
  reg               exp_probe_reg;
  reg  [       3:0] retry_count                              [0:NUM_PEERS-1];

  wire              q_push_ready;
  wire [Q_ADDR_W:0] q_count;
  wire              q_room = (q_count < Q_DEPTH[Q_ADDR_W:0]);

  // Take an expiry only with room for it and a fast round of the same cycle
  assign s_exp_ready = !exp_valid_reg && (q_count < Q_DEPTH[Q_ADDR_W:0] - 1'b1);
  wire exp_take = s_exp_valid && s_exp_ready;

  // Peers whose deadline in the wheel is a probe
  reg [NUM_PEERS-1:0] probe_armed_reg;
  wire exp_take_probe = probe_armed_reg[s_exp_peer];

  always @(posedge clk) begin
    if (rst) exp_valid_reg <= 1'b0;
    else exp_valid_reg <= exp_take;
  end

  always @(posedge clk) begin
    if (rst) exp_probe_reg <= 1'b0;
    else if (exp_take) exp_probe_reg <= exp_take_probe;
  end

  always @(posedge clk) begin
    if (exp_take) exp_peer_reg <= s_exp_peer;
  end

  assign exp_look_peer = exp_peer_reg;
  wire exp_live = exp_valid_reg && live_reg[exp_peer_reg] && !open_mask[exp_peer_reg] &&
      !down_mask[exp_peer_reg];
  // A probe sends the oldest frame whatever its retry count. The count can
  // pass the limit when expiries wait for the packer and each of their rounds
  // sends, so the limit is reached at or above it.
  wire exp_at_limit = (retry_count[exp_peer_reg] >= cfg_retry_limit) && !exp_probe_reg;
  wire exp_down = exp_live && exp_at_limit;
  wire exp_rearm = exp_live && !exp_at_limit;
  wire exp_push = exp_rearm && exp_look_any_sent;

  // Report the retry limit to the register file
  reg hw_down_valid_reg;
  reg [7:0] hw_down_index_reg;
  reg timeout_reg;
  reg [NUM_PEERS-1:0] exceeded_reg;

  always @(posedge clk) begin
    if (rst) begin
      hw_down_valid_reg <= 1'b0;
      timeout_reg <= 1'b0;
      exceeded_reg <= {NUM_PEERS{1'b0}};
    end else begin
      hw_down_valid_reg <= exp_down;
      timeout_reg <= exp_take;
      exceeded_reg <= (exceeded_reg | (exp_down ? (one_peer << exp_peer_reg) :
          {NUM_PEERS{1'b0}})) & ~open_mask;
    end
  end

  always @(posedge clk) begin
    if (exp_down) hw_down_index_reg <= {{(8 - PEER_W) {1'b0}}, exp_peer_reg};
  end

  assign hw_down_valid = hw_down_valid_reg;
  assign hw_down_index = hw_down_index_reg;
  assign retry_exceeded = exceeded_reg;
  assign cnt_timeout = timeout_reg;

  // Base advances: look up the peer a cycle later, once the base has moved
  reg adv_valid_reg;
  reg [PEER_W-1:0] adv_peer_reg;

  always @(posedge clk) begin
    if (rst) adv_valid_reg <= 1'b0;
    else adv_valid_reg <= tmr_adv_valid;
  end

  always @(posedge clk) begin
    if (tmr_adv_valid) adv_peer_reg <= tmr_adv_peer;
  end

  assign adv_look_peer = adv_peer_reg;

  // Retry counts
  wire res_probe;
  wire res_take;
  wire retry_inc = res_take && res_timeout && !res_probe;

  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (rst || open_mask[p] || (tmr_adv_valid && (tmr_adv_peer == p[PEER_W-1:0]))) begin
        retry_count[p] <= 4'd0;
      end else if (retry_inc && (res_peer == p[PEER_W-1:0]) && (retry_count[p] != 4'hF)) begin
        retry_count[p] <= retry_count[p] + 4'd1;
      end
    end
  end

  // Deadline requests
  // Keep one pending arm or disarm per peer and hand one of each to the wheel
  // a cycle. Open and down clear the deadline over any arm of the same cycle,
  // and an arm wins over the disarm of a base advance.
  reg [NUM_PEERS-1:0] arm_pend_reg;
  reg [NUM_PEERS-1:0] disarm_pend_reg;

  wire [NUM_PEERS-1:0] sent_arm = tmr_sent_valid ? (one_peer << tmr_sent_peer) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] adv_arm = (adv_valid_reg && adv_look_any_sent) ?
      (one_peer << adv_peer_reg) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] adv_disarm = (adv_valid_reg && !adv_look_any_sent) ?
      (one_peer << adv_peer_reg) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] exp_arm = exp_rearm ? (one_peer << exp_peer_reg) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] kill_mask = open_mask | down_mask;
  wire [NUM_PEERS-1:0] arm_set = (sent_arm | adv_arm | exp_arm) & live_reg & ~kill_mask;
  wire [NUM_PEERS-1:0] disarm_set = (adv_disarm & ~arm_set) | kill_mask;

  assign arm_valid = (arm_pend_reg != {NUM_PEERS{1'b0}});
  assign arm_peer = first_peer(arm_pend_reg);
  assign disarm_valid = (disarm_pend_reg != {NUM_PEERS{1'b0}});
  assign disarm_peer = first_peer(disarm_pend_reg);
  wire [NUM_PEERS-1:0] arm_served = arm_valid ? (one_peer << arm_peer) : {NUM_PEERS{1'b0}};
  wire [NUM_PEERS-1:0] disarm_served = disarm_valid ? (one_peer << disarm_peer) : {NUM_PEERS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      arm_pend_reg <= {NUM_PEERS{1'b0}};
      disarm_pend_reg <= {NUM_PEERS{1'b0}};
    end else begin
      arm_pend_reg <= ((arm_pend_reg & ~arm_served) | arm_set) & ~disarm_set;
      disarm_pend_reg <= ((disarm_pend_reg & ~disarm_served) | disarm_set) & ~arm_set;
    end
  end

  // Probe deadlines
  // The first deadline after a send or a retirement is PROBE cycles away when
  // PROBE is set and below RTO. Deadlines after an expiry are RTO away.
  reg probe_on_reg;
  reg [NUM_PEERS-1:0] probe_pend_reg;

  wire [NUM_PEERS-1:0] probe_set = (sent_arm | adv_arm) & {NUM_PEERS{probe_on_reg}};
  wire arm_probe = ((arm_served & probe_pend_reg) != {NUM_PEERS{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      probe_on_reg <= 1'b0;
      probe_pend_reg <= {NUM_PEERS{1'b0}};
      probe_armed_reg <= {NUM_PEERS{1'b0}};
    end else begin
      probe_on_reg <= (cfg_probe != 24'd0) && (cfg_probe < cfg_rto);
      probe_pend_reg <= (probe_pend_reg & ~arm_set) | (arm_set & probe_set);
      probe_armed_reg <= ((probe_armed_reg & ~arm_served) |
          (arm_probe ? arm_served : {NUM_PEERS{1'b0}})) & ~kill_mask;
    end
  end

  assign arm_time = arm_probe ? cfg_probe : cfg_rto;

  // Fast retransmission rate
  // A round blocks its peer. A sweep visits one peer a cycle and unblocks it
  // once RTO cycles have passed since its round, in two stages of one
  // subtraction and one comparison.
  reg [23:0] now_reg;
  reg [23:0] stamp[0:NUM_PEERS-1];
  reg [NUM_PEERS-1:0] blocked_reg;
  reg [PEER_W-1:0] sweep_peer_reg;
  reg sweep_valid_reg;
  reg [PEER_W-1:0] sweep_hold_peer;
  reg [23:0] sweep_age;
  reg sweep_fresh;

  wire fast_take = fast_valid && fast_ready;
  wire [NUM_PEERS-1:0] fast_mask_peer = fast_take ? (one_peer << fast_peer) : {NUM_PEERS{1'b0}};
  wire sweep_clear = sweep_valid_reg && !sweep_fresh && (sweep_age >= cfg_rto) &&
      !fast_mask_peer[sweep_hold_peer];
  wire [NUM_PEERS-1:0] sweep_mask = sweep_clear ? (one_peer << sweep_hold_peer) : {NUM_PEERS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= 24'd0;
      blocked_reg <= {NUM_PEERS{1'b0}};
      sweep_peer_reg <= {PEER_W{1'b0}};
      sweep_valid_reg <= 1'b0;
    end else begin
      now_reg <= now_reg + 24'd1;
      blocked_reg <= ((blocked_reg & ~sweep_mask) | fast_mask_peer) & ~open_mask;
      sweep_peer_reg <= (sweep_peer_reg == NUM_PEERS[PEER_W-1:0] - 1'b1) ? {PEER_W{1'b0}} :
          sweep_peer_reg + 1'b1;
      sweep_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    sweep_hold_peer <= sweep_peer_reg;
    sweep_age <= now_reg - stamp[sweep_peer_reg];
    sweep_fresh <= fast_mask_peer[sweep_peer_reg];
  end

  always @(posedge clk) begin
    for (p = 0; p < NUM_PEERS; p = p + 1) begin
      if (fast_mask_peer[p]) stamp[p] <= now_reg;
    end
  end

  assign fast_blocked = blocked_reg;

  // Round queue: timeouts of one frame and fast rounds of up to 65
  wire [Q_W-1:0] q_push_data;
  wire q_valid;
  wire q_pop;
  wire [Q_W-1:0] q_data;

  assign fast_ready = !exp_valid_reg && q_room;
  assign q_push_data[Q_PEER+:PEER_W] = exp_push ? exp_peer_reg : fast_peer;
  assign q_push_data[Q_PSN+:24] = exp_push ? exp_look_base_psn : fast_psn;
  assign q_push_data[Q_MASK+:65] = exp_push ? 65'd1 : fast_mask;
  assign q_push_data[Q_TIMEOUT] = exp_push;
  assign q_push_data[Q_PROBE] = exp_push && exp_probe_reg;

  mr_fifo #(
      .WIDTH (Q_W),
      .DEPTH (Q_DEPTH),
      .ADDR_W(Q_ADDR_W)
  ) u_round_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(exp_push || fast_take),
      .s_ready(q_push_ready),
      .s_data(q_push_data),
      .m_valid(q_valid),
      .m_ready(q_pop),
      .m_data(q_data),
      .count(q_count)
  );

  // Round walk: one PSN a cycle, a read for each marked one
  reg               walk_valid_reg;
  reg  [PEER_W-1:0] walk_peer_reg;
  reg  [      23:0] walk_psn_reg;
  reg  [      64:0] walk_mask_reg;
  reg               walk_timeout_reg;
  reg               walk_probe_reg;

  // Read a descriptor only while the packer can take its frame at once and
  // no copy is held. The read's decision is then the check that the rebuild
  // starts from, and any later retirement of the frame is held until the
  // packer has fetched the copy.
  reg               take_ready_reg;
  reg               rd_busy_reg;
  reg               rd_probe_reg;
  reg               out_valid_reg;
  reg               hold_valid_reg;
  wire              send_free = take_ready_reg && !rd_busy_reg && !out_valid_reg && !hold_valid_reg;

  assign rd_req = walk_valid_reg && walk_mask_reg[0] && send_free;
  assign rd_peer = walk_peer_reg;
  assign rd_psn = walk_psn_reg;
  assign rd_timeout = walk_timeout_reg;
  wire walk_step = walk_valid_reg && (!walk_mask_reg[0] || rd_grant);
  wire walk_last = (walk_mask_reg[64:1] == 64'd0);
  assign q_pop = q_valid && (!walk_valid_reg || (walk_step && walk_last));

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= 1'b0;
    end else begin
      if (q_pop) walk_valid_reg <= 1'b1;
      else if (walk_step && walk_last) walk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      walk_peer_reg <= q_data[Q_PEER+:PEER_W];
      walk_psn_reg <= q_data[Q_PSN+:24];
      walk_mask_reg <= q_data[Q_MASK+:65];
      walk_timeout_reg <= q_data[Q_TIMEOUT];
      walk_probe_reg <= q_data[Q_PROBE];
    end else if (walk_step) begin
      walk_psn_reg  <= walk_psn_reg + 24'd1;
      walk_mask_reg <= {1'b0, walk_mask_reg[64:1]};
    end
  end

  // Track the one read in flight and its probe flag
  always @(posedge clk) begin
    if (rst) begin
      take_ready_reg <= 1'b0;
      rd_busy_reg <= 1'b0;
    end else begin
      take_ready_reg <= m_retx_ready;
      if (rd_grant) rd_busy_reg <= 1'b1;
      else if (res_valid) rd_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_grant) rd_probe_reg <= walk_probe_reg;
  end

  assign res_probe = rd_probe_reg;

  // Send a frame found open and below the sent PSN while its peer is up.
  // Every other result is dropped and counts nothing.
  assign res_take  = res_valid && res_send && live_reg[res_peer] && !down_mask[res_peer];

  // Frame offered to the packer
  reg  [PEER_W-1:0] out_peer_reg;
  reg  [      23:0] out_psn_reg;
  reg  [SLOT_W-1:0] out_head_reg;
  reg  [       6:0] out_count_reg;
  reg               out_timeout_reg;
  wire              out_taken = out_valid_reg && m_retx_ready;

  always @(posedge clk) begin
    if (rst) out_valid_reg <= 1'b0;
    else if (res_take) out_valid_reg <= 1'b1;
    else if (out_taken) out_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (res_take) begin
      out_peer_reg <= res_peer;
      out_psn_reg <= res_psn;
      out_head_reg <= res_head;
      out_count_reg <= res_count;
      out_timeout_reg <= res_timeout;
    end
  end

  assign m_retx_valid = out_valid_reg;
  assign m_retx_peer = {{(8 - PEER_W) {1'b0}}, out_peer_reg};
  assign m_retx_psn = out_psn_reg;
  assign m_retx_head_slot = out_head_reg;
  assign m_retx_count = out_count_reg;

  // Build hold
  // Set with the decision that sends the frame and kept until the packer
  // reports every WQE and payload beat of the copy fetched. The retire walk
  // of a frame with this head slot waits meanwhile, so its WQEs cannot
  // complete under the rebuild.
  reg [SLOT_W-1:0] hold_slot_reg;

  always @(posedge clk) begin
    if (rst) hold_valid_reg <= 1'b0;
    else if (res_take) hold_valid_reg <= 1'b1;
    else if (retx_fetched) hold_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (res_take) hold_slot_reg <= res_head;
  end

  assign hold_valid = hold_valid_reg;
  assign hold_slot  = hold_slot_reg;

  // Count frames sent again by cause as they leave for the packer
  reg retx_timeout_reg;
  reg retx_sack_reg;

  always @(posedge clk) begin
    if (rst) begin
      retx_timeout_reg <= 1'b0;
      retx_sack_reg <= 1'b0;
    end else begin
      retx_timeout_reg <= out_taken && out_timeout_reg;
      retx_sack_reg <= out_taken && !out_timeout_reg;
    end
  end

  assign cnt_retx_timeout = retx_timeout_reg;
  assign cnt_retx_sack = retx_sack_reg;

  assign retx_idle = !exp_valid_reg && !q_valid && !walk_valid_reg && !rd_busy_reg &&
      !out_valid_reg && !hold_valid_reg;

  // Keep a DOWN peer from reopening while frames may still be queued or built
  // for it, so that no frame of the old session is offered in the new one
  assign retx_busy = ~live_reg & {NUM_PEERS{!retx_idle}};

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, q_push_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
