/* Rabat-TDC register map, byte addresses on the APB4 slave */

#ifndef RBT_REGS_H
#define RBT_REGS_H

#include <stdint.h>

#define RBT_ID_VALUE      0x52544443u
#define RBT_VERSION_VALUE 0x00010000u

/* Global registers */
#define RBT_ADDR_ID        0x000u
#define RBT_ADDR_VERSION   0x004u
#define RBT_ADDR_CTRL      0x008u
#define RBT_ADDR_STATUS    0x00Cu
#define RBT_ADDR_STICKY    0x010u
#define RBT_ADDR_IRQ_MASK  0x014u
#define RBT_ADDR_RATE_GATE 0x018u

/* Shadow configuration; the active copy reads at RBT_ACTIVE_OFFSET above */
#define RBT_ADDR_LATENCY        0x020u
#define RBT_ADDR_WINDOW         0x024u
#define RBT_ADDR_HIT_LIMIT      0x028u
#define RBT_ADDR_ORPHAN_TIMEOUT 0x02Cu
#define RBT_ADDR_RESYNC_OFFSET  0x030u
#define RBT_ADDR_BUSY_TRIGGER   0x034u
#define RBT_ADDR_BUSY_FRAGMENT  0x038u
#define RBT_ADDR_BUSY_READOUT   0x03Cu
#define RBT_ADDR_MODE           0x040u
#define RBT_ADDR_FRAME_LENGTH   0x044u
#define RBT_ADDR_CALIB_ENABLE   0x048u
#define RBT_ACTIVE_OFFSET       0x100u

/* Calibration control, immediate; channel 32k + i is bit i of word k */
#define RBT_ADDR_CALIB_HITS     0x04Cu
#define RBT_ADDR_CALIB_START    0x050u
#define RBT_ADDR_CALIB_ABORT    0x060u
#define RBT_ADDR_CALIB_RUNNING  0x070u
#define RBT_ADDR_CALIB_DONE     0x080u
#define RBT_ADDR_CALIB_SKIPPED  0x090u
#define RBT_ADDR_CALIB_BANK     0x0A0u
#define RBT_ADDR_CALIB_ADDR     0x0A4u
#define RBT_ADDR_CALIB_DATA     0x0A8u
#define RBT_CALIB_MASK_WORDS    4u
#define RBT_CALIB_START(k)      (RBT_ADDR_CALIB_START + 4u * (uint32_t)(k))
#define RBT_CALIB_ABORT(k)      (RBT_ADDR_CALIB_ABORT + 4u * (uint32_t)(k))
#define RBT_CALIB_RUNNING(k)    (RBT_ADDR_CALIB_RUNNING + 4u * (uint32_t)(k))
#define RBT_CALIB_DONE(k)       (RBT_ADDR_CALIB_DONE + 4u * (uint32_t)(k))
#define RBT_CALIB_SKIPPED(k)    (RBT_ADDR_CALIB_SKIPPED + 4u * (uint32_t)(k))
#define RBT_CALIB_WORD(c)       ((uint32_t)(c) >> 5)
#define RBT_CALIB_BIT(c)        (1u << ((uint32_t)(c) & 0x1Fu))

/* Time-walk correction; WALK_SHIFT is shadow configuration, WALK_LOADED takes four words */
#define RBT_ADDR_WALK_SHIFT     0x0ACu
#define RBT_ADDR_WALK_SWAP      0x0B0u
#define RBT_ADDR_WALK_STATUS    0x0B4u
#define RBT_ADDR_WALK_ADDR      0x0B8u
#define RBT_ADDR_WALK_DATA      0x0BCu
#define RBT_ADDR_WALK_LOADED    0x0C0u
#define RBT_ADDR_WALK_SHIFT_ACTIVE (RBT_ADDR_WALK_SHIFT + RBT_ACTIVE_OFFSET)
#define RBT_WALK_LOADED_WORDS   4u
#define RBT_WALK_LOADED(k)      (RBT_ADDR_WALK_LOADED + 4u * (uint32_t)(k))

