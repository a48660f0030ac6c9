/* Qinghai-RNIC register map, byte offsets on the AXI4-Lite slave */
#ifndef QH_REGS_H
#define QH_REGS_H

#define QH_VERSION_VALUE        0x51480100u

#define QH_REG_VERSION          0x0000u
#define QH_REG_CTRL             0x0004u
#define QH_REG_NODE_ID          0x0008u
#define QH_REG_LINK_MODE        0x000Cu
#define QH_REG_MAX_PAYLOAD      0x0010u
#define QH_REG_STATUS           0x0014u
#define QH_REG_CTX_BASE_LO      0x0020u
#define QH_REG_CTX_BASE_HI      0x0024u
#define QH_REG_RGN_BASE_LO      0x0028u
#define QH_REG_RGN_BASE_HI      0x002Cu
#define QH_REG_ACK_COUNT        0x0030u
#define QH_REG_ACK_TIMER        0x0034u
#define QH_REG_RETRY_TIMEOUT    0x0038u
#define QH_REG_RETRY_LIMIT      0x003Cu
#define QH_REG_WINDOW           0x0040u
#define QH_REG_CTX_CMD          0x0044u
#define QH_REG_CTX_CMD_STATUS   0x0048u
#define QH_REG_BACKOFF          0x004Cu
#define QH_REG_INT_STATUS       0x0050u
#define QH_REG_INT_ENABLE       0x0054u
#define QH_REG_INT_ADDR_LO      0x0058u
#define QH_REG_INT_ADDR_HI      0x005Cu
#define QH_REG_INT_DATA         0x0060u
#define QH_REG_TPT_FLUSH        0x0064u
#define QH_REG_DOORBELL         0x0080u
#define QH_REG_DB_STATUS        0x0084u

/* CTRL */
#define QH_CTRL_ENABLE          (1u << 0)
#define QH_CTRL_STAT_CLEAR      (1u << 1)

/* MAX_PAYLOAD, written values are clamped to this range */
#define QH_MAX_PAYLOAD_LOG2_MIN 8u
#define QH_MAX_PAYLOAD_LOG2_MAX 12u

/* WINDOW, 0 reads back as 1 and larger values as the maximum */
#define QH_WINDOW_MAX           256u

/* LINK_MODE */
#define QH_LINK_MODE(width_log2, path_enable) (((width_log2) & 0x3u) | (((path_enable) & 0xFu) << 4))

/* CTX_CMD: bit 31 is go on write and busy on read */
#define QH_CTX_CMD_GO           (1u << 31)
#define QH_CTX_CMD(conn)        (QH_CTX_CMD_GO | ((conn) & 0xFFFFu))

/* CTX_CMD_STATUS */
#define QH_CTX_CMD_BUSY         (1u << 0)
#define QH_CTX_CMD_FAILED       (1u << 1)

/* INT_STATUS and INT_ENABLE */
#define QH_INT_CQ_OVERFLOW      (1u << 0)
#define QH_INT_NQ_OVERFLOW      (1u << 1)
#define QH_INT_AXI_ERROR        (1u << 2)
#define QH_INT_CONN_ERROR       (1u << 3)
#define QH_INT_DB_OVERFLOW      (1u << 4)

/* Doorbells */
#define QH_DOORBELL(conn, pi)   ((((conn) & 0xFFFFu) << 16) | ((pi) & 0xFFFFu))
#define QH_INLINE(w)            (0x1000u + (w) * 0x80u)
#define QH_INLINE_DATA(w, word) (QH_INLINE(w) + (word) * 4u)
#define QH_INLINE_LEN(w)        (QH_INLINE(w) + 0x40u)
#define QH_INLINE_DB(w)         (QH_INLINE(w) + 0x44u)
#define QH_INLINE_WINDOWS       8u
#define QH_INLINE_MAX_BYTES     64u

