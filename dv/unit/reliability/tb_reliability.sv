// Reliability engine unit test
`timescale 1ns / 1ps
module tb_reliability;

  localparam int NUM_PEERS = 4;
  localparam int SLOT_W = 10;
  localparam int NUM_SLOTS = 1 << SLOT_W;
  // Sessions start 8 frames below the PSN wrap
  localparam logic [23:0] OPEN_PSN = 24'hFFFFF8;
  localparam int WATCHDOG = 400000;

  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_PEER_DOWN = 8'h10;
  localparam logic [7:0] ST_RETRY_EXCEEDED = 8'h11;
  // Timer steps of 16 cycles and the wheel's bound, plus the sent report
  // register and the expiry stage
  localparam int RTO_SLACK = 128 + 8;

  // Model descriptor states
  localparam int M_OPEN = 1;
  localparam int M_ANSWERED = 2;
  localparam int M_RETIRED = 3;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  logic peer_open_valid = 0;
  logic [7:0] peer_open_index = 0;
  logic peer_down_valid = 0;
  logic [7:0] peer_down_index = 0;
  logic hw_down_valid;
  logic [7:0] hw_down_index;
  logic s_frm_valid = 0;
  logic s_frm_ready;
  logic [7:0] s_frm_peer = 0;
  logic [SLOT_W-1:0] s_frm_head_slot = 0;
  logic [6:0] s_frm_count = 0;
  logic [6:0] s_frm_resp_records = 0;
  logic [1:0] s_frm_epoch = 0;
  logic s_frm_flush = 0;
  logic [23:0] s_frm_psn;
  logic [NUM_PEERS-1:0] rel_window_open;
  logic credit_ret_valid;
  logic [7:0] credit_ret_peer;
  logic [6:0] credit_ret_records;
  logic s_ack_valid = 0;
  logic s_ack_ready;
  logic [7:0] s_ack_peer = 0;
  logic [23:0] s_ack_psn = 0;
  logic [63:0] s_ack_sack = 0;
  logic s_rchk_valid = 0;
  logic s_rchk_ready;
  logic [7:0] s_rchk_peer = 0;
  logic [23:0] s_rchk_psn = 0;
  logic rchk_rvalid;
  logic rchk_ok;
  logic land_done_valid = 0;
  logic [7:0] land_done_peer = 0;
  logic [23:0] land_done_psn = 0;
  logic m_walk_valid;
  logic m_walk_ready;
  logic [SLOT_W-1:0] m_walk_slot;
  logic [6:0] m_walk_count;
  logic s_walk_valid;
  logic s_walk_ready;
  logic [SLOT_W-1:0] s_walk_slot;
  logic s_walk_last;
  logic m_done_valid;
  logic m_done_ready;
  logic [SLOT_W-1:0] m_done_slot;
  logic [7:0] m_done_status;
  logic retired_valid;
  logic [1:0] retired_epoch;
  logic [6:0] retired_count;
  logic [NUM_PEERS-1:0] peer_answered_busy;
  logic rel_idle;
  logic cnt_bad_ack;
  logic cnt_dup_resp;
  logic cnt_stray_resp;
  logic cnt_retransmit;
  logic cnt_timeout;
  logic s_sent_valid = 0;
  logic [7:0] s_sent_peer = 0;
  logic [23:0] s_sent_psn = 0;
  logic s_sent_retx = 0;
  logic m_retx_valid;
  logic m_retx_ready;
  logic [7:0] m_retx_peer;
  logic [23:0] m_retx_psn;
  logic [SLOT_W-1:0] m_retx_head_slot;
  logic [6:0] m_retx_count;
  logic retx_fetched = 0;
  logic cnt_retx_timeout;
  logic cnt_retx_sack;
  logic s_ack_throttle = 0;
  // Long timeouts and a full credit window unless a test sets them
  logic [23:0] cfg_rto = 24'd60000;
  logic [23:0] cfg_probe = 24'd0;
  logic [3:0] cfg_retry_limit = 4'd3;
  logic [8:0] cfg_credit_max = 9'd256;
  logic [15:0] cfg_credit_period = 16'd60000;

  mr_reliability #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .OPEN_PSN(OPEN_PSN)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_rto(cfg_rto),
      .cfg_probe(cfg_probe),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_credit_max(cfg_credit_max),
      .cfg_credit_period(cfg_credit_period),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .hw_down_valid(hw_down_valid),
      .hw_down_index(hw_down_index),
      .s_frm_valid(s_frm_valid),
      .s_frm_ready(s_frm_ready),
      .s_frm_peer(s_frm_peer),
      .s_frm_head_slot(s_frm_head_slot),
      .s_frm_count(s_frm_count),
      .s_frm_resp_records(s_frm_resp_records),
      .s_frm_epoch(s_frm_epoch),
      .s_frm_flush(s_frm_flush),
      .s_frm_psn(s_frm_psn),
      .rel_window_open(rel_window_open),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer),
      .credit_ret_records(credit_ret_records),
      .m_retx_valid(m_retx_valid),
      .m_retx_ready(m_retx_ready),
      .m_retx_peer(m_retx_peer),
      .m_retx_psn(m_retx_psn),
      .m_retx_head_slot(m_retx_head_slot),
      .m_retx_count(m_retx_count),
      .retx_fetched(retx_fetched),
      .s_sent_valid(s_sent_valid),
      .s_sent_peer(s_sent_peer),
      .s_sent_psn(s_sent_psn),
      .s_sent_retx(s_sent_retx),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_peer(s_ack_peer),
      .s_ack_psn(s_ack_psn),
      .s_ack_sack(s_ack_sack),
      .s_ack_throttle(s_ack_throttle),
      .s_ack_nak(8'd0),
      .s_ack_nak_psn(24'd0),
      .s_rchk_valid(s_rchk_valid),
      .s_rchk_ready(s_rchk_ready),
      .s_rchk_peer(s_rchk_peer),
      .s_rchk_psn(s_rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .land_done_valid(land_done_valid),
      .land_done_peer(land_done_peer),
      .land_done_psn(land_done_psn),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_slot(m_walk_slot),
      .m_walk_count(m_walk_count),
      .s_walk_valid(s_walk_valid),
      .s_walk_ready(s_walk_ready),
      .s_walk_slot(s_walk_slot),
      .s_walk_last(s_walk_last),
      .m_done_valid(m_done_valid),
      .m_done_ready(m_done_ready),
      .m_done_slot(m_done_slot),
      .m_done_status(m_done_status),
      .retired_valid(retired_valid),
      .retired_epoch(retired_epoch),
      .retired_count(retired_count),
      .epoch_cur(2'd0),
      .resp_held(),
      .peer_answered_busy(peer_answered_busy),
      .rel_idle(rel_idle),
      .cnt_bad_ack(cnt_bad_ack),
      .cnt_dup_resp(cnt_dup_resp),
      .cnt_stray_resp(cnt_stray_resp),
      .cnt_retransmit(cnt_retransmit),
      .cnt_timeout(cnt_timeout),
      .cnt_retx_timeout(cnt_retx_timeout),
      .cnt_retx_sack(cnt_retx_sack)
  );

  // Scoreboard state
  int checks = 0;
  int errors = 0;
  int cycle = 0;

  // Model of every peer's ring
  logic [23:0] m_next[NUM_PEERS];
  logic [23:0] m_sent[NUM_PEERS];
  int m_window[NUM_PEERS];
  bit m_throttled[NUM_PEERS];
  logic [23:0] m_base[NUM_PEERS];
  int m_state[NUM_PEERS][256];
  logic m_resp[NUM_PEERS][256];
  int m_head[NUM_PEERS][256];
  int m_count[NUM_PEERS][256];
  int m_records[NUM_PEERS][256];
  int m_epoch[NUM_PEERS][256];

  // Expected completions by slot
  int slot_expect[NUM_SLOTS];  // -1 none, else status
  int slot_busy[NUM_SLOTS];
  int slot_frame_count[NUM_SLOTS];
  int slot_done[NUM_SLOTS];
  int next_slot = 0;
  int exp_retired_epoch[4];
  int got_retired_epoch[4];
  int exp_credit[NUM_PEERS];
  int got_credit[NUM_PEERS];
  int exp_bad_ack = 0;
  int got_bad_ack = 0;
  int got_dup = 0;
  int got_stray = 0;
  int activity = 0;

  // Retransmission results
  logic retx_accept = 0;
  bit retx_strict = 0;
  int retx_seen = 0;
  int retx_reported = 0;
  int timeouts_seen = 0;
  int timeout_cycle[$];
  int hw_down_seen = 0;
  int hw_down_peer = -1;
  logic [23:0] retx_log[$];
  int retx_log_peer[$];
  int retx_cycle[$];
  int exceeded_order[$];

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
  end

  // Packer walk port model
  int   walk_left = 0;
  int   walk_pos = 0;
  logic walk_busy = 0;
  logic walk_accept = 0;
  logic done_accept = 0;
  always @(posedge clk) begin
    walk_accept <= ($urandom_range(0, 3) != 0);
    done_accept <= ($urandom_range(0, 4) != 0);
  end
  assign m_walk_ready = !walk_busy && walk_accept;
  assign s_walk_valid = walk_busy;
  assign s_walk_slot  = walk_pos[SLOT_W-1:0];
  assign s_walk_last  = (walk_left == 1);
  always @(posedge clk) begin
    if (m_walk_valid && m_walk_ready) begin
      check(slot_frame_count[m_walk_slot] == m_walk_count, $sformatf(
            "walk count %0d for head %0d", m_walk_count, m_walk_slot));
      walk_busy <= 1;
      walk_pos  <= m_walk_slot;
      walk_left <= m_walk_count;
    end else if (s_walk_valid && s_walk_ready) begin
      walk_pos  <= (walk_pos + 1) % NUM_SLOTS;
      walk_left <= walk_left - 1;
      if (walk_left == 1) walk_busy <= 0;
    end
  end

  // Commit model
  assign m_done_ready = done_accept;
  always @(posedge clk) begin
    if (m_done_valid && m_done_ready) begin
      activity++;
      check(slot_expect[m_done_slot] >= 0, $sformatf("slot %0d done unexpectedly", m_done_slot));
      check(slot_done[m_done_slot] == 0, $sformatf("slot %0d done twice", m_done_slot));
      check(
          m_done_status == slot_expect[m_done_slot][7:0], $sformatf(
          "slot %0d status %02x expected %02x", m_done_slot, m_done_status, slot_expect[m_done_slot]
          ));
      slot_done[m_done_slot] = 1;
    end
    if (retired_valid) begin
      activity++;
      got_retired_epoch[retired_epoch] += retired_count;
    end
    if (credit_ret_valid) got_credit[credit_ret_peer] += credit_ret_records;
    if (cnt_bad_ack) got_bad_ack++;
    if (cnt_dup_resp) got_dup++;
    if (cnt_stray_resp) got_stray++;
    if (m_done_valid && m_done_ready && m_done_status == ST_RETRY_EXCEEDED)
      exceeded_order.push_back(m_done_slot);
  end

  // Sent reports of the TX arbiter, one a cycle from a queue
  typedef struct {
    int peer;
    logic [23:0] psn;
    bit retx;
  } sent_t;
  sent_t sent_queue[$];

  sent_t sent_head;
  always @(negedge clk) begin
    s_sent_valid = 0;
    if (sent_queue.size() != 0) begin
      sent_head = sent_queue.pop_front();
      s_sent_valid = 1;
      s_sent_peer  = sent_head.peer[7:0];
      s_sent_psn   = sent_head.psn;
      s_sent_retx  = sent_head.retx;
    end
  end

  // Retransmissions: each one must be an open sent frame with its own slots.
  // Outside the targeted tests a frame may retire between its read and its
  // handshake, so there it only has to match the frame's slots.

  always @(posedge clk) begin
    retx_accept <= ($urandom_range(0, 3) != 0);
  end

  // Packer model: a taken frame is built until it is reported fetched,
  // after a random time or the one a test sets. retx_block keeps the
  // packer from taking frames.
  bit retx_block = 0;
  int build_cycles = 0;
  int build_left = 0;
  int build_head = 0;
  int build_count = 0;
  int retx_by_timeout = 0;
  int retx_by_sack = 0;
  always @(posedge clk) begin
    retx_fetched <= 0;
    if (rst) begin
      build_left <= 0;
    end else if (m_retx_valid && m_retx_ready) begin
      build_left  <= (build_cycles != 0) ? build_cycles : $urandom_range(1, 40);
      build_head  <= m_retx_head_slot;
      build_count <= m_retx_count;
    end else if (build_left == 1) begin
      retx_fetched <= 1;
      build_left  <= 0;
    end else if (build_left > 1) begin
      build_left <= build_left - 1;
    end
    if (!rst && cnt_retx_timeout) retx_by_timeout++;
    if (!rst && cnt_retx_sack) retx_by_sack++;
  end
  assign m_retx_ready = retx_accept && !retx_block && (build_left == 0) && !retx_fetched;

  // No slot of a frame under rebuild completes before its copy is fetched
  function automatic bit in_build(input int slot);
    return build_left != 0 && ((slot - build_head + NUM_SLOTS) % NUM_SLOTS) < build_count;
  endfunction

  always @(posedge clk) begin
    if (!rst && m_done_valid)
      check(!in_build(m_done_slot), $sformatf(
            "slot %0d done while its frame (head %0d) is being built again", m_done_slot,
            build_head));
  end

  int retx_p;
  int retx_index;
  always @(posedge clk) begin
    if (!rst && m_retx_valid && m_retx_ready) begin
      retx_p = m_retx_peer;
      retx_index = m_retx_psn[7:0];
      activity++;
      retx_seen++;
      check(retx_p < NUM_PEERS, "retransmit peer in range");
      check(in_sent(retx_p, m_retx_psn) || !retx_strict, $sformatf(
            "retransmit of peer %0d PSN %06x outside base %06x to sent %06x", retx_p, m_retx_psn,
            m_base[retx_p], m_sent[retx_p]));
      check(m_state[retx_p][retx_index] == M_OPEN || !retx_strict, $sformatf(
            "retransmit of peer %0d PSN %06x in state %0d", retx_p, m_retx_psn, m_state[retx_p][retx_index]));
      check(m_retx_head_slot == m_head[retx_p][retx_index][SLOT_W-1:0] && m_retx_count == m_count[retx_p][retx_index],
            $sformatf("retransmit of peer %0d PSN %06x slots", retx_p, m_retx_psn));
      retx_log.push_back(m_retx_psn);
      retx_log_peer.push_back(retx_p);
      retx_cycle.push_back(cycle);
      sent_queue.push_back('{retx_p, m_retx_psn, 1'b1});
    end
    if (!rst && cnt_retransmit) retx_reported++;
    if (!rst && cnt_timeout) begin
      timeouts_seen++;
      timeout_cycle.push_back(cycle);
    end
    if (!rst && hw_down_valid) begin
      hw_down_seen++;
      hw_down_peer = hw_down_index;
    end
  end

  // Retire one model frame
  task automatic model_retire(input int peer, input int index, input logic [7:0] status);
    int s;
    m_state[peer][index] = M_RETIRED;
    for (int k = 0; k < m_count[peer][index]; k++) begin
      s = (m_head[peer][index] + k) % NUM_SLOTS;
      slot_expect[s] = status;
    end
    exp_retired_epoch[m_epoch[peer][index]] += m_count[peer][index];
    exp_credit[peer] += m_records[peer][index];
  endtask

  // Advance the model base over retired frames
  task automatic model_advance(input int peer);
    while (m_base[peer] != m_next[peer] && m_state[peer][m_base[peer][7:0]] == M_RETIRED) begin
      m_state[peer][m_base[peer][7:0]] = 0;
      if (m_sent[peer] == m_base[peer]) m_sent[peer] = m_sent[peer] + 1;
      m_base[peer] = m_base[peer] + 1;
    end
  endtask

  // Give the engine time to follow the model base. It frees one retired
  // descriptor every third cycle, and an ACK checked against a base that is
  // still moving would be judged differently from the model.
  task automatic catch_up(input int peer);
    logic [23:0] start = m_base[peer];
    logic [23:0] moved;
    model_advance(peer);
    moved = m_base[peer] - start;
    repeat (3 * moved) @(posedge clk);
  endtask

  function automatic logic [23:0] outstanding(input int peer);
    return m_next[peer] - m_base[peer];
  endfunction

  function automatic bit window_expect(input int peer);
    return outstanding(peer) < 255 && outstanding(peer) < m_window[peer];
  endfunction

  function automatic bit in_window(input int peer, input logic [23:0] psn);
    logic [23:0] d = psn - m_base[peer];
    logic [23:0] n = m_next[peer] - m_base[peer];
    return d < n;
  endfunction

  // Frames below the sent PSN
  function automatic bit in_sent(input int peer, input logic [23:0] psn);
    logic [23:0] d = psn - m_base[peer];
    logic [23:0] n = m_sent[peer] - m_base[peer];
    return d < n;
  endfunction

  // Wait until the engine has been quiet for a while
  task automatic settle();
    int quiet = 0;
    while (quiet < 24) begin
      int seen = activity;
      @(posedge clk);
      if (activity == seen && s_ack_ready && !m_walk_valid && !s_walk_valid && !m_retx_valid &&
          build_left == 0 && sent_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  // Compare completions with the model
  task automatic compare_all(input string where);
    int missing = 0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_expect[s] >= 0 && !slot_done[s]) missing++;
    end
    check(missing == 0, $sformatf("%s: %0d slots not completed", where, missing));
    for (int e = 0; e < 4; e++) begin
      check(exp_retired_epoch[e] == got_retired_epoch[e], $sformatf(
            "%s: epoch %0d retired %0d expected %0d",
            where,
            e,
            got_retired_epoch[e],
            exp_retired_epoch[e]
            ));
    end
    for (int p = 0; p < NUM_PEERS; p++) begin
      check(exp_credit[p] == got_credit[p], $sformatf(
            "%s: peer %0d credit %0d expected %0d", where, p, got_credit[p], exp_credit[p]));
      check(rel_window_open[p] == window_expect(p), $sformatf(
            "%s: peer %0d window flag", where, p));
    end
    check(exp_bad_ack == got_bad_ack, $sformatf(
          "%s: bad ACKs %0d expected %0d", where, got_bad_ack, exp_bad_ack));
  endtask

  // Drive the inputs with blocking writes at the falling edge. Verilator can
  // commit two non-blocking writes of one signal in one time step out of
  // order when a waiting task makes them, so a valid dropped at the end of
  // one call and raised by the next would stay low.
  task automatic falling_edge();
    if (clk) @(negedge clk);
  endtask

  // Frame from the packer
  task automatic send_frame(input int peer, input int count, input int records, input bit flush,
                            input bit peer_is_down = 0, input bit hold = 0);
    int head = next_slot;
    int index;
    for (int k = 0; k < count; k++) begin
      int s = (head + k) % NUM_SLOTS;
      check(slot_busy[s] == 0, "test slot allocator reused a busy slot");
      slot_busy[s]   = 1;
      slot_expect[s] = -1;
      slot_done[s]   = 0;
    end
    slot_frame_count[head] = count;
    next_slot = (next_slot + count) % NUM_SLOTS;
    falling_edge();
    s_frm_valid = 1;
    s_frm_peer = peer[7:0];
    s_frm_head_slot = head[SLOT_W-1:0];
    s_frm_count = count[6:0];
    s_frm_resp_records = records[6:0];
    s_frm_epoch = 2'($urandom_range(0, 3));
    s_frm_flush = flush;
    if (flush || peer_is_down) begin
      for (int k = 0; k < count; k++) slot_expect[(head+k)%NUM_SLOTS] = ST_PEER_DOWN;
    end
    @(posedge clk);
    while (!s_frm_ready) @(posedge clk);
    if (flush || peer_is_down) begin
      exp_retired_epoch[s_frm_epoch] += count;
      exp_credit[peer] += records;
    end else begin
      check(s_frm_psn == m_next[peer], $sformatf(
            "frame PSN %06x expected %06x", s_frm_psn, m_next[peer]));
      index = m_next[peer][7:0];
      m_state[peer][index] = M_OPEN;
      m_resp[peer][index] = (records != 0);
      m_head[peer][index] = head;
      m_count[peer][index] = count;
      m_records[peer][index] = records;
      m_epoch[peer][index] = s_frm_epoch;
      m_next[peer] = m_next[peer] + 1;
    end
    falling_edge();
    s_frm_valid = 0;
    if (!flush && !peer_is_down && !hold) send_held(peer);
  endtask

  // The MAC takes the first beat of every formed frame not yet sent
  task automatic send_held(input int peer);
    while (m_sent[peer] != m_next[peer]) begin
      sent_queue.push_back('{peer, m_sent[peer], 1'b0});
      m_sent[peer] = m_sent[peer] + 1;
    end
    while (sent_queue.size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // ACK fields from the parser, without waiting for the engine to finish
  task automatic issue_ack(input int peer, input logic [23:0] psn, input logic [63:0] sack,
                           input bit throttle = 0);
    logic [23:0] d = psn - m_base[peer];
    logic [23:0] n = m_sent[peer] - m_base[peer];
    bit beyond = 0;
    falling_edge();
    s_ack_valid = 1;
    s_ack_peer  = peer[7:0];
    s_ack_psn   = psn;
    s_ack_sack  = sack;
    s_ack_throttle = throttle;
    @(posedge clk);
    while (!s_ack_ready) @(posedge clk);
    if (throttle && !m_throttled[peer])
      m_window[peer] = (m_window[peer] > 1) ? m_window[peer] / 2 : 1;
    if (throttle) m_throttled[peer] = 1;
    if (d > n) begin
      exp_bad_ack++;
    end else begin
      for (logic [23:0] q = m_base[peer]; q != psn; q++) begin
        if (m_state[peer][q[7:0]] == M_OPEN && !m_resp[peer][q[7:0]])
          model_retire(peer, q[7:0], ST_OK);
      end
      for (int i = 0; i < 64; i++) begin
        logic [23:0] q = psn + 1 + i;
        if (sack[i] && !in_sent(peer, q)) beyond = 1;
        if (sack[i] && in_sent(
                peer, q
            ) && m_state[peer][q[7:0]] == M_OPEN && !m_resp[peer][q[7:0]])
          model_retire(peer, q[7:0], ST_OK);
      end
      if (beyond) exp_bad_ack++;
    end
    falling_edge();
    s_ack_valid = 0;
    s_ack_throttle = 0;
  endtask

  task automatic send_ack(input int peer, input logic [23:0] psn, input logic [63:0] sack,
                          input bit throttle = 0);
    issue_ack(peer, psn, sack, throttle);
    settle();
    catch_up(peer);
  endtask

  // Expected RESP check result: 0 ok, 1 dup, 2 stray
  function automatic int rchk_expect(input int peer, input logic [23:0] psn);
    int index = psn[7:0];
    if (!in_sent(peer, psn)) return 2;
    if (m_state[peer][index] == M_OPEN && m_resp[peer][index]) return 0;
    if (m_state[peer][index] == M_ANSWERED || m_state[peer][index] == M_RETIRED) return 1;
    return 2;
  endfunction

  // RESP check from the parser
  task automatic resp_check(input int peer, input logic [23:0] psn);
    int exp_result = rchk_expect(peer, psn);
    int dup0 = got_dup;
    int stray0 = got_stray;
    int index = psn[7:0];
    falling_edge();
    s_rchk_valid = 1;
    s_rchk_peer  = peer[7:0];
    s_rchk_psn   = psn;
    @(posedge clk);
    while (!s_rchk_ready) @(posedge clk);
    falling_edge();
    s_rchk_valid = 0;
    do @(posedge clk); while (!rchk_rvalid);
    check(rchk_ok == (exp_result == 0), $sformatf(
          "RESP check of %06x ok=%0d expected %0d", psn, rchk_ok, exp_result));
    @(posedge clk);
    check((got_dup - dup0) == (exp_result == 1), $sformatf("dup count for %06x", psn));
    check((got_stray - stray0) == (exp_result == 2), $sformatf("stray count for %06x", psn));
    if (exp_result == 0) m_state[peer][index] = M_ANSWERED;
    check(peer_answered_busy[peer] == (exp_result == 0 || peer_has_answered(peer)),
          "answered busy flag");
  endtask

  function automatic bit peer_has_answered(input int peer);
    for (int i = 0; i < 256; i++) if (m_state[peer][i] == M_ANSWERED) return 1;
    return 0;
  endfunction

  // RESP landed
  task automatic issue_land(input int peer, input logic [23:0] psn);
    falling_edge();
    land_done_valid = 1;
    land_done_peer  = peer[7:0];
    land_done_psn   = psn;
    @(posedge clk);
    if (m_state[peer][psn[7:0]] == M_ANSWERED && in_window(peer, psn))
      model_retire(peer, psn[7:0], ST_OK);
    falling_edge();
    land_done_valid = 0;
  endtask

  task automatic land(input int peer, input logic [23:0] psn);
    issue_land(peer, psn);
    settle();
    catch_up(peer);
  endtask

  task automatic peer_down(input int peer, input logic [7:0] status = ST_PEER_DOWN);
    falling_edge();
    peer_down_valid = 1;
    peer_down_index = peer[7:0];
    @(posedge clk);
    falling_edge();
    peer_down_valid = 0;
    for (logic [23:0] q = m_base[peer]; q != m_next[peer]; q++) begin
      if (m_state[peer][q[7:0]] == M_OPEN) model_retire(peer, q[7:0], status);
    end
    settle();
    catch_up(peer);
  endtask

  // Open a peer in the cycle after its busy flag is seen low, as the register
  // block does. An open while the flag is high cuts the down scan short.
  task automatic peer_open(input int peer);
    for (int k = 0; k < 2000 && peer_answered_busy[peer]; k++) @(posedge clk);
    check(!peer_answered_busy[peer], $sformatf("peer %0d quiet before open", peer));
    falling_edge();
    peer_open_valid = 1;
    peer_open_index = peer[7:0];
    @(posedge clk);
    falling_edge();
    peer_open_valid = 0;
    m_next[peer] = OPEN_PSN;
    m_base[peer] = OPEN_PSN;
    m_sent[peer] = OPEN_PSN;
    m_window[peer] = (cfg_credit_max == 0) ? 1 : (cfg_credit_max > 256) ? 256 : cfg_credit_max;
    m_throttled[peer] = 0;
    for (int i = 0; i < 256; i++) m_state[peer][i] = 0;
    @(posedge clk);
  endtask

  // Free slots of completed frames for reuse
  task automatic release_slots();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_busy[s] && slot_expect[s] >= 0 && slot_done[s]) slot_busy[s] = 0;
    end
  endtask

  // Pick a random outstanding PSN of a peer
  function automatic logic [23:0] pick_psn(input int peer);
    logic [23:0] n = m_next[peer] - m_base[peer];
    if (n == 0) return m_base[peer];
    return m_base[peer] + $urandom_range(0, n - 1);
  endfunction

  // Land, answer and ACK every frame of a peer
  task automatic drain_peer(input int peer);
    for (int i = 0; i < 256; i++) begin
      if (m_state[peer][i] == M_ANSWERED)
        land(peer, m_base[peer] + ((i - m_base[peer][7:0]) & 8'hFF));
    end
    for (int i = 0; i < 256; i++) begin
      if (m_state[peer][i] == M_OPEN && m_resp[peer][i]) begin
        logic [23:0] q = m_base[peer] + ((i - m_base[peer][7:0]) & 8'hFF);
        resp_check(peer, q);
        land(peer, q);
      end
    end
    send_ack(peer, m_next[peer], 64'd0);
  endtask

  // Pending RESP check results, oldest first
  int rchk_queue[$];
  bit rchk_stream_done;

  // RESP check from the parser, result checked by watch_rchk
  task automatic issue_rchk(input int peer, input logic [23:0] psn);
    int exp_result = rchk_expect(peer, psn);
    if (exp_result == 0) m_state[peer][psn[7:0]] = M_ANSWERED;
    rchk_queue.push_back(exp_result);
    falling_edge();
    s_rchk_valid = 1;
    s_rchk_peer  = peer[7:0];
    s_rchk_psn   = psn;
    @(posedge clk);
    while (!s_rchk_ready) @(posedge clk);
    falling_edge();
    s_rchk_valid = 0;
  endtask

  task automatic watch_rchk();
    while (!rchk_stream_done || rchk_queue.size() != 0) begin
      @(posedge clk);
      if (rchk_rvalid) begin
        if (rchk_queue.size() == 0) begin
          check(0, "RESP check result with no request");
        end else begin
          int exp_result = rchk_queue.pop_front();
          check(rchk_ok == (exp_result == 0), $sformatf(
                "streamed RESP check ok=%0d expected %0d", rchk_ok, exp_result));
        end
      end
    end
  endtask

  // Base advances that must wait behind RESP checks, landings and ACK scans
  task automatic busy_pipeline();
    logic [23:0] base3;
    logic [23:0] psn;
    int dup0;
    int stray0;
    int exp_dup = 0;
    int exp_stray = 0;
    int idle_wait;
    int filled;

    // Open frames on every peer
    release_slots();
    base3 = m_next[3];
    send_frame(3, 1, 1, 0);
    for (int k = 1; k < 200; k++) send_frame(3, 1, 0, 0);
    for (int k = 0; k < 12; k++) send_frame(0, 2, 1, 0);
    for (int k = 0; k < 64; k++) send_frame(2, 1, 0, 0);
    for (int k = 0; k < 24; k++) send_frame(1, 1, (k % 3 == 0) ? 0 : 2, 0);

    // Retire the frames behind the peer 3 base out of order
    for (int k = 0; k < 6; k++) begin
      psn = base3 + $urandom_range(0, 130);
      send_ack(3, psn, {$urandom, $urandom} | {$urandom, $urandom});
    end
    send_ack(3, m_next[3], 64'd0);
    check(m_base[3] == base3, "peer 3 base held by its frame with responses");
    for (logic [23:0] q = base3 + 1; q != m_next[3]; q++) begin
      check(m_state[3][q[7:0]] == M_RETIRED, $sformatf("peer 3 frame %06x retired", q));
    end

    // Answer the frames that will land
    resp_check(3, base3);
    for (int k = 0; k < 12; k++) resp_check(0, m_base[0] + k);

    // Land the peer 3 base while other peers load the read pipeline
    $display("tb_reliability: base advance over 199 frames under load");
    dup0 = got_dup;
    stray0 = got_stray;
    rchk_stream_done = 0;
    fork
      begin
        issue_land(3, base3);
        for (int k = 0; k < 12; k++) issue_land(0, m_base[0] + k);
      end
      begin
        issue_ack(2, m_next[2] - 20, {$urandom, $urandom});
        issue_ack(2, m_next[2], 64'd0);
      end
      begin
        for (int k = 0; k < 400; k++) begin
          int result;
          repeat ($urandom_range(0, 2)) @(posedge clk);
          psn = m_base[1] + $urandom_range(0, 27) - 2;
          result = rchk_expect(1, psn);
          exp_dup += (result == 1);
          exp_stray += (result == 2);
          issue_rchk(1, psn);
        end
        rchk_stream_done = 1;
      end
      watch_rchk();
    join
    settle();
    for (int p = 0; p < NUM_PEERS; p++) model_advance(p);
    check(got_dup - dup0 == exp_dup, $sformatf(
          "streamed dup count %0d expected %0d", got_dup - dup0, exp_dup));
    check(got_stray - stray0 == exp_stray, $sformatf(
          "streamed stray count %0d expected %0d", got_stray - stray0, exp_stray));
    check(m_base[3] == m_next[3], "model drains peer 3");
    compare_all("busy pipeline");

    // Drain peer 1, then every base must reach its next PSN
    drain_peer(1);
    compare_all("busy pipeline drained");
    idle_wait = 0;
    while (idle_wait < 2000 && !rel_idle) begin
      @(posedge clk);
      idle_wait++;
    end
    check(rel_idle, "idle once every retired frame is behind the base");

    // Refill the peer 3 window to 255 frames
    $display("tb_reliability: refill the peer 3 window");
    release_slots();
    filled = 0;
    while (filled < 255) begin
      @(negedge clk);
      check(rel_window_open[3], $sformatf("peer 3 window open with %0d frames", filled));
      if (!rel_window_open[3]) break;
      send_frame(3, 1, 0, 0);
      filled++;
    end
    @(negedge clk);
    check(filled == 255 && !rel_window_open[3], "peer 3 window closes at 255 frames");
    send_ack(3, m_next[3], 64'd0);
    compare_all("busy pipeline refill");
    release_slots();
  endtask


  // Wait for a count of timeouts, or give up after a bound
  task automatic wait_timeouts(input int count, input int bound);
    for (int k = 0; k < bound && timeouts_seen < count; k++) @(posedge clk);
    check(timeouts_seen >= count, $sformatf("%0d timeouts of %0d seen", timeouts_seen, count));
  endtask

  // Take a peer down in the cycle after the engine asks for it, as the register file does
  task automatic await_hw_down(input int peer, input int bound);
    int k = 0;
    while (!hw_down_valid && k < bound) begin
      @(posedge clk);
      k++;
    end
    check(hw_down_valid && hw_down_index == peer[7:0], $sformatf(
          "retry limit takes peer %0d down", peer));
    peer_down(peer, ST_RETRY_EXCEEDED);
  endtask

  // Slots of a model frame in ring order
  task automatic push_slots(input int peer, input logic [23:0] psn, inout int slots[$]);
    for (int k = 0; k < m_count[peer][psn[7:0]]; k++)
      slots.push_back((m_head[peer][psn[7:0]] + k) % NUM_SLOTS);
  endtask

  task automatic clear_logs();
    retx_log.delete();
    retx_log_peer.delete();
    retx_cycle.delete();
    timeout_cycle.delete();
    exceeded_order.delete();
  endtask

  function automatic bit in_bounds(input int value, input int low, input int high);
    return value >= low && value <= high;
  endfunction

  // Timeouts, answered oldest frames and the retry limit
  task automatic timeout_test();
    int p = 0;
    logic [23:0] f0;
    int t_sent;
    int n;
    int slots[$];
    int rto = 300;
    $display("tb_reliability: timeouts and the retry limit");
    drain_peer(p);
    peer_open(p);
    release_slots();
    cfg_rto = rto;
    cfg_retry_limit = 4'd3;
    retx_strict = 1;
    clear_logs();

    // Frames acknowledged in time leave no deadline behind
    n = timeouts_seen;
    send_frame(p, 1, 0, 0);
    send_frame(p, 2, 0, 0);
    send_ack(p, m_next[p], 64'd0);
    repeat (2 * (rto + RTO_SLACK)) @(posedge clk);
    check(timeouts_seen == n, "no timeout once every sent frame is acknowledged");
    release_slots();

    n = timeouts_seen;
    f0 = m_next[p];
    send_frame(p, 1, 0, 0);
    t_sent = cycle;
    send_frame(p, 2, 1, 0);
    send_frame(p, 2, 0, 0);
    send_frame(p, 1, 1, 0);
    send_frame(p, 2, 0, 0);

    // Two timeouts send the oldest frame again
    wait_timeouts(n + 2, 3 * (rto + RTO_SLACK));
    settle();
    check(timeout_cycle.size() == 2 && in_bounds(
          timeout_cycle[0] - t_sent, rto - 8, rto + RTO_SLACK
          ), "first timeout within RTO to RTO + 128 cycles of the send");
    check(timeout_cycle.size() == 2 && in_bounds(
          timeout_cycle[1] - timeout_cycle[0], rto, rto + RTO_SLACK
          ), "second timeout within RTO to RTO + 128 cycles of the first");
    check(retx_log.size() == 2 && retx_log[0] == f0 && retx_log[1] == f0,
          "two timeouts send the oldest frame twice");

    // The base moves on: the retry count starts again, and an answered
    // oldest frame is not sent again
    send_ack(p, f0 + 1, 64'd0);
    resp_check(p, f0 + 1);
    n = timeouts_seen;
    wait_timeouts(n + 2, 3 * (rto + RTO_SLACK));
    settle();
    check(retx_log.size() == 2, "answered oldest frame not sent again");
    land(p, f0 + 1);
    resp_check(p, f0 + 3);

    // Three more retransmissions, then the fourth timeout reaches the limit
    retx_log.delete();
    await_hw_down(p, 6 * (rto + RTO_SLACK));
    check(retx_log.size() == 3 && retx_log[0] == f0 + 2 && retx_log[2] == f0 + 2,
          "the oldest frame is sent again up to the retry limit");
    land(p, f0 + 3);
    settle();
    push_slots(p, f0 + 2, slots);
    push_slots(p, f0 + 4, slots);
    check(exceeded_order == slots, "RETRY_EXCEEDED completions in slot order");
    compare_all("retry limit");
    n = timeouts_seen;
    repeat (2 * (rto + RTO_SLACK)) @(posedge clk);
    check(timeouts_seen == n, "no timeout after the peer went down");
    check(retx_reported == retx_seen, "every retransmission counted when sent");
    peer_open(p);
    release_slots();
    retx_strict = 0;
    cfg_rto = 24'd60000;
  endtask

  // Fast retransmission from SACK holes, once in RTO cycles
  task automatic fast_test();
    int p = 1;
    logic [23:0] f0;
    logic [63:0] sack;
    logic [23:0] expect_psn[$];
    int slots[$];
    $display("tb_reliability: fast retransmission");
    drain_peer(p);
    peer_open(p);
    release_slots();
    cfg_rto = 24'd5000;
    cfg_retry_limit = 4'd3;
    retx_strict = 1;
    clear_logs();
    f0 = m_next[p];
    for (int k = 0; k < 10; k++) send_frame(p, 1 + (k % 2), (k == 3 || k == 5) ? 1 : 0, 0);
    resp_check(p, f0 + 5);

    // ACK PSN F1 with SACK bits for F4 and F7: F1, F2, F3 and F6 go again
    // and F5 is answered, so it does not
    sack = (64'd1 << 2) | (64'd1 << 5);
    send_ack(p, f0 + 1, sack);
    expect_psn = '{f0 + 1, f0 + 2, f0 + 3, f0 + 6};
    check(retx_log == expect_psn, $sformatf("fast round sends %p", retx_log));

    // A second hole report within RTO cycles starts nothing
    retx_log.delete();
    send_ack(p, f0 + 1, sack | (64'd1 << 6));
    repeat (200) @(posedge clk);
    check(retx_log.size() == 0, "no second fast round within RTO cycles");

    // Once RTO cycles have passed, the next one does
    cfg_rto = 24'd400;
    repeat (600) @(posedge clk);
    send_ack(p, f0 + 1, sack | (64'd1 << 6));
    check(retx_log == expect_psn, $sformatf("second fast round sends %p", retx_log));

    // Fast rounds leave the retry count alone, so with a limit of one the
    // first timeout still sends and the second takes the peer down
    cfg_retry_limit = 4'd1;
    retx_log.delete();
    await_hw_down(p, 5000 + 3 * (400 + RTO_SLACK));
    check(retx_log.size() == 1 && retx_log[0] == f0 + 1, "one timeout retransmission");
    land(p, f0 + 5);
    settle();
    for (int k = 1; k < 10; k++) begin
      if (k != 4 && k != 5 && k != 7 && k != 8) push_slots(p, f0 + k, slots);
    end
    check(exceeded_order == slots, "RETRY_EXCEEDED completions in slot order");
    compare_all("fast retransmission");
    check(retx_reported == retx_seen, "every retransmission counted when sent");
    peer_open(p);
    release_slots();
    retx_strict = 0;
    cfg_rto = 24'd60000;
    cfg_retry_limit = 4'd3;
  endtask

  // Probes: the first deadline after a send or a retirement is PROBE cycles
  // away, and its expiry sends the oldest frame without raising the retry count
  task automatic probe_test();
    int p = 3;
    int probe = 300;
    int rto = 2000;
    logic [23:0] f0;
    int t_sent;
    int t_advance;
    int n;
    int slots[$];
    $display("tb_reliability: probes");
    drain_peer(p);
    peer_open(p);
    release_slots();
    cfg_rto = rto;
    cfg_probe = probe;
    cfg_retry_limit = 4'd1;
    retx_strict = 1;
    clear_logs();

    // A frame acknowledged before PROBE cycles is never probed
    n = timeouts_seen;
    send_frame(p, 1, 0, 0);
    send_ack(p, m_next[p], 64'd0);
    repeat (2 * (rto + RTO_SLACK)) @(posedge clk);
    check(retx_log.size() == 0 && timeouts_seen == n, "no probe once the frame is acknowledged");
    release_slots();

    // The tail frame is probed PROBE cycles after its send, and only the
    // oldest frame goes again
    f0 = m_next[p];
    send_frame(p, 1, 0, 0);
    t_sent = cycle;
    send_frame(p, 2, 0, 0);
    send_frame(p, 1, 0, 0);
    for (int k = 0; k < probe + RTO_SLACK + 64 && retx_log.size() == 0; k++) @(posedge clk);
    settle();
    check(retx_log.size() == 1 && retx_log[0] == f0, $sformatf("probe sends %p", retx_log));
    check(retx_cycle.size() == 1 && in_bounds(
          retx_cycle[0] - t_sent, probe - 8, probe + RTO_SLACK + 32
          ), "probe within PROBE to PROBE + 128 cycles of the send");
    check(timeouts_seen == n + 1, "the probe expiry is counted");

    // A retirement sets a new probe deadline for the next oldest frame
    send_ack(p, f0 + 1, 64'd0);
    t_advance = cycle;
    for (int k = 0; k < probe + RTO_SLACK + 64 && retx_log.size() < 2; k++) @(posedge clk);
    settle();
    check(retx_log.size() == 2 && retx_log[1] == f0 + 1, $sformatf(
          "probe after the retirement sends %p", retx_log));
    check(retx_cycle.size() == 2 && in_bounds(
          retx_cycle[1] - t_advance, probe - 64, probe + RTO_SLACK + 32
          ), "probe within PROBE to PROBE + 128 cycles of the retirement");
    check(timeouts_seen == n + 2, "the second probe expiry is counted");

    // One probe only: then RTO deadlines, the retry count and the limit as before
    await_hw_down(p, 3 * (rto + RTO_SLACK));
    check(timeouts_seen == n + 4, $sformatf("%0d expiries with the probes, 4 expected",
                                            timeouts_seen - n));
    check(retx_log.size() == 3 && retx_log[2] == f0 + 1,
          "one timeout retransmission before the retry limit");
    check(timeout_cycle.size() == 4 && in_bounds(
          timeout_cycle[2] - retx_cycle[1], rto - 64, rto + RTO_SLACK
          ), "first timeout RTO cycles after the probe");
    settle();
    push_slots(p, f0 + 1, slots);
    push_slots(p, f0 + 2, slots);
    check(exceeded_order == slots, "RETRY_EXCEEDED completions in slot order");
    compare_all("probe");
    peer_open(p);
    release_slots();

    // PROBE at or above RTO, or zero, leaves the RTO deadline alone
    for (int r = 0; r < 2; r++) begin
      cfg_probe = (r == 0) ? rto : 0;
      cfg_retry_limit = 4'd3;
      repeat (4) @(posedge clk);
      clear_logs();
      n = timeouts_seen;
      f0 = m_next[p];
      send_frame(p, 1, 0, 0);
      t_sent = cycle;
      wait_timeouts(n + 1, rto + RTO_SLACK + 64);
      settle();
      check(retx_log.size() == 1 && timeout_cycle.size() == 1 && in_bounds(
            timeout_cycle[0] - t_sent, rto - 8, rto + RTO_SLACK
            ), $sformatf("PROBE %0d: the first expiry is a timeout at RTO", cfg_probe));
      send_ack(p, m_next[p], 64'd0);
      compare_all("probe off");
      release_slots();
    end
    check(retx_reported == retx_seen, "every probe counted as a retransmission when sent");
    retx_strict = 0;
    cfg_probe = 0;
    cfg_rto = 24'd60000;
    cfg_retry_limit = 4'd3;
  endtask

  // Wait for a count of retransmissions handed to the packer
  task automatic wait_retx(input int count, input int bound);
    for (int k = 0; k < bound && retx_log.size() < count; k++) @(posedge clk);
    check(retx_log.size() >= count, $sformatf("%0d retransmissions of %0d seen", retx_log.size(),
                                              count));
  endtask

  // Wait until the packer model has fetched its frame
  task automatic wait_build();
    while (build_left != 0 || m_retx_valid) @(posedge clk);
  endtask

  // A copy is checked when the packer takes it: a frame that retires or is
  // answered while its timeout waits for the packer is not sent again, and
  // a frame that retires or goes down while its copy is built completes
  // only after the copy has been fetched
  task automatic stale_test();
    int p = 2;
    int rto = 300;
    int n;
    int counted;
    logic [23:0] f0;
    $display("tb_reliability: retransmissions of frames that retire first");
    drain_peer(p);
    peer_open(p);
    release_slots();
    cfg_rto = rto;
    cfg_retry_limit = 4'd3;
    retx_strict = 1;
    clear_logs();

    // Retired while the packer is busy
    falling_edge();
    retx_block = 1;
    f0 = m_next[p];
    send_frame(p, 2, 0, 0);
    send_frame(p, 1, 0, 0);
    n = timeouts_seen;
    counted = retx_by_timeout;
    wait_timeouts(n + 1, rto + RTO_SLACK + 64);
    repeat (20) @(posedge clk);
    issue_ack(p, f0 + 1, 64'd0);
    repeat (100) @(posedge clk);
    check(!m_retx_valid, "no copy waits for the packer");
    falling_edge();
    retx_block = 0;
    repeat (100) @(posedge clk);
    catch_up(p);
    check(retx_log.size() == 0, $sformatf("retired frame sent again: %p", retx_log));
    check(retx_by_timeout == counted, "a dropped copy is not counted");
    send_ack(p, m_next[p], 64'd0);
    compare_all("retired before the take");
    release_slots();

    // Answered while the packer is busy
    falling_edge();
    retx_block = 1;
    f0 = m_next[p];
    send_frame(p, 1, 1, 0);
    n = timeouts_seen;
    wait_timeouts(n + 1, rto + RTO_SLACK + 64);
    repeat (20) @(posedge clk);
    resp_check(p, f0);
    repeat (20) @(posedge clk);
    check(!m_retx_valid, "no copy waits for the packer");
    falling_edge();
    retx_block = 0;
    repeat (100) @(posedge clk);
    check(retx_log.size() == 0, $sformatf("answered frame sent again: %p", retx_log));
    check(retx_by_timeout == counted, "a dropped copy is not counted");
    land(p, f0);
    compare_all("answered before the take");
    release_slots();

    // Retired while its copy is built
    build_cycles = 200;
    f0 = m_next[p];
    send_frame(p, 3, 0, 0);
    wait_retx(1, rto + RTO_SLACK + 64);
    check(retx_log.size() == 1 && retx_log[0] == f0, "copy taken");
    repeat (10) @(posedge clk);
    issue_ack(p, f0 + 1, 64'd0);
    check(build_left > 50, "ACK handled while the copy is built");
    wait_build();
    settle();
    catch_up(p);
    compare_all("retired under the rebuild");
    check(retx_by_timeout == counted + 1, "the copy taken is counted once");
    release_slots();

    // Taken down while its copy is built
    clear_logs();
    f0 = m_next[p];
    send_frame(p, 2, 0, 0);
    send_frame(p, 1, 1, 0);
    wait_retx(1, rto + RTO_SLACK + 64);
    repeat (10) @(posedge clk);
    falling_edge();
    peer_down_valid = 1;
    peer_down_index = p[7:0];
    @(posedge clk);
    falling_edge();
    peer_down_valid = 0;
    for (logic [23:0] q = m_base[p]; q != m_next[p]; q++) model_retire(p, q[7:0], ST_PEER_DOWN);
    repeat (40) @(posedge clk);
    check(build_left > 0 && peer_answered_busy[p], "a peer stays busy while its copy is built");
    wait_build();
    settle();
    catch_up(p);
    compare_all("down under the rebuild");
    build_cycles = 0;
    peer_open(p);
    release_slots();

    // Expiries that queue while the packer is busy each send a copy once it
    // is free, which takes the retry count past the limit. The next timeout
    // still takes the peer down.
    clear_logs();
    cfg_retry_limit = 4'd2;
    falling_edge();
    retx_block = 1;
    f0 = m_next[p];
    send_frame(p, 1, 0, 0);
    n = timeouts_seen;
    wait_timeouts(n + 3, 3 * (rto + RTO_SLACK) + 64);
    falling_edge();
    retx_block = 0;
    await_hw_down(p, 3 * (rto + RTO_SLACK) + 2000);
    check(retx_log.size() == 3 && retx_log[0] == f0 && retx_log[2] == f0, $sformatf(
          "one copy for each queued timeout: %p", retx_log));
    compare_all("retry limit passed by queued timeouts");
    peer_open(p);
    release_slots();
    retx_strict = 0;
    cfg_rto = 24'd60000;
    cfg_retry_limit = 4'd3;
  endtask

  // RESP landings while a copy holds the retire walks. The copy of one frame is built for
  // +hold_land=<cycles> (150 by default). Its frame retires first, a cumulative ACK then
  // fills the retire queue behind it, and the RESPs of 20 answered GET frames land. Every
  // landing must still retire its frame once the copy is fetched.
  task automatic hold_land_test();
    int p = 2;
    int q = 1;
    int g = 3;
    int hold;
    logic [23:0] f0;
    logic [23:0] g0;
    if (!$value$plusargs("hold_land=%d", hold)) hold = 150;
    $display("tb_reliability: RESP landings while a copy is built for %0d cycles", hold);
    cfg_rto = 24'd60000;
    retx_strict = 1;
    clear_logs();

    // Answer 20 GET frames
    g0 = m_next[g];
    for (int k = 0; k < 20; k++) send_frame(g, 1, 1, 0);
    for (int k = 0; k < 20; k++) resp_check(g, g0 + k);

    // Open frames of a second peer for the cumulative ACK
    for (int k = 0; k < 14; k++) send_frame(q, 1, 0, 0);

    // Send one frame again by SACK and retire it while its copy is built
    build_cycles = hold;
    f0 = m_next[p];
    send_frame(p, 1, 0, 0);
    send_frame(p, 1, 0, 0);
    if (hold != 0) begin
      issue_ack(p, f0, 64'd1);
      wait_retx(1, 200);
      check(retx_log.size() == 1 && retx_log[0] == f0, "copy of the SACK hole taken");
    end
    issue_ack(p, f0 + 2, 64'd0);
    $display("tb_reliability: frame %06x retired under its copy, %0d build cycles left", f0,
             build_left);

    // Fill the retire queue, then land every GET frame
    issue_ack(q, m_next[q], 64'd0);
    repeat (40) @(posedge clk);
    for (int k = 0; k < 20; k++) issue_land(g, g0 + k);
    $display("tb_reliability: 20 landings issued, %0d build cycles left", build_left);
    check(build_left > 0 || hold == 0, "landings issued while the copy is built");

    wait_build();
    build_cycles = 0;
    settle();
    catch_up(p);
    catch_up(q);
    catch_up(g);
    compare_all("landings under a copy");
    check(m_base[g] == m_next[g], $sformatf("GET peer base %06x reaches next %06x", m_base[g],
                                            m_next[g]));

    // Retire three frames of the second peer so that their retires reach the walker
    // from 0 to 40 cycles before the copy is reported fetched. At one of these
    // offsets the parked frame is unparked in the cycle of a direct retire or while
    // the retire queue holds entries, and neither retire may be lost.
    $display("tb_reliability: retires around the end of a build hold");
    release_slots();
    cfg_rto = 24'd300;
    build_cycles = 100;
    for (int d = 0; d <= 40; d++) begin
      clear_logs();
      f0 = m_next[p];
      send_frame(p, 1, 0, 0);
      wait_retx(1, 300 + RTO_SLACK + 64);
      issue_ack(p, f0 + 1, 64'd0);
      for (int k = 0; k < 3; k++) send_frame(q, 1, 0, 0);
      check(build_left > d, $sformatf("offset %0d: frames sent while the copy is built", d));
      while (build_left > d) @(posedge clk);
      issue_ack(q, m_next[q], 64'd0);
      wait_build();
      settle();
      catch_up(p);
      catch_up(q);
      compare_all($sformatf("retires %0d cycles before the hold ends", d));
      release_slots();
    end
    build_cycles = 0;
    cfg_rto = 24'd60000;
    retx_strict = 0;
  endtask

  // Credit window halving and regrowth
  task automatic credit_test();
    int p = 2;
    $display("tb_reliability: credit window");
    drain_peer(p);
    cfg_credit_max = 9'd16;
    cfg_credit_period = 16'd0;
    peer_open(p);
    release_slots();
    for (int k = 0; k < 16; k++) begin
      @(negedge clk);
      check(rel_window_open[p], $sformatf("window of 16 open with %0d frames", k));
      send_frame(p, 1, 0, 0);
    end
    @(negedge clk);
    check(!rel_window_open[p], "window of 16 closed with 16 frames");

    // THROTTLE halves the window once, because no tick ends the period
    send_ack(p, m_base[p], 64'd0, 1);
    check(m_window[p] == 8, "model window halved");
    send_ack(p, m_base[p] + 9, 64'd0);
    @(negedge clk);
    check(rel_window_open[p], "window of 8 open with 7 frames");
    send_ack(p, m_base[p], 64'd0, 1);
    send_ack(p, m_base[p], 64'd0, 1);
    @(negedge clk);
    check(m_window[p] == 8, "model window halved once");
    check(rel_window_open[p], "window of 8 open with 7 frames after two more THROTTLEs");
    send_frame(p, 1, 0, 0);
    @(negedge clk);
    check(!rel_window_open[p], "window of 8 closed with 8 frames");
    compare_all("credit halving once");

    // A THROTTLE in every period halves it down to 1
    cfg_credit_period = 16'd40;
    for (int k = 0; k < 24; k++) begin
      issue_ack(p, m_base[p], 64'd0, 1);
      repeat (10) @(posedge clk);
    end
    cfg_credit_period = 16'd0;
    settle();
    m_window[p] = 1;
    send_ack(p, m_next[p], 64'd0);
    @(negedge clk);
    check(rel_window_open[p], "window of 1 open with no frame");
    send_frame(p, 1, 0, 0);
    @(negedge clk);
    check(!rel_window_open[p], "window of 1 closed with 1 frame");
    compare_all("credit halving");

    // Ticks without THROTTLE grow it back to CREDIT_MAX
    cfg_credit_period = 16'd40;
    repeat (40 * 20) @(posedge clk);
    cfg_credit_period = 16'd60000;
    m_window[p] = 16;
    while (outstanding(p) < 15) send_frame(p, 1, 0, 0);
    @(negedge clk);
    check(rel_window_open[p], "regrown window open with 15 frames");
    send_frame(p, 1, 0, 0);
    @(negedge clk);
    check(!rel_window_open[p], "regrown window closed with 16 frames");
    compare_all("credit regrowth");
    drain_peer(p);
    cfg_credit_max = 9'd256;
    peer_open(p);
    release_slots();
  endtask

  initial begin
    logic [23:0] answered_psn;
    logic [23:0] answered_psn2;
    int bad0;
    logic [23:0] held_psn;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_expect[s] = -1;
      slot_busy[s] = 0;
      slot_done[s] = 0;
      slot_frame_count[s] = 0;
    end
    for (int p = 0; p < NUM_PEERS; p++) begin
      m_next[p] = OPEN_PSN;
      m_base[p] = OPEN_PSN;
      m_sent[p] = OPEN_PSN;
      m_window[p] = 256;
      exp_credit[p] = 0;
      got_credit[p] = 0;
      for (int i = 0; i < 256; i++) m_state[p][i] = 0;
    end
    for (int e = 0; e < 4; e++) begin
      exp_retired_epoch[e] = 0;
      got_retired_epoch[e] = 0;
    end
    repeat (5) @(posedge clk);
    rst <= 0;
    repeat (3) @(posedge clk);
    for (int p = 0; p < NUM_PEERS; p++) peer_open(p);

    if ($test$plusargs("hold_land")) begin
      hold_land_test();
      $display("tb_reliability: %0d checks, %0d errors", checks, errors);
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $error("TEST FAILED");
      $finish;
    end

    // Open right after a down scan, while its last read is in the pipeline
    $display("tb_reliability: open right after a down scan");
    for (int k = 0; k < 10; k++) send_frame(1, 1, 0, 0);
    settle();
    falling_edge();
    peer_down_valid = 1;
    peer_down_index = 8'd1;
    @(posedge clk);
    falling_edge();
    peer_down_valid = 0;
    for (logic [23:0] q = m_base[1]; q != m_next[1]; q++) model_retire(1, q[7:0], ST_PEER_DOWN);
    @(posedge clk);
    peer_open(1);
    settle();
    compare_all("open after down scan");

    // Frames that had started on the wire report their first beat after the
    // down scan has moved the base past them
    $display("tb_reliability: sent reports after a down scan");
    send_frame(1, 1, 0, 0);
    held_psn = m_next[1];
    send_frame(1, 1, 0, 0, 0, 1);
    send_frame(1, 1, 0, 0, 0, 1);
    peer_down(1);
    check(m_base[1] == m_next[1], "down scan frees every frame");
    sent_queue.push_back('{1, held_psn, 1'b0});
    sent_queue.push_back('{1, held_psn + 24'd1, 1'b0});
    settle();
    peer_open(1);
    compare_all("sent after down");

    // Cumulative ACK across the PSN wrap
    $display("tb_reliability: cumulative ACKs across the wrap");
    for (int k = 0; k < 12; k++) send_frame(0, 1 + (k % 3), (k == 5) ? 2 : 0, 0);
    send_ack(0, OPEN_PSN + 4, 64'd0);
    send_ack(0, OPEN_PSN + 10, 64'd0);
    compare_all("cumulative");
    check(m_base[0] == OPEN_PSN + 5, "base waits at the frame with responses");

    // Duplicate ACK and repeated SACK bits
    $display("tb_reliability: duplicate ACK and SACK bits");
    send_ack(0, OPEN_PSN + 10, 64'd0);
    for (int k = 0; k < 6; k++) send_frame(0, 1, 0, 0);
    send_ack(0, OPEN_PSN + 10, 64'b1010_0101);
    send_ack(0, OPEN_PSN + 10, 64'b1010_0101);
    send_ack(0, OPEN_PSN + 10, {1'b1, 63'd0} | 64'b1111_1111);
    compare_all("sack");

    // ACKs outside the window
    $display("tb_reliability: ACKs outside the window");
    bad0 = exp_bad_ack;
    send_ack(0, m_next[0] + 1, 64'hFFFF_FFFF_FFFF_FFFF);
    send_ack(0, m_next[0] + 24'h800000, 64'd1);
    send_ack(0, OPEN_PSN + 2, 64'hFF);
    send_ack(0, OPEN_PSN, 64'd0);
    compare_all("bad ack");
    check(exp_bad_ack - bad0 == 4, "four ACKs counted bad");

    // Frames formed but held behind a fence
    $display("tb_reliability: ACKs and SACK bits beyond the sent PSN");
    send_ack(2, m_next[2], 64'd0);
    held_psn = m_next[2];
    send_frame(2, 1, 0, 0);
    send_frame(2, 2, 0, 0, 0, 1);
    send_frame(2, 1, 1, 0, 0, 1);
    bad0 = exp_bad_ack;
    send_ack(2, m_next[2], 64'd0);
    send_ack(2, held_psn + 2, 64'd0);
    send_ack(2, held_psn, 64'b11);
    resp_check(2, held_psn + 2);
    compare_all("beyond sent");
    check(exp_bad_ack - bad0 == 3, "ACKs and SACK bits beyond the sent PSN counted");
    check(m_state[2][held_psn[7:0]+8'd1] == M_OPEN, "held frame stays open");
    send_held(2);
    send_ack(2, held_psn, 64'b1);
    resp_check(2, held_psn + 2);
    check(m_state[2][held_psn[7:0]+8'd1] == M_RETIRED, "sent frame retires by SACK");
    land(2, held_psn + 2);
    send_ack(2, m_next[2], 64'd0);
    compare_all("beyond sent drained");

    // RESP checks and landing
    $display("tb_reliability: RESP check and landing");
    resp_check(0, OPEN_PSN + 5);
    resp_check(0, OPEN_PSN + 5);
    resp_check(0, OPEN_PSN + 12);
    resp_check(0, OPEN_PSN + 1);
    resp_check(0, m_next[0]);
    resp_check(0, m_next[0] + 100);
    land(0, OPEN_PSN + 5);
    resp_check(0, OPEN_PSN + 5);
    send_ack(0, m_next[0], 64'd0);
    compare_all("resp");
    check(m_base[0] == m_next[0], "peer 0 drained");

    // Peer down with open and answered frames, then flush frames
    $display("tb_reliability: peer down and flush frames");
    for (int k = 0; k < 8; k++) send_frame(1, 2, (k % 2) ? 1 : 0, 0);
    resp_check(1, m_base[1] + 1);
    resp_check(1, m_base[1] + 5);
    answered_psn  = m_base[1] + 1;
    answered_psn2 = m_base[1] + 5;
    peer_down(1);
    compare_all("down");
    check(peer_answered_busy[1], "answered frames keep the peer busy");
    send_frame(1, 3, 1, 1);
    send_frame(1, 2, 0, 1);
    send_frame(1, 1, 0, 0, 1);
    settle();
    land(1, answered_psn);
    land(1, answered_psn2);
    land(1, answered_psn2);
    compare_all("flush");
    check(!peer_answered_busy[1], "peer 1 quiet after landing");
    check(m_base[1] == m_next[1], "peer 1 drained");
    peer_open(1);
    release_slots();

    // Window full
    $display("tb_reliability: window of 255 frames");
    for (int k = 0; k < 255; k++) send_frame(2, 1, 0, 0);
    settle();
    check(!rel_window_open[2], "window closes at 255 frames");
    send_ack(2, m_next[2] - 200, 64'd0);
    compare_all("window");
    send_ack(2, m_next[2], 64'd0);
    compare_all("window drained");
    release_slots();

    // Base advance behind a busy read pipeline
    $display("tb_reliability: base advance behind a busy read pipeline");
    busy_pipeline();

    // Random traffic on every peer
    $display("tb_reliability: random traffic");
    for (int op = 0; op < 1500; op++) begin
      automatic int p = $urandom_range(0, NUM_PEERS - 1);
      automatic int kind = $urandom_range(0, 9);
      if (op % 250 == 0) $display("tb_reliability: random op %0d, %0d checks", op, checks);
      if (kind < 4) begin
        if (outstanding(p) < 40)
          send_frame(p, $urandom_range(1, 3), ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4
                     ) : 0, 0);
      end else if (kind < 6) begin
        automatic logic [23:0] a = m_base[p] + $urandom_range(0, 6) - 2;
        if ($urandom_range(0, 3) == 0) a = m_next[p] + $urandom_range(0, 3);
        send_ack(p, a, {$urandom, $urandom} & {$urandom, $urandom});
      end else if (kind < 8) begin
        resp_check(p, pick_psn(p) + (($urandom_range(0, 5) == 0) ? 24'd300 : 24'd0));
      end else if (kind < 9) begin
        for (int i = 0; i < 256; i++) begin
          if (m_state[p][i] == M_ANSWERED) begin
            automatic logic [23:0] q = m_base[p] + ((i - m_base[p][7:0]) & 8'hFF);
            land(p, q);
            break;
          end
        end
      end else if ($urandom_range(0, 20) == 0) begin
        peer_down(p);
        for (int i = 0; i < 256; i++) begin
          if (m_state[p][i] == M_ANSWERED) land(p, m_base[p] + ((i - m_base[p][7:0]) & 8'hFF));
        end
        peer_open(p);
      end
      release_slots();
    end

    // Drain everything
    for (int p = 0; p < NUM_PEERS; p++) drain_peer(p);
    settle();
    compare_all("random traffic");

    timeout_test();
    fast_test();
    probe_test();
    stale_test();
    credit_test();

    for (int p = 0; p < NUM_PEERS; p++) drain_peer(p);
    settle();
    compare_all("final");
    check(retx_reported == retx_seen, "every retransmission counted when sent");
    check(retx_by_timeout + retx_by_sack == retx_seen, $sformatf(
          "%0d + %0d retransmissions counted by cause, %0d handed on", retx_by_timeout,
          retx_by_sack, retx_seen));
    check(hw_down_seen == 4, $sformatf("%0d retry limit reports, 4 expected", hw_down_seen));
    // The base advance runs after the last completion, so allow it time
    for (int k = 0; k < 2000 && !rel_idle; k++) @(posedge clk);
    check(rel_idle, "idle at the end");
    $display("tb_reliability: %0d checks, %0d errors, %0d dup, %0d stray, %0d bad ACKs", checks,
             errors, got_dup, got_stray, got_bad_ack);
    $display("tb_reliability: %0d retransmissions, %0d timeouts", retx_seen, timeouts_seen);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