/* Packed hit format, shadow configuration with its active copy at RBT_ACTIVE_OFFSET above */
#define RBT_ADDR_PACK                 0x0D0u
#define RBT_ADDR_PACK_TOT_BITS        0x0D4u
#define RBT_ADDR_PACK_ACTIVE          (RBT_ADDR_PACK + RBT_ACTIVE_OFFSET)
#define RBT_ADDR_PACK_TOT_BITS_ACTIVE (RBT_ADDR_PACK_TOT_BITS + RBT_ACTIVE_OFFSET)

/* Counters, read only, cleared by CTRL.CLEAR_COUNTERS */
#define RBT_ADDR_COUNTERS 0x200u
#define RBT_COUNTER(n)    (RBT_ADDR_COUNTERS + 4u * (uint32_t)(n))

enum rbt_counter {
  RBT_CNT_TRIGGERS = 0,
  RBT_CNT_MALFORMED = 1,
  RBT_CNT_NUMBER_JUMPS = 2,
  RBT_CNT_RESYNC_ERRORS = 3,
  RBT_CNT_LOST_TRIGGERS = 4,
  RBT_CNT_DROPPED_EVENTS = 5,
  RBT_CNT_EXPIRED = 6,
  RBT_CNT_GLITCHES = 7,
  RBT_CNT_DEAD_TIME_DROPS = 8,
  RBT_CNT_UNPAIRED_TRAILING = 9,
  RBT_CNT_ORPHANS = 10,
  RBT_CNT_QUEUE_LOSSES = 11,
  RBT_CNT_RING_LOSSES = 12,
  RBT_CNT_ECC_CORRECTED = 13,
  RBT_CNT_ECC_UNCORRECTABLE = 14,
  RBT_CNT_TMR_DISAGREE = 15,
  RBT_CNT_EVENTS = 16,
  RBT_CNT_TRUNCATED = 17,
  RBT_CNT_STATUS_ERRORS = 18,
  RBT_CNT_FRAMES = 19,
  RBT_CNT_SHORT_FRAMES = 20,
  RBT_CNT_IGNORED_TRIGGERS = 21,
  RBT_CNT_CALIB_SKIPS = 22,
  RBT_CNT_CALIB_SWAPS = 23,
  RBT_CNT_DECODE_REPAIRS = 24,
  RBT_CNT_CALIB_FOLDS = 25,
  RBT_CNT_WALK_SWAPS = 26
};
#define RBT_NUM_COUNTERS 27u

/* Per-channel registers, 4 bytes a channel */
#define RBT_NUM_CHANNELS        128u
#define RBT_ADDR_CHAN_CFG       0x400u
#define RBT_ADDR_CHAN_CFG_ACTIVE 0xA00u
#define RBT_ADDR_CHAN_HITS      0x600u
#define RBT_ADDR_CHAN_LOSSES    0x800u
#define RBT_CHAN_CFG(c)         (RBT_ADDR_CHAN_CFG + 4u * (uint32_t)(c))
#define RBT_CHAN_CFG_ACTIVE(c)  (RBT_ADDR_CHAN_CFG_ACTIVE + 4u * (uint32_t)(c))
#define RBT_CHAN_HITS(c)        (RBT_ADDR_CHAN_HITS + 4u * (uint32_t)(c))
#define RBT_CHAN_LOSSES(c)      (RBT_ADDR_CHAN_LOSSES + 4u * (uint32_t)(c))

/* CTRL, write-one commands that read as zero */
#define RBT_CTRL_APPLY          (1u << 0)
#define RBT_CTRL_CLEAR_COUNTERS (1u << 1)

/* STATUS */
#define RBT_STATUS_SPILL_OPEN     (1u << 0)
#define RBT_STATUS_TIME_VALID     (1u << 1)
#define RBT_STATUS_BUSY           (1u << 2)
#define RBT_STATUS_SHADOW_PENDING (1u << 3)
#define RBT_STATUS_IRQ            (1u << 4)
#define RBT_STATUS_STREAMING      (1u << 5)