/* DB_STATUS */
#define QH_DB_STATUS_LEVEL(v)   ((v) & 0x1Fu)
#define QH_DB_STATUS_BUSY(v)    (((v) >> 8) & 0xFFu)
#define QH_DB_FIFO_DEPTH        16u

/* Statistics counters */
#define QH_STAT(e)              (0x0400u + (e) * 4u)
#define QH_STATS                32u
enum qh_stat_event {
  QH_STAT_DOORBELL = 0,
  QH_STAT_DB_OVERFLOW,
  QH_STAT_TX_PKT,
  QH_STAT_TX_ACK,
  QH_STAT_TX_RETRANS,
  QH_STAT_RX_PKT,
  QH_STAT_RX_ACK,
  QH_STAT_RX_NAK,
  QH_STAT_DROP_CRC,
  QH_STAT_DROP_FRAMING,
  QH_STAT_DROP_FIELD,
  QH_STAT_DROP_NODE,
  QH_STAT_DROP_CONN,
  QH_STAT_DROP_SOURCE,
  QH_STAT_DROP_WINDOW,
  QH_STAT_DROP_DUP,
  QH_STAT_DROP_BUSY,
  QH_STAT_PROT_FAULT,
  QH_STAT_TIMEOUT,
  QH_STAT_RETRY_EXCEEDED,
  QH_STAT_CQ_OVERFLOW,
  QH_STAT_NQ_OVERFLOW,
  QH_STAT_AXI_RD_ERROR,
  QH_STAT_AXI_WR_ERROR,
  QH_STAT_CTX_HIT,
  QH_STAT_CTX_MISS,
  QH_STAT_CTX_WRITEBACK,
  QH_STAT_TLB_MISS,
  QH_STAT_CONN_ERROR,
  QH_STAT_RING_FULL,
  QH_STAT_RX_SEND,
  QH_STAT_NAK_OVERFLOW
};

/* Completion queues */
#define QH_CQ(q)                (0x2000u + (q) * 0x20u)
#define QH_CQ_BASE_LO(q)        (QH_CQ(q) + 0x00u)
#define QH_CQ_BASE_HI(q)        (QH_CQ(q) + 0x04u)
#define QH_CQ_SIZE(q)           (QH_CQ(q) + 0x08u)
#define QH_CQ_PI(q)             (QH_CQ(q) + 0x0Cu)
#define QH_CQ_CI(q)             (QH_CQ(q) + 0x10u)
#define QH_CQ_CTRL(q)           (QH_CQ(q) + 0x14u)
#define QH_CQ_OVF(q)            (QH_CQ(q) + 0x18u)
#define QH_CQS                  64u
#define QH_CQ_SIZE_LOG2_MAX     15u
#define QH_CQ_CTRL_ARM          (1u << 0)
#define QH_CQ_CTRL_NQ(n)        (((n) & 0x1Fu) << 8)

/* Notification queues */
#define QH_NQ(n)                (0x3000u + (n) * 0x40u)
#define QH_NQ_BASE_LO(n)        (QH_NQ(n) + 0x00u)
#define QH_NQ_BASE_HI(n)        (QH_NQ(n) + 0x04u)
#define QH_NQ_SIZE(n)           (QH_NQ(n) + 0x08u)
#define QH_NQ_PI(n)             (QH_NQ(n) + 0x0Cu)
#define QH_NQ_CI(n)             (QH_NQ(n) + 0x10u)
#define QH_NQ_INT_ADDR_LO(n)    (QH_NQ(n) + 0x14u)
#define QH_NQ_INT_ADDR_HI(n)    (QH_NQ(n) + 0x18u)
#define QH_NQ_INT_DATA(n)       (QH_NQ(n) + 0x1Cu)
#define QH_NQ_THRESH(n)         (QH_NQ(n) + 0x20u)
#define QH_NQ_TIMER(n)          (QH_NQ(n) + 0x24u)
#define QH_NQ_OVF(n)            (QH_NQ(n) + 0x28u)
#define QH_NQS                  32u
#define QH_NQ_SIZE_LOG2_MAX     15u
#define QH_NQ_CI_ARM            (1u << 31)
#define QH_NQ_OVF_FLAG          (1u << 31)
#define QH_NQ_OVF_COUNT(v)      ((v) & 0xFFFFu)
#define QH_NQ_THRESH_RESET      1u

