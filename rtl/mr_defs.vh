// Meadowlark-RMA shared definitions
//
// Included inside module bodies. Build-dependent sizes are module
// parameters; everything here is the same in both builds.

// Every module includes the whole set and uses only part of it
/* verilator lint_off UNUSEDPARAM */

// Fixed widths
localparam integer MR_ADDR_W = 64;
localparam integer MR_PSN_W = 24;
localparam integer MR_LEN_W = 13;  // 1 to 4096 bytes
localparam integer MR_OPC_W = 4;
localparam integer MR_STATUS_W = 8;
localparam integer MR_NODE_W = 8;
localparam integer MR_EPOCH_W = 8;
localparam integer MR_KEY_W = 16;
localparam integer MR_ASEQ_W = 16;
localparam integer MR_PTR_W = 16;  // free-running ring counters
localparam integer MR_BLOCK_W = 256;  // one 32-byte ring block
localparam integer MR_BLOCK_BYTES = 32;
localparam integer MR_CQE_BYTES = 16;
localparam integer MR_SACK_W = 64;
localparam integer MR_FEPOCH_W = 2;  // fence epoch tag, modulo 4
localparam integer MR_REC_CNT_W = 7;  // 0 to 64 records
localparam integer MR_FRAME_BYTES_W = 13;  // frame body bytes, below 8192
localparam integer MR_MAX_RECORDS = 64;
localparam integer MR_MAX_LEN = 4096;
localparam integer MR_MAX_INLINE = 96;
localparam integer MR_HDR_BYTES = 64;  // Ethernet + IPv4 + UDP + transport
localparam integer MR_REC_HDR_BYTES = 16;
localparam integer MR_MAX_FRAME_BYTES = 5184;
localparam integer MR_DESC_RING = 256;  // frame descriptors per peer
localparam integer MR_RX_WINDOW = 256;  // duplicate window per source
localparam integer MR_ATOMIC_SLOTS = 32;  // atomics issued and not committed
localparam integer MR_NUM_COUNTERS = 64;
localparam integer MR_NUM_KEYS = 16;
localparam integer MR_KEY_CHECK_LATENCY = 2;  // cycles of mr_key_check

// AXI4 master IDs: client index above a client-local tag
localparam integer MR_AXI_ID_W = 10;
localparam integer MR_LOCAL_ID_W = 8;
localparam integer MR_CLIENT_W = 2;
localparam integer MR_NUM_RD_CLIENTS = 4;
localparam integer MR_NUM_WR_CLIENTS = 4;

// Read clients of the memory port
localparam integer MR_RDC_FETCH = 0;
localparam integer MR_RDC_PAYLOAD = 1;
localparam integer MR_RDC_RESP = 2;
localparam integer MR_RDC_ATOMIC = 3;

// Write clients of the memory port
localparam integer MR_WRC_PUT = 0;
localparam integer MR_WRC_LAND = 1;
localparam integer MR_WRC_CQE = 2;
localparam integer MR_WRC_ATOMIC = 3;

// WQE opcodes (also record opcodes)
localparam [3:0] MR_OP_NOP = 4'd0;
localparam [3:0] MR_OP_PUT = 4'd1;
localparam [3:0] MR_OP_GET = 4'd2;
localparam [3:0] MR_OP_FADD = 4'd3;
localparam [3:0] MR_OP_CAS = 4'd4;

// WQE flag bits
localparam integer MR_FLAG_FENCE = 0;
localparam integer MR_FLAG_INLINE = 1;
localparam [7:0] MR_FLAG_RSVD_MASK = 8'hFC;

// WQE header block, bit offsets of little-endian fields
localparam integer MR_WQE_OPCODE_LSB = 0;  // byte 0, bits [3:0]
localparam integer MR_WQE_OPRSVD_LSB = 4;  // byte 0, bits [7:4], must be 0
localparam integer MR_WQE_FLAGS_LSB = 8;  // byte 1
localparam integer MR_WQE_BLOCKS_LSB = 16;  // byte 2, block count 1 to 4
localparam integer MR_WQE_DEST_LSB = 24;  // byte 3
localparam integer MR_WQE_LENGTH_LSB = 32;  // bytes 4-5, 16 bits
localparam integer MR_WQE_RKEY_LSB = 48;  // bytes 6-7
localparam integer MR_WQE_RADDR_LSB = 64;  // bytes 8-15
localparam integer MR_WQE_LADDR_LSB = 128;  // bytes 16-23, PUT and GET
localparam integer MR_WQE_OPA_LSB = 128;  // bytes 16-23, FADD addend, CAS compare
localparam integer MR_WQE_LKEY_LSB = 192;  // bytes 24-25, PUT and GET
localparam integer MR_WQE_RSVD_LSB = 208;  // bytes 26-31, PUT and GET, must be 0
localparam integer MR_WQE_OPB_LSB = 192;  // bytes 24-31, CAS swap