/* STICKY and IRQ_MASK bits */
#define RBT_STICKY_MALFORMED         (1u << 0)
#define RBT_STICKY_NUMBER_JUMP       (1u << 1)
#define RBT_STICKY_RESYNC_ERROR      (1u << 2)
#define RBT_STICKY_TRIGGER_LOST      (1u << 3)
#define RBT_STICKY_EVENT_DROPPED     (1u << 4)
#define RBT_STICKY_HIT_LOST          (1u << 5)
#define RBT_STICKY_ECC_CORRECTED     (1u << 6)
#define RBT_STICKY_ECC_UNCORRECTABLE (1u << 7)
#define RBT_STICKY_TMR_DISAGREE      (1u << 8)
#define RBT_STICKY_EXPIRED           (1u << 9)
#define RBT_STICKY_TRUNCATED         (1u << 10)
#define RBT_STICKY_TIME_INVALID      (1u << 11)
#define RBT_STICKY_STATUS_ERROR      (1u << 12)
#define RBT_STICKY_CALIB_DONE        (1u << 13)
#define RBT_STICKY_DECODE_REPAIR     (1u << 14)
#define RBT_STICKY_CALIB_FOLD        (1u << 15)
#define RBT_STICKY_ALL               0x0000FFFFu

/* Field limits */
#define RBT_LATENCY_MIN        16u
#define RBT_LATENCY_MAX        15926u
#define RBT_WINDOW_MIN         1u
#define RBT_WINDOW_MAX         1991u
#define RBT_HIT_LIMIT_MAX      2047u
#define RBT_ORPHAN_TIMEOUT_MIN 1u
#define RBT_ORPHAN_TIMEOUT_MAX 1023u
#define RBT_DEAD_TIME_MIN      2u
#define RBT_DEAD_TIME_MAX      63u
#define RBT_GLITCH_MAX_BINS    64u
#define RBT_TRIG_FIFO_DEPTH    32u
#define RBT_FRAG_FIFO_DEPTH    64u
#define RBT_READOUT_FIFO_DEPTH 256u
#define RBT_FRAME_LENGTH_MIN   128u
#define RBT_FRAME_LENGTH_MAX   1991u
#define RBT_CALIB_HITS_MIN     12u
#define RBT_CALIB_HITS_MAX     20u
#define RBT_CALIB_BINS         32u
#define RBT_CALIB_TABLE_MASK   0x000001FFu
#define RBT_CALIB_COUNT_MASK   0x001FFFFFu
#define RBT_WALK_SHIFT_MASK    0x0000000Fu
#define RBT_WALK_SHIFT_MIN     4u
#define RBT_WALK_SHIFT_MAX     14u
#define RBT_WALK_SEGMENTS      32u
#define RBT_WALK_REACH         8u
#define RBT_WALK_CORR_MAX      4095u
#define RBT_WALK_ENTRY_MASK    0x003FFFFFu
#define RBT_PACK_TOT_BITS_MASK 0x0000001Fu
#define RBT_PACK_TOT_BITS_MIN  8u
#define RBT_PACK_TOT_BITS_MAX  18u

/* Busy thresholds: high in 25:16, low in 9:0 */
#define RBT_BUSY(high, low) ((((uint32_t)(high) & 0x3FFu) << 16) | ((uint32_t)(low) & 0x3FFu))

/* Per-channel configuration word */
enum rbt_edge_mode {
  RBT_MODE_LEADING = 0,
  RBT_MODE_TRAILING = 1,
  RBT_MODE_PAIRED = 2,
  RBT_MODE_OFF = 3
};
#define RBT_CHAN_ENABLE         (1u << 0)
#define RBT_CHAN_MODE(m)        (((uint32_t)(m) & 0x3u) << 1)
#define RBT_CHAN_DEAD_TIME(t)   (((uint32_t)(t) & 0x3Fu) << 3)
#define RBT_CHAN_GLITCH(g)      (((uint32_t)(g) & 0x7Fu) << 9)
#define RBT_CHAN_WALK           (1u << 16)

/* MODE */
#define RBT_MODE_TRIGGERED 0u
#define RBT_MODE_STREAMING 1u

/* CALIB_ENABLE */
#define RBT_CALIB_ENABLE_TABLES (1u << 0)

/* PACK */
#define RBT_PACK_ENABLE (1u << 0)

/* PACK_TOT_BITS: width of the short ToT field of a packed PAIRED record */
#define RBT_PACK_TOT_BITS(n) ((uint32_t)(n) & RBT_PACK_TOT_BITS_MASK)

/* CALIB_BANK, one bit per group g in each field */
#define RBT_CALIB_BANK_ACTIVE(g)       (1u << (uint32_t)(g))
#define RBT_CALIB_BANK_SWAP_PENDING(g) (1u << (8u + (uint32_t)(g)))
#define RBT_CALIB_BANK_VALID(g)        (1u << (16u + (uint32_t)(g)))

