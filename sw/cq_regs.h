/* Collioure-QLDPC register map */

#ifndef CQ_REGS_H
#define CQ_REGS_H

#include <stdint.h>

/* Register offsets */
#define CQ_REG_ID              0x000u
#define CQ_REG_CTRL            0x004u
#define CQ_REG_STATUS          0x008u
#define CQ_REG_CODE_DIM        0x00Cu
#define CQ_REG_NORM            0x010u
#define CQ_REG_PRIOR_CLASS     0x014u
#define CQ_REG_PRIOR_X         0x018u
#define CQ_REG_PRIOR_Z         0x01Cu
#define CQ_REG_STRENGTH_LO     0x020u
#define CQ_REG_STRENGTH_HI     0x024u
#define CQ_REG_POST_CFG        0x028u
#define CQ_REG_ERR_STATUS      0x030u
#define CQ_REG_IRQ_STATUS      0x034u
#define CQ_REG_IRQ_ENABLE      0x038u
#define CQ_REG_RING_BASE_LO    0x040u
#define CQ_REG_RING_BASE_HI    0x044u
#define CQ_REG_RING_SIZE       0x048u
#define CQ_REG_RING_HEAD       0x04Cu
#define CQ_REG_RING_TAIL       0x050u
#define CQ_REG_FEATURES        0x054u
#define CQ_REG_COUNTER(n)      (0x080u + 4u * (uint32_t)(n))
#define CQ_REG_CIRC(side, row, pos) \
  (0x400u + 4u * (((uint32_t)(side) * 8u + (uint32_t)(row)) * 16u + (uint32_t)(pos)))
#define CQ_REG_OBS(side, obs, word) \
  (0x800u + 4u * (((uint32_t)(side) * 16u + (uint32_t)(obs)) * 8u + (uint32_t)(word)))
#define CQ_REG_SOFT_BASE       0xC00u
#define CQ_REG_SOFT_PRIOR(side, bin) \
  (CQ_REG_SOFT_BASE + 4u * ((uint32_t)(side) * CQ_SOFT_BINS + (uint32_t)(bin)))

#define CQ_ID_VALUE            0x43510100u

/* CTRL fields */
#define CQ_CTRL_ENABLE         (1u << 0)
#define CQ_CTRL_FAULT_RECORDS  (1u << 1)
#define CQ_CTRL_SWAP_REQ       (1u << 2)
#define CQ_CTRL_SOFT_CLEAR     (1u << 3)

/* STATUS fields */
#define CQ_STATUS_SWAP_PENDING (1u << 0)
#define CQ_STATUS_WINDOW_EMPTY (1u << 1)
#define CQ_STATUS_CLEAR_BUSY   (1u << 2)
#define CQ_STATUS_CHECK_BUSY   (1u << 3)
#define CQ_STATUS_RING_IDLE    (1u << 4)
#define CQ_STATUS_ACTIVE_MEM3  (1u << 5)
#define CQ_STATUS_SHADOW_MEM3  (1u << 6)
#define CQ_STATUS_ACTIVE_POST  (1u << 7)

/* FEATURES fields */
#define CQ_FEATURE_SOFT        (1u << 0)
#define CQ_FEATURE_MEM3        (1u << 1)
#define CQ_FEATURE_POST        (1u << 2)
#define CQ_FEATURE_COUPLING_SHIFT 4u
#define CQ_FEATURE_COUPLING_MASK  0xFu
#define CQ_FEATURE_COUPLING(v) \
  (((uint32_t)(v) >> CQ_FEATURE_COUPLING_SHIFT) & CQ_FEATURE_COUPLING_MASK)
#define CQ_COUPLING_MAX        3u

/* CODE_DIM fields */
#define CQ_CODE_DIM(rows, data, meas, obs) \
  (((uint32_t)(rows) & 0x7u) | (((uint32_t)(data) & 0xFu) << 8) | \
   (((uint32_t)(meas) & 0x7u) << 16) | (((uint32_t)(obs) & 0x1Fu) << 24))

/* POST_CFG fields, thresholds n = 1 to 3 of 6 bits each */
#define CQ_POST_ENABLE         (1u << 0)
#define CQ_POST_THRESHOLD_MASK 0x3Fu
#define CQ_POST_THRESHOLD_SHIFT(n) (8u * (uint32_t)(n))
#define CQ_POST_THRESHOLD(n, v) \
  (((uint32_t)(v) & CQ_POST_THRESHOLD_MASK) << CQ_POST_THRESHOLD_SHIFT(n))
#define CQ_POST_CFG(enable, t1, t2, t3) \
  (((enable) ? CQ_POST_ENABLE : 0u) | CQ_POST_THRESHOLD(1, t1) | CQ_POST_THRESHOLD(2, t2) | \
   CQ_POST_THRESHOLD(3, t3))

/* ERR_STATUS fields */
#define CQ_ERR_GAP             (1u << 0)
#define CQ_ERR_SHORT           (1u << 1)
#define CQ_ERR_LONG            (1u << 2)
#define CQ_ERR_EARLY_FIRST     (1u << 3)
#define CQ_ERR_DROPPED_ROUND   (1u << 4)
#define CQ_ERR_TABLE_REFUSED   (1u << 5)
#define CQ_ERR_DMA_RESPONSE    (1u << 6)
#define CQ_ERR_RECORDS_DROPPED (1u << 7)

/* IRQ_STATUS and IRQ_ENABLE fields */
#define CQ_IRQ_ERROR           (1u << 0)
#define CQ_IRQ_RECORD          (1u << 1)