// CQE, bit offsets of little-endian fields
localparam integer MR_CQE_RESULT_LSB = 0;  // bytes 0-7
localparam integer MR_CQE_SLOT_LSB = 64;  // bytes 8-9
localparam integer MR_CQE_OPCODE_LSB = 80;  // byte 10
localparam integer MR_CQE_STATUS_LSB = 88;  // byte 11
localparam integer MR_CQE_PHASE_BIT = 96;  // byte 12, bit 0

// Completion status codes
localparam [7:0] MR_ST_OK = 8'h00;
localparam [7:0] MR_ST_BAD_OPCODE = 8'h01;
localparam [7:0] MR_ST_BAD_FLAGS = 8'h02;
localparam [7:0] MR_ST_BAD_BLOCKS = 8'h03;
localparam [7:0] MR_ST_BAD_LENGTH = 8'h04;
localparam [7:0] MR_ST_BAD_ALIGN = 8'h05;
localparam [7:0] MR_ST_BAD_DEST = 8'h06;
localparam [7:0] MR_ST_DEST_NOT_UP = 8'h07;
localparam [7:0] MR_ST_OVER_MTU = 8'h08;
localparam [7:0] MR_ST_BAD_LKEY = 8'h09;
localparam [7:0] MR_ST_PEER_DOWN = 8'h10;
localparam [7:0] MR_ST_RETRY_EXCEEDED = 8'h11;
localparam [7:0] MR_ST_REMOTE_ACCESS = 8'h12;

// Frame types
localparam [3:0] MR_FT_REQ = 4'd1;
localparam [3:0] MR_FT_RESP = 4'd2;
localparam [3:0] MR_FT_ACK = 4'd3;
localparam [3:0] MR_TRANSPORT_VERSION = 4'd1;

// Frame header, byte offsets from the first byte on the wire
localparam integer MR_FH_ETH_DST = 0;
localparam integer MR_FH_ETH_SRC = 6;
localparam integer MR_FH_ETH_TYPE = 12;
localparam integer MR_FH_IP = 14;
localparam integer MR_FH_IP_TOTLEN = 16;
localparam integer MR_FH_IP_CSUM = 24;
localparam integer MR_FH_IP_SRC = 26;
localparam integer MR_FH_IP_DST = 30;
localparam integer MR_FH_UDP = 34;
localparam integer MR_FH_UDP_LEN = 38;
localparam integer MR_FH_VER_TYPE = 42;
localparam integer MR_FH_FLAGS = 43;
localparam integer MR_FH_SRC_NODE = 44;
localparam integer MR_FH_DST_NODE = 45;
localparam integer MR_FH_EPOCH = 46;
localparam integer MR_FH_NAK = 47;
localparam integer MR_FH_PSN = 48;
localparam integer MR_FH_ACK_PSN = 51;
localparam integer MR_FH_SACK = 54;
localparam integer MR_FH_RECORDS = 62;
localparam integer MR_FH_NAK_INDEX = 63;
localparam integer MR_FH_FLAG_THROTTLE = 0;
localparam [15:0] MR_ETHERTYPE_IPV4 = 16'h0800;
localparam [7:0] MR_IP_PROTO_UDP = 8'd17;
localparam [7:0] MR_IP_TTL = 8'd64;

// Record header, byte offsets within the 16-byte header
localparam integer MR_RH_OPLEN = 0;  // {opcode[3:0], length-1 [11:0]}, big-endian
localparam integer MR_RH_RKEY = 2;
localparam integer MR_RH_SLOT = 4;
localparam integer MR_RH_ASEQ = 6;
localparam integer MR_RH_RADDR = 8;