/* CALIB_ADDR: bin 4:0, channel 11:5, bank 12, histogram 13 */
#define RBT_CALIB_ADDR_BIN(b)     ((uint32_t)(b) & 0x1Fu)
#define RBT_CALIB_ADDR_CHANNEL(c) (((uint32_t)(c) & 0x7Fu) << 5)
#define RBT_CALIB_ADDR_BANK(k)    (((uint32_t)(k) & 0x1u) << 12)
#define RBT_CALIB_ADDR_HISTOGRAM  (1u << 13)
#define RBT_CALIB_ADDR_TABLE(c, k, b) \
  (RBT_CALIB_ADDR_CHANNEL(c) | RBT_CALIB_ADDR_BANK(k) | RBT_CALIB_ADDR_BIN(b))
#define RBT_CALIB_ADDR_HIST(c, b) \
  (RBT_CALIB_ADDR_HISTOGRAM | RBT_CALIB_ADDR_CHANNEL(c) | RBT_CALIB_ADDR_BIN(b))

/* WALK_SWAP, one request bit per group */
#define RBT_WALK_SWAP_GROUP(g) (1u << (uint32_t)(g))
#define RBT_WALK_SWAP_ALL      0x000000FFu

/* WALK_STATUS, one bit per group g in each field */
#define RBT_WALK_STATUS_REQUESTED(g) (1u << (uint32_t)(g))
#define RBT_WALK_STATUS_PENDING(g)   (1u << (8u + (uint32_t)(g)))
#define RBT_WALK_STATUS_ACTIVE(g)    (1u << (16u + (uint32_t)(g)))
#define RBT_WALK_STATUS_VALID(g)     (1u << (24u + (uint32_t)(g)))

/* WALK_ADDR: segment 4:0, channel 11:5, bank 12 */
#define RBT_WALK_ADDR_SEGMENT(s) ((uint32_t)(s) & 0x1Fu)
#define RBT_WALK_ADDR_CHANNEL(c) (((uint32_t)(c) & 0x7Fu) << 5)
#define RBT_WALK_ADDR_BANK(k)    (((uint32_t)(k) & 0x1u) << 12)
#define RBT_WALK_ADDR(c, k, s) \
  (RBT_WALK_ADDR_CHANNEL(c) | RBT_WALK_ADDR_BANK(k) | RBT_WALK_ADDR_SEGMENT(s))

/* WALK_DATA: offset 11:0 in fine units, signed slope 21:12 over the whole segment */
#define RBT_WALK_ENTRY(offset, slope) \
  (((uint32_t)(offset) & 0xFFFu) | (((uint32_t)(int32_t)(slope) & 0x3FFu) << 12))
#define RBT_WALK_OFFSET(word) ((uint32_t)(word) & 0xFFFu)
#define RBT_WALK_SLOPE(word) \
  ((int32_t)((((uint32_t)(word) >> 12) & 0x3FFu) ^ 0x200u) - 0x200)

/* Hit word: bit 50 marks a time corrected for walk */
#define RBT_HIT_WALK_BIT 50u

/* Reset values */
#define RBT_LATENCY_RESET        7963u
#define RBT_WINDOW_RESET         62u
#define RBT_HIT_LIMIT_RESET      2047u
#define RBT_ORPHAN_TIMEOUT_RESET 249u
#define RBT_RESYNC_OFFSET_RESET  0u
#define RBT_BUSY_TRIGGER_RESET   RBT_BUSY(24u, 8u)
#define RBT_BUSY_FRAGMENT_RESET  RBT_BUSY(48u, 16u)
#define RBT_BUSY_READOUT_RESET   RBT_BUSY(192u, 64u)
#define RBT_RATE_GATE_RESET      311040u
#define RBT_CHAN_CFG_RESET       0x00000014u
#define RBT_MODE_RESET           RBT_MODE_TRIGGERED
#define RBT_FRAME_LENGTH_RESET   128u
#define RBT_CALIB_ENABLE_RESET   0u
#define RBT_CALIB_HITS_RESET     16u
#define RBT_WALK_SHIFT_RESET     9u
#define RBT_PACK_RESET           0u
#define RBT_PACK_TOT_BITS_RESET  12u

#endif
