#ifndef BS_LDPC_REGS_H
#define BS_LDPC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define BS_REG_ID               0x000u               /* RO */
#define BS_REG_VERSION          0x004u               /* RO */
#define BS_REG_STATUS           0x008u               /* RO */
#define BS_REG_IRQ_STATUS       0x00Cu               /* RO/W1C */
#define BS_REG_IRQ_ENABLE       0x010u               /* RW */
#define BS_REG_DEC_CFG          0x014u               /* RW, locked */
#define BS_REG_ITER_LIMITS      0x018u               /* RW, locked */
#define BS_REG_ERASED_THRESHOLD 0x01Cu               /* RW, locked */
#define BS_REG_SENSE_TIMEOUT    0x020u               /* RW, locked */
#define BS_REG_LEARN_CFG        0x024u               /* RW, locked */
#define BS_REG_DEFECT_BASE_LO   0x028u               /* RW, locked */
#define BS_REG_DEFECT_BASE_HI   0x02Cu               /* RW, locked */
#define BS_REG_DEFECT_SIZE      0x030u               /* RW, locked */
#define BS_REG_JOB_KEY          0x040u               /* RW */
#define BS_REG_JOB_SUBMIT       0x044u               /* WO */
#define BS_REG_CPL_HEAD         0x048u               /* RO */
#define BS_REG_CPL_POP          0x04Cu               /* WO */
#define BS_REG_MATRIX_COMMIT    0x050u               /* WO */
#define BS_REG_MATRIX_STATUS    0x054u               /* RO */
#define BS_REG_LLR_TABLE(page_type, mode) (0x080u + 16u * (page_type) + 4u * (mode)) /* RW, locked */
#define BS_REG_STAT(n)          (0x100u + 4u * (n))  /* RO */
#define BS_REG_STAT_CLEAR       0x140u               /* WO */
#define BS_REG_DEFECT_REBUILDS  0x144u               /* RO */
#define BS_REG_MATRIX(e)        (0x1000u + 4u * (e)) /* RW */

/* CONSTANTS */
#define BS_ID_VALUE             0x42534C44u
#define BS_VERSION_VALUE        0x00010000u /* release 1.0 */
#define BS_JOB_QUEUE_DEPTH      16u
#define BS_CPL_QUEUE_DEPTH      16u
#define BS_MATRIX_ENTRIES       640u
#define BS_NUM_LAYERS           16u
#define BS_NUM_COLUMNS          144u
#define BS_NUM_STATS            16u /* statistics in the BS_REG_STAT window */

/* STATUS */
#define BS_STATUS_MATRIX_VALID     (1u << 0)
#define BS_STATUS_MATRIX_CHECKING  (1u << 1)
#define BS_STATUS_BUSY             (1u << 2)
#define BS_STATUS_SENSE_FLUSHED    (1u << 3)
#define BS_STATUS_JOB_LEVEL_SHIFT  8u
#define BS_STATUS_JOB_LEVEL_MASK   (0x1Fu << BS_STATUS_JOB_LEVEL_SHIFT)
#define BS_STATUS_CPL_LEVEL_SHIFT  16u
#define BS_STATUS_CPL_LEVEL_MASK   (0x1Fu << BS_STATUS_CPL_LEVEL_SHIFT)

/* VERSION */
#define BS_VERSION_MINOR_SHIFT  0u
#define BS_VERSION_MINOR_MASK   (0xFFFFu << BS_VERSION_MINOR_SHIFT)
#define BS_VERSION_MAJOR_SHIFT  16u
#define BS_VERSION_MAJOR_MASK   (0xFFFFu << BS_VERSION_MAJOR_SHIFT)

/* IRQ_STATUS AND IRQ_ENABLE */
#define BS_IRQ_CPL_PENDING  (1u << 0) /* read only, completion queue not empty */
#define BS_IRQ_MATRIX_ERROR (1u << 1) /* sticky, write one to clear */
#define BS_IRQ_SENSE_ERROR  (1u << 2) /* sticky, write one to clear */
#define BS_IRQ_DEFECT_ERROR (1u << 3) /* sticky, write one to clear */
#define BS_IRQ_ALL          0xFu
#define BS_IRQ_ENABLE_MASK  BS_IRQ_ALL
#define BS_IRQ_ENABLE_RESET 0u

