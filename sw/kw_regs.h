/* Kawau-GBDT register map */

#ifndef KW_REGS_H
#define KW_REGS_H

/* Global registers (byte offsets) */
#define KW_ID                0x00000u
#define KW_BUILD0            0x00004u
#define KW_BUILD1            0x00008u
#define KW_IRQ_STATUS        0x00010u
#define KW_IRQ_ENABLE        0x00014u
#define KW_FRAME_HDR         0x00020u
#define KW_FRAME_LEN         0x00024u
#define KW_TYPE_OFFSET       0x00028u
#define KW_LINE_CTRL         0x00030u
#define KW_SEQUENCE_FIELD    0x00034u
#define KW_IDLE_LIMIT        0x00038u
#define KW_RESYNC            0x0003Cu
#define KW_LINE_STATUS       0x00040u
#define KW_LONGEST_WAIT      0x00044u
#define KW_NEWEST(k)         (0x00080u + 4u * (unsigned)(k))
#define KW_FILTER_CFG(k)     (0x00100u + 8u * (unsigned)(k))
#define KW_FILTER_GROUP(k)   (0x00104u + 8u * (unsigned)(k))
#define KW_CTX_STATUS        0x00200u
#define KW_CTX_CRC_EXPECT    0x00204u
#define KW_CTX_ARM           0x00208u
#define KW_CTX_SWAP_SEQ      0x0020Cu
#define KW_CTX_CRC_SEEN      0x00210u
#define KW_COUNTER_LO(n)     (0x00400u + 8u * (unsigned)(n))
#define KW_COUNTER_HI(n)     (0x00404u + 8u * (unsigned)(n))
#define KW_INST_CAM_KEY_LO(i) (0x01000u + 16u * (unsigned)(i))
#define KW_INST_CAM_KEY_HI(i) (0x01004u + 16u * (unsigned)(i))
#define KW_INST_CAM_CTRL(i)  (0x01008u + 16u * (unsigned)(i))
#define KW_INST_ACT_BUY(i)   (0x03000u + 8u * (unsigned)(i))
#define KW_INST_ACT_SELL(i)  (0x03004u + 8u * (unsigned)(i))
#define KW_SHADOW(w)         (0x20000u + 4u * (unsigned)(w))

#define KW_ID_VALUE          0x4B570001u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define KW_IRQ_SWAPPED       (1u << 0)
#define KW_IRQ_ARM_FAILED    (1u << 1)
#define KW_IRQ_RETRACT       (1u << 2)
#define KW_IRQ_LOG_DROP      (1u << 3)
#define KW_IRQ_LINE_DOWN_A   (1u << 4)
#define KW_IRQ_LINE_DOWN_B   (1u << 5)

/* FRAME_LEN fields */
#define KW_FRAME_LEN_OFFSET(x)  ((unsigned)(x) & 0xFu)
#define KW_FRAME_LEN_WIDE       (1u << 8)
#define KW_FRAME_LEN_BIG_ENDIAN (1u << 9)
#define KW_FRAME_LEN_ADJUST(x)  (((unsigned)(x) & 0xFFFFu) << 16)

/* LINE_CTRL fields */
#define KW_LINE_ENABLE_A        (1u << 0)
#define KW_LINE_ENABLE_B        (1u << 1)

/* SEQUENCE_FIELD fields */
#define KW_SEQUENCE_OFFSET(x)   ((unsigned)(x) & 0xFFu)
#define KW_SEQUENCE_WIDE        (1u << 8)
#define KW_SEQUENCE_BIG_ENDIAN  (1u << 9)

/* RESYNC fields, one bit per channel */
#define KW_RESYNC_CHANNEL(k)    (1u << ((unsigned)(k) & 0xFu))
#define KW_RESYNC_ALL           0xFFFFu

/* LINE_STATUS fields */
#define KW_LINE_DOWN_A          (1u << 0)
#define KW_LINE_DOWN_B          (1u << 1)
#define KW_LINE_LEAD_B          (1u << 4)
#define KW_LINE_SEEDED(s)       (((unsigned)(s) >> 16) & 0xFFFFu)

/* FILTER_CFG fields */
#define KW_FILTER_ENABLE        (1u << 31)
#define KW_FILTER_PORT_ENABLE   (1u << 17)
#define KW_FILTER_GROUP_ENABLE  (1u << 16)

/* CTX_STATUS fields */
#define KW_CTX_STATE(s)         ((unsigned)(s) & 0x3u)
#define KW_CTX_STATE_IDLE       0u
#define KW_CTX_STATE_SCANNING   1u
#define KW_CTX_STATE_DRAINING   2u
#define KW_CTX_ACTIVE           (1u << 2)
#define KW_CTX_MODEL_VALID      (1u << 3)
#define KW_CTX_SWAPPED          (1u << 4)
#define KW_CTX_FAILED           (1u << 5)
#define KW_CTX_FAIL_CODE(s)     (((unsigned)(s) >> 8) & 0xFu)
#define KW_ARM_BAD_CRC          1u
#define KW_ARM_BAD_POOL         2u
#define KW_ARM_BAD_TYPE         3u

/* CTX_ARM fields */
#define KW_CTX_ARM_GO           (1u << 0)

/* INST_CAM_CTRL fields */
#define KW_CAM_COMMIT           (1u << 0)
#define KW_CAM_VALID            (1u << 1)
#define KW_CAM_CLEAR_STATE      (1u << 2)

