/* Fairlead-TOE register map and host memory records. */
#ifndef FLT_REGS_H
#define FLT_REGS_H

#include <stddef.h>
#include <stdint.h>

/* REGISTERS */
#define FLT_ID                0x000u
#define FLT_ID_VALUE          0x464C5401u
#define FLT_BUILD             0x004u
#define FLT_CTRL              0x008u
#define FLT_CTRL_ENABLE       (1u << 0)
#define FLT_STATUS            0x00Cu
#define FLT_STATUS_INIT_DONE  (1u << 0)
#define FLT_STATUS_CFG_ERROR  (1u << 1)
#define FLT_STATUS_CMD_IDLE   (1u << 2)
#define FLT_POOL_COUNT(p)     (0x010u + 4u * (p))
#define FLT_ADMIT             0x01Cu
#define FLT_TICK_CYCLES       0x020u
#define FLT_FRAG_TIMEOUT      0x024u
#define FLT_IRQ_MOD_COUNT     0x028u
#define FLT_IRQ_MOD_TIME      0x02Cu
#define FLT_IRQ_STATUS        0x030u
#define FLT_IRQ_MASK          0x034u
#define FLT_ERR_CAUSE         0x038u
#define FLT_TS_DIV            0x03Cu
#define FLT_TX_QUANTUM        0x054u
#define FLT_TX_QUANTUM_MAX    65536u
#define FLT_PERSIST_TICKS     0x058u
#define FLT_DACK_TICKS        0x05Cu
#define FLT_RTO_INITIAL       0x074u
#define FLT_RTO_MIN           0x078u
#define FLT_RTO_MAX           0x07Cu
#define FLT_RTO_LIMIT         (1u << 28)

#define FLT_IRQ_CMD_DONE      (1u << 0)
#define FLT_IRQ_RX_COMPLETION (1u << 1)
#define FLT_IRQ_EXCEPTION     (1u << 2)
#define FLT_IRQ_PASS_RX       (1u << 3)
#define FLT_IRQ_PASS_TX       (1u << 4)
#define FLT_IRQ_ERROR         (1u << 5)

#define FLT_ERR_STATE_ECC      (1u << 0)
#define FLT_ERR_BUFFER_ECC     (1u << 1)
#define FLT_ERR_FREE_LIST      (1u << 2)
#define FLT_ERR_EXC_AXI        (1u << 3)
#define FLT_ERR_PASS_RX_AXI    (1u << 4)
#define FLT_ERR_PASS_TX_AXI    (1u << 5)
#define FLT_ERR_COMPLETION_AXI (1u << 6)
#define FLT_ERR_CMD_AXI        (1u << 7)

/* Ring register blocks: BASE_LO, BASE_HI, SIZE, then the two indices */
#define FLT_RING_BASE_LO      0x00u
#define FLT_RING_BASE_HI      0x04u
#define FLT_RING_SIZE         0x08u
#define FLT_RING_PROD         0x0Cu
#define FLT_RING_CONS         0x10u

#define FLT_RING_CMD          0x040u
#define FLT_RING_CC           0x060u
#define FLT_RING_RC           0x080u
#define FLT_RING_EX           0x0A0u
#define FLT_RING_PR           0x0C0u
#define FLT_RING_PT           0x0E0u