/* Record ring */
#define CQ_RING_SIZE_MIN       2u
#define CQ_RING_SIZE_MAX       20u
#define CQ_RING_BASE_ALIGN     32u

/* Counters */
enum cq_counter {
  CQ_COUNT_ROUNDS_ACCEPTED = 0,
  CQ_COUNT_ROUNDS_COMMITTED = 1,
  CQ_COUNT_EXPERIMENTS_ENDED = 2,
  CQ_COUNT_EXPERIMENTS_ABORTED = 3,
  CQ_COUNT_GAPS = 4,
  CQ_COUNT_SHORT_ROUNDS = 5,
  CQ_COUNT_LONG_ROUNDS = 6,
  CQ_COUNT_DROPPED_ROUNDS = 7,
  CQ_COUNT_RECORDS_WRITTEN = 8,
  CQ_COUNT_RECORDS_DROPPED = 9,
  CQ_COUNT_MAX_SLOT_CYCLES = 10,
  CQ_COUNT_POST_PROCESSED_SIDES = 11,
  CQ_COUNT_UNSOLVED_SIDES = 12
};

/* Circulant window entry */
#define CQ_CIRC_ENTRY(shift, col_block, coupling) \
  (((uint32_t)(shift) & 0xFu) | (((uint32_t)(col_block) & 0xFu) << 4) | \
   (((uint32_t)(coupling) & 0x3u) << 8) | (1u << 31))

/* Soft prior window entry, a 6-bit signed prior in bits 5:0 */
#define CQ_SOFT_BINS           8u
#define CQ_SOFT_PRIOR_MASK     0x3Fu
#define CQ_SOFT_PRIOR(value)   ((uint32_t)(int32_t)(value) & CQ_SOFT_PRIOR_MASK)

/* Round header, bits 31:0 of the first beat */
#define CQ_ROUND_SEQ_MASK      0xFFFFu
#define CQ_ROUND_FIRST         (1u << 16)
#define CQ_ROUND_FINAL         (1u << 17)
#define CQ_ROUND_SOFT          (1u << 18)

/* Beats of a round */
#define CQ_ROUND_BEATS         3u
#define CQ_SOFT_BIN_BEATS      10u
#define CQ_SOFT_ROUND_BEATS    (CQ_ROUND_BEATS + CQ_SOFT_BIN_BEATS)

/* Bins of a soft round: one 4-bit nibble per measurement variable, the bin in its low three
   bits, X bins in nibbles 0 to 79 and Z bins in nibbles 80 to 159 of the bin beats */
#define CQ_SOFT_BIN_MASK       0x7u
#define CQ_SOFT_NIBBLE_BITS    4u
#define CQ_SOFT_NIBBLES_PER_BEAT 16u
#define CQ_SOFT_MEAS_VARS      80u
#define CQ_SOFT_FIRST_MEAS_BLOCK 10u
#define CQ_SOFT_NIBBLE(side, col_block, lane) \
  ((uint32_t)(side) * CQ_SOFT_MEAS_VARS + \
   ((uint32_t)(col_block) - CQ_SOFT_FIRST_MEAS_BLOCK) * 16u + (uint32_t)(lane))
#define CQ_SOFT_BIN_BEAT(nibble) \
  (CQ_ROUND_BEATS + (uint32_t)(nibble) / CQ_SOFT_NIBBLES_PER_BEAT)
#define CQ_SOFT_BIN_SHIFT(nibble) \
  (CQ_SOFT_NIBBLE_BITS * ((uint32_t)(nibble) % CQ_SOFT_NIBBLES_PER_BEAT))
#define CQ_SOFT_BIN_FIELD(nibble, bin) \
  ((uint64_t)((uint32_t)(bin) & CQ_SOFT_BIN_MASK) << CQ_SOFT_BIN_SHIFT(nibble))

/* Record types and header fields */
#define CQ_RECORD_ROUND        1u
#define CQ_RECORD_FAULT        2u
#define CQ_RECORD_END          3u
#define CQ_RECORD_ERROR        4u
#define CQ_RECORD_TYPE(h)      ((uint32_t)((h) & 0xFu))
#define CQ_RECORD_PART(h)      ((uint32_t)(((h) >> 4) & 0xFu))
#define CQ_RECORD_FIRST(h)     ((uint32_t)(((h) >> 8) & 1u))
#define CQ_RECORD_FINAL(h)     ((uint32_t)(((h) >> 9) & 1u))
#define CQ_RECORD_ABORT(h)     ((uint32_t)(((h) >> 10) & 1u))
/* Post-processing flags of a round's round and fault records, side 0 for X and 1 for Z */
#define CQ_RECORD_POST_PROCESSED(h, side) ((uint32_t)(((h) >> (11u + (uint32_t)(side))) & 1u))
#define CQ_RECORD_UNSOLVED(h, side) ((uint32_t)(((h) >> (13u + (uint32_t)(side))) & 1u))
#define CQ_RECORD_EXPERIMENT(h) ((uint32_t)(((h) >> 16) & 0xFFFFu))
#define CQ_RECORD_SEQ(h)       ((uint32_t)(((h) >> 32) & 0xFFFFu))
#define CQ_RECORD_CAUSE(h)     ((uint32_t)(((h) >> 48) & 0xFu))

/* Error causes */
#define CQ_CAUSE_GAP           1u
#define CQ_CAUSE_SHORT         2u
#define CQ_CAUSE_LONG          3u
#define CQ_CAUSE_EARLY_FIRST   4u

/* One 32-byte record */
struct cq_record {
  uint64_t header;
  uint64_t body[3];
};

#endif /* CQ_REGS_H */
