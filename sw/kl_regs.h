/* Konya-LBIST register map */

#ifndef KL_REGS_H
#define KL_REGS_H

#include <stdint.h>

/* Register offsets */
#define KL_REG_ID               0x000u
#define KL_REG_CTRL             0x004u
#define KL_REG_STATUS           0x008u
#define KL_REG_IRQ_ENABLE       0x00Cu
#define KL_REG_IRQ_STATUS       0x010u
#define KL_REG_MODE             0x014u
#define KL_REG_CHAIN_LEN        0x018u
#define KL_REG_PATTERN_COUNT    0x01Cu
#define KL_REG_INTERVAL_LEN     0x020u
#define KL_REG_RESEED_START     0x024u
#define KL_REG_RESEED_PERIOD    0x028u
#define KL_REG_SEED_COUNT       0x02Cu
#define KL_REG_MASK_RANGES      0x030u
#define KL_REG_CC_TIMEOUT       0x034u
#define KL_REG_QUIESCE_TIMEOUT  0x038u
#define KL_REG_RESET_TIMEOUT    0x03Cu
#define KL_REG_HOLDOFF          0x040u
#define KL_REG_FAIL_MAP_LO      0x044u
#define KL_REG_FAIL_MAP_HI      0x048u
#define KL_REG_FIRST_FAIL       0x04Cu
#define KL_REG_LAST_SIG_LO      0x050u
#define KL_REG_LAST_SIG_HI      0x054u
#define KL_REG_PATTERNS_DONE    0x058u
#define KL_REG_TAP_CMD_COUNT    0x05Cu
#define KL_REG_TAP_SEED_COUNT   0x060u
#define KL_REG_SEED_FIFO        0x064u

#define KL_ID_VALUE             0x4B4C0102u

/* Table windows */
#define KL_WIN_GOLDEN           0x200u
#define KL_WIN_SEED             0x400u
#define KL_WIN_MASK             0x800u
#define KL_GOLDEN_LO(i)         (KL_WIN_GOLDEN + 8u * (i))
#define KL_GOLDEN_HI(i)         (KL_WIN_GOLDEN + 8u * (i) + 4u)
#define KL_SEED_LO(k)           (KL_WIN_SEED + 8u * (k))
#define KL_SEED_HI(k)           (KL_WIN_SEED + 8u * (k) + 4u)
#define KL_MASK_WORD(w, b)      (KL_WIN_MASK + 32u * (w) + 4u * (b))
#define KL_MASK_DESC(d)         (KL_WIN_MASK + 0x400u + 4u * (d))

/* CTRL */
#define KL_CTRL_START           (1u << 0)
#define KL_CTRL_ABORT           (1u << 1)

/* STATUS */
#define KL_STATUS_BUSY          (1u << 0)
#define KL_STATUS_DONE          (1u << 1)
#define KL_STATUS_PASS          (1u << 2)
#define KL_STATUS_FAIL          (1u << 3)
#define KL_STATUS_CFG_ERR       (1u << 4)
#define KL_STATUS_ABORTED       (1u << 5)
#define KL_STATUS_CC_TIMEOUT    (1u << 6)
#define KL_STATUS_QUIESCE_TIMEOUT (1u << 7)
#define KL_STATUS_RESET_TIMEOUT (1u << 8)
#define KL_STATUS_ABORT_APB     (1u << 9)
#define KL_STATUS_ABORT_TAP     (1u << 10)
#define KL_STATUS_ABORT_PART    (1u << 11)
#define KL_STATUS_ABORT_CC      (1u << 12)
#define KL_STATUS_SEED_OVERRUN  (1u << 13)
#define KL_STATUS_PHASE_SHIFT   16u
#define KL_STATUS_PHASE_MASK    (3u << KL_STATUS_PHASE_SHIFT)

/* IRQ_ENABLE and IRQ_STATUS */
#define KL_IRQ_DONE             (1u << 0)
#define KL_IRQ_FAIL             (1u << 1)
#define KL_IRQ_ERROR            (1u << 2)

/* MODE */
#define KL_MODE_RATE_FULL       0u
#define KL_MODE_RATE_HALF       1u
#define KL_MODE_RATE_QUARTER    2u
#define KL_MODE_RATE_MASK       3u
#define KL_MODE_CAPTURE_LOC     (1u << 2)
#define KL_MODE_SEED_TAP        (1u << 3)
#define KL_MODE_DIAG_DUMP       (1u << 4)
#define KL_MODE_SE_SETTLE_SHIFT 8u
#define KL_MODE_SE_SETTLE_MASK  (3u << KL_MODE_SE_SETTLE_SHIFT)

/* FIRST_FAIL */
#define KL_FIRST_FAIL_INDEX_MASK 0x3Fu
#define KL_FIRST_FAIL_VALID     (1u << 31)

/* Range descriptor */
#define KL_DESC(first, set)     (((uint32_t)(first) & 0x1FFFFFu) | (((uint32_t)(set) & 0xFu) << 24))

/* Limits */
#define KL_NUM_CHAINS           400u
#define KL_MAX_CHAIN_LEN        512u
#define KL_MAX_PATTERNS         (1u << 20)
#define KL_MAX_INTERVALS        64u
#define KL_TABLE_SEEDS          64u
#define KL_MASK_SETS            16u
#define KL_MASK_RANGES          16u

#endif
