/* Meadowlark-RMA software interface */
#ifndef MR_REGS_H
#define MR_REGS_H

#include <stdint.h>

/* Register offsets on the AXI4-Lite port */
#define MR_REG_ID 0x0000u
#define MR_REG_CAPS 0x0004u
#define MR_REG_CTRL 0x0008u
#define MR_REG_STATUS 0x000Cu
#define MR_REG_NODE_ID 0x0010u
#define MR_REG_MAC_LO 0x0014u
#define MR_REG_MAC_HI 0x0018u
#define MR_REG_IP_ADDR 0x001Cu
#define MR_REG_UDP_PORT 0x0020u
#define MR_REG_MTU 0x0024u
#define MR_REG_HOLD 0x0028u
#define MR_REG_DRR_QUANTUM 0x002Cu
#define MR_REG_RTO 0x0030u
#define MR_REG_RETRY_LIMIT 0x0034u
#define MR_REG_CREDIT_MAX 0x0038u
#define MR_REG_CREDIT_PERIOD 0x003Cu
#define MR_REG_RX_THROTTLE 0x0040u
#define MR_REG_IRQ_COUNT 0x0044u
#define MR_REG_IRQ_TIME 0x0048u
#define MR_REG_IRQ_STATUS 0x004Cu
#define MR_REG_IRQ_ENABLE 0x0050u
#define MR_REG_PROBE 0x0054u
#define MR_REG_SQ_BASE_LO 0x0060u
#define MR_REG_SQ_BASE_HI 0x0064u
#define MR_REG_SQ_SIZE 0x0068u
#define MR_REG_SQ_TAIL 0x006Cu
#define MR_REG_SQ_HEAD 0x0070u
#define MR_REG_CQ_BASE_LO 0x0080u
#define MR_REG_CQ_BASE_HI 0x0084u
#define MR_REG_CQ_SIZE 0x0088u
#define MR_REG_CQ_HEAD 0x008Cu
#define MR_REG_CQ_TAIL 0x0090u
#define MR_REG_COUNTER(i) (0x0100u + 4u * (uint32_t)(i))
#define MR_REG_PEER(p) (0x1000u + 16u * (uint32_t)(p))
#define MR_REG_KEY(k) (0x2000u + 32u * (uint32_t)(k))

/* Identification */
#define MR_ID_VALUE 0x4D520001u
#define MR_CAPS_PORTS(caps) ((uint32_t)(caps)&0xFFu)
#define MR_CAPS_SLOTS_LOG2(caps) (((uint32_t)(caps) >> 8) & 0xFFu)
#define MR_CAPS_PEERS(caps) (((uint32_t)(caps) >> 16) & 0xFFFFu)

/* Control, status and interrupt bits */
#define MR_CTRL_ENABLE (1u << 0)
#define MR_STATUS_IDLE (1u << 0)
#define MR_IRQ_COMPLETION (1u << 0)

/* Reset values */
#define MR_UDP_PORT_DEFAULT 4791u
#define MR_MTU_DEFAULT 4096u
#define MR_MTU_MIN 16u
#define MR_HOLD_DEFAULT 64u
#define MR_DRR_QUANTUM_DEFAULT 4096u
#define MR_RTO_DEFAULT 65536u
#define MR_PROBE_DEFAULT 0u
#define MR_RETRY_LIMIT_DEFAULT 7u
#define MR_CREDIT_MAX_DEFAULT 256u
#define MR_CREDIT_PERIOD_DEFAULT 1024u
#define MR_RX_THROTTLE_DEFAULT 12288u
#define MR_IRQ_COUNT_DEFAULT 1u

/* Ring sizes are log2 of the entry count, 4 up to the CAPS slot count */
#define MR_RING_SIZE_LOG2_MIN 4u
#define MR_RING_ALIGN 4096u