/* Global counters */
#define FLT_CTR_RX_FRAMES         0x100u
#define FLT_CTR_RX_DROP_FIFO      0x104u
#define FLT_CTR_RX_DROP_OVERSIZE  0x108u
#define FLT_CTR_RX_DROP_NOBUF     0x10Cu
#define FLT_CTR_RX_DROP_OVERRUN   0x110u
#define FLT_CTR_RX_BAD_FCS        0x114u
#define FLT_CTR_RX_BAD_IP_CSUM    0x118u
#define FLT_CTR_RX_BAD_L4_CSUM    0x11Cu
#define FLT_CTR_RX_BAD_LENGTH     0x120u
#define FLT_CTR_RX_MAC_ERROR      0x124u
#define FLT_CTR_LOOKUP_MISS       0x128u
#define FLT_CTR_PASS_DROP         0x12Cu
#define FLT_CTR_EXC_DROP          0x130u
#define FLT_CTR_STALE_GEN         0x134u
#define FLT_CTR_QUAR_DROP         0x138u
#define FLT_CTR_ECC_CORRECTED     0x13Cu
#define FLT_CTR_ECC_UNCORRECTABLE 0x140u
#define FLT_CTR_DOUBLE_FREE       0x144u
#define FLT_CTR_FRAG_DROP         0x148u
#define FLT_CTR_FRAG_TIMEOUT      0x14Cu
#define FLT_CTR_OOO_DROP          0x150u
#define FLT_CTR_STEALS            0x154u
#define FLT_CTR_AUDIT_RETURNED    0x158u
#define FLT_CTR_TX_FRAMES         0x15Cu
#define FLT_CTR_TX_ACKS           0x160u
#define FLT_CTR_TX_RETRANSMITS    0x164u
#define FLT_CTR_INSTALL_FAIL      0x168u
#define FLT_CTR_CHALLENGE_SENT    0x16Cu
#define FLT_CTR_CHALLENGE_DROP    0x170u

#define FLT_CONN_CTR_SEL          0x180u
#define FLT_CONN_CTR_DATA         0x184u
#define FLT_CONN_CTR_SELECT(conn, index) (((uint32_t)(conn) & 0xFFFu) | (((uint32_t)(index) & 0xFu) << 16))

enum flt_conn_counter {
  FLT_CONN_SEGMENTS_RX   = 0,
  FLT_CONN_BYTES_RX      = 1,
  FLT_CONN_DROPPED       = 2,
  FLT_CONN_SEGMENTS_TX   = 3,
  FLT_CONN_RETRANSMITS   = 4,
  FLT_CONN_DUP_ACKS      = 5,
  FLT_CONN_PLACE_ERRORS  = 6,
  FLT_CONN_OOO_HELD      = 7
};

#define FLT_QUAR_COUNT            0x188u
#define FLT_SCRUB_PASSES          0x190u
#define FLT_SCRUB_CORRECTED       0x194u
#define FLT_SCRUB_UNCORRECTABLE   0x198u
#define FLT_AUDIT_SWEEPS          0x19Cu
#define FLT_AUDIT_CHECKED         0x1A0u
#define FLT_AUDIT_RETURNED_SWEEP  0x1A4u
#define FLT_CHALLENGE_LIMIT       0x1A8u
#define FLT_QUARANTINE(word)      (0x1000u + 4u * (word))
#define FLT_SEND_TAIL(conn)       (0x4000u + 4u * (conn))
#define FLT_RX_CREDIT(conn)       (0x8000u + 4u * (conn))

/* HOST MEMORY RECORDS */
enum flt_opcode {
  FLT_OP_INSTALL  = 1,
  FLT_OP_MODIFY   = 2,
  FLT_OP_RETRIEVE = 3,
  FLT_OP_ABORT    = 4
};

enum flt_cmd_status {
  FLT_CMD_OK          = 0,
  FLT_CMD_BAD_CONN    = 1,
  FLT_CMD_TABLE_FULL  = 2,
  FLT_CMD_DUPLICATE   = 3,
  FLT_CMD_AXI_ERROR   = 4,
  FLT_CMD_BAD_OPCODE  = 5,
  FLT_CMD_BAD_BLOCK   = 6
};

#define FLT_RING_ENTRY(base, log2_entries, count, entry_bytes) \
  ((base) + ((uint64_t)((count) & ((1u << (log2_entries)) - 1u)) * (entry_bytes)))
#define FLT_PHASE          (1u << 7)

#define FLT_MODIFY_RESUME  (1u << 0)
#define FLT_MODIFY_DIGEST  (1u << 1)
#define FLT_MODIFY_WINDOW  (1u << 2)
#define FLT_MODIFY_TX_RESUME (1u << 3)

struct flt_cmd {
  uint8_t  opcode;
  uint8_t  reserved0;
  uint16_t conn;
  uint32_t tag;
  uint64_t block_addr;
  uint32_t modify_mask;
  uint8_t  reserved1[12];
};

