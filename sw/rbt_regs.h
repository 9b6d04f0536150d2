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
#define RBT_ACTIVE_OFFSET       0x100u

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
  RBT_CNT_STATUS_ERRORS = 18
};
#define RBT_NUM_COUNTERS 19u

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
#define RBT_STICKY_ALL               0x00001FFFu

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

#endif
