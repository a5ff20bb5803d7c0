/* Konya-LBIST memory BIST register map */

#ifndef KL_MBIST_REGS_H
#define KL_MBIST_REGS_H

#include <stdint.h>

/* Register offsets */
#define KL_MBIST_REG_ID             0x000u
#define KL_MBIST_REG_CTRL           0x004u
#define KL_MBIST_REG_STATUS         0x008u
#define KL_MBIST_REG_IRQ_ENABLE     0x00Cu
#define KL_MBIST_REG_IRQ_STATUS     0x010u
#define KL_MBIST_REG_ERROR          0x014u
#define KL_MBIST_REG_MEM_SELECT     0x018u
#define KL_MBIST_REG_MODE           0x01Cu
#define KL_MBIST_REG_PAUSE_CYCLES   0x020u
#define KL_MBIST_REG_TIMEOUT        0x024u
#define KL_MBIST_REG_PROG_LENGTH    0x028u
#define KL_MBIST_REG_FAIL_INDEX     0x02Cu
#define KL_MBIST_REG_FAIL_COUNT     0x030u
#define KL_MBIST_REG_CAPTURE_ADDR   0x034u
#define KL_MBIST_REG_CAPTURE_COLS   0x038u
#define KL_MBIST_REG_CAPTURE_TAG    0x03Cu
#define KL_MBIST_REG_PROG(k)        (0x040u + 4u * (k))

#define KL_MBIST_ID_VALUE           0x4B4D0102u

/* Memory windows */
#define KL_MBIST_WIN_MEM            0x100u
#define KL_MBIST_WIN_STRIDE         0x020u
#define KL_MBIST_MEM_BASE(m)        (KL_MBIST_WIN_MEM + KL_MBIST_WIN_STRIDE * (m))
#define KL_MBIST_RESULT(m)          (KL_MBIST_MEM_BASE(m) + 0x00u)
#define KL_MBIST_SOL_ROW0(m)        (KL_MBIST_MEM_BASE(m) + 0x04u)
#define KL_MBIST_SOL_ROW1(m)        (KL_MBIST_MEM_BASE(m) + 0x08u)
#define KL_MBIST_SOL_COLS(m)        (KL_MBIST_MEM_BASE(m) + 0x0Cu)
#define KL_MBIST_REP_ROW0(m)        (KL_MBIST_MEM_BASE(m) + 0x10u)
#define KL_MBIST_REP_ROW1(m)        (KL_MBIST_MEM_BASE(m) + 0x14u)
#define KL_MBIST_REP_COLS(m)        (KL_MBIST_MEM_BASE(m) + 0x18u)
#define KL_MBIST_GEOMETRY(m)        (KL_MBIST_MEM_BASE(m) + 0x1Cu)

/* CTRL */
#define KL_MBIST_CTRL_START         (1u << 0)
#define KL_MBIST_CTRL_ABORT         (1u << 1)

/* STATUS */
#define KL_MBIST_STATUS_BUSY        (1u << 0)
#define KL_MBIST_STATUS_DONE        (1u << 1)
#define KL_MBIST_STATUS_PASS        (1u << 2)
#define KL_MBIST_STATUS_MEM_SHIFT   4u
#define KL_MBIST_STATUS_MEM_MASK    (7u << KL_MBIST_STATUS_MEM_SHIFT)
#define KL_MBIST_STATUS_STEP_SHIFT  8u
#define KL_MBIST_STATUS_STEP_MASK   (7u << KL_MBIST_STATUS_STEP_SHIFT)

/* STATUS.STEP values */
#define KL_MBIST_STEP_IDLE          0u
#define KL_MBIST_STEP_REQUEST       1u
#define KL_MBIST_STEP_RAW_TEST      2u
#define KL_MBIST_STEP_ANALYSIS      3u
#define KL_MBIST_STEP_REPAIR_LOAD   4u
#define KL_MBIST_STEP_VERIFY_TEST   5u
#define KL_MBIST_STEP_RELEASE       6u

/* IRQ_ENABLE and IRQ_STATUS */
#define KL_MBIST_IRQ_DONE           (1u << 0)
#define KL_MBIST_IRQ_ERROR          (1u << 1)

/* ERROR */
#define KL_MBIST_ERROR_CONFIG           (1u << 0)
#define KL_MBIST_ERROR_START_BUSY       (1u << 1)
#define KL_MBIST_ERROR_ACK_RISE_TIMEOUT (1u << 2)
#define KL_MBIST_ERROR_ACK_DROP         (1u << 3)
#define KL_MBIST_ERROR_ACK_FALL_TIMEOUT (1u << 4)
#define KL_MBIST_ERROR_ALL              0x1Fu