#define FLT_BLOCK_IPV6          (1u << 0)
#define FLT_BLOCK_TIMESTAMPS    (1u << 1)
#define FLT_BLOCK_SACK          (1u << 2)
#define FLT_BLOCK_VLAN_SHIFT    3u
#define FLT_BLOCK_VLAN_MASK     (3u << FLT_BLOCK_VLAN_SHIFT)

#define FLT_DIGEST_RANGE0       (1u << 0)
#define FLT_DIGEST_RANGE1       (1u << 1)

#define FLT_STATE_FIN           (1u << 0)
#define FLT_STATE_RST           (1u << 1)
#define FLT_STATE_PAUSED        (1u << 2)
#define FLT_STATE_QUARANTINED   (1u << 3)

/* Little-endian except the IP and MAC addresses, which are in network order */
struct flt_conn_block {
  uint8_t  remote_addr[16];
  uint8_t  local_addr[16];
  uint16_t remote_port;
  uint16_t local_port;
  uint8_t  mac_port;
  uint8_t  flags;            /* FLT_BLOCK_* */
  uint16_t outer_tci;
  uint8_t  peer_mac[6];
  uint8_t  local_mac[6];
  uint16_t outer_tpid;
  uint16_t inner_tpid;
  uint16_t inner_tci;
  uint8_t  ttl;
  uint8_t  tos;
  uint32_t flow_label;
  uint32_t irs;
  uint32_t iss;
  uint32_t rcv_nxt;
  uint32_t snd_una;
  uint32_t snd_nxt;
  uint32_t peer_window;
  uint8_t  snd_wscale;
  uint8_t  rcv_wscale;
  uint16_t mss;
  uint32_t ts_recent;
  uint32_t ts_offset;
  uint32_t cwnd;
  uint32_t ssthresh;
  uint8_t  reserved0[4];
  uint64_t rx_ring_base;
  uint8_t  rx_ring_log2;
  uint8_t  reserved1[7];
  uint64_t tx_ring_base;
  uint8_t  tx_ring_log2;
  uint8_t  reserved2[3];
  uint32_t send_tail;
  uint32_t rx_credit;
  uint8_t  reserved3[12];
  uint32_t digest0_start;
  uint32_t digest0_end;
  uint32_t digest1_start;
  uint32_t digest1_end;
  uint8_t  digest_flags;     /* FLT_DIGEST_* */
  uint8_t  reserved4[15];
  uint32_t state_flags;      /* FLT_STATE_*, written by RETRIEVE */
  uint32_t confirmed_seq;    /* written by RETRIEVE */
  uint8_t  reserved5[56];
};

struct flt_cmd_completion {
  uint8_t  opcode;
  uint8_t  status;
  uint16_t conn;
  uint32_t tag;
  uint8_t  generation;
  uint8_t  reserved[6];
  uint8_t  phase;            /* [7] */
};

#define FLT_RC_ERROR        (1u << 0)
#define FLT_RC_DIGEST0      (1u << 1)
#define FLT_RC_DIGEST1      (1u << 2)
#define FLT_RC_DIGEST_LATE  (1u << 3)
#define FLT_RC_TX_ERROR     (1u << 4)  /* read response in the low byte of digest0 */

struct flt_rx_completion {
  uint16_t conn;
  uint8_t  generation;
  uint8_t  flags;
  uint32_t confirmed_seq;
  uint32_t snd_una;
  uint32_t digest0;
  uint32_t digest0_end;
  uint32_t digest1;
  uint32_t digest1_end;
  uint8_t  reserved[3];
  uint8_t  phase;            /* [7] */
};

enum flt_exception_reason {
  FLT_EXC_RST          = 1,
  FLT_EXC_FIN          = 2,
  FLT_EXC_SYN          = 3,
  FLT_EXC_URG          = 4,
  FLT_EXC_UNCLASSIFIED = 5,
  FLT_EXC_QUARANTINE   = 6
};

struct flt_exception_entry {
  uint64_t buffer_addr;
  uint32_t buffer_length;
  uint8_t  reserved0[4];
  uint8_t  reason;
  uint8_t  mac_port;
  uint16_t conn;
  uint8_t  generation;
  uint8_t  check_status;
  uint16_t frame_length;
  uint8_t  reserved1[40];
  uint8_t  state[64];        /* top bit of the last byte is the phase */
};