/* Counters */
/* Byte counters take two indexes, low word first: read the low word, then the high word */
#define MR_NUM_COUNTERS 64u
enum mr_counter {
  MR_CNT_RX_BAD_FCS = 0,
  MR_CNT_RX_BAD_ETH = 1,
  MR_CNT_RX_BAD_IP = 2,
  MR_CNT_RX_BAD_IP_CSUM = 3,
  MR_CNT_RX_BAD_UDP = 4,
  MR_CNT_RX_BAD_TRANSPORT = 5,
  MR_CNT_RX_BAD_SOURCE = 6,
  MR_CNT_RX_BAD_EPOCH = 7,
  MR_CNT_RX_BAD_RECORDS = 8,
  MR_CNT_RX_BAD_LENGTH = 9,
  MR_CNT_RX_DUP_REQ = 10,
  MR_CNT_RX_EXECUTING = 11,
  MR_CNT_RX_OUT_OF_WINDOW = 12,
  MR_CNT_RX_BAD_ACK = 13,
  MR_CNT_RX_DUP_RESP = 14,
  MR_CNT_RX_STRAY_RESP = 15,
  MR_CNT_RX_DUP_NO_SPACE = 16,
  MR_CNT_RX_KEY_FAIL = 17,
  MR_CNT_RX_NAK = 18,
  MR_CNT_RX_WRONG_LANE = 19,
  MR_CNT_RX_PEER_DOWN = 20,
  MR_CNT_RX_FRAMES = 21,
  MR_CNT_TX_REQ = 22,
  MR_CNT_TX_RESP = 23,
  MR_CNT_TX_ACK = 24,
  MR_CNT_WQE_ERRORS = 25,
  MR_CNT_RETRANSMITS = 26,
  MR_CNT_TIMEOUTS = 27,
  MR_CNT_CQ_FULL_STALLS = 28,
  MR_CNT_MEM_ERRORS = 29,
  MR_CNT_RX_ACK_UNSENT = 30,
  MR_CNT_RX_ACK_RETIRED = 31,
  MR_CNT_WQE_BAD_OPCODE = 32,
  MR_CNT_WQE_BAD_FLAGS = 33,
  MR_CNT_WQE_BAD_BLOCKS = 34,
  MR_CNT_WQE_BAD_LENGTH = 35,
  MR_CNT_WQE_BAD_ALIGN = 36,
  MR_CNT_WQE_BAD_DEST = 37,
  MR_CNT_WQE_DEST_NOT_UP = 38,
  MR_CNT_WQE_OVER_MTU = 39,
  MR_CNT_WQE_BAD_LKEY = 40,
  MR_CNT_RETX_TIMEOUT = 41,
  MR_CNT_RETX_SACK = 42,
  MR_CNT_RETRY_LIMIT = 43,
  MR_CNT_TX_NAK = 44,
  MR_CNT_TX_THROTTLE = 45,
  MR_CNT_RX_THROTTLE = 46,
  MR_CNT_RX_REQ = 47,
  MR_CNT_RX_RESP = 48,
  MR_CNT_RX_ACK = 49,
  MR_CNT_TX_REQ_BYTES = 50,
  MR_CNT_TX_RESP_BYTES = 52,
  MR_CNT_TX_ACK_BYTES = 54,
  MR_CNT_RX_REQ_BYTES = 56,
  MR_CNT_RX_RESP_BYTES = 58,
  MR_CNT_RX_ACK_BYTES = 60
};

/* Peer table entry words */
#define MR_PEER_STATE 0x0u
#define MR_PEER_MAC_LO 0x4u
#define MR_PEER_MAC_HI 0x8u
#define MR_PEER_IP 0xCu
#define MR_PEER_MAX 128u

/* Peer STATE word: [1:0] state, [15:8] session epoch */
enum mr_peer_state {
  MR_PEER_DISABLED = 0,
  MR_PEER_UP = 1,
  MR_PEER_DOWN = 2
};
#define MR_PEER_STATE_MASK 0x3u
#define MR_PEER_EPOCH_SHIFT 8u
#define MR_PEER_EPOCH_MASK 0xFFu
#define MR_PEER_STATE_WORD(state, epoch) \
  (((uint32_t)(state)&MR_PEER_STATE_MASK) | (((uint32_t)(epoch)&MR_PEER_EPOCH_MASK) << MR_PEER_EPOCH_SHIFT))

