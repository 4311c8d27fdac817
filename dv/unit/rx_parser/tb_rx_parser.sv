// RX parser unit test
module tb_rx_parser #(
    parameter int NUM_PORTS = 1,
    parameter int LANE = 0
);

  localparam int DATA_W = 512;
  localparam int BEAT = DATA_W / 8;
  localparam int NUM_PEERS = 32;
  localparam int WATCHDOG = 400000;

  // Counter indexes and codes of the interface specification
  localparam int C_BAD_FCS = 0;
  localparam int C_BAD_ETH = 1;
  localparam int C_BAD_IP = 2;
  localparam int C_BAD_IP_CSUM = 3;
  localparam int C_BAD_UDP = 4;
  localparam int C_BAD_TRANSPORT = 5;
  localparam int C_BAD_SOURCE = 6;
  localparam int C_BAD_EPOCH = 7;
  localparam int C_BAD_RECORDS = 8;
  localparam int C_BAD_LENGTH = 9;
  localparam int C_DUP_REQ = 10;
  localparam int C_EXECUTING = 11;
  localparam int C_OUT_OF_WINDOW = 12;
  localparam int C_KEY_FAIL = 17;
  localparam int C_WRONG_LANE = 19;
  localparam int C_PEER_DOWN = 20;
  localparam int C_FRAMES = 21;
  localparam int PASS = -1;
  localparam int NUM_CORRUPTIONS = 37;
  localparam int LANE_CASE = 36;

  localparam int FT_REQ = 1;
  localparam int FT_RESP = 2;
  localparam int FT_ACK = 3;
  localparam int OP_NOP = 0;
  localparam int OP_PUT = 1;
  localparam int OP_GET = 2;
  localparam int OP_FADD = 3;
  localparam int OP_CAS = 4;

  localparam bit [1:0] CLS_ACCEPT = 2'd0;
  localparam bit [1:0] CLS_EXECUTING = 2'd1;
  localparam bit [1:0] CLS_DUPLICATE = 2'd2;
  localparam bit [1:0] CLS_OUT_OF_WINDOW = 2'd3;

  localparam bit [47:0] MY_MAC = 48'h02_4D_52_00_00_01;
  localparam bit [31:0] MY_IP = 32'h0A_00_00_01;
  localparam bit [15:0] MY_PORT = 16'h4D52;
  localparam bit [7:0] MY_NODE = 8'd1;
  localparam int DOWN_PEER = 9;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [NUM_PEERS-1:0] peer_up;
  logic [8*NUM_PEERS-1:0] peer_epoch;
  logic [15:0] cfg_rx_throttle = 16'd4096;

  logic [DATA_W-1:0] rx_tdata = '0;
  logic [DATA_W/8-1:0] rx_tkeep = '0;
  logic rx_tvalid = 1'b0;
  logic rx_tready;
  logic rx_tlast = 1'b0;
  logic rx_tuser = 1'b0;

  logic cls_valid, cls_ready;
  logic [7:0] cls_src;
  logic [23:0] cls_psn;
  logic cls_key_fail;
  logic [6:0] cls_key_index;
  logic cls_rvalid = 1'b0;
  logic [1:0] cls_result = '0;
  logic rchk_valid, rchk_ready;
  logic [7:0] rchk_peer;
  logic [23:0] rchk_psn;
  logic rchk_rvalid = 1'b0;
  logic rchk_ok = 1'b0;
  logic ack_valid, ack_ready;
  logic [7:0] ack_peer;
  logic [23:0] ack_psn;
  logic [63:0] ack_sack;
  logic ack_throttle;
  logic [7:0] ack_nak;
  logic [23:0] ack_nak_psn;
  logic req_valid, req_ready;
  logic [7:0] req_src;
  logic [23:0] req_psn;
  logic [6:0] req_records;
  logic [12:0] req_bytes;
  logic req_dup;
  logic req_body_valid, req_body_ready, req_body_last;
  logic [DATA_W-1:0] req_body_data;
  logic resp_valid, resp_ready;
  logic [ 7:0] resp_src;
  logic [23:0] resp_psn;
  logic [ 6:0] resp_records;
  logic [12:0] resp_bytes;
  logic resp_body_valid, resp_body_ready, resp_body_last;
  logic [DATA_W-1:0] resp_body_data;
  logic throttle;
  logic rx_idle;
  logic [31:0] cnt_inc;
  logic [NUM_PEERS-1:0] src_busy;
  logic [NUM_PEERS-1:0] busy_expect = '0;

  // Key table, rights [2] remote read, [3] remote write, [4] remote atomic
  localparam int R_READ = 2;
  localparam int R_WRITE = 3;
  localparam int R_ATOMIC = 4;
  localparam bit [11:0] GOOD_TAG = 12'h123;
  localparam bit [63:0] GOOD_BASE = 64'h0000_0100_0000_0000;
  localparam int KEY_WINDOWS = 9;

  logic [15:0] key_valid;
  logic [16*12-1:0] key_tag;
  logic [16*5-1:0] key_rights;
  logic [16*64-1:0] key_base;
  logic [16*32-1:0] key_length;

  task automatic set_window(int w, bit valid, bit [11:0] tag, bit [63:0] base, bit [31:0] length,
                            bit [4:0] rights);
    key_valid[w] = valid;
    key_tag[w*12+:12] = tag;
    key_base[w*64+:64] = base;
    key_length[w*32+:32] = length;
    key_rights[w*5+:5] = rights;
  endtask

  // Windows with every kind of edge: one right only, the end of the address
  // space, invalid, empty, local rights only, past 2^64, across a 2^32 line
  initial begin
    key_valid = '0;
    key_tag = '0;
    key_rights = '0;
    key_base = '0;
    key_length = '0;
    set_window(0, 1'b1, GOOD_TAG, GOOD_BASE, 32'h0100_0000, 5'b11100);
    set_window(1, 1'b1, 12'h456, 64'h2000, 32'h1000, 5'b01000);
    set_window(2, 1'b1, 12'h789, 64'hFFFF_FFFF_FFFF_F000, 32'h1000, 5'b10100);
    set_window(3, 1'b0, 12'h0AB, 64'h0, 32'hFFFF_FFFF, 5'b11111);
    set_window(4, 1'b1, 12'h0CD, 64'h4000, 32'h0, 5'b11111);
    set_window(5, 1'b1, 12'h0EF, 64'h8000_0000, 32'hFFFF_FFFF, 5'b00011);
    set_window(6, 1'b1, 12'h111, 64'hFFFF_FFFF_FFFF_F800, 32'h1000, 5'b11111);
    set_window(7, 1'b1, 12'h222, 64'h0000_0001_FFFF_FF00, 32'h200, 5'b11111);
    set_window(8, 1'b1, 12'h333, 64'h0000_0000_7FFF_FFF8, 32'h10, 5'b10000);
  end

  mr_rx_parser #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .NUM_PORTS(NUM_PORTS),
      .LANE(LANE),
      .RX_BUF_BYTES(16384)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_node_id(MY_NODE),
      .cfg_mac(MY_MAC),
      .cfg_ip(MY_IP),
      .cfg_udp_port(MY_PORT),
      .cfg_rx_throttle(cfg_rx_throttle),
      .peer_up(peer_up),
      .peer_epoch(peer_epoch),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .s_axis_rx_tdata(rx_tdata),
      .s_axis_rx_tkeep(rx_tkeep),
      .s_axis_rx_tvalid(rx_tvalid),
      .s_axis_rx_tready(rx_tready),
      .s_axis_rx_tlast(rx_tlast),
      .s_axis_rx_tuser(rx_tuser),
      .m_cls_valid(cls_valid),
      .m_cls_ready(cls_ready),
      .m_cls_src(cls_src),
      .m_cls_psn(cls_psn),
      .m_cls_key_fail(cls_key_fail),
      .m_cls_key_index(cls_key_index),
      .cls_rvalid(cls_rvalid),
      .cls_result(cls_result),
      .m_rchk_valid(rchk_valid),
      .m_rchk_ready(rchk_ready),
      .m_rchk_peer(rchk_peer),
      .m_rchk_psn(rchk_psn),
      .rchk_rvalid(rchk_rvalid),
      .rchk_ok(rchk_ok),
      .m_ack_valid(ack_valid),
      .m_ack_ready(ack_ready),
      .m_ack_peer(ack_peer),
      .m_ack_psn(ack_psn),
      .m_ack_sack(ack_sack),
      .m_ack_throttle(ack_throttle),
      .m_ack_nak(ack_nak),
      .m_ack_nak_psn(ack_nak_psn),
      .m_req_valid(req_valid),
      .m_req_ready(req_ready),
      .m_req_src(req_src),
      .m_req_psn(req_psn),
      .m_req_records(req_records),
      .m_req_bytes(req_bytes),
      .m_req_dup(req_dup),
      .m_req_body_valid(req_body_valid),
      .m_req_body_ready(req_body_ready),
      .m_req_body_data(req_body_data),
      .m_req_body_last(req_body_last),
      .m_resp_valid(resp_valid),
      .m_resp_ready(resp_ready),
      .m_resp_src(resp_src),
      .m_resp_psn(resp_psn),
      .m_resp_records(resp_records),
      .m_resp_bytes(resp_bytes),
      .m_resp_body_valid(resp_body_valid),
      .m_resp_body_ready(resp_body_ready),
      .m_resp_body_data(resp_body_data),
      .m_resp_body_last(resp_body_last),
      .throttle(throttle),
      .rx_idle(rx_idle),
      .cnt_inc(cnt_inc),
      .src_busy(src_busy)
  );

  always #1 clk = ~clk;

  int cycles = 0;
  int checks = 0;
  int errors = 0;
  int throttle_high_cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycles);
  end

  task automatic fail(string msg);
    $error("%s", msg);
    errors++;
  endtask

  // Build frames
  typedef byte unsigned bytes_t[$];

  class frame_t;
    bytes_t data;
    bit fcs_bad;
    int reason;
    bit [1:0] cls;
    bit rchk;
    bit key_fail;
    int key_index;
    bit classified;
  endclass

  typedef struct {
    int kind;
    int length;
  } rec_t;

  typedef struct {
    bit [15:0] key;
    bit [63:0] addr;
  } rkey_t;

  // A key and address that pass for any record of up to 4,096 bytes
  function automatic rkey_t good_key();
    rkey_t k;
    k.key  = {GOOD_TAG, 4'd0};
    k.addr = GOOD_BASE + ($urandom_range(0, 1 << 20) & ~32'd7);
    return k;
  endfunction

  function automatic bit [15:0] ip_csum(bytes_t f);
    int unsigned sum = 0;
    for (int i = 14; i < 34; i += 2) if (i != 24) sum += {f[i], f[i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    return ~sum[15:0];
  endfunction

  function automatic void put_be(ref bytes_t f, input int offset, input int nbytes,
                                 input longint unsigned value);
    for (int i = 0; i < nbytes; i++) f[offset+i] = (value >> (8 * (nbytes - 1 - i))) & 8'hFF;
  endfunction

  // Fill the length fields and the checksum
  function automatic void fix_lengths(ref bytes_t f);
    put_be(f, 16, 2, f.size() - 14);
    put_be(f, 38, 2, f.size() - 34);
    put_be(f, 24, 2, 0);
    put_be(f, 24, 2, ip_csum(f));
  endfunction

  function automatic bytes_t build(int ftype, int src, int psn, rec_t recs[$], int nrec_field = -1,
                                   rkey_t keys[$] = {});
    bytes_t f;
    src = on_lane(src);
    for (int i = 0; i < 64; i++) f.push_back(8'h00);
    put_be(f, 0, 6, MY_MAC);
    put_be(f, 6, 6, 48'h02_4D_52_00_00_00 + src);
    put_be(f, 12, 2, 16'h0800);
    f[14] = 8'h45;
    put_be(f, 20, 2, 16'h4000);
    f[22] = 8'd64;
    f[23] = 8'd17;
    put_be(f, 26, 4, 32'h0A_00_01_00 + src);
    put_be(f, 30, 4, MY_IP);
    put_be(f, 34, 2, MY_PORT);
    put_be(f, 36, 2, MY_PORT);
    f[42] = 8'h10 | ftype[3:0];
    f[43] = $urandom_range(0, 1);
    f[44] = src[7:0];
    f[45] = MY_NODE;
    f[46] = epoch_of(src);
    put_be(f, 48, 3, psn);
    put_be(f, 51, 3, $urandom());
    put_be(f, 54, 8, {$urandom(), $urandom()});
    f[62] = (nrec_field >= 0) ? nrec_field[7:0] : recs.size();
    foreach (recs[r]) begin
      int data_bytes;
      int hdr_at = f.size();
      for (int i = 0; i < 16; i++) f.push_back($urandom_range(0, 255));
      f[hdr_at]   = {recs[r].kind[3:0], 4'((recs[r].length - 1) >> 8)};
      f[hdr_at+1] = (recs[r].length - 1) & 8'hFF;
      begin
        rkey_t k = (r < keys.size()) ? keys[r] : good_key();
        put_be(f, hdr_at + 2, 2, k.key);
        put_be(f, hdr_at + 8, 8, k.addr);
      end
      if (recs[r].kind == OP_FADD || recs[r].kind == OP_CAS) data_bytes = 16;
      else if (recs[r].kind == OP_PUT && ftype == FT_REQ) data_bytes = recs[r].length;
      else if (recs[r].kind == OP_GET && ftype == FT_RESP) data_bytes = recs[r].length;
      else data_bytes = 0;
      for (int i = 0; i < data_bytes; i++) f.push_back($urandom_range(0, 255));
      while (f.size() % 16 != 0) f.push_back(8'h00);
    end
    fix_lengths(f);
    return f;
  endfunction

  function automatic bit [7:0] epoch_of(int src);
    return 8'h20 + src[7:0];
  endfunction

  // Move a source to the bench's lane when the build has two ports
  function automatic bit lane_ok(int src);
    return NUM_PORTS == 1 || (((src ^ MY_NODE) & 1) == LANE);
  endfunction

  function automatic int on_lane(int src);
    return lane_ok(src) ? src : src ^ 1;
  endfunction

  // Apply the receive checks in order
  function automatic int spec_reason(bytes_t f, bit fcs_bad);
    int len = f.size();
    int src;
    int ftype;
    int pos;
    int count;
    bit bad;
    int unsigned sum;
    if (fcs_bad) return C_BAD_FCS;
    if (len < 64 || len > 5184) return C_BAD_LENGTH;
    if ({f[0], f[1], f[2], f[3], f[4], f[5]} != MY_MAC || {f[12], f[13]} != 16'h0800)
      return C_BAD_ETH;
    if (f[14] != 8'h45 || f[23] != 8'd17 || {f[30], f[31], f[32], f[33]} != MY_IP ||
        {f[16], f[17]} != len - 14)
      return C_BAD_IP;
    sum = 0;
    for (int i = 14; i < 34; i += 2) sum += {f[i], f[i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    if (sum != 16'hFFFF) return C_BAD_IP_CSUM;
    if ({f[36], f[37]} != MY_PORT || {f[38], f[39]} != len - 34) return C_BAD_UDP;
    ftype = f[42] & 15;
    if ((f[42] >> 4) != 1 || ftype < 1 || ftype > 3 || f[45] != MY_NODE) return C_BAD_TRANSPORT;
    if (f[47] != 0 && !(f[47] == 1 && ftype == FT_ACK)) return C_BAD_TRANSPORT;
    src = f[44];
    if (src >= NUM_PEERS) return C_BAD_SOURCE;
    if (!lane_ok(src)) return C_WRONG_LANE;
    if (!peer_up[src]) return C_PEER_DOWN;
    if (f[46] != epoch_of(src)) return C_BAD_EPOCH;
    pos   = 64;
    count = 0;
    bad   = 1'b0;
    while (pos < len && !bad) begin
      int kind = f[pos] >> 4;
      int length = ((f[pos] & 15) << 8 | f[pos+1]) + 1;
      int padded = (length + 15) / 16 * 16;
      if (pos + 16 > len) bad = 1'b1;
      count++;
      if (ftype == FT_REQ && kind == OP_PUT) pos += 16 + padded;
      else if (ftype == FT_REQ && kind == OP_GET) pos += 16;
      else if (ftype == FT_RESP && kind == OP_GET) pos += 16 + padded;
      else if ((ftype == FT_REQ || ftype == FT_RESP) && (kind == OP_FADD || kind == OP_CAS)) begin
        if (length != 8) bad = 1'b1;
        pos += 32;
      end else bad = 1'b1;
    end
    if (bad || pos != len || count != f[62] || f[62] > 64) return C_BAD_RECORDS;
    return PASS;
  endfunction

  // Apply the key table to one access
  function automatic bit key_ok(bit [15:0] key, bit [63:0] addr, int length, int right);
    int w = key[3:0];
    bit [64:0] window_end;
    bit [64:0] access_end;
    if (!key_valid[w] || key_tag[w*12+:12] != key[15:4] || !key_rights[w*5+right]) return 1'b0;
    window_end = {1'b0, key_base[w*64+:64]} + key_length[w*32+:32];
    access_end = {1'b0, addr} + length;
    if (window_end > {1'b1, 64'd0}) return 1'b0;
    return addr >= key_base[w*64+:64] && access_end <= window_end;
  endfunction

  // Find the first REQ record that fails its key, right or alignment check
  function automatic int spec_key_index(bytes_t f);
    int pos = 64;
    int index = 0;
    if ((f[42] & 15) != FT_REQ) return -1;
    while (pos < f.size()) begin
      int kind = f[pos] >> 4;
      int length = ((f[pos] & 15) << 8 | f[pos+1]) + 1;
      bit [15:0] key = {f[pos+2], f[pos+3]};
      bit [63:0] addr;
      bit ok;
      for (int i = 0; i < 8; i++) addr = {addr[55:0], f[pos+8+i]};
      case (kind)
        OP_PUT: ok = key_ok(key, addr, length, R_WRITE);
        OP_GET: ok = key_ok(key, addr, length, R_READ);
        default: ok = key_ok(key, addr, 8, R_ATOMIC) && (addr[2:0] == 3'd0);
      endcase
      if (!ok) return index;
      if (kind == OP_PUT) pos += 16 + (length + 15) / 16 * 16;
      else if (kind == OP_GET) pos += 16;
      else pos += 32;
      index++;
    end
    return -1;
  endfunction

  // Predict the outputs
  bit [1:0] cls_d1;
  bit cls_v1, rchk_v1, rchk_d1;
  frame_t sent_q[$];
  int cnt_exp[32];
  int cnt_got[32];
  frame_t ack_q[$];
  frame_t cls_q[$];
  frame_t rchk_q[$];
  frame_t req_q[$];
  frame_t resp_q[$];
  frame_t req_body_q[$];
  frame_t resp_body_q[$];
  int req_body_beat = 0;
  int resp_body_beat = 0;
  int req_desc_taken = 0;
  int req_body_done = 0;
  int resp_desc_taken = 0;
  int resp_body_done = 0;

  function automatic void expect_frame(frame_t fr);
    int ftype = fr.data[42] & 15;
    fr.reason = spec_reason(fr.data, fr.fcs_bad);
    if (fr.reason != PASS) begin
      cnt_exp[fr.reason]++;
      return;
    end
    cnt_exp[C_FRAMES]++;
    ack_q.push_back(fr);
    if (ftype == FT_REQ) begin
      fr.key_index = spec_key_index(fr.data);
      fr.key_fail = (fr.key_index >= 0);
      cls_q.push_back(fr);
      if (fr.cls == CLS_EXECUTING) cnt_exp[C_EXECUTING]++;
      if (fr.cls == CLS_OUT_OF_WINDOW) cnt_exp[C_OUT_OF_WINDOW]++;
      if (fr.cls == CLS_DUPLICATE) cnt_exp[C_DUP_REQ]++;
      if (fr.cls == CLS_ACCEPT && fr.key_fail) cnt_exp[C_KEY_FAIL]++;
      if ((fr.cls == CLS_ACCEPT && !fr.key_fail) || fr.cls == CLS_DUPLICATE) begin
        req_q.push_back(fr);
        if (fr.data.size() > 64) req_body_q.push_back(fr);
      end
    end else if (ftype == FT_RESP) begin
      rchk_q.push_back(fr);
      if (fr.rchk) begin
        resp_q.push_back(fr);
        if (fr.data.size() > 64) resp_body_q.push_back(fr);
      end
    end
  endfunction

  // Drive the consumers
  int ready_mode = 0;
  function automatic bit pick_ready();
    if (ready_mode == 1) return 1'b1;
    if (ready_mode >= 2) return 1'b0;
    return $urandom_range(0, 3) != 0;
  endfunction

  always @(negedge clk) begin
    cls_ready <= pick_ready() | (ready_mode == 2);
    rchk_ready <= pick_ready() | (ready_mode == 2);
    ack_ready <= pick_ready() | (ready_mode == 2);
    req_ready <= pick_ready();
    resp_ready <= pick_ready();
    req_body_ready <= pick_ready();
    resp_body_ready <= pick_ready();
  end

  function automatic int body_beats(frame_t fr);
    return (fr.data.size() - 64 + BEAT - 1) / BEAT;
  endfunction

  task automatic check_body(frame_t fr, int beat, logic [DATA_W-1:0] data, logic last, string name);
    int base = 64 + beat * BEAT;
    for (int i = 0; i < BEAT && base + i < fr.data.size(); i++) begin
      if (data[8*i+:8] !== fr.data[base+i]) begin
        fail($sformatf(
             "%s body psn %0d beat %0d byte %0d: %02h, expected %02h",
             name,
             {
               fr.data[48], fr.data[49], fr.data[50]
             },
             beat,
             i,
             data[8*i+:8],
             fr.data[base+i]
             ));
        return;
      end
    end
    if (last !== (beat == body_beats(fr) - 1)) fail($sformatf("%s body last flag wrong", name));
    checks++;
  endtask

  always @(posedge clk) begin
    cls_v1  <= 1'b0;
    rchk_v1 <= 1'b0;
    if (!rst) begin
      for (int i = 0; i < 32; i++) if (cnt_inc[i]) cnt_got[i]++;

      // Check that a source is busy from a cycle after a step of its frame waits for its ready,
      // or after its REQ frame was classified, until the frame is offered on the REQ port
      checks++;
      if ((busy_expect & ~src_busy) != '0)
        fail($sformatf("sources %h not marked busy", busy_expect & ~src_busy));
      busy_expect = '0;
      if (ack_valid && !ack_ready) busy_expect[ack_peer[4:0]] = 1'b1;
      if (cls_valid) busy_expect[cls_src[4:0]] = 1'b1;
      if (rchk_valid && !rchk_ready) busy_expect[rchk_peer[4:0]] = 1'b1;
      foreach (req_q[i]) begin
        if (!req_q[i].classified) break;
        if (i > 0 || !req_valid) busy_expect[req_q[i].data[44][4:0]] = 1'b1;
      end

      if (ack_valid && ack_ready) begin
        if (ack_q.size() == 0) fail("unexpected ACK fields");
        else begin
          frame_t fr;
          fr = ack_q.pop_front();
          checks++;
          if (ack_peer !== fr.data[44] || ack_psn !== {fr.data[51], fr.data[52], fr.data[53]} ||
              ack_sack !== {fr.data[54], fr.data[55], fr.data[56], fr.data[57], fr.data[58],
                            fr.data[59], fr.data[60], fr.data[61]} ||
              ack_throttle !== fr.data[43][0] || ack_nak !== 8'd0 || ack_nak_psn !== 24'd0)
            fail($sformatf("ACK fields of peer %0d differ", fr.data[44]));
        end
      end

      if (cls_valid && cls_ready) begin
        if (cls_q.size() == 0) fail("unexpected classification request");
        else begin
          frame_t fr;
          fr = cls_q.pop_front();
          fr.classified = 1'b1;
          checks++;
          if (cls_src !== fr.data[44] || cls_psn !== {fr.data[48], fr.data[49], fr.data[50]})
            fail("classification request fields differ");
          if (cls_key_fail !== fr.key_fail || (fr.key_fail && cls_key_index !== fr.key_index))
            fail($sformatf(
                 "psn %0d: key fail %0b index %0d, expected %0b index %0d",
                 cls_psn,
                 cls_key_fail,
                 cls_key_index,
                 fr.key_fail,
                 fr.key_index
                 ));
          cls_v1 <= 1'b1;
          cls_d1 <= fr.cls;
        end
      end

      if (rchk_valid && rchk_ready) begin
        if (rchk_q.size() == 0) fail("unexpected RESP check");
        else begin
          frame_t fr;
          fr = rchk_q.pop_front();
          checks++;
          if (rchk_peer !== fr.data[44] || rchk_psn !== {fr.data[48], fr.data[49], fr.data[50]})
            fail("RESP check fields differ");
          rchk_v1 <= 1'b1;
          rchk_d1 <= fr.rchk;
        end
      end

      if (req_valid && req_ready) begin
        if (req_q.size() == 0) fail("unexpected REQ descriptor");
        else begin
          frame_t fr;
          fr = req_q.pop_front();
          checks++;
          req_desc_taken++;
          if (req_src !== fr.data[44] || req_psn !== {fr.data[48], fr.data[49], fr.data[50]} ||
              req_records !== fr.data[62] || req_bytes !== fr.data.size() - 64 ||
              req_dup !== (fr.cls == CLS_DUPLICATE))
            fail($sformatf("REQ descriptor psn %0d differs", req_psn));
          if (fr.data.size() == 64) req_body_done++;
        end
      end

      if (req_body_valid && req_body_ready) begin
        if (req_body_q.size() == 0) fail("unexpected REQ body beat");
        else begin
          if (req_body_done >= req_desc_taken) fail("REQ body before its descriptor");
          check_body(req_body_q[0], req_body_beat, req_body_data, req_body_last, "REQ");
          req_body_beat++;
          if (req_body_beat == body_beats(req_body_q[0])) begin
            void'(req_body_q.pop_front());
            req_body_beat = 0;
            req_body_done++;
          end
        end
      end

      if (resp_valid && resp_ready) begin
        if (resp_q.size() == 0) fail("unexpected RESP descriptor");
        else begin
          frame_t fr;
          fr = resp_q.pop_front();
          checks++;
          resp_desc_taken++;
          if (resp_src !== fr.data[44] || resp_psn !== {fr.data[48], fr.data[49], fr.data[50]} ||
              resp_records !== fr.data[62] || resp_bytes !== fr.data.size() - 64)
            fail("RESP descriptor differs");
          if (fr.data.size() == 64) resp_body_done++;
        end
      end

      if (resp_body_valid && resp_body_ready) begin
        if (resp_body_q.size() == 0) fail("unexpected RESP body beat");
        else begin
          if (resp_body_done >= resp_desc_taken) fail("RESP body before its descriptor");
          check_body(resp_body_q[0], resp_body_beat, resp_body_data, resp_body_last, "RESP");
          resp_body_beat++;
          if (resp_body_beat == body_beats(resp_body_q[0])) begin
            void'(resp_body_q.pop_front());
            resp_body_beat = 0;
            resp_body_done++;
          end
        end
      end
    end
  end

  // Answer classification and RESP checks two cycles later
  always @(posedge clk) begin
    cls_rvalid <= cls_v1 && !rst;
    cls_result <= cls_d1;
    rchk_rvalid <= rchk_v1 && !rst;
    rchk_ok <= rchk_d1;
  end

  // Drive the MAC stream
  int gap_percent = 0;
  int tready_low_cycles = 0;

  always @(posedge clk) if (!rst && !rx_tready) tready_low_cycles++;
  always @(posedge clk) if (!rst && throttle) throttle_high_cycles++;

  // Drive the stream with blocking writes at the falling edge. Verilator can
  // commit two non-blocking writes of one signal in one time step out of
  // order when a waiting task makes them, which drops the first beat of a
  // back-to-back frame.
  task automatic falling_edge();
    if (clk) @(negedge clk);
  endtask

  task automatic send(frame_t fr);
    int nbeats = (fr.data.size() + BEAT - 1) / BEAT;
    if (fr.data.size() == 0) nbeats = 1;
    for (int b = 0; b < nbeats; b++) begin
      while (gap_percent > 0 && $urandom_range(
          0, 99
      ) < gap_percent) begin
        falling_edge();
        rx_tvalid = 1'b0;
        @(posedge clk);
      end
      falling_edge();
      for (int i = 0; i < BEAT; i++) begin
        int at = b * BEAT + i;
        rx_tdata[8*i+:8] = (at < fr.data.size()) ? fr.data[at] : $urandom_range(0, 255);
        rx_tkeep[i] = (at < fr.data.size());
      end
      rx_tvalid = 1'b1;
      rx_tlast  = (b == nbeats - 1);
      rx_tuser  = (b == nbeats - 1) ? fr.fcs_bad : $urandom_range(0, 1);
      @(posedge clk);
      while (!rx_tready) @(posedge clk);
    end
    falling_edge();
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
  endtask

  task automatic push(frame_t fr);
    expect_frame(fr);
    sent_q.push_back(fr);
  endtask

  task automatic send_all();
    while (sent_q.size() > 0) send(sent_q.pop_front());
  endtask

  task automatic drain_and_check(string name);
    int idle_run = 0;
    while (idle_run < 20) begin
      @(posedge clk);
      idle_run = rx_idle ? idle_run + 1 : 0;
    end
    repeat (4) @(posedge clk);
    checks++;
    if (src_busy !== '0)
      fail($sformatf("%s: sources %h busy with the parser idle", name, src_busy));
    checks++;
    if (ack_q.size() || cls_q.size() || rchk_q.size() || req_q.size() || resp_q.size() ||
        req_body_q.size() || resp_body_q.size())
      fail($sformatf(
           "%s: outputs missing (ack %0d cls %0d rchk %0d req %0d resp %0d)",
           name,
           ack_q.size(),
           cls_q.size(),
           rchk_q.size(),
           req_q.size(),
           resp_q.size()
           ));
    for (int i = 0; i < 32; i++) begin
      checks++;
      if (cnt_got[i] != cnt_exp[i])
        fail($sformatf("%s: counter %0d is %0d, expected %0d", name, i, cnt_got[i], cnt_exp[i]));
    end
    $display("rx_parser: %s done, %0d checks, %0d errors", name, checks, errors);
  endtask

  // Take back the outputs of a frame that the parser drops after its checks
  function automatic void take_back(ref frame_t q[$], input frame_t fr);
    int at[$] = q.find_first_index(x) with (x == fr);
    if (at.size() > 0) q.delete(at[0]);
  endfunction

  function automatic void forget(frame_t fr, int reason);
    take_back(ack_q, fr);
    take_back(cls_q, fr);
    take_back(rchk_q, fr);
    take_back(req_q, fr);
    take_back(resp_q, fr);
    take_back(req_body_q, fr);
    take_back(resp_body_q, fr);
    cnt_exp[reason]++;
  endfunction

  // Drop the waiting frames of a source whose window or RESP check, or for an
  // ACK frame whose ACK fields, have not been taken
  function automatic int forget_stale(int src, int reason);
    frame_t stale_q[$];
    foreach (cls_q[i]) if (cls_q[i].data[44] == src) stale_q.push_back(cls_q[i]);
    foreach (rchk_q[i]) if (rchk_q[i].data[44] == src) stale_q.push_back(rchk_q[i]);
    foreach (ack_q[i]) begin
      if (ack_q[i].data[44] == src && (ack_q[i].data[42] & 15) == FT_ACK)
        stale_q.push_back(ack_q[i]);
    end
    foreach (stale_q[i]) forget(stale_q[i], reason);
    return stale_q.size();
  endfunction

  function automatic frame_t good(int ftype, int src, int psn, int nrec = 3);
    frame_t fr = new();
    rec_t recs[$];
    for (int r = 0; r < nrec; r++) begin
      rec_t rc;
      if (ftype == FT_REQ) rc.kind = $urandom_range(OP_PUT, OP_CAS);
      else rc.kind = $urandom_range(OP_GET, OP_CAS);
      rc.length = (rc.kind == OP_FADD || rc.kind == OP_CAS) ? 8 : $urandom_range(1, 300);
      recs.push_back(rc);
    end
    if (ftype == FT_ACK) recs.delete();
    fr.data = build(ftype, src, psn, recs);
    fr.fcs_bad = 1'b0;
    fr.cls = CLS_ACCEPT;
    fr.rchk = 1'b1;
    return fr;
  endfunction

  function automatic frame_t one_record(int ftype, int kind, int length);
    frame_t fr = new();
    rec_t recs[$];
    rec_t rc;
    rc.kind   = kind;
    rc.length = length;
    recs.push_back(rc);
    fr.data = build(ftype, 3, 100, recs);
    fr.fcs_bad = 1'b0;
    fr.cls = CLS_ACCEPT;
    fr.rchk = 1'b1;
    return fr;
  endfunction

  // Pick a key and address near the edges of a window, or anywhere
  function automatic rkey_t edge_key(int kind, int length);
    rkey_t k;
    int w = $urandom_range(0, KEY_WINDOWS);
    bit [63:0] base = key_base[w*64+:64];
    bit [63:0] size = {32'd0, key_length[w*32+:32]};
    if (kind == OP_FADD || kind == OP_CAS) length = 8;
    k.key = {key_tag[w*12+:12], 4'(w)};
    if ($urandom_range(0, 9) == 0) k.key[4+$urandom_range(0, 11)] ^= 1'b1;
    case ($urandom_range(0, 7))
      0: k.addr = base + {$urandom} % (size + 1);
      1: k.addr = base - 1 - $urandom_range(0, 15);
      2: k.addr = base + size - length;
      3: k.addr = base + size - length + 1;
      4: k.addr = base;
      5: k.addr = base + size;
      6: k.addr = {$urandom, $urandom};
      default: k.addr = base + ({$urandom} % (size / 8 + 1)) * 8;
    endcase
    if ((kind == OP_FADD || kind == OP_CAS) && $urandom_range(0, 3) == 0)
      k.addr[2:0] = 3'($urandom_range(1, 7));
    return k;
  endfunction

  function automatic frame_t keyed(int ftype, int src, int psn, rec_t recs[$], rkey_t keys[$]);
    frame_t fr = new();
    fr.data = build(ftype, src, psn, recs, -1, keys);
    fr.fcs_bad = 1'b0;
    fr.cls = CLS_ACCEPT;
    fr.rchk = 1'b1;
    return fr;
  endfunction

  function automatic frame_t one_keyed(int kind, int length, bit [15:0] key, bit [63:0] addr);
    return keyed(FT_REQ, 3, 600, '{'{kind, length}}, '{'{key, addr}});
  endfunction

  // Random REQ records, about one in three keyed near a window edge
  function automatic frame_t random_keyed(int ftype, int src, int psn, int nrec);
    rec_t  recs[$];
    rkey_t keys[$];
    for (int r = 0; r < nrec; r++) begin
      rec_t rc;
      if (ftype == FT_REQ) rc.kind = $urandom_range(OP_PUT, OP_CAS);
      else rc.kind = $urandom_range(OP_GET, OP_CAS);
      rc.length = (rc.kind == OP_FADD || rc.kind == OP_CAS) ? 8 : $urandom_range(1, 300);
      recs.push_back(rc);
      keys.push_back($urandom_range(0, 2) == 0 ? edge_key(rc.kind, rc.length) : good_key());
    end
    return keyed(ftype, src, psn, recs, keys);
  endfunction

  // Corrupt one field per drop reason, of a short frame or of one of 4,800 bytes
  function automatic frame_t corrupt(int which, bit long_frame = 1'b0);
    frame_t fr = good(FT_REQ, 4, 200 + which, 2);
    if (long_frame) fr.data = build(FT_REQ, 4, 200 + which, '{'{OP_PUT, 4096}, '{OP_PUT, 600}});
    case (which)
      0: fr.fcs_bad = 1'b1;
      1: begin
        while (fr.data.size() > 60) void'(fr.data.pop_back());
      end
      2: begin
        fr = one_record(FT_REQ, OP_PUT, 4096);
        fr.data = build(FT_REQ, 3, 1, '{'{OP_PUT, 4096}, '{OP_PUT, 1024}});
      end
      3: fr.data[2] ^= 8'h01;
      4: fr.data[13] = 8'h06;
      5: begin
        fr.data[14] = 8'h46;
        put_be(fr.data, 24, 2, 0);
        put_be(fr.data, 24, 2, ip_csum(fr.data));
      end
      6: begin
        fr.data[23] = 8'd6;
        put_be(fr.data, 24, 2, 0);
        put_be(fr.data, 24, 2, ip_csum(fr.data));
      end
      7: begin
        fr.data[33] ^= 8'h80;
        put_be(fr.data, 24, 2, 0);
        put_be(fr.data, 24, 2, ip_csum(fr.data));
      end
      8: begin
        put_be(fr.data, 16, 2, fr.data.size() - 13);
        put_be(fr.data, 24, 2, 0);
        put_be(fr.data, 24, 2, ip_csum(fr.data));
      end
      9: fr.data[25] ^= 8'h10;
      10: fr.data[37] ^= 8'h01;
      11: put_be(fr.data, 38, 2, fr.data.size() - 30);
      12: fr.data[42] = 8'h21;
      13: fr.data[42] = 8'h14;
      14: fr.data[42] = 8'h10;
      15: fr.data[45] = MY_NODE + 1;
      16: fr.data[44] = NUM_PEERS;
      17: fr.data[44] = DOWN_PEER;
      18: fr.data[46] ^= 8'h01;
      19: fr.data[62] = fr.data[62] + 1;
      20: fr.data[62] = fr.data[62] - 1;
      21: begin
        // Record claims more data than the frame carries
        fr = one_record(FT_REQ, OP_PUT, 200);
        repeat (32) void'(fr.data.pop_back());
        fix_lengths(fr.data);
      end
      22: begin
        // Bytes left after the last record
        fr = one_record(FT_REQ, OP_GET, 64);
        repeat (16) fr.data.push_back(8'h00);
        fix_lengths(fr.data);
      end
      23: fr = one_record(FT_REQ, OP_NOP, 16);
      24: fr = one_record(FT_RESP, OP_PUT, 16);
      25: begin
        fr = good(FT_ACK, 4, 0, 0);
        fr.data = build(FT_ACK, 4, 0, '{'{OP_GET, 8}});
      end
      26: begin
        fr = good(FT_ACK, 4, 0, 0);
        fr.data[62] = 1;
      end
      27: begin
        // Body not a whole number of granules
        fr = one_record(FT_REQ, OP_GET, 64);
        repeat (8) fr.data.push_back(8'h00);
        fix_lengths(fr.data);
      end
      28: fr.data[47] = 8'd1;
      29: begin
        fr = good(FT_ACK, 4, 0, 0);
        fr.data[47] = 8'd2;
      end
      30: begin
        fr = good(FT_RESP, 4, 0, 2);
        fr.data[47] = 8'd1;
      end
      31: fr = one_record(FT_REQ, OP_FADD, 16);
      32: fr = one_record(FT_RESP, OP_CAS, 4);
      33: begin
        // Record count over 64, every record well formed
        rec_t many[$];
        for (int r = 0; r < 65; r++) many.push_back('{OP_GET, 16});
        fr.data = build(FT_REQ, 4, 233, many);
      end
      34: fr.data[62] = 8'd200;
      35: begin
        // Record count claims a record that a 64-byte frame cannot carry
        fr = good(FT_REQ, 4, 235, 0);
        fr.data[62] = 1;
      end
      LANE_CASE: begin
        fr.data[44] ^= 8'h01;
        fr.data[46] = epoch_of(fr.data[44]);
      end
      default: ;
    endcase
    return fr;
  endfunction

  initial begin
    frame_t fr;
    peer_up = '1;
    peer_up[DOWN_PEER] = 1'b0;
    for (int p = 0; p < NUM_PEERS; p++) peer_epoch[8*p+:8] = epoch_of(p);
    ready_mode = 1;
    repeat (5) @(posedge clk);
    checks++;
    if (rx_tready !== 1'b0) fail("tready high in reset");
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    $display("rx_parser: good frames of every type");
    for (int i = 0; i < 12; i++) push(good(FT_REQ, i % 8, i, 1 + i % 5));
    for (int i = 0; i < 6; i++) push(good(FT_RESP, 2, 50 + i, 1 + i));
    for (int i = 0; i < 4; i++) push(good(FT_ACK, 5, 0, 0));
    fr = good(FT_ACK, 5, 0, 0);
    fr.data[47] = 8'd1;
    push(fr);
    push(one_record(FT_REQ, OP_FADD, 8));
    push(one_record(FT_RESP, OP_CAS, 8));
    push(one_record(FT_REQ, OP_PUT, 4096));
    push(one_record(FT_RESP, OP_GET, 4096));
    begin
      rec_t many[$];
      for (int r = 0; r < 64; r++) many.push_back('{OP_PUT, 64});
      fr = new();
      fr.data = build(FT_REQ, 6, 77, many);
      fr.cls = CLS_ACCEPT;
      fr.rchk = 1'b1;
      push(fr);
      many.delete();
      for (int r = 0; r < 64; r++) many.push_back('{OP_GET, 16});
      fr = new();
      fr.data = build(FT_REQ, 6, 78, many);
      fr.cls = CLS_ACCEPT;
      push(fr);
    end
    foreach (sent_q[i]) begin
      checks++;
      if (sent_q[i].reason != PASS) fail($sformatf("good frame %0d fails the model", i));
    end
    send_all();
    drain_and_check("good frames");

    $display("rx_parser: every drop reason alone");
    for (int w = 0; w < NUM_CORRUPTIONS; w++) begin
      fr = corrupt(w);
      push(fr);
      $display("rx_parser: corruption %0d expects counter %0d", w, fr.reason);
      checks++;
      if (w == LANE_CASE && NUM_PORTS == 1) begin
        if (fr.reason != PASS) fail("the other lane's source is refused with one port");
      end else if (fr.reason == PASS) fail($sformatf("corruption %0d passes the model", w));
      push(good(FT_REQ, 1, 1000 + w, 2));
    end
    send_all();
    drain_and_check("drop reasons");

    $display("rx_parser: first failing reason wins");
    fr = corrupt(18);
    fr.data[2] ^= 8'h01;
    fr.data[25] ^= 8'h01;
    push(fr);
    fr = corrupt(9);
    put_be(fr.data, 38, 2, 1);
    fr.data[62] = 0;
    push(fr);
    fr = corrupt(16);
    fr.data[46] ^= 8'h01;
    push(fr);
    fr = corrupt(17);
    fr.data[46] ^= 8'h01;
    fr.data[62] = 9;
    push(fr);
    fr = corrupt(1);
    fr.fcs_bad = 1'b1;
    push(fr);
    fr = corrupt(12);
    fr.data[44] = 200;
    push(fr);
    fr = corrupt(4);
    fr.data[23] = 8'd6;
    push(fr);
    fr = corrupt(28);
    fr.data[44] = NUM_PEERS + 3;
    push(fr);
    fr = corrupt(31);
    fr.data[46] ^= 8'h01;
    push(fr);
    fr = corrupt(33);
    fr.data[44] = DOWN_PEER;
    fr.data[46] = epoch_of(DOWN_PEER);
    push(fr);
    fr = corrupt(LANE_CASE);
    fr.data[46] ^= 8'h01;
    push(fr);
    send_all();
    drain_and_check("priority");

    // Keep the consumers stalled, so that a committed frame would hold its
    // rows and lower tready within a few frames
    $display("rx_parser: rejected frames leave no trace");
    ready_mode = 2;
    tready_low_cycles = 0;
    throttle_high_cycles = 0;
    for (int round = 0; round < 2; round++) begin
      for (int w = 0; w < NUM_CORRUPTIONS; w++) begin
        fr = corrupt(w, 1'b1);
        if (spec_reason(fr.data, fr.fcs_bad) != PASS) push(fr);
      end
    end
    send_all();
    repeat (50) @(posedge clk);
    checks++;
    if (tready_low_cycles != 0) fail($sformatf("tready low %0d cycles", tready_low_cycles));
    checks++;
    if (throttle_high_cycles != 0)
      fail($sformatf("throttle high %0d cycles", throttle_high_cycles));
    ready_mode = 0;
    for (int i = 0; i < 4; i++) push(one_record(FT_REQ, OP_PUT, 4000));
    send_all();
    drain_and_check("no trace");

    $display("rx_parser: bad FCS on the last beat of long frames");
    for (int i = 0; i < 4; i++) begin
      fr = one_record(FT_REQ, OP_PUT, 1000 + 500 * i);
      fr.fcs_bad = 1'b1;
      push(fr);
      push(one_record(FT_REQ, OP_PUT, 1000 + 500 * i));
    end
    send_all();
    drain_and_check("bad FCS");

    // Drop frames over 5,184 bytes, the last one past the beat counter's 127 beats
    $display("rx_parser: jumbo frames");
    for (int i = 0; i < 3; i++) begin
      fr = one_record(FT_REQ, OP_PUT, 4096);
      while (fr.data.size() < 5185 + 2000 * i) fr.data.push_back(8'($urandom));
      fix_lengths(fr.data);
      push(fr);
      push(one_record(FT_REQ, OP_PUT, 100 + i));
    end
    send_all();
    drain_and_check("jumbo frames");

    $display("rx_parser: back-to-back minimum frames");
    tready_low_cycles = 0;
    for (int i = 0; i < 60; i++) begin
      fr = good(i % 3 == 0 ? FT_REQ : FT_ACK, i % 8, 300 + i, 0);
      if (i % 5 == 4) fr.data[46] ^= 8'h01;
      push(fr);
    end
    for (int i = 0; i < 30; i++) push(one_record(FT_REQ, OP_GET, 8));
    send_all();
    checks++;
    if (tready_low_cycles != 0)
      fail($sformatf("tready low %0d cycles at line rate", tready_low_cycles));
    drain_and_check("minimum frames");

    $display("rx_parser: window and descriptor results");
    for (int i = 0; i < 24; i++) begin
      fr = good(FT_REQ, 2, 400 + i, 2);
      fr.cls = i % 4;
      push(fr);
      fr = good(FT_RESP, 2, 500 + i, 1);
      fr.rchk = i % 2;
      push(fr);
    end
    send_all();
    drain_and_check("results");

    $display("rx_parser: full buffer holds tready low");
    ready_mode = 2;
    tready_low_cycles = 0;
    for (int i = 0; i < 6; i++) push(one_record(FT_REQ, OP_PUT, 4096 + 0 * i));
    fork
      send_all();
      begin
        repeat (2000) @(posedge clk);
        checks++;
        if (throttle !== 1'b1) fail("throttle low with the buffer full");
        ready_mode = 0;
      end
    join
    checks++;
    if (tready_low_cycles < 1000)
      fail($sformatf("tready low for only %0d cycles", tready_low_cycles));
    checks++;
    drain_and_check("full buffer");
    checks++;
    if (throttle !== 1'b0) fail("throttle high with the buffer empty");

    $display("rx_parser: random frames, gaps and stalls");
    gap_percent = 20;
    ready_mode  = 0;
    for (int i = 0; i < 300; i++) begin
      int kind;
      kind = $urandom_range(0, 9);
      if (kind < 4) fr = good(FT_REQ, $urandom_range(0, NUM_PEERS - 1), i, $urandom_range(0, 6));
      else if (kind < 7)
        fr = good(FT_RESP, $urandom_range(0, NUM_PEERS - 1), i, $urandom_range(1, 6));
      else if (kind < 8) fr = good(FT_ACK, $urandom_range(0, NUM_PEERS - 1), 0, 0);
      else fr = corrupt($urandom_range(0, NUM_CORRUPTIONS - 1), $urandom_range(0, 3) == 0);
      fr.cls  = $urandom_range(0, 3);
      fr.rchk = $urandom_range(0, 1);
      push(fr);
      if (i % 50 == 49) begin
        gap_percent = (gap_percent == 0) ? 20 : 0;
        send_all();
      end
    end
    send_all();
    drain_and_check("random");

    $display("rx_parser: remote key checks at the window edges");
    gap_percent = 0;
    ready_mode  = 1;
    begin
      frame_t directed[$];
      rec_t gets[$];
      rkey_t keys[$];
      automatic int fails = 0;
      directed.push_back(one_keyed(OP_PUT, 4096, {12'h456, 4'd1}, 64'h2000));
      directed.push_back(one_keyed(OP_PUT, 4096, {12'h456, 4'd1}, 64'h2001));
      directed.push_back(one_keyed(OP_PUT, 1, {12'h456, 4'd1}, 64'h2FFF));
      directed.push_back(one_keyed(OP_PUT, 1, {12'h456, 4'd1}, 64'h1FFF));
      directed.push_back(one_keyed(OP_GET, 16, {12'h456, 4'd1}, 64'h2000));
      directed.push_back(one_keyed(OP_FADD, 8, {12'h456, 4'd1}, 64'h2000));
      directed.push_back(one_keyed(OP_FADD, 8, {12'h789, 4'd2}, 64'hFFFF_FFFF_FFFF_FFF8));
      directed.push_back(one_keyed(OP_GET, 4096, {12'h789, 4'd2}, 64'hFFFF_FFFF_FFFF_F000));
      directed.push_back(one_keyed(OP_GET, 4096, {12'h789, 4'd2}, 64'hFFFF_FFFF_FFFF_F008));
      directed.push_back(one_keyed(OP_CAS, 8, {12'h789, 4'd2}, 64'hFFFF_FFFF_FFFF_FFF4));
      directed.push_back(one_keyed(OP_PUT, 8, {12'h789, 4'd2}, 64'hFFFF_FFFF_FFFF_F000));
      directed.push_back(one_keyed(OP_GET, 8, {12'h0AB, 4'd3}, 64'h100));
      directed.push_back(one_keyed(OP_GET, 1, {12'h0CD, 4'd4}, 64'h4000));
      directed.push_back(one_keyed(OP_PUT, 8, {12'h0EF, 4'd5}, 64'h8000_0000));
      directed.push_back(one_keyed(OP_GET, 8, {12'h111, 4'd6}, 64'hFFFF_FFFF_FFFF_F800));
      directed.push_back(one_keyed(OP_GET, 256, {12'h222, 4'd7}, 64'h0000_0001_FFFF_FFF0));
      directed.push_back(one_keyed(OP_PUT, 512, {12'h222, 4'd7}, 64'h0000_0001_FFFF_FF00));
      directed.push_back(one_keyed(OP_PUT, 513, {12'h222, 4'd7}, 64'h0000_0001_FFFF_FF00));
      directed.push_back(one_keyed(OP_FADD, 8, {12'h333, 4'd8}, 64'h7FFF_FFF8));
      directed.push_back(one_keyed(OP_CAS, 8, {12'h333, 4'd8}, 64'h8000_0000));
      directed.push_back(one_keyed(OP_CAS, 8, {12'h333, 4'd8}, 64'h8000_0008));
      directed.push_back(one_keyed(OP_GET, 8, {12'h333, 4'd8}, 64'h7FFF_FFF8));
      directed.push_back(one_keyed(OP_GET, 8, {12'h124, 4'd0}, GOOD_BASE));
      directed.push_back(one_keyed(OP_GET, 8, {12'h123, 4'd9}, 64'h0));
      foreach (directed[i]) begin
        push(directed[i]);
        if (directed[i].key_fail) fails++;
        push(good(FT_REQ, 3, 700 + i, 0));
      end
      checks++;
      if (fails != 16) fail($sformatf("%0d of the directed key frames fail the model, expected 16",
                                      fails));

      // One failing GET at every slot of four beats, then two failing GETs
      for (int bad = 0; bad < 17; bad++) begin
        gets.delete();
        keys.delete();
        for (int r = 0; r < 16; r++) begin
          gets.push_back('{OP_GET, 64});
          keys.push_back(good_key());
        end
        if (bad < 16) keys[bad].key[15:4] = 12'h0FF;
        else begin
          keys[5].addr = GOOD_BASE - 8;
          keys[13].key = 16'h0;
        end
        fr = keyed(FT_REQ, 4, 800 + bad, gets, keys);
        push(fr);
        checks++;
        if (fr.key_index != (bad < 16 ? bad : 5))
          fail($sformatf("model gives index %0d for bad record %0d", fr.key_index, bad));
      end

      // Flags belong to REQ frames that the window accepts as new
      for (int i = 0; i < 8; i++) begin
        fr = one_keyed(OP_GET, 8, 16'h0, 64'h0);
        fr.cls = i % 4;
        push(fr);
        fr = random_keyed(FT_RESP, 5, 900 + i, 3);
        fr.data = build(FT_RESP, 5, 900 + i, '{'{OP_GET, 40}, '{OP_FADD, 8}}, -1,
                        '{'{16'h0, 64'h3}, '{16'h0, 64'h5}});
        push(fr);
        push(one_keyed(OP_PUT, 100, 16'h0, 64'h0));
        push(good(FT_REQ, 5, 950 + i, 0));
        push(good(FT_ACK, 5, 0, 0));
        push(good(FT_REQ, 5, 960 + i, 1));
      end
    end
    send_all();
    drain_and_check("key edges");

    $display("rx_parser: random keys, gaps and stalls");
    ready_mode = 0;
    for (int i = 0; i < 400; i++) begin
      automatic int kind = $urandom_range(0, 9);
      if (kind < 6) fr = random_keyed(FT_REQ, $urandom_range(0, 7), i, $urandom_range(0, 9));
      else if (kind < 8) fr = random_keyed(FT_RESP, $urandom_range(0, 7), i, $urandom_range(1, 5));
      else fr = good(FT_REQ, $urandom_range(0, 7), i, $urandom_range(0, 2));
      fr.cls  = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 3) : CLS_ACCEPT;
      fr.rchk = $urandom_range(0, 1);
      push(fr);
      if (i % 100 == 99) begin
        gap_percent = (gap_percent == 0) ? 20 : 0;
        send_all();
      end
    end
    send_all();
    drain_and_check("random keys");
    checks++;
    if (cnt_exp[C_KEY_FAIL] < 100)
      fail($sformatf("only %0d frames refused by a key", cnt_exp[C_KEY_FAIL]));

    // Let frames wait while their sources go DOWN or change epoch. With every
    // consumer held, the head frame has offered its steps and goes on. With
    // the window and RESP checks taking requests, frames wait behind eight
    // unanswered checks, and the head has sent its ACK fields alone. Every
    // consumer is held while the sources change.
    // Skip this phase where a run asks so: under Verilator it finds no frame left waiting
    if ($test$plusargs("SKIP_STALE")) $display("rx_parser: sources change phase skipped");
    else $display("rx_parser: sources change while frames wait");
    gap_percent = 0;
    for (int round = 0; round < 2 && !$test$plusargs("SKIP_STALE"); round++) begin
      int kept_src = on_lane(2);
      int epoch_src = on_lane(4 + 4 * round);
      int down_src = on_lane(6 + 4 * round);
      ready_mode = 3 - round;
      for (int i = 0; i < 1 + 8 * round; i++) push(good(FT_REQ, kept_src, 600 + i, 1));
      for (int i = 0; i < 3; i++) begin
        push(good(FT_REQ, epoch_src, 610 + i, 2));
        push(good(FT_RESP, down_src, 620 + i, 1));
        push(good(FT_ACK, epoch_src, 0, 0));
        push(good(FT_REQ, kept_src, 630 + i, 1));
        push(good(FT_RESP, kept_src, 640 + i, 2));
        push(good(FT_ACK, down_src, 0, 0));
      end
      foreach (sent_q[i]) begin
        checks++;
        if (sent_q[i].reason != PASS) fail($sformatf("waiting frame %0d fails the model", i));
      end
      send_all();
      repeat (100) @(posedge clk);
      checks++;
      if (!ack_valid && round == 0) fail("no frame offered while the consumers wait");
      if (round == 1) begin
        int head_ack[$];
        checks++;
        if (cls_q.size() == 0 || cls_q[0].data[44] != epoch_src)
          fail("the head frame is not the first waiting frame of the changed source");
        head_ack = ack_q.find_first_index(x) with (x == cls_q[0]);
        checks++;
        if (head_ack.size() != 0) fail("the head frame has not sent its ACK fields");
      end
      ready_mode = 3;
      repeat (2) @(posedge clk);
      peer_up[down_src] = 1'b0;
      peer_epoch[8*epoch_src+:8] = epoch_of(epoch_src) + 8'd1;
      repeat (20) @(posedge clk);
      begin
        int epoch_drops = forget_stale(epoch_src, C_BAD_EPOCH);
        int down_drops = forget_stale(down_src, C_PEER_DOWN);
        $display("rx_parser: round %0d expects %0d epoch and %0d DOWN drops", round, epoch_drops,
                 down_drops);
        checks++;
        if (epoch_drops < 5 || down_drops < 6) fail("too few frames left waiting");
      end

      // Send minimum frames as the consumers run again, so that verdicts meet
      // the drops of waiting frames
      for (int i = 0; i < 24; i++) begin
        fr = good(FT_ACK, kept_src, 0, 0);
        if (i % 3 == 2) fr.data[46] ^= 8'h01;
        push(fr);
      end
      fork
        send_all();
      join_none
      repeat (8) @(posedge clk);
      ready_mode = 0;
      wait fork;
      drain_and_check($sformatf("sources change, round %0d", round));
      peer_up[down_src] = 1'b1;
      peer_epoch[8*epoch_src+:8] = epoch_of(epoch_src);
    end

    checks++;
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("%0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