/* DEC_CFG */
#define BS_DEC_CFG_OFFSET_SHIFT  0u
#define BS_DEC_CFG_OFFSET_MASK   (0xFu << BS_DEC_CFG_OFFSET_SHIFT)
#define BS_DEC_CFG_EARLY_TERM    (1u << 8)
#define BS_DEC_CFG_RESET         0x00000101u

/* ITER_LIMITS, each field 1 to 63 */
#define BS_ITER_LIMITS_HARD_SHIFT   0u
#define BS_ITER_LIMITS_SOFT2_SHIFT  8u
#define BS_ITER_LIMITS_SOFT3_SHIFT  16u
#define BS_ITER_LIMITS_MASK_SHIFT   24u
#define BS_ITER_LIMITS_FIELD_MASK   0x3Fu
#define BS_ITER_LIMITS_SHIFT(step)  (8u * (step))
#define BS_ITER_LIMITS_RESET        0x14141414u

/* ERASED_THRESHOLD */
#define BS_ERASED_THRESHOLD_MASK   0x0000FFFFu
#define BS_ERASED_THRESHOLD_RESET  64u

/* SENSE_TIMEOUT, 1 to 2^24-1 cycles */
#define BS_SENSE_TIMEOUT_MASK   0x00FFFFFFu
#define BS_SENSE_TIMEOUT_RESET  0x00100000u

/* LEARN_CFG */
#define BS_LEARN_CFG_RELIABILITY_SHIFT  0u
#define BS_LEARN_CFG_RELIABILITY_MASK   (0xFu << BS_LEARN_CFG_RELIABILITY_SHIFT)
#define BS_LEARN_CFG_PROMOTE_SHIFT      8u
#define BS_LEARN_CFG_PROMOTE_MASK       (0xFu << BS_LEARN_CFG_PROMOTE_SHIFT)
#define BS_LEARN_CFG_AGE_LIMIT_SHIFT    16u
#define BS_LEARN_CFG_AGE_LIMIT_MASK     (0xFu << BS_LEARN_CFG_AGE_LIMIT_SHIFT)
#define BS_LEARN_CFG_RESET              0x00080304u

/* DEFECT TABLE */
#define BS_DEFECT_BASE_LO_MASK   0xFFFFFE00u /* address bits 31:9 */
#define BS_DEFECT_BASE_HI_MASK   0x000000FFu /* address bits 39:32 */
#define BS_DEFECT_BASE_LO_RESET  0u
#define BS_DEFECT_BASE_HI_RESET  0u
#define BS_DEFECT_SIZE_MASK      0x1Fu       /* log2 of the entry count, 0 to 20 */
#define BS_DEFECT_SIZE_MAX       20u
#define BS_DEFECT_SIZE_RESET     10u

/* JOB_KEY */
#define BS_JOB_KEY_MASK            0x3FFFFFFFu
#define BS_JOB_KEY_CODEWORD_SHIFT  0u
#define BS_JOB_KEY_CODEWORD_MASK   (0x3u << BS_JOB_KEY_CODEWORD_SHIFT)
#define BS_JOB_KEY_PAGE_SHIFT      2u
#define BS_JOB_KEY_PAGE_MASK       (0xFFFu << BS_JOB_KEY_PAGE_SHIFT)
#define BS_JOB_KEY_BLOCK_SHIFT     14u
#define BS_JOB_KEY_BLOCK_MASK      (0xFFFu << BS_JOB_KEY_BLOCK_SHIFT)
#define BS_JOB_KEY_DIE_SHIFT       26u
#define BS_JOB_KEY_DIE_MASK        (0xFu << BS_JOB_KEY_DIE_SHIFT)
#define BS_JOB_KEY_RESET           0u
#define BS_JOB_KEY(die, block, page, codeword)                         \
  ((((uint32_t)(die) << BS_JOB_KEY_DIE_SHIFT) & BS_JOB_KEY_DIE_MASK) |     \
   (((uint32_t)(block) << BS_JOB_KEY_BLOCK_SHIFT) & BS_JOB_KEY_BLOCK_MASK) | \
   (((uint32_t)(page) << BS_JOB_KEY_PAGE_SHIFT) & BS_JOB_KEY_PAGE_MASK) |    \
   (((uint32_t)(codeword) << BS_JOB_KEY_CODEWORD_SHIFT) & BS_JOB_KEY_CODEWORD_MASK))