/* MEM_SELECT */
#define KL_MBIST_MEM_SELECT_MASK    0xFFu
#define KL_MBIST_MEM(m)             (1u << (m))

/* MODE */
#define KL_MBIST_MODE_PROGRAM_SHIFT 0u
#define KL_MBIST_MODE_PROGRAM_MASK  (7u << KL_MBIST_MODE_PROGRAM_SHIFT)
#define KL_MBIST_MODE_BG_SHIFT      4u
#define KL_MBIST_MODE_BG_MASK       (0xFu << KL_MBIST_MODE_BG_SHIFT)
#define KL_MBIST_MODE_REPAIR        (1u << 8)
#define KL_MBIST_MODE_VERIFY        (1u << 9)
#define KL_MBIST_MODE_EARLY_STOP    (1u << 10)
#define KL_MBIST_MODE_RESET         0x331u

/* Programs */
#define KL_MBIST_PROG_MATS_PLUS     0u
#define KL_MBIST_PROG_MARCH_C_MINUS 1u
#define KL_MBIST_PROG_MARCH_SS      2u
#define KL_MBIST_PROG_RETENTION     3u
#define KL_MBIST_PROG_USER          4u

/* Backgrounds, as bit numbers of MODE.BACKGROUNDS */
#define KL_MBIST_BG_SOLID           0u
#define KL_MBIST_BG_CHECKERBOARD    1u
#define KL_MBIST_BG_ROW_STRIPE      2u
#define KL_MBIST_BG_COLUMN_STRIPE   3u
#define KL_MBIST_MODE_BG(b)         (1u << (KL_MBIST_MODE_BG_SHIFT + (b)))

/* Reset values of the other configuration registers */
#define KL_MBIST_PAUSE_CYCLES_RESET 4096u
#define KL_MBIST_TIMEOUT_RESET      1024u
#define KL_MBIST_FAIL_INDEX_RESET   1u
#define KL_MBIST_TIMEOUT_MASK       0xFFFFu
#define KL_MBIST_PROG_LENGTH_MASK   0x1Fu
#define KL_MBIST_FAIL_INDEX_MASK    0xFFFFu
#define KL_MBIST_FAIL_COUNT_MASK    0xFFFFu

/* User program element PROG[k] */
#define KL_MBIST_OP_READ0           0u
#define KL_MBIST_OP_READ1           1u
#define KL_MBIST_OP_WRITE0          2u
#define KL_MBIST_OP_WRITE1          3u
#define KL_MBIST_ELEM_OP_SHIFT(j)   (2u * (j))
#define KL_MBIST_ELEM_OP_MASK(j)    (3u << KL_MBIST_ELEM_OP_SHIFT(j))
#define KL_MBIST_ELEM_OP(j, op)     (((uint32_t)(op) & 3u) << KL_MBIST_ELEM_OP_SHIFT(j))
#define KL_MBIST_ELEM_COUNT_SHIFT   16u
#define KL_MBIST_ELEM_COUNT_MASK    (0xFu << KL_MBIST_ELEM_COUNT_SHIFT)
#define KL_MBIST_ELEM_COUNT(n)      (((uint32_t)(n) & 0xFu) << KL_MBIST_ELEM_COUNT_SHIFT)
#define KL_MBIST_ELEM_DOWN          (1u << 20)
#define KL_MBIST_ELEM_PAUSE         (1u << 21)
#define KL_MBIST_ELEM_MASK          0x3FFFFFu

/* CAPTURE_ADDR */
#define KL_MBIST_CAPTURE_ADDR_SHIFT 0u
#define KL_MBIST_CAPTURE_ADDR_MASK  0xFFFFu
#define KL_MBIST_CAPTURE_MEM_SHIFT  16u
#define KL_MBIST_CAPTURE_MEM_MASK   (7u << KL_MBIST_CAPTURE_MEM_SHIFT)
#define KL_MBIST_CAPTURE_REPAIRED   (1u << 19)
#define KL_MBIST_CAPTURE_VALID      (1u << 31)