/* Key table entry words */
#define MR_NUM_KEYS 16u
#define MR_KEY_BASE_LO 0x00u
#define MR_KEY_BASE_HI 0x04u
#define MR_KEY_LENGTH 0x08u
#define MR_KEY_ACCESS 0x0Cu

/* Key ACCESS word */
#define MR_KEY_TAG_MASK 0xFFFu
#define MR_KEY_LOCAL_READ (1u << 16)
#define MR_KEY_LOCAL_WRITE (1u << 17)
#define MR_KEY_REMOTE_READ (1u << 18)
#define MR_KEY_REMOTE_WRITE (1u << 19)
#define MR_KEY_REMOTE_ATOMIC (1u << 20)
#define MR_KEY_VALID (1u << 31)

/* A key is the window index in bits 3:0 and the tag in bits 15:4 */
#define MR_KEY(window, tag) ((uint16_t)((((uint32_t)(tag)&0xFFFu) << 4) | ((uint32_t)(window)&0xFu)))

/* Submission ring */
#define MR_BLOCK_BYTES 32u
#define MR_MAX_LENGTH 4096u
#define MR_MAX_INLINE 96u
#define MR_ATOMIC_LENGTH 8u

enum mr_opcode {
  MR_OP_NOP = 0,
  MR_OP_PUT = 1,
  MR_OP_GET = 2,
  MR_OP_FADD = 3,
  MR_OP_CAS = 4
};

#define MR_WQE_FENCE (1u << 0)
#define MR_WQE_INLINE (1u << 1)

/* WQE header block, multi-byte fields little-endian */
struct mr_wqe {
  uint8_t opcode;
  uint8_t flags;
  uint8_t blocks;
  uint8_t dest;
  uint16_t length;
  uint16_t rkey;
  uint64_t raddr;
  union {
    uint64_t laddr;
    uint64_t operand_a;
  } u;
  union {
    struct {
      uint16_t lkey;
      uint8_t reserved[6];
    } local;
    uint64_t operand_b;
  } v;
};

/* Blocks of an inline PUT: the header and its data */
#define MR_INLINE_BLOCKS(length) (1u + (((uint32_t)(length) + MR_BLOCK_BYTES - 1u) / MR_BLOCK_BYTES))

/* Completion ring entry, multi-byte fields little-endian */
struct mr_cqe {
  uint64_t result;
  uint16_t slot;
  uint8_t opcode;
  uint8_t status;
  uint8_t phase;
  uint8_t reserved[3];
};

#define MR_CQE_BYTES 16u
#define MR_CQE_PHASE (1u << 0)

/* Completion status codes */
enum mr_status {
  MR_ST_OK = 0x00,
  MR_ST_BAD_OPCODE = 0x01,
  MR_ST_BAD_FLAGS = 0x02,
  MR_ST_BAD_BLOCKS = 0x03,
  MR_ST_BAD_LENGTH = 0x04,
  MR_ST_BAD_ALIGN = 0x05,
  MR_ST_BAD_DEST = 0x06,
  MR_ST_DEST_NOT_UP = 0x07,
  MR_ST_OVER_MTU = 0x08,
  MR_ST_BAD_LKEY = 0x09,
  MR_ST_PEER_DOWN = 0x10,
  MR_ST_RETRY_EXCEEDED = 0x11,
  MR_ST_REMOTE_ACCESS = 0x12
};

/* Layout checks, so the structs match the ring formats */
typedef char mr_wqe_size_check[(sizeof(struct mr_wqe) == MR_BLOCK_BYTES) ? 1 : -1];
typedef char mr_cqe_size_check[(sizeof(struct mr_cqe) == MR_CQE_BYTES) ? 1 : -1];

#endif /* MR_REGS_H */
