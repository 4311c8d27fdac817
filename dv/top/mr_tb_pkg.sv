// Top-level bench models
package mr_tb_pkg;

  // Build constants
  localparam int MAX_NODES = 17;
  localparam int NUM_PEERS = 32;
  localparam int RING_LOG2 = 10;
  localparam int RESP_CREDIT = 32;
  localparam int ATOMIC_LIMIT = 32;
  localparam int MAX_FRAME = 5184;
  localparam int BEAT_BYTES = 64;

  // Registers
  localparam int REG_ID = 'h0000;
  localparam int REG_CAPS = 'h0004;
  localparam int REG_CTRL = 'h0008;
  localparam int REG_STATUS = 'h000C;
  localparam int REG_NODE_ID = 'h0010;
  localparam int REG_MAC_LO = 'h0014;
  localparam int REG_MAC_HI = 'h0018;
  localparam int REG_IP_ADDR = 'h001C;
  localparam int REG_UDP_PORT = 'h0020;
  localparam int REG_MTU = 'h0024;
  localparam int REG_HOLD = 'h0028;
  localparam int REG_DRR_QUANTUM = 'h002C;
  localparam int REG_RTO = 'h0030;
  localparam int REG_RETRY_LIMIT = 'h0034;
  localparam int REG_CREDIT_MAX = 'h0038;
  localparam int REG_CREDIT_PERIOD = 'h003C;
  localparam int REG_RX_THROTTLE = 'h0040;
  localparam int REG_IRQ_COUNT = 'h0044;
  localparam int REG_IRQ_TIME = 'h0048;
  localparam int REG_IRQ_STATUS = 'h004C;
  localparam int REG_IRQ_ENABLE = 'h0050;
  localparam int REG_PROBE = 'h0054;
  localparam int REG_SQ_BASE_LO = 'h0060;
  localparam int REG_SQ_BASE_HI = 'h0064;
  localparam int REG_SQ_SIZE = 'h0068;
  localparam int REG_SQ_TAIL = 'h006C;
  localparam int REG_SQ_HEAD = 'h0070;
  localparam int REG_CQ_BASE_LO = 'h0080;
  localparam int REG_CQ_BASE_HI = 'h0084;
  localparam int REG_CQ_SIZE = 'h0088;
  localparam int REG_CQ_HEAD = 'h008C;
  localparam int REG_CQ_TAIL = 'h0090;
  localparam int REG_COUNTERS = 'h0100;
  localparam int REG_PEERS = 'h1000;
  localparam int REG_KEYS = 'h2000;

  localparam bit [31:0] ID_VALUE = 32'h4D52_0001;
  localparam int RTO_RESET = 65536;

  // WQE opcodes
  localparam int OP_NOP = 0;
  localparam int OP_PUT = 1;
  localparam int OP_GET = 2;
  localparam int OP_FADD = 3;
  localparam int OP_CAS = 4;

  // Completion status
  localparam int ST_OK = 'h00;
  localparam int ST_BAD_OPCODE = 'h01;
  localparam int ST_BAD_FLAGS = 'h02;
  localparam int ST_BAD_BLOCKS = 'h03;
  localparam int ST_BAD_LENGTH = 'h04;
  localparam int ST_BAD_ALIGN = 'h05;
  localparam int ST_BAD_DEST = 'h06;
  localparam int ST_DEST_NOT_UP = 'h07;
  localparam int ST_OVER_MTU = 'h08;
  localparam int ST_BAD_LKEY = 'h09;
  localparam int ST_PEER_DOWN = 'h10;
  localparam int ST_RETRY_EXCEEDED = 'h11;

  // Peer states
  localparam int PEER_DISABLED = 0;
  localparam int PEER_UP = 1;
  localparam int PEER_DOWN = 2;

  // Frame types
  localparam int FT_REQ = 1;
  localparam int FT_RESP = 2;
  localparam int FT_ACK = 3;

  // Counter indexes
  localparam int CNT_RX_BAD_FCS = 0;
  localparam int CNT_RX_BAD_ETH = 1;
  localparam int CNT_RX_BAD_IP = 2;
  localparam int CNT_RX_BAD_IP_CSUM = 3;
  localparam int CNT_RX_BAD_UDP = 4;
  localparam int CNT_RX_BAD_TRANSPORT = 5;
  localparam int CNT_RX_BAD_SOURCE = 6;
  localparam int CNT_RX_BAD_EPOCH = 7;
  localparam int CNT_RX_BAD_RECORDS = 8;
  localparam int CNT_RX_BAD_LENGTH = 9;
  localparam int CNT_RX_DUP_REQ = 10;
  localparam int CNT_RX_EXECUTING = 11;
  localparam int CNT_RX_OUT_OF_WINDOW = 12;
  localparam int CNT_RX_BAD_ACK = 13;
  localparam int CNT_RX_DUP_RESP = 14;
  localparam int CNT_RX_STRAY_RESP = 15;
  localparam int CNT_RX_DUP_NO_SPACE = 16;
  localparam int CNT_RX_KEY_FAIL = 17;
  localparam int CNT_RX_NAK = 18;
  localparam int CNT_RX_WRONG_LANE = 19;
  localparam int CNT_RX_PEER_DOWN = 20;
  localparam int CNT_RX_FRAMES = 21;
  localparam int CNT_TX_REQ = 22;
  localparam int CNT_TX_RESP = 23;
  localparam int CNT_TX_ACK = 24;
  localparam int CNT_WQE_ERRORS = 25;
  localparam int CNT_RETRANSMITS = 26;
  localparam int CNT_TIMEOUTS = 27;
  localparam int CNT_CQ_FULL_STALLS = 28;
  localparam int CNT_MEM_ERRORS = 29;
  localparam int NUM_COUNTERS = 30;
  localparam int CNT_RX_ACK_UNSENT = 30;
  localparam int CNT_RX_ACK_RETIRED = 31;
  localparam int CNT_RETX_TIMEOUT = 41;
  localparam int CNT_RETX_SACK = 42;
  localparam int CNT_RETRY_LIMIT = 43;
  localparam int CNT_TX_THROTTLE = 45;
  localparam int CNT_RX_THROTTLE = 46;
  localparam int CNT_RX_REQ = 47;
  localparam int CNT_RX_RESP = 48;
  localparam int CNT_RX_ACK = 49;
  localparam int CNT_TX_REQ_BYTES = 50;
  localparam int CNT_RX_REQ_BYTES = 56;
  localparam int NUM_COUNTER_INDEXES = 62;
  localparam int FRAME_COUNTERS[22] = '{
      30, 31, 41, 42, 43, 45, 46, 47, 48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61
  };

  // Bench address map, the same in every node
  localparam longint unsigned SQ_BASE = 64'h0000_0000_0010_0000;
  localparam longint unsigned CQ_BASE = 64'h0000_0000_0020_0000;
  localparam longint unsigned LOCAL_BASE = 64'h0000_0042_0000_0000;
  localparam longint unsigned TARGET_BASE = 64'h0000_0043_0000_0000;
  localparam longint unsigned TARGET_STRIDE = 64'h0000_0000_0100_0000;

  // Key window 0 covers every engine's local buffers, and WQEs carry its key by default
  localparam int NUM_KEYS = 16;
  localparam int LOCAL_KEY = 16'h0020;
  localparam longint unsigned LOCAL_WINDOW_BYTES = 64'h8000_0000;
  localparam int ACC_LOCAL_READ = 'h01;
  localparam int ACC_LOCAL_WRITE = 'h02;
  localparam int ACC_REMOTE_READ = 'h04;
  localparam int ACC_REMOTE_WRITE = 'h08;
  localparam int ACC_REMOTE_ATOMIC = 'h10;

  // Key windows 12 to 14 give every engine's peers remote rights over the regions they write and
  // read (targets, atomic words and lock words), one window per 2^32 bytes from TARGET_BASE.
  // A WQE carries the key of the window over its RADDR unless a test chooses one. Each window
  // starts REMOTE_LEAD bytes below its region, because tests write runs that end in the first
  // bytes of a region, and one record must fall in one window.
  localparam int REMOTE_FIRST_WINDOW = 12;
  localparam int REMOTE_WINDOWS = 3;
  localparam int REMOTE_TAG = 'h001;
  localparam longint unsigned REMOTE_LEAD = 64'h1000;
  localparam longint unsigned REMOTE_WINDOW_BYTES = 64'h8000_0000;
  localparam int REMOTE_RIGHTS = ACC_REMOTE_READ | ACC_REMOTE_WRITE | ACC_REMOTE_ATOMIC;

  function automatic longint unsigned remote_window_base(int region);
    return TARGET_BASE + (longint'(region) << 32) - REMOTE_LEAD;
  endfunction

  function automatic int remote_key(longint unsigned raddr);
    longint unsigned region = (raddr + REMOTE_LEAD - TARGET_BASE) >> 32;
    if (raddr + REMOTE_LEAD < TARGET_BASE || region >= REMOTE_WINDOWS) region = 0;
    return (REMOTE_TAG << 4) | (REMOTE_FIRST_WINDOW + int'(region));
  endfunction

  typedef byte unsigned byte_list_t[$];

  // Check counting shared by every model
  int checks_run;
  int errors_seen;

  // Bench self-tests provoke failures on purpose and count them here
  bit expect_failures;
  int failures_provoked;

  function automatic void check(bit ok, string what);
    checks_run++;
    if (!ok && expect_failures) begin
      failures_provoked++;
      $display("provoked failure: %s", what);
    end else if (!ok) begin
      errors_seen++;
      $error("check failed: %s", what);
    end
  endfunction

  function automatic int round16(int length);
    return (length + 15) / 16 * 16;
  endfunction

  function automatic int psn_diff(int a, int b);
    return (a - b) & 24'hFF_FFFF;
  endfunction

  function automatic bit [47:0] node_mac(int node);
    return 48'h02_4D_52_00_00_00 | 48'(node + 1) | (48'(node) << 12);
  endfunction

  function automatic bit [31:0] node_ip(int node);
    return {8'd10, 8'd77, 8'd0, 8'(node + 1)};
  endfunction

  function automatic longint unsigned target_base(int requester);
    return TARGET_BASE + TARGET_STRIDE * longint'(requester);
  endfunction

  //--------------------------------------------------------------------------
  // Sparse memory of one node, held in 64-byte lines
  //--------------------------------------------------------------------------
  class sparse_mem;
    int node;
    bit [511:0] lines[longint unsigned];
    bit [63:0] engine_mask[longint unsigned];
    longint unsigned last_write[longint unsigned];

    // Order of the last change of each line, by any writer, to tell whether a buffer changed
    // after a WQE was posted
    static longint unsigned changes;
    longint unsigned changed[longint unsigned];

    function new(int node);
      this.node = node;
    endfunction

    function byte unsigned init_byte(longint unsigned addr);
      bit [31:0] x;
      x = addr[31:0] ^ {addr[44:32], 19'd0} ^ (32'(node) * 32'h9E37_79B9);
      x = x * 32'h2545_F491;
      x = x ^ (x >> 15);
      return x[23:16];
    endfunction

    function bit [511:0] read_line(longint unsigned line);
      bit [511:0] data;
      if (lines.exists(line)) return lines[line];
      for (int b = 0; b < 64; b++) data[b*8+:8] = init_byte(line * 64 + b);
      return data;
    endfunction

    function void write_line(longint unsigned line, bit [511:0] data, bit [63:0] strb, bit engine,
                             longint unsigned cycle);
      bit [511:0] old;
      old = read_line(line);
      for (int b = 0; b < 64; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
      lines[line] = old;
      changed[line] = ++changes;
      if (engine) begin
        if (!engine_mask.exists(line)) engine_mask[line] = 0;
        engine_mask[line] |= strb;
        last_write[line] = cycle;
      end
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      bit [511:0] data;
      data = read_line(addr >> 6);
      return data[(addr%64)*8+:8];
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned value);
      bit [511:0] data;
      data = read_line(addr >> 6);
      data[(addr%64)*8+:8] = value;
      lines[addr>>6] = data;
      changed[addr>>6] = ++changes;
    endfunction

    function bit changed_after(longint unsigned addr, longint unsigned mark);
      return changed.exists(addr >> 6) && changed[addr>>6] > mark;
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // One Ethernet frame as seen on a stream
  //--------------------------------------------------------------------------
  class frame;
    byte unsigned b[];
    int src_node;
    bit bad_fcs;
    longint unsigned t_first;
    longint unsigned t_last;
    bit switched;
    bit crafted;

    // A copy is not marked as switched, so that a test that feeds it to a MAC is seen
    function frame copy();
      copy = new();
      copy.b = b;
      copy.src_node = src_node;
      copy.bad_fcs = bad_fcs;
      copy.t_first = t_first;
      copy.t_last = t_last;
    endfunction

    function int field(int offset, int bytes);
      int value = 0;
      for (int i = 0; i < bytes; i++) value = (value << 8) | b[offset+i];
      return value;
    endfunction

    function longint unsigned field64(int offset);
      longint unsigned value = 0;
      for (int i = 0; i < 8; i++) value = (value << 8) | b[offset+i];
      return value;
    endfunction

    function int frame_type();
      return b[42] & 4'hF;
    endfunction
  endclass

  // Build a frame as the specification lays it out, for the bench self-test
  function automatic frame build_frame(int src, int dst, int frame_type, int epoch, int psn,
                                       int ack_psn, int record_count, byte unsigned records[]);
    frame f = new();
    bit [47:0] dst_mac = node_mac(dst);
    bit [47:0] src_mac = node_mac(src);
    bit [31:0] src_ip = node_ip(src);
    bit [31:0] dst_ip = node_ip(dst);
    int length = 64 + records.size();
    int sum = 0;
    f.src_node = src;
    f.b = new[length];
    foreach (f.b[i]) f.b[i] = 0;
    for (int i = 0; i < 6; i++) begin
      f.b[i]   = dst_mac[47-8*i-:8];
      f.b[6+i] = src_mac[47-8*i-:8];
    end
    f.b[12] = 8'h08;
    f.b[14] = 8'h45;
    f.b[16] = 8'((length - 14) >> 8);
    f.b[17] = 8'(length - 14);
    f.b[20] = 8'h40;
    f.b[22] = 64;
    f.b[23] = 17;
    for (int i = 0; i < 4; i++) begin
      f.b[26+i] = src_ip[31-8*i-:8];
      f.b[30+i] = dst_ip[31-8*i-:8];
    end
    for (int i = 14; i < 34; i += 2) sum += {f.b[i], f.b[i+1]};
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    f.b[24] = 8'((~sum) >> 8);
    f.b[25] = 8'(~sum);
    f.b[34] = 8'(4791 >> 8);
    f.b[35] = 8'(4791);
    f.b[36] = 8'(4791 >> 8);
    f.b[37] = 8'(4791);
    f.b[38] = 8'((length - 34) >> 8);
    f.b[39] = 8'(length - 34);
    f.b[42] = 8'h10 | 8'(frame_type);
    f.b[44] = 8'(src);
    f.b[45] = 8'(dst);
    f.b[46] = 8'(epoch);
    f.b[48] = 8'(psn >> 16);
    f.b[49] = 8'(psn >> 8);
    f.b[50] = 8'(psn);
    f.b[51] = 8'(ack_psn >> 16);
    f.b[52] = 8'(ack_psn >> 8);
    f.b[53] = 8'(ack_psn);
    f.b[62] = 8'(record_count);
    foreach (records[i]) f.b[64+i] = records[i];
    return f;
  endfunction

  //--------------------------------------------------------------------------
  // Work queue entry and its expected completion
  //--------------------------------------------------------------------------
  class wqe;
    int node;
    int opcode;
    int opcode_high;
    bit fence;
    bit inline_data;
    int flag_reserved;
    int blocks;
    int dest;
    int length;
    int rkey;
    bit rkey_chosen;
    bit remote_refused;
    // An MTU lowered while the WQE waited for the decoder may fail it with OVER_MTU
    bit optional;
    int lkey;
    longint unsigned raddr;
    longint unsigned laddr;
    byte unsigned data[];
    longint unsigned operand_a;
    longint unsigned operand_b;

    // Atomic results: expected when known, carried by the RESP and written in the CQE
    bit result_known;
    longint unsigned result_expected;
    bit result_wire_seen;
    longint unsigned result_wire;
    longint unsigned result_seen;

    int slot;
    int occupied;
    int epoch;
    int psn;
    int predicted;
    int allowed[$];
    bit lost;
    bit done;
    int status_seen;
    longint unsigned t_post;
    longint unsigned t_cqe;

    // Cycle the CQE reached memory, and the last read of the first LADDR line before it
    longint unsigned t_landed;
    longint unsigned payload_read;

    // Memory change count at posting, and the lines the engine may read until the CQE
    longint unsigned posted_mark;
    longint unsigned buffer_lines[$];

    function new(int node = 0);
      this.node = node;
      psn = -1;
      blocks = 1;
      rkey = 16'h0010;
      lkey = LOCAL_KEY;
    endfunction

    function string describe();
      if (atomic())
        return $sformatf(
            "node %0d slot %0d op %0d fence %0d dest %0d raddr %h operands %h %h",
            node,
            slot,
            opcode,
            fence,
            dest,
            raddr,
            operand_a,
            operand_b
        );
      return $sformatf(
          "node %0d slot %0d op %0d fence %0d inline %0d blocks %0d dest %0d len %0d raddr %h laddr %h",
          node,
          slot,
          opcode,
          fence,
          inline_data,
          blocks,
          dest,
          length,
          raddr,
          laddr
      );
    endfunction

    function bit atomic();
      return opcode == OP_FADD || opcode == OP_CAS;
    endfunction

    function bit sends();
      return predicted == ST_OK && (opcode == OP_PUT || opcode == OP_GET || atomic());
    endfunction

    // Completed without an answer, so the request may or may not have executed at the peer
    function bit given_up();
      return status_seen == ST_PEER_DOWN || status_seen == ST_RETRY_EXCEEDED;
    endfunction

    // Encode the header block and any data blocks the WQE occupies
    function void encode(ref byte unsigned image[]);
      image = new[occupied * 32];
      foreach (image[i]) image[i] = 0;
      image[0] = 8'(opcode & 4'hF) | 8'(opcode_high << 4);
      image[1] = 8'(fence) | (8'(inline_data) << 1) | 8'(flag_reserved << 2);
      image[2] = 8'(blocks);
      image[3] = 8'(dest);
      image[4] = length[7:0];
      image[5] = length[15:8];
      image[6] = rkey[7:0];
      image[7] = rkey[15:8];
      for (int i = 0; i < 8; i++) image[8+i] = raddr[i*8+:8];
      for (int i = 0; i < 8; i++) image[16+i] = laddr[i*8+:8];
      image[24] = lkey[7:0];
      image[25] = lkey[15:8];
      if (atomic())
        for (int i = 0; i < 8; i++) begin
          image[16+i] = operand_a[i*8+:8];
          image[24+i] = operand_b[i*8+:8];
        end
      for (int i = 0; i < data.size() && 32 + i < image.size(); i++) image[32+i] = data[i];
    endfunction
  endclass

  // Validation in the decoder's check order, and the blocks the WQE takes
  function automatic int validate_wqe(wqe w, bit dest_up, int mtu, output int occupied);
    int expected_blocks;
    occupied = (w.blocks >= 1 && w.blocks <= 4) ? w.blocks : 1;
    if (w.opcode > 4 || w.opcode_high != 0) return ST_BAD_OPCODE;
    if (w.flag_reserved != 0 || (w.inline_data && w.opcode != OP_PUT)) return ST_BAD_FLAGS;
    if (w.blocks < 1 || w.blocks > 4) return ST_BAD_BLOCKS;
    expected_blocks = (w.opcode == OP_PUT && w.inline_data) ? 1 + (w.length + 31) / 32 : 1;
    if (w.blocks != expected_blocks) return ST_BAD_BLOCKS;
    if (w.opcode == OP_NOP) return ST_OK;
    if (w.opcode == OP_PUT || w.opcode == OP_GET) begin
      if (w.length < 1 || w.length > 4096 || (w.inline_data && w.length > 96)) return ST_BAD_LENGTH;
    end else if (w.length != 8) return ST_BAD_LENGTH;
    if (65'(w.raddr) + 65'(w.length) > 65'h1_0000_0000_0000_0000) return ST_BAD_LENGTH;
    if ((w.opcode == OP_FADD || w.opcode == OP_CAS) && w.raddr[2:0] != 0) return ST_BAD_ALIGN;
    if (w.dest >= NUM_PEERS) return ST_BAD_DEST;
    if (!dest_up) return ST_DEST_NOT_UP;
    if (((w.opcode == OP_PUT || w.opcode == OP_GET) ? round16(w.length) : 16) > mtu)
      return ST_OVER_MTU;
    return ST_OK;
  endfunction

  // One window of the key table as software wrote it
  typedef struct {
    bit valid;
    int tag;
    int rights;
    bit [63:0] base;
    bit [31:0] length;
  } key_window_t;

  // Check 10: the local key of a PUT from memory or a GET, on sums that cannot wrap
  function automatic int lkey_status(wqe w, key_window_t keys[NUM_KEYS]);
    int window = w.lkey & 'hF;
    key_window_t k = keys[window];
    int right = (w.opcode == OP_PUT) ? ACC_LOCAL_READ : ACC_LOCAL_WRITE;
    bit [64:0] access_end = 65'(w.laddr) + 65'(w.length);
    bit [64:0] window_end = 65'(k.base) + 65'(k.length);
    if (!(w.opcode == OP_GET || (w.opcode == OP_PUT && !w.inline_data))) return ST_OK;
    if (!k.valid || k.tag != ((w.lkey >> 4) & 'hFFF) || (k.rights & right) == 0) return ST_BAD_LKEY;
    if (w.laddr < k.base || window_end > 65'h1_0000_0000_0000_0000) return ST_BAD_LKEY;
    return (access_end <= window_end) ? ST_OK : ST_BAD_LKEY;
  endfunction

  // Key tables as software wrote them, per engine, for the responder's checks
  key_window_t engine_keys[MAX_NODES][NUM_KEYS];
  bit engine_keys_known[MAX_NODES];

  // The responder's check of one record: the remote right over LENGTH bytes at RADDR, and
  // for an atomic an aligned RADDR
  function automatic bit rkey_passes(int opcode, int rkey, longint unsigned raddr, int length,
                                     key_window_t keys[NUM_KEYS]);
    key_window_t k = keys[rkey & 'hF];
    int right;
    bit [64:0] access_end;
    bit [64:0] window_end = 65'(k.base) + 65'(k.length);
    case (opcode)
      OP_PUT: right = ACC_REMOTE_WRITE;
      OP_GET: right = ACC_REMOTE_READ;
      default: begin
        right  = ACC_REMOTE_ATOMIC;
        length = 8;
        if (raddr[2:0] != 0) return 0;
      end
    endcase
    access_end = 65'(raddr) + 65'(length);
    if (!k.valid || k.tag != ((rkey >> 4) & 'hFFF) || (k.rights & right) == 0) return 0;
    if (raddr < k.base || window_end > 65'h1_0000_0000_0000_0000) return 0;
    return access_end <= window_end;
  endfunction

  // A responder write of one byte lands in a window with remote write or atomic rights
  function automatic bit remote_writable(int node, longint unsigned first, longint unsigned last);
    for (int k = 0; k < NUM_KEYS; k++) begin
      key_window_t w = engine_keys[node][k];
      if (!w.valid || (w.rights & (ACC_REMOTE_WRITE | ACC_REMOTE_ATOMIC)) == 0) continue;
      if (first >= w.base && 65'(last) < 65'(w.base) + 65'(w.length)) return 1;
    end
    return 0;
  endfunction

  //--------------------------------------------------------------------------
  // Expected memory image: each byte holds the set of values it may have
  //--------------------------------------------------------------------------
  class image_model;
    int node;
    sparse_mem mem;
    byte_list_t values[longint unsigned];

    function new(int node, sparse_mem mem);
      this.node = node;
      this.mem  = mem;
    endfunction

    function byte_list_t get(longint unsigned addr);
      byte_list_t one;
      if (values.exists(addr)) return values[addr];
      one.push_back(mem.init_byte(addr));
      return one;
    endfunction

    function void set_known(longint unsigned addr, byte unsigned value);
      byte_list_t one;
      one.push_back(value);
      values[addr] = one;
    endfunction
  endclass

  function automatic byte_list_t merged(byte_list_t into, byte_list_t from);
    foreach (from[i]) begin
      bit found = 0;
      foreach (into[j]) if (into[j] == from[i]) found = 1;
      if (!found) into.push_back(from[i]);
    end
    return into;
  endfunction

  function automatic bit list_has(byte_list_t list, byte unsigned value);
    foreach (list[i]) if (list[i] == value) return 1;
    return 0;
  endfunction

  // One byte move of a request: source set into a destination byte
  class byte_move;
    int dst_node;
    longint unsigned dst_addr;
    int src_node;
    longint unsigned src_addr;
    bit from_inline;
    byte unsigned inline_value;
    bit certain;
    byte_list_t result;
  endclass

  //--------------------------------------------------------------------------
  // Transaction-level reference model of every node's memory
  //--------------------------------------------------------------------------
  class ref_model;
    image_model images[MAX_NODES];
    longint unsigned check_addr[$];
    int check_node[$];


    function new(sparse_mem memories[MAX_NODES], int nodes);
      for (int n = 0; n < nodes; n++) images[n] = new(n, memories[n]);
    endfunction

    function void backdoor(int node, longint unsigned addr, byte unsigned value);
      images[node].mem.write_byte(addr, value);
      images[node].set_known(addr, value);
    endfunction

    // Apply a finished run of one requester's WQEs, fence epoch by fence epoch
    function void resolve(wqe list[$]);
      int first = 0;
      while (first < list.size()) begin
        int last = first;
        while (last + 1 < list.size() && list[last+1].epoch == list[first].epoch) last++;
        resolve_epoch(list, first, last);
        first = last + 1;
      end
    endfunction

    function void add_moves(wqe w, ref byte_move moves[$]);
      bit certain;
      if (w.opcode != OP_PUT && w.opcode != OP_GET) return;
      if (w.predicted != ST_OK || w.remote_refused) return;
      if (!w.lost && w.status_seen != ST_OK && !w.given_up()) return;
      if (w.opcode == OP_GET && !w.lost && w.given_up()) return;
      certain = !w.lost && w.status_seen == ST_OK;
      for (int i = 0; i < w.length; i++) begin
        byte_move m = new();
        m.certain = certain;
        if (w.opcode == OP_PUT) begin
          m.dst_node = w.dest;
          m.dst_addr = w.raddr + i;
          m.src_node = w.node;
          m.src_addr = w.laddr + i;
          m.from_inline = w.inline_data;
          if (w.inline_data) m.inline_value = w.data[i];
        end else begin
          m.dst_node = w.node;
          m.dst_addr = w.laddr + i;
          m.src_node = w.dest;
          m.src_addr = w.raddr + i;
        end
        moves.push_back(m);
      end
    endfunction

    function void resolve_epoch(wqe list[$], int first, int last);
      byte_move moves[$];
      byte_list_t written[longint unsigned];
      bit certain_write[longint unsigned];
      bit chained;
      int passes = 0;
      int last_size = 0;

      for (int k = first; k <= last; k++) add_moves(list[k], moves);
      if (moves.size() == 0) return;

      // Key a byte by node and address
      foreach (moves[i]) certain_write[key(moves[i].dst_node, moves[i].dst_addr)] = 0;

      // Iterate until the sets stop growing, because a source may be written in the epoch
      do begin
        int size_after = 0;
        foreach (moves[i]) begin
          byte_move   m = moves[i];
          byte_list_t source;
          if (m.from_inline) source.push_back(m.inline_value);
          else begin
            longint unsigned src_key = key(m.src_node, m.src_addr);
            source = images[m.src_node].get(m.src_addr);
            if (written.exists(src_key)) source = merged(source, written[src_key]);
          end
          m.result = source;
        end
        written.delete();
        foreach (moves[i]) begin
          longint unsigned k = key(moves[i].dst_node, moves[i].dst_addr);
          if (!written.exists(k)) written[k] = {};
          written[k] = merged(written[k], moves[i].result);
          if (moves[i].certain) certain_write[k] = 1;
        end
        foreach (written[k]) size_after += written[k].size();
        passes++;
        chained = 0;
        if (passes == 1) begin
          foreach (moves[i])
          if (!moves[i].from_inline && written.exists(key(moves[i].src_node, moves[i].src_addr)))
            chained = 1;
        end else chained = (size_after != last_size);
        last_size = size_after;
      end while (chained && passes < 8);

      // Replace the image, keeping the old value where no write is certain
      foreach (moves[i]) begin
        longint unsigned k = key(moves[i].dst_node, moves[i].dst_addr);
        if (written.exists(k)) begin
          byte_list_t final_set = written[k];
          if (!certain_write[k])
            final_set = merged(final_set, images[moves[i].dst_node].get(moves[i].dst_addr));
          images[moves[i].dst_node].values[moves[i].dst_addr] = final_set;
          check_node.push_back(moves[i].dst_node);
          check_addr.push_back(moves[i].dst_addr);
          written.delete(k);
        end
      end
    endfunction

    function longint unsigned key(int node, longint unsigned addr);
      return (longint'(node) << 56) ^ addr;
    endfunction

    // Compare targets and every byte the engines wrote against the image
    function int check_memories(int nodes, string label);
      int bad = 0;
      int compared = 0;
      foreach (check_addr[i]) begin
        image_model   im = images[check_node[i]];
        byte unsigned seen = im.mem.read_byte(check_addr[i]);
        compared++;
        if (!list_has(im.get(check_addr[i]), seen)) begin
          bad++;
          if (bad <= 8)
            $display(
                "%s: node %0d byte %h is %h, expected one of %p",
                label,
                check_node[i],
                check_addr[i],
                seen,
                im.get(
                    check_addr[i]
                )
            );
        end
      end
      check_addr.delete();
      check_node.delete();
      for (int n = 0; n < nodes; n++) begin
        image_model im = images[n];
        foreach (im.mem.engine_mask[line]) begin
          for (int b = 0; b < 64; b++) begin
            longint unsigned addr = line * 64 + b;
            if (!im.mem.engine_mask[line][b]) continue;
            if (addr >= CQ_BASE && addr < CQ_BASE + 16 * 1024) continue;
            compared++;
            if (!list_has(im.get(addr), im.mem.read_byte(addr))) begin
              bad++;
              if (bad <= 8)
                $display(
                    "%s: node %0d stray write at %h (%h)", label, n, addr, im.mem.read_byte(addr)
                );
            end
          end
        end
        im.mem.engine_mask.delete();
      end
      $display("[%0t] %s: %0d bytes compared, %0d wrong", $time, label, compared, bad);
      check(bad == 0, $sformatf("%s: memory images match the model", label));
      return bad;
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // REQ frame sent and not yet answered, as seen at the switch
  //--------------------------------------------------------------------------
  class sent_frame;
    int psn;
    bit has_get;
    int get_records;
    int atomic_records;
    int epoch;
    wqe records[$];
    bit answered;
  endclass

  `include "mr_fault_switch.svh"

  //--------------------------------------------------------------------------
  // Switch, wire monitor and capture
  //--------------------------------------------------------------------------
  class fabric;
    int nodes;
    longint unsigned cycle;
    string test_name;
    bit verbose;

    // Switch state
    frame rx_queue[MAX_NODES][$];
    frame held[$];
    bit hold_pair[MAX_NODES][MAX_NODES];
    int duplicate_mask[MAX_NODES];
    int duplicates_made[MAX_NODES];
    frame captured[$];
    int capture_mask[MAX_NODES];
    fault_switch faults = new();
    bit reanswers[MAX_NODES][NUM_PEERS];

    // Frames a test puts on an RX port, and the MACs of peers that no engine plays
    int injected[MAX_NODES];
    bit [47:0] sink_macs[$];
    frame sunk[$];

    // Pairs whose REQ frames may leave again with their PSN, and the copies seen
    bit resend_allowed[MAX_NODES][NUM_PEERS];
    int resent[MAX_NODES][NUM_PEERS];

    // Configuration shadows
    bit [47:0] own_mac[MAX_NODES];
    bit [31:0] own_ip[MAX_NODES];
    int own_port[MAX_NODES];
    int own_mtu[MAX_NODES];
    int peer_state[MAX_NODES][NUM_PEERS];
    int peer_epoch[MAX_NODES][NUM_PEERS];
    int epoch_opening[MAX_NODES][NUM_PEERS];

    // Wire accounting per sender and destination. Every session opens at open_psn.
    int open_psn;
    int wrap_crossings;
    int next_psn[MAX_NODES][NUM_PEERS];
    wqe expected_records[MAX_NODES][NUM_PEERS][$];
    sent_frame outstanding[MAX_NODES][NUM_PEERS][$];
    int unretired_gets[MAX_NODES][NUM_PEERS];
    int peak_gets[MAX_NODES][NUM_PEERS];
    int atomics_unretired[MAX_NODES];
    sent_frame answered_atomics[MAX_NODES][NUM_PEERS][int];
    int atomic_replays[MAX_NODES];
    int atomic_sent[MAX_NODES];
    int last_ack_sent[MAX_NODES][NUM_PEERS];

    // REQ frames by PSN with the WQEs of their records, to match a frame sent again with its
    // first copy
    frame req_by_psn[MAX_NODES][NUM_PEERS][int];
    sent_frame sent_by_psn[MAX_NODES][NUM_PEERS][int];
    int retx_frames[MAX_NODES];
    int retx_counted[MAX_NODES];
    int retx_pair[MAX_NODES][NUM_PEERS];
    int copies_compared;
    int late_copies;
    bit retx_same_payload;
    bit lenient[MAX_NODES][NUM_PEERS];

    // First event that can make an engine send a REQ again: a frame dropped, held, duplicated
    // or injected, a peer taken out of UP, a reset or a short RTO. Until then a REQ sent twice
    // in one session is an error.
    string first_fault;
    longint unsigned first_fault_cycle;
    int lossless_resends;
    int pending[MAX_NODES][int];
    longint unsigned cleared_at[MAX_NODES][int];

    // Statistics
    int tx_frames[MAX_NODES][4];
    longint unsigned tx_bytes[MAX_NODES][4];
    int tx_throttled[MAX_NODES];
    int rx_typed[MAX_NODES][4];
    longint unsigned rx_bytes[MAX_NODES][4];
    int rx_throttled[MAX_NODES];
    int peer_downs[MAX_NODES];
    int tx_records[MAX_NODES];
    int rx_delivered[MAX_NODES];
    longint unsigned wire_bytes[MAX_NODES];
    longint unsigned first_tx_cycle[MAX_NODES];
    longint unsigned last_tx_cycle[MAX_NODES];
    longint unsigned payload_bytes[MAX_NODES];
    int cut_frames[MAX_NODES];
    int fence_violations;
    int pcap_fd[MAX_NODES];

    // CQ ring write monitor
    int cqe_written[MAX_NODES];
    int cq_head_seen[MAX_NODES];
    int cq_log2[MAX_NODES];

    // Memory of each node, for the source buffers of PUTs sent again
    sparse_mem node_mem[MAX_NODES];

    // Ring blocks and LADDR buffers per 64-byte line: the WQEs posted and not yet completed
    // that use a line, and the WQE whose CQE handed it back to software
    wqe ring_order[MAX_NODES][$];
    int line_users[MAX_NODES][longint unsigned];
    wqe released_by[MAX_NODES][longint unsigned];
    longint unsigned released_at[MAX_NODES][longint unsigned];
    longint unsigned last_read[MAX_NODES][longint unsigned];
    longint unsigned reads_checked;
    int owned_reads;

    function new();
      for (int n = 0; n < MAX_NODES; n++) begin
        own_mtu[n]  = 4096;
        own_port[n] = 4791;
        pcap_fd[n]  = 0;
        for (int p = 0; p < NUM_PEERS; p++) epoch_opening[n][p] = -1;
      end
    endfunction

    function void open_captures(string dir);
      for (int n = 0; n < nodes; n++) begin
        string name = $sformatf("%s/%s_node%0d.pcap", dir, test_name, n);
        pcap_fd[n] = $fopen(name, "wb");
        check(pcap_fd[n] != 0, $sformatf("open capture %s", name));
        if (pcap_fd[n] == 0) continue;
        put32(pcap_fd[n], 32'hA1B2_C3D4);
        put16(pcap_fd[n], 2);
        put16(pcap_fd[n], 4);
        put32(pcap_fd[n], 0);
        put32(pcap_fd[n], 0);
        put32(pcap_fd[n], 65535);
        put32(pcap_fd[n], 1);
      end
    endfunction

    function void close_captures();
      for (int n = 0; n < nodes; n++) if (pcap_fd[n] != 0) $fclose(pcap_fd[n]);
    endfunction

    // Write little-endian fields, as the capture header is read in host order
    function void put32(int fd, bit [31:0] value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void put16(int fd, bit [15:0] value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void capture_frame(int node, frame f);
      longint unsigned ns;
      if (pcap_fd[node] == 0) return;
      ns = longint'($realtime);
      put32(pcap_fd[node], 32'(ns / 1000000000));
      put32(pcap_fd[node], 32'((ns % 1000000000) / 1000));
      put32(pcap_fd[node], f.b.size());
      put32(pcap_fd[node], f.b.size());
      foreach (f.b[i]) $fwrite(pcap_fd[node], "%c", f.b[i]);
    endfunction

    function void note_fault(string what);
      if (first_fault != "") return;
      first_fault = what;
      first_fault_cycle = cycle;
      $display("[%0d] %s, so REQ frames may be sent again from here on", cycle, what);
    endfunction

    function bit lossless();
      return first_fault == "";
    endfunction

    function int node_of_mac(bit [47:0] mac);
      for (int n = 0; n < nodes; n++) if (own_mac[n] == mac) return n;
      return -1;
    endfunction

    // Queue a frame for an RX port behind the switch frames already waiting there
    function void inject(int node, frame f);
      f.crafted = 1;
      rx_queue[node].push_back(f);
      injected[node]++;
    endfunction

    function bit is_sink(bit [47:0] mac);
      foreach (sink_macs[i]) if (sink_macs[i] == mac) return 1;
      return 0;
    endfunction

    // A WQE posted that will be carried in a REQ frame
    function void expect_request(wqe w);
      expected_records[w.node][w.dest].push_back(w);
      if (!pending[w.node].exists(w.epoch)) pending[w.node][w.epoch] = 0;
      pending[w.node][w.epoch]++;
    endfunction

    function void resolve_wqe(int node, wqe w);
      if (w.optional) return;
      if (pending[node].exists(w.epoch) && pending[node][w.epoch] > 0) begin
        pending[node][w.epoch]--;
        if (pending[node][w.epoch] == 0) cleared_at[node][w.epoch] = cycle;
      end
    endfunction

    // A WQE that the decoder may fail no longer holds a fence, and leaves no gap in its
    // destination's records when it is not sent
    function void make_optional(int node, wqe w);
      resolve_wqe(node, w);
      w.optional = 1;
    endfunction

    // Software put a peer DOWN: its unanswered requests no longer hold a fence
    function void peer_down(int node, int dest);
      lenient[node][dest] = 1;
      peer_downs[node]++;
      foreach (outstanding[node][dest][i])
      if (!outstanding[node][dest][i].answered)
        foreach (outstanding[node][dest][i].records[k])
        resolve_wqe(node, outstanding[node][dest][i].records[k]);
      foreach (expected_records[node][dest][i]) resolve_wqe(node, expected_records[node][dest][i]);
      forget_atomics(node, dest);
      outstanding[node][dest].delete();
      expected_records[node][dest].delete();
      unretired_gets[node][dest] = 0;
    endfunction

    function void forget_atomics(int node, int dest);
      foreach (outstanding[node][dest][i])
      if (!outstanding[node][dest][i].answered)
        atomics_unretired[node] -= outstanding[node][dest][i].atomic_records;
    endfunction

    function void peer_up(int node, int dest, int epoch);
      peer_state[node][dest] = PEER_UP;
      peer_epoch[node][dest] = epoch;
      next_psn[node][dest] = open_psn;
      last_ack_sent[node][dest] = open_psn;
      req_by_psn[node][dest].delete();
      sent_by_psn[node][dest].delete();
      forget_atomics(node, dest);
      answered_atomics[node][dest].delete();
      outstanding[node][dest].delete();
      unretired_gets[node][dest] = 0;
    endfunction

    function void node_reset(int node);
      for (int d = 0; d < NUM_PEERS; d++) begin
        peer_state[node][d] = PEER_DISABLED;
        lenient[node][d] = 1;
        req_by_psn[node][d].delete();
        sent_by_psn[node][d].delete();
        forget_atomics(node, d);
        outstanding[node][d].delete();
        expected_records[node][d].delete();
        unretired_gets[node][d] = 0;
      end
      pending[node].delete();
      cleared_at[node].delete();
      cqe_written[node]  = 0;
      cq_head_seen[node] = 0;
      buffers_reset(node);
    endfunction

    //------------------------------------------------------------------------
    // A frame left a TX MAC
    //------------------------------------------------------------------------
    function void on_tx(int node, frame f);
      int dst;
      if (verbose && f.b.size() >= 64)
        $display(
            "[%0d] node %0d TX type %0d to %0d len %0d psn %0d ack %0d sack %h records %0d epoch %0d",
            cycle,
            node,
            f.frame_type(),
            f.b[45],
            f.b.size(),
            f.field(
                48, 3
            ),
            f.field(
                51, 3
            ),
            f.field64(
                54
            ),
            f.b[62],
            f.b[46]
        );
      capture_frame(node, f);
      check_headers(node, f);
      wire_bytes[node] += f.b.size() + 24;
      if (first_tx_cycle[node] == 0) first_tx_cycle[node] = f.t_first;
      last_tx_cycle[node] = f.t_last;
      if (f.b.size() < 64) return;
      dst = node_of_mac({f.b[0], f.b[1], f.b[2], f.b[3], f.b[4], f.b[5]});
      if (dst < 0 && is_sink({f.b[0], f.b[1], f.b[2], f.b[3], f.b[4], f.b[5]})) begin
        sunk.push_back(f);
        return;
      end
      check(dst >= 0, $sformatf("node %0d frame to a known MAC", node));
      if (dst < 0) return;
      if (capture_mask[node] & (1 << f.frame_type())) begin
        captured.push_back(f.copy());
        capture_mask[node] &= ~(1 << f.frame_type());
      end
      if (faults.select(node, dst, f, cycle)) begin
        note_fault($sformatf("switch rule takes a frame from node %0d to node %0d", node, dst));
        return;
      end
      if (hold_pair[node][dst]) begin
        note_fault($sformatf("switch holds frames from node %0d to node %0d", node, dst));
        held.push_back(f);
        return;
      end
      if (faults.active(node, dst)) begin
        note_fault($sformatf("switch faults between node %0d and node %0d", node, dst));
        faults.accept(node, dst, f, cycle);
        return;
      end
      f.switched = 1;
      rx_queue[dst].push_back(f);
      if (duplicate_mask[node] & (1 << f.frame_type())) begin
        note_fault($sformatf("switch duplicates a frame from node %0d", node));
        rx_queue[dst].push_back(f.copy());
        duplicates_made[node]++;
      end
    endfunction

    function void release_held(int src, int dst);
      frame keep[$];
      hold_pair[src][dst] = 0;
      foreach (held[i]) begin
        int to = node_of_mac(
            {held[i].b[0], held[i].b[1], held[i].b[2], held[i].b[3], held[i].b[4], held[i].b[5]}
        );
        if (held[i].src_node == src && to == dst) rx_queue[dst].push_back(held[i]);
        else keep.push_back(held[i]);
      end
      held = keep;
    endfunction

    function int drop_held(int src, int dst);
      frame keep[$];
      int dropped = 0;
      hold_pair[src][dst] = 0;
      foreach (held[i]) begin
        int to = node_of_mac(
            {held[i].b[0], held[i].b[1], held[i].b[2], held[i].b[3], held[i].b[4], held[i].b[5]}
        );
        if (held[i].src_node == src && to == dst) dropped++;
        else keep.push_back(held[i]);
      end
      held = keep;
      return dropped;
    endfunction

    //------------------------------------------------------------------------
    // Header, record and ordering checks of one TX frame
    //------------------------------------------------------------------------
    function void check_headers(int node, frame f);
      int length = f.b.size();
      int ftype, dst, psn, ack_psn, records, offset, sum, padded_put, padded_get;
      int first_put, first_get;
      bit [63:0] sack;
      string tag;
      bit ok;

      tag = $sformatf("node %0d frame of %0d bytes at cycle %0d", node, length, f.t_first);
      check(length >= 64 && length <= MAX_FRAME, {tag, ": length in range"});
      if (length < 64) return;

      ftype = f.frame_type();
      dst   = f.b[45];
      if (ftype >= 1 && ftype <= 3) begin
        tx_frames[node][ftype]++;
        tx_bytes[node][ftype] += length;
        if (f.b[43] & 1) tx_throttled[node]++;
      end

      // Ethernet and IPv4
      check(dst < NUM_PEERS, {tag, ": destination node below peers"});
      if (dst >= NUM_PEERS) return;
      check(f.field64(0) >> 16 == peer_mac(node, dst), {tag, ": destination MAC"});
      check({f.b[6], f.b[7], f.b[8], f.b[9], f.b[10], f.b[11]} == own_mac[node], {
            tag, ": source MAC"});
      check(f.field(12, 2) == 16'h0800, {tag, ": EtherType"});
      check(f.b[14] == 8'h45 && f.b[15] == 0, {tag, ": IPv4 version and DSCP"});
      check(f.field(16, 2) == length - 14, {tag, ": IPv4 total length"});
      check(f.field(18, 2) == 0 && f.field(20, 2) == 16'h4000, {tag, ": IPv4 id and flags"});
      check(f.b[22] == 64 && f.b[23] == 17, {tag, ": TTL and protocol"});
      sum = 0;
      for (int i = 14; i < 34; i += 2) sum += f.field(i, 2);
      while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
      check(sum == 16'hFFFF, $sformatf("%s: IPv4 header checksum (sum %h)", tag, sum));
      check(f.field(26, 4) == own_ip[node], {tag, ": source IPv4"});
      check(f.field(30, 4) == peer_ip(node, dst), {tag, ": destination IPv4"});

      // UDP and transport header
      check(f.field(34, 2) == own_port[node] && f.field(36, 2) == own_port[node], {
            tag, ": UDP ports"});
      check(f.field(38, 2) == length - 34 && f.field(40, 2) == 0, {tag, ": UDP length and checksum"
            });
      check(f.b[42] >> 4 == 1 && ftype >= 1 && ftype <= 3, {tag, ": transport version and type"});
      check((f.b[43] & 8'hFE) == 0, {tag, ": transport flags"});
      check(f.b[44] == node, {tag, ": source node"});
      // A test that reopens a peer names the epoch it asked for, which the engine may send
      // before the host's poll sees the peer UP
      check(f.b[46] == peer_epoch[node][dst] || f.b[46] == epoch_opening[node][dst], $sformatf(
            "%s: session epoch %0d, peer entry %0d", tag, f.b[46], peer_epoch[node][dst]));
      check(f.b[47] == 0 && f.b[63] == 0, {tag, ": NAK fields"});
      psn = f.field(48, 3);
      ack_psn = f.field(51, 3);
      sack = f.field64(54);
      records = f.b[62];
      check(records <= 64, {tag, ": record count"});

      // Walk the records
      offset = 64;
      padded_put = 0;
      padded_get = 0;
      first_put = 0;
      first_get = 0;
      ok = 1;
      for (int r = 0; r < records && ok; r++) begin
        int op, rlen, bytes, pad_from;
        bit is_atomic;
        if (offset + 16 > length) begin
          ok = 0;
          break;
        end
        op = f.b[offset] >> 4;
        rlen = (f.field(offset, 2) & 12'hFFF) + 1;
        is_atomic = (op == OP_FADD || op == OP_CAS) && rlen == 8;
        bytes = 0;
        pad_from = rlen;
        if (ftype == FT_REQ && op == OP_PUT) begin
          bytes = round16(rlen);
          padded_put += bytes;
        end else if (ftype == FT_REQ && op == OP_GET) padded_get += round16(rlen);
        else if (ftype == FT_REQ && is_atomic) begin
          // Both operands are data, so no padding is checked
          bytes = 16;
          pad_from = 16;
          padded_put += 16;
          padded_get += 16;
        end else if (ftype == FT_RESP && op == OP_GET) bytes = round16(rlen);
        else if (ftype == FT_RESP && is_atomic) bytes = 16;
        else ok = 0;
        for (int i = pad_from; i < bytes && offset + 16 + i < length; i++)
        if (f.b[offset+16+i] != 0) ok = 0;
        offset += 16 + bytes;
        if (r == 0) begin
          first_put = padded_put;
          first_get = padded_get;
        end
      end
      check(ok && offset == length, {tag, ": records walk to the frame end"});
      if (ftype == FT_ACK) check(length == 64 && records == 0 && psn == 0, {tag, ": ACK shape"});
      if (ftype == FT_REQ) begin
        check(records >= 1, {tag, ": REQ carries records"});
        // A first record that passed check 9 under a larger MTU may exceed it, and nothing more
        check((padded_put <= own_mtu[node] || padded_put == first_put) &&
                  (padded_get <= own_mtu[node] || padded_get == first_get), {
              tag, ": padded data within MTU"});
      end
      if (!ok || offset != length) return;

      // The ACK PSN sent to one requester never moves back
      if (peer_state[node][dst] == PEER_UP && !lenient[dst][node])
        check(psn_diff(ack_psn, last_ack_sent[node][dst]) < 24'h80_0000, $sformatf(
              "%s: ACK PSN %0d not behind %0d", tag, ack_psn, last_ack_sent[node][dst]));
      if (peer_state[node][dst] == PEER_UP) last_ack_sent[node][dst] = ack_psn;
      if (ftype == FT_REQ) request_sent(node, dst, f, psn);
      if (ftype == FT_RESP) response_sent(node, dst, f, psn);
      acknowledgment_seen(node, dst, ack_psn, sack, f);
    endfunction

    function bit [47:0] peer_mac(int node, int dst);
      return node_mac(dst);
    endfunction

    function bit [31:0] peer_ip(int node, int dst);
      return node_ip(dst);
    endfunction

    // Match each REQ record to the next WQE for that destination
    function void request_sent(int node, int dst, frame f, int psn);
      sent_frame s = new();
      int offset = 64;
      int epoch = -1;
      string tag = $sformatf("node %0d REQ psn %0d to node %0d", node, psn, dst);
      int behind = psn_diff(next_psn[node][dst], psn);
      // A REQ of another epoch opens a new history for the pair
      if (req_by_psn[node][dst].exists(psn) && req_by_psn[node][dst][psn].b[46] != f.b[46]) begin
        req_by_psn[node][dst].delete();
        sent_by_psn[node][dst].delete();
      end
      if (behind >= 1 && behind <= 256 && req_by_psn[node][dst].exists(psn)) begin
        request_sent_again(node, dst, f, psn);
        return;
      end
      req_by_psn[node][dst][psn] = f;
      sent_by_psn[node][dst][psn] = s;
      if (req_by_psn[node][dst].exists((psn - 512) & 24'hFF_FFFF)) begin
        req_by_psn[node][dst].delete((psn - 512) & 24'hFF_FFFF);
        sent_by_psn[node][dst].delete((psn - 512) & 24'hFF_FFFF);
      end
      check(psn == next_psn[node][dst], $sformatf(
            "%s: PSN in sequence (expected %0d)", tag, next_psn[node][dst]));
      next_psn[node][dst] = (psn + 1) & 24'hFF_FFFF;
      if (psn == 0 && open_psn != 0) wrap_crossings++;
      s.psn = psn;
      for (int r = 0; r < f.b[62]; r++) begin
        int op = f.b[offset] >> 4;
        int rlen = (f.field(offset, 2) & 12'hFFF) + 1;
        int rkey = f.field(offset + 2, 2);
        int slot = f.field(offset + 4, 2);
        int seq = f.field(offset + 6, 2);
        longint unsigned raddr = f.field64(offset + 8);
        bit is_atomic = (op == OP_FADD || op == OP_CAS);
        longint unsigned operand_a = is_atomic ? f.field64(offset + 16) : 0;
        longint unsigned operand_b = is_atomic ? f.field64(offset + 24) : 0;
        wqe w = null;
        while (expected_records[node][dst].size() > 0) begin
          wqe c = expected_records[node][dst].pop_front();
          if (c.opcode == op && c.length == rlen && c.raddr == raddr && c.rkey == rkey &&
              slot == (op == OP_GET || is_atomic ? c.slot : 0) && (is_atomic || seq == 0) &&
              (!is_atomic || (operand_a == c.operand_a &&
                              operand_b == (op == OP_CAS ? c.operand_b : 0)))) begin
            w = c;
            break;
          end
          if (c.optional) continue;
          if (!lenient[node][dst]) begin
            check(0, $sformatf(
                  "%s: record %0d (op %0d len %0d raddr %h slot %0d) is not the next WQE (%s)",
                  tag,
                  r,
                  op,
                  rlen,
                  raddr,
                  slot,
                  c.describe()
                  ));
            w = c;
            break;
          end
        end
        if (w == null) begin
          check(lenient[node][dst], $sformatf("%s: record %0d has no WQE", tag, r));
        end else begin
          w.psn = psn;
          s.records.push_back(w);
          if (epoch < 0) epoch = w.epoch;
          check(w.epoch == epoch, $sformatf("%s: records of one fence epoch", tag));
        end
        if (op == OP_GET || is_atomic) begin
          s.has_get = 1;
          s.get_records++;
        end
        if (is_atomic) begin
          s.atomic_records++;
          atomic_sent[node]++;
          atomics_unretired[node]++;
          check(atomics_unretired[node] <= ATOMIC_LIMIT, $sformatf(
                "%s: %0d atomics outstanding, limit %0d", tag, atomics_unretired[node], ATOMIC_LIMIT
                ));
        end
        offset += 16 + (op == OP_PUT ? round16(rlen) : (is_atomic ? 16 : 0));
        tx_records[node]++;
        if (op == OP_PUT) payload_bytes[node] += rlen;
      end
      s.epoch = epoch;

      // Fence rule: every earlier epoch answered before the first beat left
      if (epoch >= 0) begin
        foreach (pending[node][e]) begin
          if (e >= epoch) continue;
          if (pending[node][e] > 0 || (cleared_at[node].exists(
                  e
              ) && cleared_at[node][e] >= f.t_first)) begin
            fence_violations++;
            check(0, $sformatf(
                  "%s: epoch %0d left at cycle %0d before epoch %0d was answered (%0d open)",
                  tag,
                  epoch,
                  f.t_first,
                  e,
                  pending[node][e]
                  ));
          end
        end
      end

      // Response credit and PSN window
      unretired_gets[node][dst] += s.get_records;
      if (unretired_gets[node][dst] > peak_gets[node][dst])
        peak_gets[node][dst] = unretired_gets[node][dst];
      check(unretired_gets[node][dst] <= RESP_CREDIT, $sformatf(
            "%s: %0d GET records unretired, credit %0d", tag, unretired_gets[node][dst], RESP_CREDIT
            ));
      outstanding[node][dst].push_back(s);
      check(outstanding[node][dst].size() <= 256, {
            tag, ": at most 256 frames from the oldest unretired"});
    endfunction

    // A frame sent again keeps its PSN, its records and its payload. The THROTTLE flag, ACK PSN
    // and SACK bitmap are left out, because every frame carries the sender's receive window and
    // RX buffer state as they are when it is built.
    function void request_sent_again(int node, int dst, frame f, int psn);
      frame first = req_by_psn[node][dst][psn];
      sent_frame s = sent_by_psn[node][dst].exists(psn) ? sent_by_psn[node][dst][psn] : null;
      bit known = s != null && s.records.size() == first.b[62];
      int length = f.b.size() < first.b.size() ? f.b.size() : first.b.size();
      int offset = 64;
      int differs = -1;
      string tag = $sformatf("node %0d REQ psn %0d to node %0d sent again", node, psn, dst);
      retx_frames[node]++;
      retx_pair[node][dst]++;
      resent[node][dst]++;
      if (verbose) $display("[%0d] %s", cycle, tag);
      if (lossless()) begin
        lossless_resends++;
        check(0, $sformatf(
              "%s at cycle %0d, first sent at cycle %0d, with no frame lost and no short RTO",
              tag, f.t_first, first.t_first));
      end

      // Compare the transport header, then each record and its data
      for (int i = 42; i < 64 && differs < 0; i++)
      if (((f.b[i] ^ first.b[i]) & copy_mask(i)) != 0) differs = i;
      for (int r = 0; r < first.b[62] && differs < 0 && offset + 16 <= length; r++) begin
        int op = first.b[offset] >> 4;
        int rlen = (first.field(offset, 2) & 12'hFFF) + 1;
        int bytes = op == OP_PUT ? round16(rlen) : ((op == OP_FADD || op == OP_CAS) ? 16 : 0);
        wqe w = known ? s.records[r] : null;
        for (int i = 0; i < 16 + bytes && differs < 0 && offset + i < length; i++)
        if (f.b[offset+i] != first.b[offset+i] && !payload_may_change(node, w, op, i - 16))
          differs = offset + i;
        offset += 16 + bytes;
      end
      if (differs < 0 && f.b.size() != first.b.size()) differs = length;
      copies_compared++;
      check(differs < 0, $sformatf(
            "%s at cycle %0d differs from the first sending at cycle %0d: %s",
            tag,
            f.t_first,
            first.t_first,
            copy_difference(
                first, f, differs
            )
            ));

      // A copy that leaves after the CQE of a PUT from LADDR was written must have issued the
      // payload read before that CQE. GET, atomic and inline records leave no read to check.
      if (known && s.records.size() > 0 && s.records[0].t_landed != 0 &&
          s.records[0].t_landed < f.t_first)
        late_copies++;
      if (known)
        foreach (s.records[r]) begin
          wqe w = s.records[r];
          if (w.t_landed == 0 || w.t_landed >= f.t_first) continue;
          if (w.opcode != OP_PUT || w.inline_data) continue;
          check(w.payload_read > first.t_first, $sformatf(
                "%s at cycle %0d, after the CQE of record %0d was written at cycle %0d, with no read of its LADDR since the first sending at cycle %0d (%s)",
                tag,
                f.t_first,
                r,
                w.t_landed,
                first.t_first,
                w.describe()
                ));
        end
    endfunction

    // Header bits that a copy keeps: all but THROTTLE, the ACK PSN and the SACK bitmap
    function bit [7:0] copy_mask(int offset);
      if (offset == 43) return 8'hFE;
      return (offset >= 51 && offset <= 61) ? 8'h00 : 8'hFF;
    endfunction

    // Name the first byte in which a copy differs, with both values
    function string copy_difference(frame first, frame f, int offset);
      string field;
      int start = 64;
      if (offset < 0) return "none";
      if (offset >= f.b.size() || offset >= first.b.size())
        return $sformatf("frame of %0d bytes, first sent with %0d", f.b.size(), first.b.size());
      case (offset)
        42: field = "version and type";
        43: field = "flags";
        44: field = "source node";
        45: field = "destination node";
        46: field = "epoch";
        47: field = "NAK code";
        48, 49, 50: field = "PSN";
        62: field = "record count";
        63: field = "NAK record index";
        default: field = "";
      endcase
      for (int r = 0; field == "" && r < first.b[62]; r++) begin
        int op = first.b[start] >> 4;
        int rlen = (first.field(start, 2) & 12'hFFF) + 1;
        int bytes = op == OP_PUT ? round16(rlen) : ((op == OP_FADD || op == OP_CAS) ? 16 : 0);
        int k = offset - start;
        if (k < 16 + bytes) begin
          if (k < 2) field = "opcode and length";
          else if (k < 4) field = "RKEY";
          else if (k < 6) field = "slot";
          else if (k < 8) field = "atomic sequence";
          else if (k < 16) field = "RADDR";
          else field = $sformatf("%s byte %0d", op == OP_PUT ? "payload" : "operand", k - 16);
          field = $sformatf("record %0d %s", r, field);
        end
        start += 16 + bytes;
      end
      return $sformatf(
          "byte %0d (%s) is %h, first sent as %h", offset, field, f.b[offset], first.b[offset]
      );
    endfunction

    // A PUT sent again reads its payload again from LADDR, so a byte may differ from the first
    // copy only where its source line changed after the WQE was posted
    function bit payload_may_change(int node, wqe w, int op, int index);
      if (index < 0 || op != OP_PUT || retx_same_payload) return 0;
      if (w == null || node_mem[node] == null) return 1;
      if (w.inline_data || index >= w.length) return 0;
      return node_mem[node].changed_after(w.laddr + index, w.posted_mark);
    endfunction

    // A RESP answers the REQ with its PSN, record for record
    function void response_sent(int node, int requester, frame f, int psn);
      sent_frame s = null;
      int offset = 64;
      string tag = $sformatf("node %0d RESP psn %0d to node %0d", node, psn, requester);
      // The requester drops a RESP of a session it has left
      if (f.b[46] != peer_epoch[requester][node]) return;
      foreach (outstanding[requester][node][i])
      if (outstanding[requester][node][i].psn == psn && outstanding[requester][node][i].has_get)
        s = outstanding[requester][node][i];
      if (s == null && answered_atomics[requester][node].exists(psn))
        s = answered_atomics[requester][node][psn];
      if (s == null) begin
        check(lenient[requester][node] || reanswers[requester][node], {
              tag, ": answers an outstanding REQ"});
        return;
      end
      // A duplicated REQ that completed is answered again
      if (s.answered && reanswers[requester][node]) begin
        check_replay(node, requester, f, s);
        return;
      end
      check(!s.answered, {tag, ": first RESP for the REQ"});
      check(f.b[62] == s.get_records, {tag, ": one RESP record per GET record"});
      begin
        int k = 0;
        foreach (s.records[i]) begin
          wqe w = s.records[i];
          if (w.opcode != OP_GET && !w.atomic()) continue;
          if (k < f.b[62]) begin
            check(f.b[offset] >> 4 == w.opcode && (f.field(offset, 2
                  ) & 12'hFFF) + 1 == w.length && f.field64(offset + 8) == w.raddr && f.field(
                  offset + 4, 2) == w.slot, $sformatf(
                  "%s: record %0d carries the request header", tag, k));
            if (w.atomic()) begin
              w.result_wire = f.field64(offset + 16);
              w.result_wire_seen = 1;
            end
            offset += 16 + (w.atomic() ? 16 : round16(w.length));
          end
          k++;
        end
      end
      answer(requester, node, s);
    endfunction

    // Atomics answered again carry the first answer's value, or zero once the cache moved on
    function void check_replay(int node, int requester, frame f, sent_frame s);
      int offset = 64;
      int k = 0;
      foreach (s.records[i]) begin
        wqe w = s.records[i];
        if (w.opcode != OP_GET && !w.atomic()) continue;
        if (k >= f.b[62] || offset + 16 > f.b.size()) break;
        if (w.atomic() && w.result_wire_seen) begin
          longint unsigned value = f.field64(offset + 16);
          check(value == w.result_wire || value == 0, $sformatf(
                "node %0d RESP psn %0d to node %0d: record %0d answered again with %h, first answer %h",
                node,
                s.psn,
                requester,
                k,
                value,
                w.result_wire
                ));
          atomic_replays[node]++;
        end
        offset += 16 + (w.atomic() ? 16 : round16(w.length));
        k++;
      end
    endfunction

    function void answer(int node, int dst, sent_frame s);
      if (s.answered) return;
      if (s.atomic_records > 0) answered_atomics[node][dst][s.psn] = s;
      s.answered = 1;
      unretired_gets[node][dst] -= s.get_records;
      atomics_unretired[node] -= s.atomic_records;
      foreach (s.records[k]) resolve_wqe(node, s.records[k]);
      while (outstanding[node][dst].size() > 0 && outstanding[node][dst][0].answered)
      void'(outstanding[node][dst].pop_front());
    endfunction

    // Frames from a responder carry its ACK PSN and SACK bitmap for the requester
    function void acknowledgment_seen(int node, int requester, int ack_psn, bit [63:0] sack,
                                      frame f);
      if (peer_state[requester][node] != PEER_UP || lenient[requester][node]) return;
      if (f.b[46] != peer_epoch[requester][node]) return;
      check(psn_diff(next_psn[requester][node], ack_psn) < 24'h80_0000, $sformatf(
            "node %0d ACK PSN %0d to node %0d not beyond its next PSN %0d",
            node,
            ack_psn,
            requester,
            next_psn[requester][node]
            ));
      begin
        sent_frame covered_frames[$];
        foreach (outstanding[requester][node][i]) begin
          sent_frame s = outstanding[requester][node][i];
          int d = psn_diff(ack_psn, s.psn);
          bit covered = (d >= 1 && d < 24'h80_0000);
          int bit_index = psn_diff(s.psn, ack_psn) - 1;
          if (bit_index >= 0 && bit_index < 64 && sack[bit_index]) covered = 1;
          if (covered && !s.has_get) covered_frames.push_back(s);
        end
        foreach (covered_frames[i]) answer(requester, node, covered_frames[i]);
      end
    endfunction

    //------------------------------------------------------------------------
    // CQ ring writes at the memory port
    //------------------------------------------------------------------------
    function void on_cq_write(int node, longint unsigned line, bit [511:0] old_data,
                              bit [511:0] new_data, bit [63:0] strb);
      int size = 1 << cq_log2[node];
      for (int g = 0; g < 4; g++) begin
        longint unsigned addr = line * 64 + g * 16;
        int position;
        bit [127:0] merged;
        if (strb[g*16+:16] == 0) continue;
        if (addr < CQ_BASE || addr >= CQ_BASE + 16 * size) continue;
        merged = old_data[g*128+:128];
        for (int b = 0; b < 16; b++) if (strb[g*16+b]) merged[b*8+:8] = new_data[g*128+b*8+:8];
        if (merged == old_data[g*128+:128]) continue;
        position = int'((addr - CQ_BASE) / 16);
        cqe_landed(node);
        check(position == cqe_written[node] % size, $sformatf(
              "node %0d CQE written at ring position %0d, next is %0d",
              node,
              position,
              cqe_written[node] % size
              ));
        check(((cqe_written[node] - cq_head_seen[node]) & 16'hFFFF) < size, $sformatf(
              "node %0d CQE %0d written over an unconsumed entry (head %0d)",
              node,
              cqe_written[node],
              cq_head_seen[node]
              ));
        cqe_written[node]++;
      end
    endfunction
    //------------------------------------------------------------------------
    // Reads of ring blocks and LADDR buffers that software owns again
    //------------------------------------------------------------------------
    function void buffers_reset(int node);
      ring_order[node].delete();
      line_users[node].delete();
      released_by[node].delete();
      released_at[node].delete();
      last_read[node].delete();
    endfunction

    function void wqe_posted(int node, wqe w);
      ring_order[node].push_back(w);
      foreach (w.buffer_lines[i]) begin
        longint unsigned line = w.buffer_lines[i];
        if (line_users[node].exists(line)) line_users[node][line]++;
        else line_users[node][line] = 1;
      end
    endfunction

    // The CQE of the oldest WQE in ring order reached memory
    function void cqe_landed(int node);
      wqe w;
      if (ring_order[node].size() == 0) return;
      w = ring_order[node].pop_front();
      w.t_landed = cycle;
      if (w.buffer_lines.size() > w.occupied && last_read[node].exists(w.buffer_lines[w.occupied]))
        w.payload_read = last_read[node][w.buffer_lines[w.occupied]];
      foreach (w.buffer_lines[i]) begin
        longint unsigned line = w.buffer_lines[i];
        if (line_users[node].exists(line) && line_users[node][line] > 0) line_users[node][line]--;
        released_by[node][line] = w;
        released_at[node][line] = cycle;
      end
    endfunction

    // A line that peers may read or update through a remote window
    function bit remote_line(int node, longint unsigned line);
      for (int k = 0; k < NUM_KEYS; k++) begin
        key_window_t w = engine_keys[node][k];
        if (!w.valid || (w.rights & (ACC_REMOTE_READ | ACC_REMOTE_ATOMIC)) == 0) continue;
        if (65'(line) * 64 + 64 > 65'(w.base) && 65'(line) * 64 < 65'(w.base) + 65'(w.length))
          return 1;
      end
      return 0;
    endfunction

    // An AR handshake. No line of it may belong only to WQEs whose CQEs were written, unless a
    // peer may read it.
    function void on_read(int node, longint unsigned addr, int beats);
      reads_checked++;
      for (int i = 0; i < beats; i++) last_read[node][(addr>>6)+i] = cycle;
      for (int i = 0; i < beats; i++) begin
        longint unsigned line = (addr >> 6) + i;
        if (!released_at[node].exists(line)) continue;
        if (line_users[node].exists(line) && line_users[node][line] > 0) continue;
        if (remote_line(node, line)) continue;
        owned_reads++;
        if (owned_reads <= 10)
          check(0, $sformatf(
                "node %0d reads line %h at cycle %0d, %0d cycles after the CQE of %s handed it back to software",
                node, line * 64, cycle, cycle - released_at[node][line],
                released_by[node][line].describe()));
        break;
      end
    endfunction

  endclass

  //--------------------------------------------------------------------------
  // REQ PSNs delivered to each engine per source and session epoch, and the
  // ACK PSN and SACK bitmap of every frame it sends checked against them
  //--------------------------------------------------------------------------
  class session_watch;
    // Every session of a build opens at one PSN, so it is learned from the first REQ sent
    int open_psn;
    bit open_known;

    // Delivered run from the open PSN, and PSNs delivered past a gap, per receiver and source
    int run_end[MAX_NODES][NUM_PEERS][256];
    bit past_gap[MAX_NODES][NUM_PEERS][longint];

    // Epoch of each node's last UP write per peer (-1 none) and whether that peer is open
    int last_up[MAX_NODES][NUM_PEERS];
    bit opened[MAX_NODES][NUM_PEERS];

    // Frames checked, and the check failures with their first description
    int frames_checked;
    int sack_frames_checked;
    int failures;

    function new();
      open_psn = 0;
      for (int n = 0; n < MAX_NODES; n++)
        for (int p = 0; p < NUM_PEERS; p++) begin
          last_up[n][p] = -1;
          for (int e = 0; e < 256; e++) run_end[n][p][e] = 0;
        end
    endfunction

    function longint key(int epoch, int psn);
      return (longint'(epoch) << 24) | longint'(psn);
    endfunction

    // Forget what one session of a direction received
    function void restart(int receiver, int source, int epoch);
      longint drop[$];
      run_end[receiver][source][epoch] = open_psn;
      foreach (past_gap[receiver][source][k]) if ((k >> 24) == epoch) drop.push_back(k);
      foreach (drop[i]) past_gap[receiver][source].delete(drop[i]);
    endfunction

    // A STATE write accepted by a node. An UP write from DISABLED or DOWN opens a session, so
    // both directions of the pair start over in that epoch. A direction is kept when the other
    // end already opened the same epoch, because its frames of the new session may have arrived
    // first. A reopen that keeps the old epoch number keeps what was delivered before, which
    // can only hide a fault.
    function void state_written(int node, int peer, int state, int epoch);
      if (node >= MAX_NODES || peer >= MAX_NODES) return;
      if (state == PEER_UP && !opened[node][peer]) begin
        opened[node][peer] = 1;
        if (epoch != last_up[node][peer] && last_up[peer][node] != epoch) begin
          restart(peer, node, epoch);
          restart(node, peer, epoch);
        end
        last_up[node][peer] = epoch;
      end else if (state == PEER_DOWN || state == PEER_DISABLED) opened[node][peer] = 0;
    endfunction

    // Reset leaves every peer DISABLED
    function void node_reset(int node);
      for (int p = 0; p < NUM_PEERS; p++) opened[node][p] = 0;
    endfunction

    // A REQ frame from source taken whole by a receiver's RX port
    function void delivered(int receiver, int source, int epoch, int psn);
      int offset;
      if (receiver >= MAX_NODES || source >= NUM_PEERS) return;
      offset = psn_diff(psn, open_psn) - psn_diff(run_end[receiver][source][epoch], open_psn);
      if (offset < 0) return;
      if (offset > 0) begin
        past_gap[receiver][source][key(epoch, psn)] = 1;
        return;
      end
      psn = (psn + 1) & 24'hFF_FFFF;
      while (past_gap[receiver][source].exists(
          key(epoch, psn)
      )) begin
        past_gap[receiver][source].delete(key(epoch, psn));
        psn = (psn + 1) & 24'hFF_FFFF;
      end
      run_end[receiver][source][epoch] = psn;
    endfunction

    function bit was_delivered(int receiver, int source, int epoch, int psn);
      if (psn_diff(psn, open_psn) < psn_diff(run_end[receiver][source][epoch], open_psn)) return 1;
      return past_gap[receiver][source].exists(key(epoch, psn));
    endfunction

    // The first beat of a frame from sender to dst left the TX port
    function void sent(int sender, int dst, int frame_type, int epoch, int psn, int ack_psn,
                       bit [63:0] sack, longint unsigned cycle);
      int run;
      bit ok;
      if (sender >= MAX_NODES || dst >= NUM_PEERS) return;
      if (frame_type == FT_REQ && !open_known) begin
        open_known = 1;
        if (psn != open_psn) begin
          open_psn = psn;
          for (int n = 0; n < MAX_NODES; n++)
          for (int p = 0; p < NUM_PEERS; p++)
          for (int e = 0; e < 256; e++) run_end[n][p][e] = open_psn;
        end
      end
      run = run_end[sender][dst][epoch];
      frames_checked++;
      ok = psn_diff(ack_psn, open_psn) <= psn_diff(run, open_psn);
      check(ok, $sformatf(
            "node %0d frame type %0d to node %0d at cycle %0d: ACK PSN %0d of epoch %0d acknowledges PSNs never delivered (delivered run ends at %0d)",
            sender,
            frame_type,
            dst,
            cycle,
            ack_psn,
            epoch,
            run
            ));
      if (!ok) failures++;
      if (sack == 0) return;
      sack_frames_checked++;
      for (int i = 0; i < 64; i++) begin
        int psn = (ack_psn + 1 + i) & 24'hFF_FFFF;
        if (!sack[i] || was_delivered(sender, dst, epoch, psn)) continue;
        failures++;
        check(0, $sformatf(
              "node %0d frame type %0d to node %0d at cycle %0d: SACK bit %0d (PSN %0d, epoch %0d) set for a PSN never delivered",
              sender,
              frame_type,
              dst,
              cycle,
              i,
              psn,
              epoch
              ));
        break;
      end
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Sessions of each engine as its own ports show them: the REQ frames it may
  // still start after software closes a session, and the ACK PSN it owes each
  // peer engine once the bench is at rest
  //--------------------------------------------------------------------------

  // Cycles from the W handshake of a DOWN or DISABLED write to an UP peer after which no REQ
  // frame of the closed session may start on TX (Effects of DOWN)
  localparam int TX_DOWN_CYCLES = 3;

  // Cycles without a frame on any link or a memory access after which every ACK is due. The
  // longest internal path is an ACK PSN walk of 256 frames and an ACK wait of 85 cycles.
  localparam int REST_CYCLES = 1000;

  class peer_watch;
    // Peer table shadows
    bit [47:0] mac[MAX_NODES][NUM_PEERS];
    bit [31:0] ip[MAX_NODES][NUM_PEERS];

    // Session known open at each engine (-1 none) and the cycle it was seen, an UP write not yet
    // seen to take effect, and the last DOWN or DISABLED write (-1 none)
    int open_epoch[MAX_NODES][NUM_PEERS];
    longint opened_at[MAX_NODES][NUM_PEERS];
    int pending_epoch[MAX_NODES][NUM_PEERS];
    longint closed_at[MAX_NODES][NUM_PEERS];
    bit disabled[MAX_NODES][NUM_PEERS];

    // REQ frames of the open session that the engine takes and must execute, by PSN, with
    // whether they hold PUT records only, and the ACK PSN of its last frame to the peer
    bit put_only[MAX_NODES][NUM_PEERS][int];
    int last_ack[MAX_NODES][NUM_PEERS];
    longint last_ack_at[MAX_NODES][NUM_PEERS];
    int reported[MAX_NODES][NUM_PEERS];

    int late_requests;
    int frames_taken;
    int pairs_checked;
    int rest_checks;
    int rest_failures;
    int reset_accesses;
    int reset_access_open[MAX_NODES];

    function new();
      for (int n = 0; n < MAX_NODES; n++) node_reset(n);
    endfunction

    function void close(int node, int peer);
      open_epoch[node][peer] = -1;
      put_only[node][peer].delete();
      last_ack_at[node][peer] = -1;
      reported[node][peer] = -1;
    endfunction

    function void open(int node, int peer, int epoch, longint cycle);
      if (open_epoch[node][peer] == epoch) return;
      close(node, peer);
      open_epoch[node][peer] = epoch;
      opened_at[node][peer] = cycle;
      if (pending_epoch[node][peer] == epoch) pending_epoch[node][peer] = -1;
    endfunction

    // Reset leaves every peer DISABLED
    function void node_reset(int node);
      for (int p = 0; p < NUM_PEERS; p++) begin
        close(node, p);
        pending_epoch[node][p] = -1;
        closed_at[node][p] = -1;
        disabled[node][p] = 1;
      end
    endfunction

    // A register write whose address and data the engine took
    function void written(int node, int addr, bit [31:0] data, longint cycle);
      int peer = (addr - REG_PEERS) >> 4;
      int state = data[1:0];
      int epoch = data[15:8];
      if (addr < REG_PEERS || addr >= REG_PEERS + 16 * NUM_PEERS) return;
      case (addr & 'hF)
        4: mac[node][peer][31:0] = data;
        8: mac[node][peer][47:32] = data[15:0];
        12: ip[node][peer] = data;
        default: begin
          if (state == PEER_UP && disabled[node][peer]) begin
            disabled[node][peer] = 0;
            open(node, peer, epoch, cycle);
          end else if (state == PEER_UP && open_epoch[node][peer] != epoch)
            pending_epoch[node][peer] = epoch;
          else if ((state == PEER_DOWN || state == PEER_DISABLED) && !disabled[node][peer]) begin
            // A DOWN to a peer that is still DOWN leaves its UP request pending
            if (state == PEER_DISABLED) pending_epoch[node][peer] = -1;
            closed_at[node][peer] = cycle;
            close(node, peer);
          end
        end
      endcase
    endfunction

    // A STATE read shows the entry at some cycle before its data returned
    function void state_read(int node, int addr, bit [31:0] data, longint cycle);
      int peer = (addr - REG_PEERS) >> 4;
      if (addr < REG_PEERS || addr >= REG_PEERS + 16 * NUM_PEERS || (addr & 'hF) != 0) return;
      if (data[1:0] == PEER_UP) open(node, peer, data[15:8], cycle);
      else close(node, peer);
    endfunction

    // The engine took a destination DOWN at the retry limit
    function void given_up(int node, int peer);
      if (peer < NUM_PEERS) close(node, peer);
    endfunction

    // The first beat of a frame is presented on TX for the first time
    function void presented(int node, bit [47:0] dst_mac, bit [31:0] dst_ip, int frame_type,
                            int epoch, longint cycle);
      for (int p = 0; p < NUM_PEERS; p++) begin
        if (mac[node][p] != dst_mac || ip[node][p] != dst_ip) continue;
        if (pending_epoch[node][p] == epoch) open(node, p, epoch, cycle);
        if (frame_type != FT_REQ) continue;
        if (open_epoch[node][p] >= 0 && epoch != open_epoch[node][p]) begin
          late_requests++;
          check(0, $sformatf(
                "node %0d starts a REQ frame of epoch %0d to peer %0d at cycle %0d, after epoch %0d opened at cycle %0d",
                node, epoch, p, cycle, open_epoch[node][p], opened_at[node][p]));
        end else if (open_epoch[node][p] < 0 && closed_at[node][p] >= 0 &&
                     cycle >= closed_at[node][p] + TX_DOWN_CYCLES) begin
          late_requests++;
          check(0, $sformatf(
                "node %0d starts a REQ frame of epoch %0d to peer %0d at cycle %0d, %0d cycles after software closed the session",
                node, epoch, p, cycle, cycle - closed_at[node][p]));
        end
      end
    endfunction

    // The first beat of a frame to a peer left, carrying the ACK PSN of the engine's window
    function void sent(int node, int dst, int epoch, int ack_psn, longint cycle);
      if (dst >= NUM_PEERS || open_epoch[node][dst] != epoch) return;
      last_ack[node][dst] = ack_psn;
      last_ack_at[node][dst] = cycle;
    endfunction

    // A frame taken whole by an engine's RX port. Only a REQ frame that the engine must execute
    // is noted: one that a peer engine sent, without the bad-FCS flag, in the
    // session open at the receiver, and with every record passing the receiver's key table.
    // Frames that a test builds may be malformed, and a frame that arrives before the session
    // is seen open may meet the entry still DOWN, so neither is noted.
    function void received(int node, frame f, longint cycle);
      int source, psn, offset;
      bit only_puts = 1;
      if (f.b.size() < 64 || f.bad_fcs || f.crafted || f.frame_type() != FT_REQ) return;
      source = f.b[44];
      if (source >= MAX_NODES || f.b[45] != node || !engine_keys_known[node]) return;
      if (open_epoch[node][source] != f.b[46] || opened_at[node][source] >= cycle) return;
      psn = f.field(48, 3);
      offset = 64;
      for (int r = 0; r < f.b[62]; r++) begin
        int op, length;
        if (offset + 16 > f.b.size()) return;
        op = f.b[offset] >> 4;
        length = (f.field(offset, 2) & 12'hFFF) + 1;
        if (!rkey_passes(op, f.field(offset + 2, 2), f.field64(offset + 8), length,
                         engine_keys[node]))
          return;
        if (op != OP_PUT) only_puts = 0;
        offset += 16 + (op == OP_PUT ? round16(length) : ((op == OP_FADD || op == OP_CAS) ? 16 : 0));
      end
      put_only[node][source][psn] = only_puts;
      frames_taken++;
    endfunction

    // With the bench at rest, the last frame that each engine sent to a peer engine, both ends
    // UP in one epoch, must carry an ACK PSN past every PUT-only frame that it took in an
    // unbroken run from that ACK PSN. A run that ends in GET or atomic frames may stop short,
    // because those are answered by their RESP, whose header can predate their completion.
    function void check_rest(int nodes, int open_psn, longint cycle);
      rest_checks++;
      for (int e = 0; e < nodes; e++)
      for (int p = 0; p < nodes; p++) begin
        int epoch = open_epoch[e][p];
        int psn;
        if (p == e || epoch < 0 || open_epoch[p][e] != epoch) continue;
        pairs_checked++;
        psn = last_ack_at[e][p] >= 0 ? last_ack[e][p] : open_psn;
        for (int k = 0; k < 256 && put_only[e][p].exists(psn); k++) begin
          if (put_only[e][p][psn] && reported[e][p] != psn) begin
            reported[e][p] = psn;
            rest_failures++;
            check(0, $sformatf(
                  "node %0d at rest at cycle %0d: took PUT frame psn %0d of node %0d in epoch %0d, but its last frame to node %0d carries ACK PSN %0d%s",
                  e, cycle, psn, p, epoch, p,
                  last_ack_at[e][p] >= 0 ? last_ack[e][p] : open_psn,
                  last_ack_at[e][p] >= 0 ? $sformatf(" (cycle %0d)", last_ack_at[e][p]) : " (no frame sent)"));
          end
          psn = (psn + 1) & 24'hFF_FFFF;
        end
      end
    endfunction
  endclass

  // Bench-wide state shared by the modules and the host models
  fabric net = new();
  session_watch sessions = new();
  peer_watch peer_sessions = new();
  sparse_mem memories[MAX_NODES];

  // Memory and MAC knobs per node
  int mem_latency[MAX_NODES];
  int mem_ready_pct[MAX_NODES];
  int mem_ar_ready_pct[MAX_NODES];
  int mem_valid_pct[MAX_NODES];
  bit mem_hold_b[MAX_NODES];
  bit mem_stall_writes[MAX_NODES];
  int mac_tx_ready_pct[MAX_NODES];
  bit mac_tx_unpaced[MAX_NODES];
  int mac_rx_valid_pct[MAX_NODES];
  bit mac_rx_gate[MAX_NODES];

  // Memory model activity, for reports
  int mem_reads[MAX_NODES];
  int mem_writes[MAX_NODES];
  int mem_open[MAX_NODES];

  // Holds per 64-byte line: B responses and read data wait until the cycle given
  longint unsigned mem_hold_b_line[MAX_NODES][longint unsigned];
  longint unsigned mem_hold_r_line[MAX_NODES][longint unsigned];

  // Random extra latency of each burst, up to this many cycles
  int mem_jitter[MAX_NODES];

  // Error responses: about this percentage of R beats and B responses is answered SLVERR or
  // DECERR, with the data still read and written as for OKAY. Each memory model counts the error
  // responses taken at its port since its engine's reset (mem_errors), and the host notes the
  // count that MEM_ERRORS restarts from when it clears the counters (mem_errors_base).
  localparam int MEM_CLIENTS = 10;

  int mem_error_pct[MAX_NODES];
  int mem_errors[MAX_NODES];
  int mem_errors_base[MAX_NODES];

  // Error statistics of a whole run, kept across resets
  int mem_responses[MAX_NODES];
  int mem_r_errors[MAX_NODES];
  int mem_b_errors[MAX_NODES];
  int mem_client_errors[MAX_NODES][MEM_CLIENTS];
  int mem_error_pair_cycles[MAX_NODES];
  int mem_error_switch_cycles[MAX_NODES];
  int mem_pair_client_errors[MAX_NODES][MEM_CLIENTS];

  // Name the client of an access by its direction and the bench region it addresses
  function automatic int mem_client(longint unsigned addr, bit write);
    int region;
    if (addr < CQ_BASE) region = 0;
    else if (addr < LOCAL_BASE) region = 1;
    else if (addr < TARGET_BASE) region = 2;
    else if (addr < TARGET_BASE + (64'h1 << 32)) region = 3;
    else region = 4;
    return 2 * region + int'(write);
  endfunction

  function automatic string mem_client_name(int client);
    string regions[5] = '{"SQ ring", "CQ ring", "local", "target", "atomic or lock word"};
    if (client == 3) return "CQE write";
    return {regions[client/2], client % 2 ? " write" : " read"};
  endfunction

  // Order of AXI accesses at each memory model, logged while enabled
  localparam int MEM_AR = 0;
  localparam int MEM_R = 1;
  localparam int MEM_AW = 2;
  localparam int MEM_W = 3;
  localparam int MEM_B = 4;

  typedef struct {
    longint unsigned cycle;
    int kind;
    longint unsigned line;
    int beats;
  } mem_event_t;

  bit mem_log_on[MAX_NODES];
  mem_event_t mem_log[MAX_NODES][$];
endpackage