/* CAPTURE_COLS, SOL_COLS and REP_COLS */
#define KL_MBIST_COL0_SHIFT         0u
#define KL_MBIST_COL0_MASK          (0x1FFu << KL_MBIST_COL0_SHIFT)
#define KL_MBIST_COL1_SHIFT         16u
#define KL_MBIST_COL1_MASK          (0x1FFu << KL_MBIST_COL1_SHIFT)
#define KL_MBIST_COLS(c0, c1)       ((((uint32_t)(c0) & 0x1FFu) << KL_MBIST_COL0_SHIFT) | \
                                     (((uint32_t)(c1) & 0x1FFu) << KL_MBIST_COL1_SHIFT))
#define KL_MBIST_CAPTURE_COUNT_SHIFT 28u
#define KL_MBIST_CAPTURE_COUNT_MASK (3u << KL_MBIST_CAPTURE_COUNT_SHIFT)

/* CAPTURE_TAG */
#define KL_MBIST_TAG_OP_SHIFT       0u
#define KL_MBIST_TAG_OP_MASK        (7u << KL_MBIST_TAG_OP_SHIFT)
#define KL_MBIST_TAG_ELEMENT_SHIFT  4u
#define KL_MBIST_TAG_ELEMENT_MASK   (0xFu << KL_MBIST_TAG_ELEMENT_SHIFT)
#define KL_MBIST_TAG_BG_SHIFT       8u
#define KL_MBIST_TAG_BG_MASK        (3u << KL_MBIST_TAG_BG_SHIFT)

/* RESULT */
#define KL_MBIST_RESULT_STATUS_SHIFT    0u
#define KL_MBIST_RESULT_STATUS_MASK     (7u << KL_MBIST_RESULT_STATUS_SHIFT)
#define KL_MBIST_RESULT_VERDICT_SHIFT   4u
#define KL_MBIST_RESULT_VERDICT_MASK    (3u << KL_MBIST_RESULT_VERDICT_SHIFT)
#define KL_MBIST_RESULT_ROWS_USED_SHIFT 8u
#define KL_MBIST_RESULT_ROWS_USED_MASK  (3u << KL_MBIST_RESULT_ROWS_USED_SHIFT)
#define KL_MBIST_RESULT_IOS_USED_SHIFT  12u
#define KL_MBIST_RESULT_IOS_USED_MASK   (3u << KL_MBIST_RESULT_IOS_USED_SHIFT)

/* RESULT.STATUS values */
#define KL_MBIST_ST_NOT_TESTED      0u
#define KL_MBIST_ST_PASSED          1u
#define KL_MBIST_ST_REPAIRED        2u
#define KL_MBIST_ST_NOT_LOADED      3u
#define KL_MBIST_ST_UNREPAIRABLE    4u
#define KL_MBIST_ST_FAILED_REPAIR   5u
#define KL_MBIST_ST_ABORTED         6u

/* RESULT.VERDICT values */
#define KL_MBIST_VERDICT_NONE          0u
#define KL_MBIST_VERDICT_NO_FAIL       1u
#define KL_MBIST_VERDICT_REPAIRABLE    2u
#define KL_MBIST_VERDICT_UNREPAIRABLE  3u

/* SOL_ROW0, SOL_ROW1, REP_ROW0 and REP_ROW1 */
#define KL_MBIST_ROW_ADDR_MASK      0xFFFFu
#define KL_MBIST_ROW_VALID          (1u << 31)
#define KL_MBIST_ROW(addr)          (KL_MBIST_ROW_VALID | ((uint32_t)(addr) & KL_MBIST_ROW_ADDR_MASK))

/* GEOMETRY */
#define KL_MBIST_GEOM_LAST_ADDR_SHIFT  0u
#define KL_MBIST_GEOM_LAST_ADDR_MASK   0xFFFFu
#define KL_MBIST_GEOM_LAST_COL_SHIFT   16u
#define KL_MBIST_GEOM_LAST_COL_MASK    (0x1FFu << KL_MBIST_GEOM_LAST_COL_SHIFT)
#define KL_MBIST_GEOM_SPARE_ROWS_SHIFT 26u
#define KL_MBIST_GEOM_SPARE_ROWS_MASK  (3u << KL_MBIST_GEOM_SPARE_ROWS_SHIFT)
#define KL_MBIST_GEOM_SPARE_IOS_SHIFT  28u
#define KL_MBIST_GEOM_SPARE_IOS_MASK   (3u << KL_MBIST_GEOM_SPARE_IOS_SHIFT)

/* Limits */
#define KL_MBIST_MAX_MEMS           8u
#define KL_MBIST_REF_MEMS           3u
#define KL_MBIST_MAX_ELEMENTS       16u
#define KL_MBIST_MAX_OPS            8u
#define KL_MBIST_REPAIR_WRITE_WAITS 8u

#endif