// Peer states
localparam [1:0] MR_PEER_DISABLED = 2'd0;
localparam [1:0] MR_PEER_UP = 2'd1;
localparam [1:0] MR_PEER_DOWN = 2'd2;

// NAK codes
localparam [7:0] MR_NAK_NONE = 8'd0;
localparam [7:0] MR_NAK_REMOTE_ACCESS = 8'd1;

// Counter indexes
localparam integer MR_CNT_RX_BAD_FCS = 0;
localparam integer MR_CNT_RX_BAD_ETH = 1;
localparam integer MR_CNT_RX_BAD_IP = 2;
localparam integer MR_CNT_RX_BAD_IP_CSUM = 3;
localparam integer MR_CNT_RX_BAD_UDP = 4;
localparam integer MR_CNT_RX_BAD_TRANSPORT = 5;
localparam integer MR_CNT_RX_BAD_SOURCE = 6;
localparam integer MR_CNT_RX_BAD_EPOCH = 7;
localparam integer MR_CNT_RX_BAD_RECORDS = 8;
localparam integer MR_CNT_RX_BAD_LENGTH = 9;
localparam integer MR_CNT_RX_DUP_REQ = 10;
localparam integer MR_CNT_RX_EXECUTING = 11;
localparam integer MR_CNT_RX_OUT_OF_WINDOW = 12;
localparam integer MR_CNT_RX_BAD_ACK = 13;
localparam integer MR_CNT_RX_DUP_RESP = 14;
localparam integer MR_CNT_RX_STRAY_RESP = 15;
localparam integer MR_CNT_RX_DUP_NO_SPACE = 16;
localparam integer MR_CNT_RX_KEY_FAIL = 17;
localparam integer MR_CNT_RX_NAK = 18;
localparam integer MR_CNT_RX_WRONG_LANE = 19;
localparam integer MR_CNT_RX_PEER_DOWN = 20;
localparam integer MR_CNT_RX_FRAMES = 21;
localparam integer MR_CNT_TX_REQ = 22;
localparam integer MR_CNT_TX_RESP = 23;
localparam integer MR_CNT_TX_ACK = 24;
localparam integer MR_CNT_WQE_ERRORS = 25;
localparam integer MR_CNT_RETRANSMITS = 26;
localparam integer MR_CNT_TIMEOUTS = 27;
localparam integer MR_CNT_CQ_FULL_STALLS = 28;
localparam integer MR_CNT_MEM_ERRORS = 29;
localparam integer MR_CNT_RX_ACK_UNSENT = 30;
localparam integer MR_CNT_RX_ACK_RETIRED = 31;
localparam integer MR_CNT_WQE_BAD_OPCODE = 32;
localparam integer MR_CNT_WQE_BAD_FLAGS = 33;
localparam integer MR_CNT_WQE_BAD_BLOCKS = 34;
localparam integer MR_CNT_WQE_BAD_LENGTH = 35;
localparam integer MR_CNT_WQE_BAD_ALIGN = 36;
localparam integer MR_CNT_WQE_BAD_DEST = 37;
localparam integer MR_CNT_WQE_DEST_NOT_UP = 38;
localparam integer MR_CNT_WQE_OVER_MTU = 39;
localparam integer MR_CNT_WQE_BAD_LKEY = 40;
localparam integer MR_CNT_RETX_TIMEOUT = 41;
localparam integer MR_CNT_RETX_SACK = 42;
localparam integer MR_CNT_RETRY_LIMIT = 43;
localparam integer MR_CNT_TX_NAK = 44;
localparam integer MR_CNT_TX_THROTTLE = 45;
localparam integer MR_CNT_RX_THROTTLE = 46;
localparam integer MR_CNT_RX_REQ = 47;
localparam integer MR_CNT_RX_RESP = 48;
localparam integer MR_CNT_RX_ACK = 49;
localparam integer MR_CNT_TX_REQ_BYTES = 50;  // low word, high word at +1
localparam integer MR_CNT_TX_RESP_BYTES = 52;  // low word, high word at +1
localparam integer MR_CNT_TX_ACK_BYTES = 54;  // low word, high word at +1
localparam integer MR_CNT_RX_REQ_BYTES = 56;  // low word, high word at +1
localparam integer MR_CNT_RX_RESP_BYTES = 58;  // low word, high word at +1
localparam integer MR_CNT_RX_ACK_BYTES = 60;  // low word, high word at +1