/* Receive rings */
#define QH_RRING(r)             (0x4000u + (r) * 0x20u)
#define QH_RRING_BASE_LO(r)     (QH_RRING(r) + 0x00u)
#define QH_RRING_BASE_HI(r)     (QH_RRING(r) + 0x04u)
#define QH_RRING_CFG(r)         (QH_RRING(r) + 0x08u)
#define QH_RRING_PI(r)          (QH_RRING(r) + 0x0Cu)
#define QH_RRING_CI(r)          (QH_RRING(r) + 0x10u)
#define QH_RRINGS               64u
#define QH_RRING_BASE_ALIGN     4096u
#define QH_RRING_CFG_SIZE(log2) ((log2) & 0xFu)
#define QH_RRING_CFG_SLOT(log2) (((log2) & 0xFu) << 8)
#define QH_RRING_CFG_CQ(q)      (((q) & 0x3Fu) << 16)
#define QH_RRING_CFG_ENABLE     (1u << 31)
#define QH_RRING_CFG_RESET      0x600u
#define QH_RRING_SLOT_LOG2_MIN  6u
#define QH_RRING_SLOT_LOG2_MAX  12u
#define QH_RRING_PREFETCH       4u
/* Free list entry i of a ring: a 16-bit slot number */
#define QH_RRING_FREE_ADDR(base, size_log2, slot_log2, i) \
  ((base) + (1ull << ((size_log2) + (slot_log2))) + \
   (((i) & ((1u << (size_log2)) - 1u)) * 2u))

/* Work request opcodes and flags */
#define QH_WQE_WRITE            0x00u
#define QH_WQE_WRITE_NOTIFY     0x01u
#define QH_WQE_READ             0x02u
#define QH_WQE_SEND             0x03u
#define QH_WQE_FETCH_ADD        0x04u
#define QH_WQE_CMP_SWAP         0x05u
#define QH_WQE_FLAG_INLINE      (1u << 8)

/* Completion entries */
#define QH_CQE_OP_RECV_NOTIFY   0x81u
#define QH_CQE_OP_RECV_SEND     0x83u
#define QH_CQE_OK               0u
#define QH_CQE_REMOTE_ACCESS    1u
#define QH_CQE_RETRY_EXCEEDED   2u
#define QH_CQE_FLUSHED          3u
#define QH_CQE_LOCAL_ACCESS     4u
#define QH_CQE_HOST_ERROR       5u
#define QH_CQE_INVALID          6u

/* Access bits of a region entry, word 0 */
#define QH_ACC_LOCAL_READ       (1u << 1)
#define QH_ACC_LOCAL_WRITE      (1u << 2)
#define QH_ACC_REMOTE_WRITE     (1u << 3)
#define QH_ACC_REMOTE_READ      (1u << 4)
#define QH_ACC_REMOTE_ATOMIC    (1u << 5)
#define QH_KEY(index, tag)      (((index) & 0x3FFFu) | (((tag) & 0x3FFFFu) << 14))

/* Host-memory record sizes */
#define QH_CTX_RECORD_BYTES     128u
#define QH_REGION_ENTRY_BYTES   32u
#define QH_WQE_BYTES            64u
#define QH_CQE_BYTES            32u
#define QH_NQE_BYTES            8u

/* Notification entries, as a 64-bit little-endian word */
#define QH_NQE_CQ(e)            ((unsigned)((e) & 0x3Fu))
#define QH_NQE_PHASE(e)         ((unsigned)(((e) >> 63) & 1u))

#endif