/* JOB_SUBMIT */
#define BS_JOB_SUBMIT_TAG_SHIFT         0u
#define BS_JOB_SUBMIT_TAG_MASK          (0xFFu << BS_JOB_SUBMIT_TAG_SHIFT)
#define BS_JOB_SUBMIT_PAGE_TYPE_SHIFT   8u
#define BS_JOB_SUBMIT_PAGE_TYPE_MASK    (0x3u << BS_JOB_SUBMIT_PAGE_TYPE_SHIFT)
#define BS_JOB_SUBMIT_FIRST_STEP_SHIFT  12u
#define BS_JOB_SUBMIT_FIRST_STEP_MASK   (0x3u << BS_JOB_SUBMIT_FIRST_STEP_SHIFT)
#define BS_JOB_SUBMIT_LAST_STEP_SHIFT   14u
#define BS_JOB_SUBMIT_LAST_STEP_MASK    (0x3u << BS_JOB_SUBMIT_LAST_STEP_SHIFT)
#define BS_JOB_SUBMIT_LEARN             (1u << 16)
#define BS_JOB_SUBMIT(tag, page_type, first_step, last_step, learn)                          \
  ((((uint32_t)(tag) << BS_JOB_SUBMIT_TAG_SHIFT) & BS_JOB_SUBMIT_TAG_MASK) |                 \
   (((uint32_t)(page_type) << BS_JOB_SUBMIT_PAGE_TYPE_SHIFT) & BS_JOB_SUBMIT_PAGE_TYPE_MASK) | \
   (((uint32_t)(first_step) << BS_JOB_SUBMIT_FIRST_STEP_SHIFT) &                             \
    BS_JOB_SUBMIT_FIRST_STEP_MASK) |                                                         \
   (((uint32_t)(last_step) << BS_JOB_SUBMIT_LAST_STEP_SHIFT) & BS_JOB_SUBMIT_LAST_STEP_MASK) | \
   ((learn) ? BS_JOB_SUBMIT_LEARN : 0u))

/* PAGE TYPES */
#define BS_PAGE_LOWER   0u
#define BS_PAGE_MIDDLE  1u
#define BS_PAGE_UPPER   2u
#define BS_PAGE_TOP     3u

/* ESCALATION STEPS */
#define BS_STEP_HARD    0u
#define BS_STEP_SOFT2   1u
#define BS_STEP_SOFT3   2u
#define BS_STEP_MASK    3u

/* READ MODES, the m index of LLR_TABLE */
#define BS_MODE_HARD    0u
#define BS_MODE_SOFT2   1u
#define BS_MODE_SOFT3   2u

/* LLR_TABLE, entry i in bits 4i+3:4i, 4-bit two's complement from -7 to 7 */
/* entries 0 to 1 of hard, 0 to 3 of 2-bit and 0 to 7 of 3-bit tables, other bits reserved */
#define BS_LLR_ENTRY_SHIFT(i)  (4u * (i))
#define BS_LLR_ENTRY_MASK(i)   (0xFu << BS_LLR_ENTRY_SHIFT(i))
#define BS_LLR_HARD_RESET      0x000000C4u
#define BS_LLR_SOFT2_RESET     0x0000EA26u
#define BS_LLR_SOFT3_RESET     0xFDCB1345u

/* MATRIX_STATUS */
#define BS_MATRIX_STATUS_VALID        (1u << 0)
#define BS_MATRIX_STATUS_CHECKING     (1u << 1)
#define BS_MATRIX_STATUS_ERROR_SHIFT  4u
#define BS_MATRIX_STATUS_ERROR_MASK   (0xFu << BS_MATRIX_STATUS_ERROR_SHIFT)
#define BS_MATRIX_STATUS_EDGES_SHIFT  16u
#define BS_MATRIX_STATUS_EDGES_MASK   (0x3FFu << BS_MATRIX_STATUS_EDGES_SHIFT)