#define FLT_CHECK_IP_CSUM  (1u << 0)
#define FLT_CHECK_L4_CSUM  (1u << 1)
#define FLT_CHECK_LENGTH   (1u << 2)

struct flt_pass_rx_entry {
  uint64_t buffer_addr;
  uint32_t buffer_length;
  uint8_t  reserved0[4];
  uint16_t frame_length;
  uint8_t  mac_port;
  uint8_t  frame_class;
  uint8_t  check_status;
  uint8_t  reserved1[10];
  uint8_t  phase;            /* [7] */
};

#define FLT_PASS_TX_CSUM   (1u << 0)

struct flt_pass_tx_entry {
  uint64_t frame_addr;
  uint16_t frame_length;     /* 14 to 9,212, without FCS */
  uint8_t  mac_port;
  uint8_t  flags;            /* FLT_PASS_TX_CSUM */
  uint8_t  reserved[4];
};

_Static_assert(sizeof(struct flt_cmd) == 32, "command entry is 32 bytes");
_Static_assert(sizeof(struct flt_conn_block) == 256, "connection block is 256 bytes");
_Static_assert(sizeof(struct flt_cmd_completion) == 16, "command completion is 16 bytes");
_Static_assert(sizeof(struct flt_rx_completion) == 32, "receive completion is 32 bytes");
_Static_assert(sizeof(struct flt_exception_entry) == 128, "exception entry is 128 bytes");
_Static_assert(sizeof(struct flt_pass_rx_entry) == 32, "pass-through receive entry is 32 bytes");
_Static_assert(sizeof(struct flt_pass_tx_entry) == 16, "pass-through transmit entry is 16 bytes");

_Static_assert(offsetof(struct flt_conn_block, remote_port) == 32, "port offset");
_Static_assert(offsetof(struct flt_conn_block, outer_tci) == 38, "outer TCI offset");
_Static_assert(offsetof(struct flt_conn_block, flow_label) == 60, "flow label offset");
_Static_assert(offsetof(struct flt_conn_block, irs) == 64, "IRS offset");
_Static_assert(offsetof(struct flt_conn_block, rcv_nxt) == 72, "rcv_nxt offset");
_Static_assert(offsetof(struct flt_conn_block, snd_wscale) == 88, "window scale offset");
_Static_assert(offsetof(struct flt_conn_block, mss) == 90, "MSS offset");
_Static_assert(offsetof(struct flt_conn_block, cwnd) == 100, "cwnd offset");
_Static_assert(offsetof(struct flt_conn_block, rx_ring_base) == 112, "receive ring base offset");
_Static_assert(offsetof(struct flt_conn_block, rx_ring_log2) == 120, "receive ring size offset");
_Static_assert(offsetof(struct flt_conn_block, tx_ring_base) == 128, "send ring base offset");
_Static_assert(offsetof(struct flt_conn_block, tx_ring_log2) == 136, "send ring size offset");
_Static_assert(offsetof(struct flt_conn_block, send_tail) == 140, "send tail offset");
_Static_assert(offsetof(struct flt_conn_block, rx_credit) == 144, "receive credit offset");
_Static_assert(offsetof(struct flt_conn_block, digest0_start) == 160, "digest ranges offset");
_Static_assert(offsetof(struct flt_conn_block, digest_flags) == 176, "digest flags offset");
_Static_assert(offsetof(struct flt_conn_block, state_flags) == 192, "state flags offset");
_Static_assert(offsetof(struct flt_conn_block, confirmed_seq) == 196, "confirmed sequence offset");
_Static_assert(offsetof(struct flt_cmd, block_addr) == 8, "block address offset");
_Static_assert(offsetof(struct flt_cmd, modify_mask) == 16, "modify mask offset");
_Static_assert(offsetof(struct flt_cmd_completion, generation) == 8, "generation offset");
_Static_assert(offsetof(struct flt_exception_entry, reason) == 16, "exception reason offset");
_Static_assert(offsetof(struct flt_exception_entry, state) == 64, "state snapshot offset");
_Static_assert(offsetof(struct flt_pass_rx_entry, frame_length) == 16, "pass-through frame length offset");
_Static_assert(offsetof(struct flt_rx_completion, digest1_end) == 24, "digest 1 end offset");

#endif
