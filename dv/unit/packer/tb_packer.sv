// Packer unit testbench
`timescale 1ns / 1ps
module tb_packer;

  localparam int DATA_W = 512;
  localparam int NUM_PEERS = 32;
  localparam int SLOT_W = 10;
  localparam int RD_TAGS = 64;
  localparam int RESP_CREDIT = 32;
  localparam int PAYLOAD_BYTES = 16384;
  localparam int BEAT = DATA_W / 8;
  localparam int SLOTS = 1 << SLOT_W;
  localparam int WINDOW = 8;

  localparam bit [3:0] OP_PUT = 4'd1;
  localparam bit [3:0] OP_GET = 4'd2;
  localparam bit [3:0] OP_FADD = 4'd3;
  localparam bit [3:0] OP_CAS = 4'd4;

  // Test settings
  bit   rate_mode;
  bit   small_mode;
  int   closed_peer = -1;
  bit   retx_mode;
  bit   late_credit;
  int   num_requests;
  int   max_cycles;
  int   seed;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic cfg_enable = 1'b1;
  logic [12:0] cfg_mtu = 13'd4096;
  logic [15:0] cfg_hold = 16'd16;
  logic [15:0] cfg_drr_quantum = 16'd4096;
  logic [NUM_PEERS-1:0] peer_up = '0;
  logic peer_open_valid = 1'b0;
  logic [7:0] peer_open_index = '0;
  logic peer_down_valid = 1'b0;
  logic [7:0] peer_down_index = '0;
  logic s_app_valid = 1'b0;
  wire s_app_ready;
  logic [SLOT_W-1:0] s_app_slot;
  logic [7:0] s_app_peer;
  logic [3:0] s_app_opcode;
  logic [12:0] s_app_length;
  logic [1:0] s_app_epoch;
  logic [15:0] s_app_aseq;
  logic [1:0] epoch_cur = 2'd0;
  logic form_next_ok;
  logic fence_waiting;
  wire formed_valid;
  wire [1:0] formed_epoch;
  wire [6:0] formed_count;
  wire m_frm_valid;
  logic m_frm_ready = 1'b0;
  wire [7:0] m_frm_peer;
  wire [SLOT_W-1:0] m_frm_head_slot;
  wire [6:0] m_frm_count;
  wire [6:0] m_frm_resp_records;
  wire [1:0] m_frm_epoch;
  wire m_frm_flush;
  logic [23:0] m_frm_psn;
  logic [NUM_PEERS-1:0] rel_window_open;
  logic credit_ret_valid = 1'b0;
  logic [7:0] credit_ret_peer = '0;
  logic [6:0] credit_ret_records = '0;
  logic s_walk_valid = 1'b0;
  wire s_walk_ready;
  logic [SLOT_W-1:0] s_walk_slot;
  logic [6:0] s_walk_count;
  wire m_walk_valid;
  logic m_walk_ready = 1'b0;
  wire [SLOT_W-1:0] m_walk_slot;
  wire m_walk_last;
  wire m_img_valid;
  logic m_img_ready = 1'b0;
  wire [SLOT_W-1:0] m_img_slot;
  logic img_rvalid;
  logic [1023:0] img_rdata;
  wire m_rd_arvalid;
  logic m_rd_arready = 1'b0;
  wire [63:0] m_rd_araddr;
  wire [7:0] m_rd_arlen;
  wire [7:0] m_rd_arid;
  logic m_rd_rvalid = 1'b0;
  wire m_rd_rready;
  logic [DATA_W-1:0] m_rd_rdata;
  logic [7:0] m_rd_rid;
  logic m_rd_rlast;
  logic [1:0] m_rd_rresp;
  wire m_frame_valid;
  logic m_frame_ready = 1'b0;
  wire [7:0] m_frame_peer;
  wire [23:0] m_frame_psn;
  wire [6:0] m_frame_records;
  wire [12:0] m_frame_bytes;
  wire m_body_valid;
  logic m_body_ready = 1'b0;
  wire [DATA_W-1:0] m_body_data;
  wire m_body_last;
  logic s_retx_valid = 1'b0;
  wire s_retx_ready;
  logic [7:0] s_retx_peer = '0;
  logic [23:0] s_retx_psn = '0;
  logic [SLOT_W-1:0] s_retx_head_slot = '0;
  logic [6:0] s_retx_count = '0;
  wire m_frame_retx;
  wire retx_fetched;
  wire [NUM_PEERS-1:0] peer_tx_busy;
  wire packer_idle;

  mr_packer #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W),
      .RD_TAGS(RD_TAGS),
      .RESP_CREDIT(RESP_CREDIT),
      .PAYLOAD_BYTES(PAYLOAD_BYTES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_enable(cfg_enable),
      .cfg_mtu(cfg_mtu),
      .cfg_hold(cfg_hold),
      .cfg_drr_quantum(cfg_drr_quantum),
      .peer_up(peer_up),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .s_app_valid(s_app_valid),
      .s_app_ready(s_app_ready),
      .s_app_slot(s_app_slot),
      .s_app_peer(s_app_peer),
      .s_app_opcode(s_app_opcode),
      .s_app_length(s_app_length),
      .s_app_epoch(s_app_epoch),
      .s_app_aseq(s_app_aseq),
      .epoch_cur(epoch_cur),
      .form_next_ok(form_next_ok),
      .fence_waiting(fence_waiting),
      .formed_valid(formed_valid),
      .formed_epoch(formed_epoch),
      .formed_count(formed_count),
      .m_frm_valid(m_frm_valid),
      .m_frm_ready(m_frm_ready),
      .m_frm_peer(m_frm_peer),
      .m_frm_head_slot(m_frm_head_slot),
      .m_frm_count(m_frm_count),
      .m_frm_resp_records(m_frm_resp_records),
      .m_frm_epoch(m_frm_epoch),
      .m_frm_flush(m_frm_flush),
      .m_frm_psn(m_frm_psn),
      .rel_window_open(rel_window_open),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_peer(credit_ret_peer),
      .credit_ret_records(credit_ret_records),
      .s_retx_valid(s_retx_valid),
      .s_retx_ready(s_retx_ready),
      .s_retx_peer(s_retx_peer),
      .s_retx_psn(s_retx_psn),
      .s_retx_head_slot(s_retx_head_slot),
      .s_retx_count(s_retx_count),
      .retx_fetched(retx_fetched),
      .s_walk_valid(s_walk_valid),
      .s_walk_ready(s_walk_ready),
      .s_walk_slot(s_walk_slot),
      .s_walk_count(s_walk_count),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_slot(m_walk_slot),
      .m_walk_last(m_walk_last),
      .m_img_valid(m_img_valid),
      .m_img_ready(m_img_ready),
      .m_img_slot(m_img_slot),
      .img_rvalid(img_rvalid),
      .img_rdata(img_rdata),
      .m_rd_arvalid(m_rd_arvalid),
      .m_rd_arready(m_rd_arready),
      .m_rd_araddr(m_rd_araddr),
      .m_rd_arlen(m_rd_arlen),
      .m_rd_arid(m_rd_arid),
      .m_rd_rvalid(m_rd_rvalid),
      .m_rd_rready(m_rd_rready),
      .m_rd_rdata(m_rd_rdata),
      .m_rd_rid(m_rd_rid),
      .m_rd_rlast(m_rd_rlast),
      .m_rd_rresp(m_rd_rresp),
      .m_frame_valid(m_frame_valid),
      .m_frame_ready(m_frame_ready),
      .m_frame_peer(m_frame_peer),
      .m_frame_psn(m_frame_psn),
      .m_frame_records(m_frame_records),
      .m_frame_bytes(m_frame_bytes),
      .m_body_valid(m_body_valid),
      .m_body_ready(m_body_ready),
      .m_body_data(m_body_data),
      .m_body_last(m_body_last),
      .m_frame_retx(m_frame_retx),
      .peer_tx_busy(peer_tx_busy),
      .packer_idle(packer_idle)
  );

  // Check bookkeeping
  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // ------------------------------------------------------------------
  // Request model, one entry per slot
  // ------------------------------------------------------------------
  typedef struct {
    bit [3:0] op;
    bit inline_data;
    int len;
    bit [15:0] rkey;
    bit [63:0] raddr;
    bit [63:0] laddr;
    bit [63:0] opb;
    byte data[96];
    bit [1:0] epoch;
    bit [15:0] aseq;
    int peer;
  } wqe_t;

  wqe_t wqe[SLOTS];
  int free_slots[$];
  int peer_slots[NUM_PEERS][$];

  // Host memory contents follow from the address
  function automatic byte mem_byte(longint unsigned a);
    longint unsigned h = a * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 56);
  endfunction

  function automatic int pad16(int n);
    return (n + 15) / 16 * 16;
  endfunction

  function automatic bit is_resp(bit [3:0] op);
    return op == OP_GET || op == OP_FADD || op == OP_CAS;
  endfunction

  function automatic int req_bytes(int s);
    if (wqe[s].op == OP_PUT) return pad16(wqe[s].len);
    if (wqe[s].op == OP_GET) return 0;
    return 16;
  endfunction

  function automatic int resp_bytes(int s);
    if (wqe[s].op == OP_GET) return pad16(wqe[s].len);
    if (wqe[s].op == OP_PUT) return 0;
    return 16;
  endfunction

  function automatic logic [1023:0] image_of(int s);
    logic [1023:0] v = '0;
    v[3:0] = wqe[s].op;
    v[9] = wqe[s].inline_data;
    v[23:16] = wqe[s].inline_data ? 8'(1 + (wqe[s].len + 31) / 32) : 8'd1;
    v[31:24] = 8'(wqe[s].peer);
    v[47:32] = 16'(wqe[s].len);
    v[63:48] = wqe[s].rkey;
    v[127:64] = wqe[s].raddr;
    v[191:128] = wqe[s].laddr;
    v[255:192] = (wqe[s].op == OP_CAS) ? wqe[s].opb : {48'h0, 16'hA5A5};
    if (wqe[s].op == OP_FADD) v[255:192] = 64'hFFFF_0000_DEAD_BEEF;
    if (wqe[s].inline_data)
      for (int b = 0; b < 96; b++) v[256+8*b+:8] = (b < wqe[s].len) ? wqe[s].data[b] : 8'hEE;
    return v;
  endfunction

  // ------------------------------------------------------------------
  // Fence epochs, as the issue window would drive them
  // ------------------------------------------------------------------
  bit [1:0] gen_epoch = 2'd0;
  int unformed[4];
  int unretired[4];

  // Present the model's state at the falling edge. The model updates it with
  // blocking writes at the rising edge, and Verilator lets the engine read
  // such a write at the same edge.
  always @(negedge clk) begin
    form_next_ok  <= (unformed[epoch_cur] == 0);
    fence_waiting <= (gen_epoch != epoch_cur);
  end

  // ------------------------------------------------------------------
  // Reliability model
  // ------------------------------------------------------------------
  typedef struct {
    int peer;
    int psn;
    int count;
    int resp;
    bit [1:0] epoch;
    bit flush;
    int slots[$];
    bit retired;
    bit sent;
    bit hold;
    bit retx_asked;
    int session;
    byte first_body[$];
  } frame_t;

  frame_t frames[$];
  int next_psn[NUM_PEERS];
  int rx_psn[NUM_PEERS];
  int open_frames[NUM_PEERS];
  int credit_out[NUM_PEERS];
  int session[NUM_PEERS];
  int frame_by_psn[int];
  int retire_at[int];
  int walk_queue[$];
  int credit_queue[$];
  bit [NUM_PEERS-1:0] offered_at_down;
  int frames_sent = 0;
  int frames_flushed = 0;
  int records_sent = 0;
  int formed_pulses = 0;
  int frames_ahead = 0;
  int max_records = 0;
  int max_credit = 0;
  int retx_queue[$];
  int retx_next = -1;
  int retx_focus = -1;
  bit retx_next_drop = 0;
  int retx_cur = -1;
  int retx_gone = -1;
  bit retx_cur_drop = 0;
  bit cur_retx = 0;
  int retx_asked = 0;
  int retx_sent = 0;
  int retx_dropped = 0;
  int retx_past_held = 0;
  int retx_past_full = 0;
  int min_free_at_retx = 1 << 20;
  bit bound_mode = 0;
  int max_closed_queue = 0;
  bit credit_hold = 0;
  int late_returns = 0;

  // Present PSNs and windows at the falling edge, as the epoch flags above
  always @(negedge clk) begin
    m_frm_psn <= 24'(next_psn[m_frm_peer]);
    for (int p = 0; p < NUM_PEERS; p++) begin
      rel_window_open[p] <= (rate_mode || (open_frames[p] < WINDOW)) && (p != closed_peer);
    end
  end

  function automatic int key_of(int peer, int psn);
    return peer * (1 << 24) + psn;
  endfunction

  task automatic retire_frame(int idx);
    frame_t f = frames[idx];
    if (frames[idx].retired) return;
    frames[idx].retired = 1;
    unretired[f.epoch] -= f.count;
    if (!f.flush) open_frames[f.peer]--;
    if (f.resp != 0) credit_queue.push_back(idx);
    walk_queue.push_back(idx);
  endtask

  // Take a frame descriptor
  always @(posedge clk) begin
    if (!rst && m_frm_valid && m_frm_ready) begin
      automatic frame_t f;
      automatic int req_sum = 0;
      automatic int resp_sum = 0;
      automatic int idx;
      f.peer = m_frm_peer;
      f.count = m_frm_count;
      f.resp = m_frm_resp_records;
      f.epoch = m_frm_epoch;
      f.flush = m_frm_flush;
      f.retired = 0;
      f.sent = 0;
      f.hold = 0;
      f.retx_asked = 0;
      f.session = session[f.peer];
      f.psn = f.flush ? -1 : next_psn[f.peer];
      check(formed_valid && formed_count == m_frm_count && formed_epoch == m_frm_epoch,
            "formed pulse does not match the descriptor");
      check(f.count >= 1 && f.count <= 64, $sformatf("frame record count %0d", f.count));
      check(
          peer_slots[f.peer].size() >= f.count, $sformatf(
          "peer %0d frame of %0d records but %0d queued", f.peer, f.count, peer_slots[f.peer].size()
          ));
      for (int i = 0; i < f.count && peer_slots[f.peer].size() > 0; i++) begin
        automatic int s = peer_slots[f.peer].pop_front();
        f.slots.push_back(s);
        check(wqe[s].epoch == f.epoch, $sformatf(
              "slot %0d epoch %0d in frame of epoch %0d", s, wqe[s].epoch, f.epoch));
        req_sum += req_bytes(s);
        resp_sum += resp_bytes(s);
      end
      check(f.slots.size() > 0 && f.slots[0] == m_frm_head_slot, "head slot mismatch");
      unformed[f.epoch] -= f.count;
      if (f.flush) begin
        check(!peer_up[f.peer], "flush frame for a peer that is up");
        frames_flushed++;
      end else begin
        automatic int nresp = 0;
        foreach (f.slots[i]) nresp += is_resp(wqe[f.slots[i]].op);
        check(f.resp == nresp, "response record count mismatch");
        check(req_sum <= cfg_mtu, $sformatf("REQ data %0d over MTU", req_sum));
        check(resp_sum <= cfg_mtu, $sformatf("response data %0d over MTU", resp_sum));
        credit_out[f.peer] += f.resp;
        check(credit_out[f.peer] <= RESP_CREDIT, $sformatf(
              "peer %0d response credit %0d over limit", f.peer, credit_out[f.peer]));
        check(f.epoch == epoch_cur || (f.epoch == epoch_cur + 2'd1), "frame epoch out of range");
        next_psn[f.peer] = (next_psn[f.peer] + 1) % (1 << 24);
        if (f.epoch != epoch_cur) frames_ahead++;
        if (f.count > max_records) max_records = f.count;
        if (credit_out[f.peer] > max_credit) max_credit = credit_out[f.peer];
        check(rate_mode || open_frames[f.peer] < WINDOW, $sformatf(
              "peer %0d frame formed with %0d frames open, window %0d", f.peer,
              open_frames[f.peer], WINDOW));
        open_frames[f.peer]++;
      end
      frames.push_back(f);
      idx = frames.size() - 1;
      if (!f.flush) frame_by_psn[key_of(f.peer, f.psn)] = idx;
      formed_pulses++;
      // Flush frames retire at once, as do frames of a peer already down
      if (f.flush || !peer_up[f.peer]) retire_frame(idx);
    end else if (!rst) begin
      check(!formed_valid, "formed pulse without a descriptor");
    end
  end

  // Retire sent frames after a delay, return credit, request walks
  always @(posedge clk) begin
    if (!rst) begin
      foreach (retire_at[k]) begin
        if (retire_at[k] <= cycle) begin
          retire_frame(k);
          retire_at.delete(k);
        end
      end
    end
  end

  always @(posedge clk) begin
    credit_ret_valid <= 1'b0;
    if (!rst && !credit_hold && credit_queue.size() > 0 && ($urandom_range(0, 3) != 0)) begin
      automatic int idx = credit_queue.pop_front();
      automatic int peer = frames[idx].peer;
      credit_ret_valid <= 1'b1;
      credit_ret_peer <= 8'(peer);
      credit_ret_records <= 7'(frames[idx].resp);
      // Count a return of a frame formed before the peer reopened against
      // no session, as the packer must ignore it
      if (frames[idx].session != session[peer]) late_returns++;
      else credit_out[peer] -= frames[idx].flush ? 0 : frames[idx].resp;
    end
  end

  // Walk each retired frame and free its slots
  int walk_idx = -1;
  int walk_pos = 0;
  always @(posedge clk) begin
    if (rst) begin
      s_walk_valid <= 1'b0;
      m_walk_ready <= 1'b0;
    end else begin
      m_walk_ready <= rate_mode ? 1'b1 : ($urandom_range(0, 3) != 0);
      if (s_walk_valid && s_walk_ready) s_walk_valid <= 1'b0;
      if (m_walk_valid && m_walk_ready) begin
        automatic frame_t f = frames[walk_idx];
        check(walk_idx >= 0, "walk output without a request");
        check(m_walk_slot == SLOT_W'(f.slots[walk_pos]), $sformatf(
              "walk slot %0d, expected %0d", m_walk_slot, f.slots[walk_pos]));
        check(m_walk_last == (walk_pos == f.count - 1), "walk last flag");
        walk_pos++;
        if (m_walk_last) begin
          foreach (f.slots[i]) free_slots.push_back(f.slots[i]);
          walk_idx = -1;
        end
      end
      if (walk_idx < 0 && !s_walk_valid && walk_queue.size() > 0) begin
        walk_idx = walk_queue.pop_front();
        walk_pos = 0;
        s_walk_valid <= 1'b1;
        s_walk_slot  <= SLOT_W'(frames[walk_idx].slots[0]);
        s_walk_count <= 7'(frames[walk_idx].count);
      end
    end
  end

  // ------------------------------------------------------------------
  // WQE image port: data two cycles after the accepted read
  // ------------------------------------------------------------------
  logic img_p1_valid;
  logic [SLOT_W-1:0] img_p1_slot;
  logic img_p2_valid;
  logic [SLOT_W-1:0] img_p2_slot;

  always @(posedge clk) begin
    if (rst) begin
      img_p1_valid <= 1'b0;
      img_p2_valid <= 1'b0;
      m_img_ready  <= 1'b0;
    end else begin
      img_p1_valid <= m_img_valid && m_img_ready;
      img_p2_valid <= img_p1_valid;
      m_img_ready  <= rate_mode ? 1'b1 : ($urandom_range(0, 7) != 0);
    end
    img_p1_slot <= m_img_slot;
    img_p2_slot <= img_p1_slot;
  end

  assign img_rvalid = img_p2_valid;
  always_comb img_rdata = img_p2_valid ? image_of(img_p2_slot) : '0;

  // ------------------------------------------------------------------
  // Memory read slave, out of order between IDs
  // ------------------------------------------------------------------
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int beat;
    longint ready_at;
  } burst_t;

  burst_t bursts[$];
  bit [RD_TAGS-1:0] tag_busy = '0;
  int lat_min = 4;
  int lat_max = 40;
  int reads_issued = 0;

  always @(posedge clk) begin
    if (rst) begin
      m_rd_arready <= 1'b0;
      m_rd_rvalid  <= 1'b0;
    end else begin
      if (m_rd_arvalid && m_rd_arready) begin
        automatic burst_t b;
        b.id = m_rd_arid;
        b.addr = m_rd_araddr;
        b.beats = m_rd_arlen + 1;
        b.beat = 0;
        b.ready_at = cycle + $urandom_range(lat_min, lat_max);
        check(m_rd_araddr % BEAT == 0, "read address not beat aligned");
        check(m_rd_arlen <= 63, "read burst over 64 beats");
        check((m_rd_araddr % 4096) + b.beats * BEAT <= 4096, "read burst crosses 4 KB");
        check(m_rd_arid < RD_TAGS && !tag_busy[m_rd_arid], "read ID reused while outstanding");
        tag_busy[m_rd_arid] = 1'b1;
        bursts.push_back(b);
        reads_issued++;
      end
      m_rd_arready <= rate_mode ? 1'b1 : ($urandom_range(0, 3) != 0);

      if (!m_rd_rvalid || m_rd_rready) begin
        automatic int ready_list[$];
        m_rd_rvalid <= 1'b0;
        foreach (bursts[i]) if (bursts[i].ready_at <= cycle) ready_list.push_back(i);
        if (ready_list.size() > 0 && (rate_mode || $urandom_range(0, 4) != 0)) begin
          automatic int i = ready_list[$urandom_range(0, ready_list.size()-1)];
          automatic logic [DATA_W-1:0] d;
          for (int k = 0; k < BEAT; k++)
          d[8*k+:8] = mem_byte(bursts[i].addr + bursts[i].beat * BEAT + k);
          m_rd_rvalid <= 1'b1;
          m_rd_rdata <= d;
          m_rd_rid <= 8'(bursts[i].id);
          m_rd_rlast <= (bursts[i].beat == bursts[i].beats - 1);
          m_rd_rresp <= (!rate_mode && $urandom_range(0, 499) == 0) ? 2'd2 : 2'd0;
          bursts[i].beat++;
          if (bursts[i].beat == bursts[i].beats) begin
            tag_busy[bursts[i].id] = 1'b0;
            bursts.delete(i);
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // TX sink: decode each body against the model
  // ------------------------------------------------------------------
  bit in_body = 0;
  int cur_idx;
  int cur_bytes;
  byte body[$];
  longint first_offer = -1;

  task automatic decode_frame(int idx, int nbytes);
    frame_t f = frames[idx];
    int off = 0;
    int req_sum = 0;
    check(body.size() >= nbytes, "body shorter than its length");
    foreach (f.slots[r]) begin
      int s = f.slots[r];
      bit [3:0] op = wqe[s].op;
      int len = wqe[s].len;
      logic [7:0] h[16];
      int dlen;
      for (int k = 0; k < 16; k++) h[k] = body[off+k];
      check(h[0][7:4] == op && {h[0][3:0], h[1]} == 12'(len - 1), $sformatf(
            "frame psn %0d record %0d opcode/length %02x%02x", f.psn, r, h[0], h[1]));
      check({h[2], h[3]} == wqe[s].rkey, "record RKEY");
      check({h[4], h[5]} == ((op == OP_PUT) ? 16'd0 : 16'(s)), "record slot field");
      check({h[6], h[7]} == ((op == OP_FADD || op == OP_CAS) ? wqe[s].aseq : 16'd0),
            "record atomic sequence");
      check({h[8], h[9], h[10], h[11], h[12], h[13], h[14], h[15]} == wqe[s].raddr, "record RADDR");
      off += 16;
      dlen = (op == OP_PUT) ? pad16(len) : ((op == OP_GET) ? 0 : 16);
      req_sum += dlen;
      if (op == OP_PUT) begin
        int bad = 0;
        for (int k = 0; k < dlen; k++) begin
          byte exp_b;
          if (k >= len) exp_b = 8'h00;
          else if (wqe[s].inline_data) exp_b = wqe[s].data[k];
          else exp_b = mem_byte(wqe[s].laddr + k);
          if (body[off+k] !== exp_b) bad++;
        end
        check(bad == 0, $sformatf(
              "PUT slot %0d (len %0d laddr %h inline %0d) has %0d bad bytes",
              s,
              len,
              wqe[s].laddr,
              wqe[s].inline_data,
              bad
              ));
      end else if (op == OP_FADD || op == OP_CAS) begin
        logic [63:0] a;
        logic [63:0] b;
        for (int k = 0; k < 8; k++) begin
          a[63-8*k-:8] = body[off+k];
          b[63-8*k-:8] = body[off+8+k];
        end
        check(a == wqe[s].laddr, "atomic operand A");
        check(b == ((op == OP_CAS) ? wqe[s].opb : 64'd0), "atomic operand B");
      end
      off += dlen;
    end
    check(off == nbytes, $sformatf("frame bytes %0d, records end at %0d", nbytes, off));
    check(req_sum <= cfg_mtu, "REQ data over MTU in the body");
  endtask

  always @(posedge clk) begin
    if (rst) begin
      m_frame_ready <= 1'b0;
      m_body_ready  <= 1'b0;
    end else begin
      if (m_frame_valid && m_frame_ready && m_frame_retx) begin
        // A frame sent again: the one taken last, never one that was dropped
        check(retx_cur >= 0 && !retx_cur_drop, $sformatf(
              "frame peer %0d psn %0d sent again without a live request", m_frame_peer,
              m_frame_psn));
        if (retx_cur >= 0) begin
          cur_idx = retx_cur;
          check(m_frame_peer == frames[cur_idx].peer && m_frame_psn == 24'(frames[cur_idx].psn),
                $sformatf("frame sent again as peer %0d psn %0d, asked for peer %0d psn %0d",
                          m_frame_peer, m_frame_psn, frames[cur_idx].peer, frames[cur_idx].psn));
          check(m_frame_records == 7'(frames[cur_idx].count), "record count of a frame sent again");
          check(peer_up[m_frame_peer], "frame sent again to a peer that is down");
          // Count frames sent again past a frame held at a fence, and those
          // for which the main buffer had no room left. Held frames take at
          // most half the main buffer, so the two are counted apart.
          if (dut.u_out.count_reg != 0 && dut.u_out.epoch_reg[dut.u_out.head_reg] != epoch_cur)
            retx_past_held++;
          if (dut.u_form.free_units_reg < m_frame_bytes / 16 + 4) retx_past_full++;
          if (dut.u_form.free_units_reg < min_free_at_retx)
            min_free_at_retx = dut.u_form.free_units_reg;
        end
        cur_retx = 1;
        retx_cur = -1;
        cur_bytes = m_frame_bytes;
        body.delete();
        in_body = 1;
      end else if (m_frame_valid && m_frame_ready) begin
        automatic int key = key_of(m_frame_peer, m_frame_psn);
        cur_retx = 0;
        check(frame_by_psn.exists(key), $sformatf(
              "frame peer %0d psn %0d was never pushed", m_frame_peer, m_frame_psn));
        if (frame_by_psn.exists(key)) begin
          cur_idx = frame_by_psn[key];
          check(frames[cur_idx].epoch == epoch_cur, "frame offered while its epoch is held");
          check(
              m_frame_psn == 24'(rx_psn[m_frame_peer]), $sformatf(
              "peer %0d psn %0d sent, expected %0d", m_frame_peer, m_frame_psn, rx_psn[m_frame_peer]
              ));
          check(peer_up[m_frame_peer] || offered_at_down[m_frame_peer],
                "frame sent to a peer that is down");
          check(m_frame_records == 7'(frames[cur_idx].count), "frame record count");
          check(m_frame_bytes % 16 == 0, "frame length not a multiple of 16");
          frames[cur_idx].sent = 1;
        end
        rx_psn[m_frame_peer] = (m_frame_psn + 1) % (1 << 24);
        cur_bytes = m_frame_bytes;
        body.delete();
        in_body = 1;
      end
      if (m_body_valid && m_body_ready) begin
        check(in_body, "body beat without a frame");
        for (int k = 0; k < BEAT; k++) body.push_back(m_body_data[8*k+:8]);
        if (m_body_last) begin
          check(body.size() == (cur_bytes + BEAT - 1) / BEAT * BEAT, "body beat count");
          decode_frame(cur_idx, cur_bytes);
          if (cur_retx) begin
            check(body[0:cur_bytes-1] == frames[cur_idx].first_body, $sformatf(
                  "frame psn %0d of peer %0d sent again differs from its first body",
                  frames[cur_idx].psn, frames[cur_idx].peer));
            retx_sent++;
            frames[cur_idx].hold = 0;
            if (!frames[cur_idx].retired) retire_at[cur_idx] = cycle + $urandom_range(2, 60);
          end else begin
            frames_sent++;
            records_sent += frames[cur_idx].count;
            // Keep some frames open and ask for them again
            if (!frames[cur_idx].retired && retx_mode && !frames[cur_idx].flush &&
                (frames[cur_idx].peer == retx_focus || $urandom_range(0, 3) == 0)) begin
              frames[cur_idx].hold = 1;
              frames[cur_idx].retx_asked = 1;
              frames[cur_idx].first_body = body[0:cur_bytes-1];
              retx_queue.push_back(cur_idx);
            end else if (!frames[cur_idx].retired) begin
              retire_at[cur_idx] = cycle + (rate_mode ? 40 : $urandom_range(2, 60));
            end
          end
          in_body = 0;
        end
      end
      m_frame_ready <= !in_body && !(m_frame_valid && m_frame_ready) &&
                       (rate_mode || $urandom_range(
          0, 3
      ) != 0);
      m_body_ready <= rate_mode || ($urandom_range(0, 4) != 0);
      if (m_frame_valid && first_offer < 0) first_offer = cycle;
    end
  end

  // Requests to send frames again, one taken by the packer at a time
  always @(posedge clk) begin
    if (rst) begin
      s_retx_valid <= 1'b0;
    end else begin
      if (s_retx_valid && s_retx_ready) begin
        check(retx_cur < 0 || retx_cur_drop, "retransmit taken while the last one is pending");
        retx_cur = retx_next;
        retx_cur_drop = retx_next_drop;
        retx_asked++;
        s_retx_valid <= 1'b0;
      end else if (!s_retx_valid && retx_queue.size() > 0 && retx_queue[0] < 0) begin
        void'(retx_queue.pop_front());
      end else if (!s_retx_valid && retx_queue.size() > 0 && !peer_up[frames[retx_queue[0]].peer])
      begin
        // Send nothing again to a peer that is down; reliability completes its frame
        retx_gone = retx_queue.pop_front();
        if (frames[retx_gone].hold) begin
          frames[retx_gone].hold = 0;
          retire_frame(retx_gone);
        end
      end else if (!s_retx_valid && retx_queue.size() > 0 && $urandom_range(0, 3) == 0) begin
        retx_next = retx_queue.pop_front();
        retx_next_drop = 0;
        s_retx_valid <= 1'b1;
        s_retx_peer <= 8'(frames[retx_next].peer);
        s_retx_psn <= 24'(frames[retx_next].psn);
        s_retx_head_slot <= SLOT_W'(frames[retx_next].slots[0]);
        s_retx_count <= 7'(frames[retx_next].count);
      end
    end
  end

  // The reads of a frame sent again end with one retx_fetched report: every
  // image of its slots is read and every payload burst of it has returned its
  // last beat before it, and neither an image nor a payload read of the frame
  // follows it until the frame is offered
  int retx_fetched_seen = 0;
  int build_reads_open = 0;
  bit build_tag[RD_TAGS];
  int build_idx = -1;
  bit build_closed = 0;
  int build_images = 0;

  function automatic bit slot_in_frame(input int idx, input int slot);
    foreach (frames[idx].slots[k]) if (frames[idx].slots[k] == slot) return 1;
    return 0;
  endfunction

  function automatic bit addr_in_frame(input int idx, input longint unsigned a);
    foreach (frames[idx].slots[k]) begin
      automatic int w = frames[idx].slots[k];
      if (wqe[w].op == OP_PUT && !wqe[w].inline_data && a + BEAT > wqe[w].laddr &&
          a < wqe[w].laddr + wqe[w].len)
        return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      if (build_idx >= 0 && frames[build_idx].retired) build_idx = -1;
      if (build_idx >= 0 && m_img_valid && m_img_ready && slot_in_frame(build_idx, m_img_slot)) begin
        check(!build_closed, $sformatf("image of slot %0d read after the reads were reported",
                                       m_img_slot));
        build_images++;
      end
      if (build_idx >= 0 && build_closed && m_rd_arvalid && m_rd_arready)
        check(!addr_in_frame(build_idx, m_rd_araddr), $sformatf(
              "payload read at %h after the reads were reported", m_rd_araddr));
      if (m_rd_arvalid && m_rd_arready) begin
        build_tag[m_rd_arid] = build_idx >= 0 && addr_in_frame(build_idx, m_rd_araddr);
        if (build_tag[m_rd_arid]) build_reads_open++;
      end
      if (m_rd_rvalid && m_rd_rready && m_rd_rlast && build_tag[m_rd_rid]) begin
        build_tag[m_rd_rid] = 0;
        build_reads_open--;
      end
      if (retx_fetched) begin
        retx_fetched_seen++;
        check(retx_fetched_seen <= retx_asked, "reads reported for no frame taken");
        if (build_idx >= 0)
          check(build_images == frames[build_idx].count, $sformatf(
                "reads reported after %0d of %0d images", build_images, frames[build_idx].count));
        check(build_reads_open == 0, $sformatf(
              "reads reported with %0d payload bursts of the copy not returned", build_reads_open));
        build_closed = 1;
      end
      if (m_frame_valid && m_frame_ready && m_frame_retx) build_idx = -1;
      if (s_retx_valid && s_retx_ready) begin
        build_idx = retx_next;
        build_closed = 0;
        build_images = 0;
        build_reads_open = 0;
        foreach (build_tag[t]) build_tag[t] = 0;
      end
    end
  end

  // Descriptor handshake pacing
  always @(posedge clk) begin
    if (rst) m_frm_ready <= 1'b0;
    else m_frm_ready <= rate_mode || ($urandom_range(0, 4) != 0);
  end

  // ------------------------------------------------------------------
  // Request generator
  // ------------------------------------------------------------------
  int peers_used[$];
  int appended = 0;
  bit gen_on = 0;
  bit [15:0] aseq_next = 0;
  int down_peer = -1;

  task automatic make_request(output int s, input int peer);
    int pick = $urandom_range(0, 99);
    int maxlen = cfg_mtu / 16 * 16;
    s = free_slots.pop_front();
    wqe[s].peer = peer;
    wqe[s].rkey = 16'($urandom);
    wqe[s].raddr = {$urandom, $urandom};
    wqe[s].laddr = {$urandom, $urandom};
    wqe[s].opb = {$urandom, $urandom};
    wqe[s].inline_data = 0;
    wqe[s].aseq = 0;
    if (rate_mode) begin
      wqe[s].op = OP_PUT;
      wqe[s].len = 64;
      wqe[s].laddr = {32'h0000_0001, $urandom} & ~64'h3F;
    end else if (small_mode && pick < 90) begin
      wqe[s].op = OP_PUT;
      wqe[s].inline_data = ($urandom_range(0, 1) == 0);
      wqe[s].len = $urandom_range(1, 16);
      for (int b = 0; b < 96; b++) wqe[s].data[b] = byte'($urandom);
    end else if (pick < 50) begin
      wqe[s].op = OP_PUT;
      wqe[s].inline_data = ($urandom_range(0, 2) == 0);
      if (wqe[s].inline_data) wqe[s].len = $urandom_range(1, (maxlen < 96) ? maxlen : 96);
      else if ($urandom_range(0, 3) == 0) wqe[s].len = $urandom_range(1, maxlen);
      else wqe[s].len = $urandom_range(1, (maxlen < 200) ? maxlen : 200);
      if ($urandom_range(0, 3) == 0) wqe[s].laddr[11:0] = 12'hFFF - 12'($urandom_range(0, 90));
      for (int b = 0; b < 96; b++) wqe[s].data[b] = byte'($urandom);
    end else if (pick < 75) begin
      wqe[s].op  = OP_GET;
      wqe[s].len = ($urandom_range(0, 3) == 0) ? $urandom_range(1, maxlen) : $urandom_range(1, 64);
    end else begin
      wqe[s].op = (pick < 88) ? OP_FADD : OP_CAS;
      wqe[s].len = 8;
      wqe[s].raddr[2:0] = 3'd0;
      wqe[s].aseq = aseq_next;
      aseq_next++;
    end
    wqe[s].epoch = gen_epoch;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      s_app_valid <= 1'b0;
    end else begin
      if (s_app_valid && s_app_ready) begin
        peer_slots[s_app_peer].push_back(s_app_slot);
        unformed[s_app_epoch]++;
        unretired[s_app_epoch]++;
        appended++;
        s_app_valid <= 1'b0;
      end
      if ((!s_app_valid || s_app_ready) && gen_on && appended + s_app_valid < num_requests &&
          free_slots.size() > 0 && (rate_mode || $urandom_range(
              0, 2
          ) == 0)) begin
        automatic int peer = peers_used[$urandom_range(0, peers_used.size()-1)];
        if (peer_up[peer]) begin
          automatic int s;
          // Open a new fence epoch now and then, one ahead at most
          if (!rate_mode && !small_mode && closed_peer < 0 && gen_epoch == epoch_cur &&
              $urandom_range(0, 149) == 0)
            gen_epoch = gen_epoch + 2'd1;
          make_request(s, peer);
          s_app_valid  <= 1'b1;
          s_app_slot   <= SLOT_W'(s);
          s_app_peer   <= 8'(peer);
          s_app_opcode <= wqe[s].op;
          s_app_length <= 13'(wqe[s].len);
          s_app_epoch  <= wqe[s].epoch;
          s_app_aseq   <= wqe[s].aseq;
        end
      end
    end
  end

  // Release the next epoch once the current one has retired
  always @(posedge clk) begin
    if (!rst && gen_epoch != epoch_cur && unformed[epoch_cur] == 0 && unretired[epoch_cur] == 0)
    begin
      epoch_cur <= epoch_cur + 2'd1;
    end
  end

  // Peer down and up again
  task automatic peer_down(int p);
    $display("cycle %0d: peer %0d goes down", cycle, p);
    @(posedge clk);
    peer_up[p] <= 1'b0;
    peer_down_valid <= 1'b1;
    peer_down_index <= 8'(p);
    offered_at_down[p] = m_frame_valid && m_frame_peer == p && !m_frame_retx;
    // Frames to send again to the peer are dropped, and their frames complete
    if (retx_cur >= 0 && frames[retx_cur].peer == p && !retx_cur_drop) begin
      retx_cur_drop = 1;
      retx_dropped++;
      $display("cycle %0d: frame psn %0d to send again to peer %0d is dropped", cycle,
               frames[retx_cur].psn, p);
    end
    if (s_retx_valid && s_retx_peer == p && !retx_next_drop) begin
      retx_next_drop = 1;
      retx_dropped++;
    end
    foreach (retx_queue[i]) if (retx_queue[i] >= 0 && frames[retx_queue[i]].peer == p) retx_queue[i] = -1;
    foreach (frames[i])
      if (frames[i].peer == p && frames[i].hold) begin
        frames[i].hold = 0;
        retire_frame(i);
      end
    // Reliability completes every open frame of the peer
    foreach (frames[i])
      if (frames[i].peer == p && !frames[i].flush && !frames[i].sent) begin
        retire_frame(i);
      end
    @(posedge clk);
    peer_down_valid <= 1'b0;
    // Catch a descriptor taken in the same cycle as the change
    foreach (frames[i])
      if (frames[i].peer == p && !frames[i].flush && !frames[i].sent) begin
        retire_frame(i);
      end
  endtask

  function automatic bit peer_frames_open(int p);
    foreach (frames[i]) if (frames[i].peer == p && !frames[i].retired) return 1'b1;
    return 1'b0;
  endfunction

  task automatic peer_open(int p);
    @(posedge clk);
    $display("cycle %0d: peer %0d up again", cycle, p);
    peer_up[p] <= 1'b1;
    peer_open_valid <= 1'b1;
    peer_open_index <= 8'(p);
    next_psn[p] = 0;
    rx_psn[p] = 0;
    credit_out[p] = 0;
    session[p]++;
    offered_at_down[p] = 0;
    @(posedge clk);
    peer_open_valid <= 1'b0;
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------
  longint t0;
  longint t1;
  int rec0;
  int lat_cycles;

  initial begin
    // A seed on the command line overrides the simulator seed
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rate_mode  = $test$plusargs("rate");
    small_mode = $test$plusargs("small");
    retx_mode = $test$plusargs("retx");
    late_credit = $test$plusargs("late_credit");
    bound_mode = $value$plusargs("closed_peer=%d", closed_peer);
    if (!$value$plusargs("requests=%d", num_requests)) num_requests = rate_mode ? 6000 : 3000;
    max_cycles = rate_mode ? 40000 : 200000;
    for (int s = 0; s < SLOTS; s++) free_slots.push_back(s);
    foreach (unformed[e]) begin
      unformed[e]  = 0;
      unretired[e] = 0;
    end
    foreach (next_psn[p]) begin
      next_psn[p] = 0;
      rx_psn[p] = 0;
      open_frames[p] = 0;
      credit_out[p] = 0;
      session[p] = 0;
    end
    offered_at_down = '0;

    if (rate_mode) begin
      for (int p = 0; p < 16; p++) peers_used.push_back(p);
      cfg_mtu = 13'd4096;
      cfg_hold = 16'd64;
      cfg_drr_quantum = 16'd4096;
    end else begin
      // Two peers in small mode, so that one of them can gather 64 records
      // within the 128 slots the queues admit
      if (small_mode) peers_used = '{3, 20};
      else peers_used = '{0, 3, 7, 12, 20, 31};
      if ($value$plusargs("mtu=%d", cfg_mtu)) $display("MTU %0d", cfg_mtu);
      else cfg_mtu = 13'((small_mode || $urandom_range(0, 1)) ? 4096 : 512);
      cfg_hold = small_mode ? 16'd4000 : 16'($urandom_range(0, 2) * 16);
      cfg_drr_quantum = 16'($urandom_range(1, 8) * 512);
    end
    $display("packer test: %s, MTU %0d, hold %0d, quantum %0d, %0d requests",
             rate_mode ? "rate" : "random", cfg_mtu, cfg_hold, cfg_drr_quantum, num_requests);

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    foreach (peers_used[i]) peer_up[peers_used[i]] = 1'b1;
    repeat (80) @(posedge clk);

    if (rate_mode) begin
      // Latency of a lone PUT with zero hold, fixed memory latency
      longint t_app;
      int s;
      cfg_hold = 16'd0;
      lat_min  = 30;
      lat_max  = 30;
      make_request(s, 5);
      @(posedge clk);
      s_app_valid  <= 1'b1;
      s_app_slot   <= SLOT_W'(s);
      s_app_peer   <= 8'd5;
      s_app_opcode <= wqe[s].op;
      s_app_length <= 13'(wqe[s].len);
      s_app_epoch  <= wqe[s].epoch;
      s_app_aseq   <= wqe[s].aseq;
      do @(posedge clk); while (!(s_app_valid && s_app_ready));
      t_app = cycle;
      first_offer = -1;
      while (first_offer < 0) @(posedge clk);
      lat_cycles = int'(first_offer - t_app) - lat_min;
      $display("lone PUT: append to frame offer %0d cycles plus %0d of memory latency", lat_cycles,
               lat_min);
      check(lat_cycles <= 16, "lone PUT latency over budget");
      while (frames_sent < 1) @(posedge clk);
      cfg_hold = 16'd64;
      lat_min  = 110;
      lat_max  = 120;
    end

    gen_on = 1;
    if (rate_mode) begin
      repeat (3000) @(posedge clk);
      t0   = cycle;
      rec0 = records_sent;
      repeat (4000) @(posedge clk);
      t1 = cycle;
      $display("rate: %0d records in %0d cycles, %0.3f records a cycle", records_sent - rec0,
               t1 - t0, real'(records_sent - rec0) / real'(t1 - t0));
      check(real'(records_sent - rec0) / real'(t1 - t0) >= 0.45, "record rate below 0.45");
      gen_on = 0;
    end else begin
      // Keep one destination's window shut while the others take traffic
      if (bound_mode) begin
        int sent0;
        int app0;
        longint t_start;
        while (peer_slots[closed_peer].size() < 160) @(posedge clk);
        sent0 = frames_sent;
        app0 = appended;
        t_start = cycle;
        $display("cycle %0d: %0d slots queued for closed peer %0d, %0d frames sent", cycle,
                 peer_slots[closed_peer].size(), closed_peer, frames_sent);
        while ((appended < app0 + 300 || frames_sent < sent0 + 30) && cycle < t_start + 20000)
          @(posedge clk);
        check(appended >= app0 + 300 && frames_sent >= sent0 + 30, $sformatf(
              "dispatch stalled behind closed peer %0d: %0d appended, %0d frames in %0d cycles",
              closed_peer, appended - app0, frames_sent - sent0, cycle - t_start));
        $display("cycle %0d: %0d more requests and %0d more frames, %0d slots queued for peer %0d",
                 cycle, appended - app0, frames_sent - sent0, peer_slots[closed_peer].size(),
                 closed_peer);
        max_closed_queue = peer_slots[closed_peer].size();
        closed_peer = -1;
      end
      while (appended < num_requests / 3) @(posedge clk);
      // Take a peer down that holds queued slots with +down_peer=N
      if (!$value$plusargs("down_peer=%d", down_peer)) down_peer = 7;
      // Hold credit returns with +late_credit, so that those of the down
      // peer's frames arrive after it opens again
      if (late_credit) begin
        credit_hold = 1;
        repeat (200) @(posedge clk);
      end
      // Take the peer down while a frame of it waits to be sent again
      if (retx_mode) begin
        longint t_wait = cycle;
        retx_focus = down_peer;
        while (!(retx_cur >= 0 && !retx_cur_drop && frames[retx_cur].peer == down_peer &&
                 !dut.u_out.spare_ready) && cycle < t_wait + 20000)
          @(posedge clk);
        retx_focus = -1;
      end
      peer_down(down_peer);
      while (peer_tx_busy[down_peer]) @(posedge clk);
      repeat (20) @(posedge clk);
      check(peer_slots[down_peer].size() == 0, "down peer still has queued slots");
      // Open the peer once quiet, with no frame of it left to retire
      while ((!late_credit && credit_queue.size() > 0) || peer_frames_open(down_peer))
        @(posedge clk);
      peer_open(down_peer);
      if (late_credit) begin
        $display("cycle %0d: %0d credit returns released after the open", cycle,
                 credit_queue.size());
        credit_hold = 0;
      end
      while (appended < num_requests) begin
        @(posedge clk);
        if (cycle % 5000 == 0)
          $display(
              "cycle %0d: %0d appended, %0d frames sent, %0d flushed, epoch %0d",
              cycle,
              appended,
              frames_sent,
              frames_flushed,
              epoch_cur
          );
      end
    end

    // Drain
    while (!(free_slots.size() == SLOTS && packer_idle && walk_queue.size() == 0 && walk_idx < 0 &&
             credit_queue.size() == 0))
    @(posedge clk);
    repeat (10) @(posedge clk);
    // Every peer has its whole response credit back
    foreach (credit_out[p])
      check(dut.u_form.credit_used_reg[p] == 0, $sformatf(
            "peer %0d ends with %0d response credit used", p, dut.u_form.credit_used_reg[p]));
    foreach (peer_slots[p]) check(peer_slots[p].size() == 0, "slots left in a peer queue");
    foreach (frames[i]) check(frames[i].retired, "frame never retired");
    check(packer_idle && peer_tx_busy == '0, "packer not idle at the end");
    $display("done: %0d requests, %0d frames sent, %0d flush frames, %0d reads, %0d checks",
             appended, frames_sent, frames_flushed, reads_issued, checks);
    $display("coverage: %0d frames formed ahead of their epoch, %0d records at most, credit %0d",
             frames_ahead, max_records, max_credit);
    if (!rate_mode && !small_mode && !bound_mode)
      check(frames_ahead > 0, "no frame was formed ahead of its epoch");
    if (small_mode) check(max_records == 64, "no frame reached 64 records");
    if (retx_mode) begin
      $display(
          "retransmit: %0d asked, %0d sent, %0d dropped, %0d past a held frame, %0d with no room in the main buffer, %0d free units at least",
          retx_asked, retx_sent, retx_dropped, retx_past_held, retx_past_full, min_free_at_retx);
      if ($test$plusargs("retx_full"))
        check(retx_past_full > 0, "no frame was sent again while the main buffer was full");
      check(retx_sent > 0 && retx_sent + retx_dropped == retx_asked, $sformatf(
            "%0d frames asked to be sent again, %0d sent, %0d dropped", retx_asked, retx_sent,
            retx_dropped));
      check(retx_queue.size() == 0 && !s_retx_valid, "requests to send again left over");
      check(retx_fetched_seen == retx_asked, $sformatf(
            "reads reported for %0d of %0d frames taken", retx_fetched_seen, retx_asked));
      check(retx_dropped > 0, "no frame to send again was dropped at a peer down");
      if (!small_mode) check(retx_past_held > 0, "no frame was sent again past a held frame");
    end
    if (late_credit)
      check(late_returns > 0, "no credit return arrived after its peer opened again");
    if (bound_mode)
      check(max_closed_queue > 128, $sformatf(
            "only %0d slots queued for the closed peer", max_closed_queue));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("state: busy %h idle %0d appended %0d free %0d walks %0d frames %0d", peer_tx_busy,
               packer_idle, appended, free_slots.size(), walk_queue.size(), frames.size());
      $display("queue counts %p", dut.u_queues.count_reg);
      $display("epochs %p cur %0d gen %0d unformed %p unretired %p", dut.u_out.epoch_reg,
               epoch_cur, gen_epoch, unformed, unretired);
      foreach (frames[i])
      if (!frames[i].retired && frames[i].epoch != gen_epoch)
        $display(
            "open frame %0d peer %0d psn %0d epoch %0d count %0d flush %0d sent %0d",
            i,
            frames[i].peer,
            frames[i].psn,
            frames[i].epoch,
            frames[i].count,
            frames[i].flush,
            frames[i].sent
        );
      $display("frames per peer %p", dut.u_form.frames_peer_reg);
      $display("form state %0d out state %0d table %0d head %0d pushed %h issued %h pend %0d",
               dut.u_form.state_reg, dut.u_out.state_reg, dut.u_out.count_reg, dut.u_out.head_reg,
               dut.u_out.pushed_reg, dut.u_out.issued_reg,
               dut.u_out.pending_reg[dut.u_out.head_reg]);
      $fatal(1, "watchdog: no finish after %0d cycles", max_cycles);
    end
  end

endmodule