/* MATRIX CHECK ERRORS */
#define BS_MATRIX_ERROR_NONE           0u
#define BS_MATRIX_ERROR_LAYERS         1u /* fewer than 16 layers in 640 entries */
#define BS_MATRIX_ERROR_LAYER_SIZE     2u /* a layer of fewer than 8 or more than 48 edges */
#define BS_MATRIX_ERROR_COLUMN_RANGE   3u /* a column of 144 or more */
#define BS_MATRIX_ERROR_COLUMN_TWICE   4u /* a column twice in one layer */
#define BS_MATRIX_ERROR_COLUMN_UNUSED  5u /* a column in no layer */
#define BS_MATRIX_ERROR_COLUMN_WEIGHT  6u /* a column in more than four layers */

/* MATRIX ENTRY */
#define BS_MATRIX_COLUMN_SHIFT  0u
#define BS_MATRIX_COLUMN_MASK   (0xFFu << BS_MATRIX_COLUMN_SHIFT)
#define BS_MATRIX_SHIFT_SHIFT   8u
#define BS_MATRIX_SHIFT_MASK    (0xFFu << BS_MATRIX_SHIFT_SHIFT)
#define BS_MATRIX_LAST          (1u << 16)
#define BS_MATRIX_ENTRY(column, shift, last)                                  \
  ((((uint32_t)(column) << BS_MATRIX_COLUMN_SHIFT) & BS_MATRIX_COLUMN_MASK) | \
   (((uint32_t)(shift) << BS_MATRIX_SHIFT_SHIFT) & BS_MATRIX_SHIFT_MASK) |    \
   ((last) ? BS_MATRIX_LAST : 0u))

/* COMPLETION ENTRY */
#define BS_CPL_TAG_SHIFT         0u
#define BS_CPL_TAG_MASK          (0xFFu << BS_CPL_TAG_SHIFT)
#define BS_CPL_STATUS_SHIFT      8u
#define BS_CPL_STATUS_MASK       (0xFu << BS_CPL_STATUS_SHIFT)
#define BS_CPL_STEP_SHIFT        12u
#define BS_CPL_STEP_MASK         (0x3u << BS_CPL_STEP_SHIFT)
#define BS_CPL_ITERATIONS_SHIFT  14u
#define BS_CPL_ITERATIONS_MASK   (0x3Fu << BS_CPL_ITERATIONS_SHIFT)
#define BS_CPL_MASK_APPLIED      (1u << 20)
#define BS_CPL_CRC_FAILED        (1u << 21)
#define BS_CPL_LEARNED           (1u << 22)
#define BS_CPL_DEFECT_BAD        (1u << 23)

/* COMPLETION STATUS CODES */
#define BS_CPL_STATUS_OK             0u
#define BS_CPL_STATUS_ERASED         1u
#define BS_CPL_STATUS_UNCORRECTABLE  2u
#define BS_CPL_STATUS_TRUNCATED      3u
#define BS_CPL_STATUS_OVERRUN        4u
#define BS_CPL_STATUS_TIMEOUT        5u

/* STATISTICS, the n index of STAT */
#define BS_STAT_JOBS_DONE      0u
#define BS_STAT_DECODES        1u
#define BS_STAT_DECODE_FAILS   2u
#define BS_STAT_CRC_FAILS      3u
#define BS_STAT_ITERATIONS     4u
#define BS_STAT_STALL_CYCLES   5u
#define BS_STAT_ERASED         6u
#define BS_STAT_TRUNCATED      7u
#define BS_STAT_OVERRUN        8u
#define BS_STAT_TIMEOUT        9u
#define BS_STAT_TID_DROPS      10u
#define BS_STAT_DEFECT_BAD     11u
#define BS_STAT_DEFECT_HITS    12u
#define BS_STAT_DEFECT_MISSES  13u
#define BS_STAT_LEARN_COMMITS  14u
#define BS_STAT_LEARN_ERRORS   15u
#define BS_STAT_DEFECT_REBUILDS 16u /* read at BS_REG_DEFECT_REBUILDS */

#endif