// Register map, byte offsets on the AXI4-Lite port
localparam [15:0] MR_REG_ID = 16'h0000;
localparam [15:0] MR_REG_CAPS = 16'h0004;
localparam [15:0] MR_REG_CTRL = 16'h0008;
localparam [15:0] MR_REG_STATUS = 16'h000C;
localparam [15:0] MR_REG_NODE_ID = 16'h0010;
localparam [15:0] MR_REG_MAC_LO = 16'h0014;
localparam [15:0] MR_REG_MAC_HI = 16'h0018;
localparam [15:0] MR_REG_IP_ADDR = 16'h001C;
localparam [15:0] MR_REG_UDP_PORT = 16'h0020;
localparam [15:0] MR_REG_MTU = 16'h0024;
localparam [15:0] MR_REG_HOLD = 16'h0028;
localparam [15:0] MR_REG_DRR_QUANTUM = 16'h002C;
localparam [15:0] MR_REG_RTO = 16'h0030;
localparam [15:0] MR_REG_RETRY_LIMIT = 16'h0034;
localparam [15:0] MR_REG_CREDIT_MAX = 16'h0038;
localparam [15:0] MR_REG_CREDIT_PERIOD = 16'h003C;
localparam [15:0] MR_REG_RX_THROTTLE = 16'h0040;
localparam [15:0] MR_REG_IRQ_COUNT = 16'h0044;
localparam [15:0] MR_REG_IRQ_TIME = 16'h0048;
localparam [15:0] MR_REG_IRQ_STATUS = 16'h004C;
localparam [15:0] MR_REG_IRQ_ENABLE = 16'h0050;
localparam [15:0] MR_REG_PROBE = 16'h0054;
localparam [15:0] MR_REG_SQ_BASE_LO = 16'h0060;
localparam [15:0] MR_REG_SQ_BASE_HI = 16'h0064;
localparam [15:0] MR_REG_SQ_SIZE = 16'h0068;
localparam [15:0] MR_REG_SQ_TAIL = 16'h006C;
localparam [15:0] MR_REG_SQ_HEAD = 16'h0070;
localparam [15:0] MR_REG_CQ_BASE_LO = 16'h0080;
localparam [15:0] MR_REG_CQ_BASE_HI = 16'h0084;
localparam [15:0] MR_REG_CQ_SIZE = 16'h0088;
localparam [15:0] MR_REG_CQ_HEAD = 16'h008C;
localparam [15:0] MR_REG_CQ_TAIL = 16'h0090;
localparam [15:0] MR_REG_COUNTERS = 16'h0100;  // 64 counters, 4 bytes each
localparam [15:0] MR_REG_PEERS = 16'h1000;  // 16 bytes a peer
localparam [15:0] MR_REG_KEYS = 16'h2000;  // 32 bytes a window
localparam [31:0] MR_ID_VALUE = 32'h4D52_0001;

// Peer entry words
localparam [3:0] MR_PEER_STATE_WORD = 4'h0;  // [1:0] state, [15:8] epoch
localparam [3:0] MR_PEER_MAC_LO_WORD = 4'h4;
localparam [3:0] MR_PEER_MAC_HI_WORD = 4'h8;
localparam [3:0] MR_PEER_IP_WORD = 4'hC;

// Key window words and access bits
localparam [4:0] MR_KEY_BASE_LO_WORD = 5'h00;
localparam [4:0] MR_KEY_BASE_HI_WORD = 5'h04;
localparam [4:0] MR_KEY_LENGTH_WORD = 5'h08;
localparam [4:0] MR_KEY_ACCESS_WORD = 5'h0C;  // [11:0] tag, [20:16] rights, [31] valid
localparam integer MR_ACC_LOCAL_READ = 0;
localparam integer MR_ACC_LOCAL_WRITE = 1;
localparam integer MR_ACC_REMOTE_READ = 2;
localparam integer MR_ACC_REMOTE_WRITE = 3;
localparam integer MR_ACC_REMOTE_ATOMIC = 4;

/* verilator lint_on UNUSEDPARAM */