/* Counters */
enum kw_counter {
  KW_CNT_RX_FRAMES = 0,
  KW_CNT_RX_DISCARDED = 1,
  KW_CNT_RX_FILTERED = 2,
  KW_CNT_RX_TRUNCATED = 3,
  KW_CNT_RX_FCS_ERRORS = 4,
  KW_CNT_MSG_ACCEPTED = 5,
  KW_CNT_MSG_REJECTED = 6,
  KW_CNT_DEC_PASS = 7,
  KW_CNT_DEC_BUY = 8,
  KW_CNT_DEC_SELL = 9,
  KW_CNT_FLAGGED_PASS = 10,
  KW_CNT_DROP_NO_MODEL = 11,
  KW_CNT_DROP_UNKNOWN_TYPE = 12,
  KW_CNT_DROP_NO_KEY = 13,
  KW_CNT_DROP_CAM_MISS = 14,
  KW_CNT_DROP_FCS = 15,
  KW_CNT_RETRACTS = 16,
  KW_CNT_SWAPS = 17,
  KW_CNT_FIELD_OVERFLOW = 18,
  KW_CNT_FEATURE_OVERFLOW = 19,
  KW_CNT_LOG_DROPS = 20,
  KW_CNT_LINE_ACCEPTED = 21,
  KW_CNT_LINE_DUPLICATE = 22,
  KW_CNT_LINE_STALE = 23,
  KW_CNT_LINE_OVERFLOW = 24,
  KW_CNT_LINE_CUT = 25,
  KW_CNT_LINE_DELAYED = 26,
  KW_CNT_LOST = 33,
  KW_CNT_COUNT = 49
};

/* Line counters: line 0 is A, line 1 is B */
#define KW_LINE_COUNTERS        6u
#define KW_CNT_LINE(line, c)    ((unsigned)(c) + KW_LINE_COUNTERS * (unsigned)(line))
#define KW_CNT_LOST_CHANNEL(k)  ((unsigned)KW_CNT_LOST + (unsigned)(k))

/* Context image (word addresses within SHADOW) */
#define KW_IMG_WORDS            6144u
#define KW_IMG_TYPE_CFG(t)      (32u * (unsigned)(t))
#define KW_IMG_TYPE_DESC(t, d)  (32u * (unsigned)(t) + 1u + (unsigned)(d))
#define KW_IMG_TYPE_UPDATE(t, w) (32u * (unsigned)(t) + 17u + (unsigned)(w))
#define KW_IMG_FEAT_CFG(f)      (0x0200u + 2u * (unsigned)(f))
#define KW_IMG_FEAT_OFFSET(f)   (0x0201u + 2u * (unsigned)(f))
#define KW_IMG_BIAS             0x0240u
#define KW_IMG_POOL(c)          (0x0400u + (unsigned)(c))
#define KW_IMG_NODE(t, n)       (0x0800u + 64u * (unsigned)(t) + (unsigned)(n))
#define KW_IMG_LEAF(t, l)       (0x1000u + 64u * (unsigned)(t) + (unsigned)(l))

/* Image word fields */
#define KW_IMG_TYPE_ENABLE      (1u << 31)
#define KW_IMG_TYPE_TRIGGER(d)  (((unsigned)(d) & 0xFu) << 12)
#define KW_IMG_TYPE_KEY(d)      (((unsigned)(d) & 0xFu) << 8)
#define KW_IMG_TYPE_CODE(c)     ((unsigned)(c) & 0xFFu)
#define KW_IMG_DESC_ENABLE      (1u << 31)
#define KW_IMG_DESC_SIGNED      (1u << 30)
#define KW_IMG_DESC_BIG_ENDIAN  (1u << 29)
#define KW_IMG_DESC_LENGTH(n)   ((((unsigned)(n) - 1u) & 0x7u) << 24)
#define KW_IMG_DESC_OFFSET(o)   ((unsigned)(o) & 0xFFu)
#define KW_IMG_UPDATE_OP(op)    (((unsigned)(op) & 0x7u) << 16)
#define KW_IMG_UPDATE_DESC(d)   ((unsigned)(d) & 0xFu)
#define KW_IMG_FEAT_ENABLE      (1u << 31)
#define KW_IMG_FEAT_STATE       (1u << 30)
#define KW_IMG_FEAT_WORD(w)     (((unsigned)(w) & 0x7u) << 24)
#define KW_IMG_FEAT_DESC(d)     (((unsigned)(d) & 0xFu) << 16)
#define KW_IMG_FEAT_SHIFT(s)    ((unsigned)(s) & 0xFu)
#define KW_IMG_POOL_VALID       (1u << 31)
#define KW_IMG_POOL_FEATURE(f)  (((unsigned)(f) & 0x1Fu) << 24)
#define KW_IMG_POOL_RANK(r)     (((unsigned)(r) & 0x1Fu) << 16)
#define KW_IMG_POOL_THRESHOLD(x) ((unsigned)(x) & 0xFFFFu)
#define KW_IMG_NODE_DEFAULT_RIGHT (1u << 16)
#define KW_IMG_NODE_RANK(r)     (((unsigned)(r) & 0x1Fu) << 8)
#define KW_IMG_NODE_FEATURE(f)  ((unsigned)(f) & 0x1Fu)

/* AXI4-Lite responses */
#define KW_RESP_OKAY            0u
#define KW_RESP_SLVERR          2u

/* Record fields (128-bit record as two 64-bit halves, hi = bits 127:64) */
#define KW_REC_SEQUENCE(lo)     (((lo) >> 35) & 0x1FFFFFFFull)
#define KW_REC_SCORE(lo)        (((lo) >> 13) & 0x3FFFFFull)
#define KW_REC_INSTRUMENT(lo)   (((lo) >> 5) & 0xFFull)
#define KW_REC_ACTION(lo)       (((lo) >> 3) & 0x3ull)
#define KW_REC_CONTEXT(lo)      (((lo) >> 2) & 0x1ull)
#define KW_REC_KIND(lo)         ((lo) & 0x3ull)

#endif
