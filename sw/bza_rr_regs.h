/* Bzura-RR register map */

#ifndef BZA_RR_REGS_H
#define BZA_RR_REGS_H

#include <stdint.h>

/* Register offsets */
#define BZA_RR_REG_ID                0x000u
#define BZA_RR_REG_CTRL              0x004u
#define BZA_RR_REG_STATUS            0x008u
#define BZA_RR_REG_RETRY_STEPS       0x00Cu
#define BZA_RR_REG_RETRY_MAX         0x010u
#define BZA_RR_REG_SOFT_READS        0x014u
#define BZA_RR_REG_HARD_MAG          0x018u
#define BZA_RR_REG_OFFSET            0x01Cu
#define BZA_RR_REG_ITER              0x020u
#define BZA_RR_REG_HIST_ADDR         0x024u
#define BZA_RR_REG_HIST_DATA         0x028u
#define BZA_RR_REG_IRQ_STATUS        0x030u
#define BZA_RR_REG_IRQ_ENABLE        0x034u
#define BZA_RR_REG_ERRLOG_STATUS     0x038u
#define BZA_RR_REG_ERRLOG_HEAD0      0x03Cu
#define BZA_RR_REG_ERRLOG_HEAD1      0x040u
#define BZA_RR_REG_ERRLOG_POP        0x044u
#define BZA_RR_REG_DELTA(p)          (0x080u + 4u * (p))
#define BZA_RR_REG_LLR_LO(p)         (0x0A0u + 8u * (p))
#define BZA_RR_REG_LLR_HI(p)         (0x0A4u + 8u * (p))
#define BZA_RR_REG_CNT_REQUESTS      0x100u
#define BZA_RR_REG_CNT_READS         0x104u
#define BZA_RR_REG_CNT_RETRY_OK      0x108u
#define BZA_RR_REG_CNT_SOFT_OK       0x10Cu
#define BZA_RR_REG_CNT_UNCORRECTABLE 0x110u
#define BZA_RR_REG_CNT_READ_FAIL     0x114u
#define BZA_RR_REG_CNT_DECODES       0x118u
#define BZA_RR_REG_CNT_ITERATIONS    0x11Cu
#define BZA_RR_REG_CNT_CORRECTED     0x120u
#define BZA_RR_REG_CNT_STRAY_BEATS   0x124u
#define BZA_RR_REG_CNT_RESET_BURSTS  0x128u
#define BZA_RR_REG_CNT_HISTORY_HITS  0x12Cu
#define BZA_RR_REG_RETRY(p, s)       (0x400u + 64u * (p) + 4u * (s))
#define BZA_RR_COUNTERS              12u
#define BZA_RR_PAGE_TYPES            4u
#define BZA_RR_RETRY_STEPS_MAX       16u
#define BZA_RR_HIST_ENTRIES          256u

/* ID */
#define BZA_RR_ID_VALUE 0xB2A77201u

/* CTRL */
#define BZA_RR_CTRL_ENABLE_SHIFT         0u
#define BZA_RR_CTRL_ENABLE_MASK          0x00000001u
#define BZA_RR_CTRL_CLEAR_COUNTERS_SHIFT 8u
#define BZA_RR_CTRL_CLEAR_COUNTERS_MASK  0x00000100u
#define BZA_RR_CTRL_HIST_CLEAR_SHIFT     9u
#define BZA_RR_CTRL_HIST_CLEAR_MASK      0x00000200u
#define BZA_RR_CTRL_RESET                0x00000001u

/* STATUS */
#define BZA_RR_STATUS_FL_SEEN_SHIFT     0u
#define BZA_RR_STATUS_FL_SEEN_MASK      0x00000001u
#define BZA_RR_STATUS_IDLE_SHIFT        1u
#define BZA_RR_STATUS_IDLE_MASK         0x00000002u
#define BZA_RR_STATUS_JOBS_IN_USE_SHIFT 16u
#define BZA_RR_STATUS_JOBS_IN_USE_MASK  0x001F0000u

/* RETRY_STEPS: 1 to 16 */
#define BZA_RR_RETRY_STEPS_MASK  0x0000001Fu
#define BZA_RR_RETRY_STEPS_RESET 16u

/* RETRY_MAX */
#define BZA_RR_RETRY_MAX_MASK  0x0000000Fu
#define BZA_RR_RETRY_MAX_RESET 15u

/* SOFT_READS: 0, 3, 5 or 7, and only where every LLR row keeps the LLR rule */
#define BZA_RR_SOFT_READS_MASK  0x00000007u
#define BZA_RR_SOFT_READS_RESET 7u

/* HARD_MAG: 1 to 15 */
#define BZA_RR_HARD_MAG_MASK  0x0000000Fu
#define BZA_RR_HARD_MAG_RESET 8u

/* OFFSET */
#define BZA_RR_OFFSET_MASK  0x00000003u
#define BZA_RR_OFFSET_RESET 1u

/* ITER: both limits 1 to 31 */
#define BZA_RR_ITER_HARD_SHIFT 0u
#define BZA_RR_ITER_HARD_MASK  0x0000001Fu
#define BZA_RR_ITER_SOFT_SHIFT 8u
#define BZA_RR_ITER_SOFT_MASK  0x00001F00u
#define BZA_RR_ITER_RESET      0x0000140Au

/* HIST_ADDR and HIST_DATA */
#define BZA_RR_HIST_ADDR_MASK       0x000000FFu
#define BZA_RR_HIST_DATA_MASK       0x0000000Fu
#define BZA_RR_HIST_INDEX(die, page) (4u * (die) + (page))

/* IRQ_STATUS and IRQ_ENABLE */
#define BZA_RR_IRQ_ERRLOG_SHIFT          0u
#define BZA_RR_IRQ_ERRLOG_MASK           0x00000001u
#define BZA_RR_IRQ_ERRLOG_OVERFLOW_SHIFT 1u
#define BZA_RR_IRQ_ERRLOG_OVERFLOW_MASK  0x00000002u
#define BZA_RR_IRQ_UNCORRECTABLE_SHIFT   2u
#define BZA_RR_IRQ_UNCORRECTABLE_MASK    0x00000004u
#define BZA_RR_IRQ_READ_FAIL_SHIFT       3u
#define BZA_RR_IRQ_READ_FAIL_MASK        0x00000008u
#define BZA_RR_IRQ_ALL_MASK              0x0000000Fu

/* ERRLOG_STATUS */
#define BZA_RR_ERRLOG_STATUS_ENTRIES_SHIFT  0u
#define BZA_RR_ERRLOG_STATUS_ENTRIES_MASK   0x0000001Fu
#define BZA_RR_ERRLOG_STATUS_OVERFLOW_SHIFT 8u
#define BZA_RR_ERRLOG_STATUS_OVERFLOW_MASK  0x00000100u
#define BZA_RR_ERRLOG_DEPTH                 16u

/* ERRLOG_HEAD0 */
#define BZA_RR_ERRLOG_HEAD0_CODE_SHIFT 0u
#define BZA_RR_ERRLOG_HEAD0_CODE_MASK  0x0000001Fu

/* ERRLOG_POP */
#define BZA_RR_ERRLOG_POP_POP_SHIFT            0u
#define BZA_RR_ERRLOG_POP_POP_MASK             0x00000001u
#define BZA_RR_ERRLOG_POP_CLEAR_OVERFLOW_SHIFT 1u
#define BZA_RR_ERRLOG_POP_CLEAR_OVERFLOW_MASK  0x00000002u

/* Error codes */
#define BZA_RR_ERR_STRAY         1u
#define BZA_RR_ERR_LENGTH        2u
#define BZA_RR_ERR_READ_FAIL     3u
#define BZA_RR_ERR_UNCORRECTABLE 4u

/* Error details */
#define BZA_RR_DETAIL_TAG_SHIFT      0u
#define BZA_RR_DETAIL_TAG_MASK       0x0000007Fu
#define BZA_RR_DETAIL_BEATS_SHIFT    8u
#define BZA_RR_DETAIL_BEATS_MASK     0x00007F00u
#define BZA_RR_DETAIL_JOB_SHIFT      0u
#define BZA_RR_DETAIL_JOB_MASK       0x0000000Fu
#define BZA_RR_DETAIL_HOST_TAG_SHIFT 16u
#define BZA_RR_DETAIL_HOST_TAG_MASK  0xFFFF0000u

/* DELTA[p] */
#define BZA_RR_DELTA1_SHIFT 0u
#define BZA_RR_DELTA1_MASK  0x0000007Fu
#define BZA_RR_DELTA2_SHIFT 8u
#define BZA_RR_DELTA2_MASK  0x00007F00u
#define BZA_RR_DELTA3_SHIFT 16u
#define BZA_RR_DELTA3_MASK  0x007F0000u
#define BZA_RR_DELTA_RESET  0x000C0804u

/* LLR_LO[p] and LLR_HI[p]: one signed 5-bit LLR a byte, -15 to +15. While
   SOFT_READS is not 0, count 0 must stay positive and count SOFT_READS negative */
#define BZA_RR_LLR_SHIFT(n)   (8u * ((n) & 3u))
#define BZA_RR_LLR_FIELD_MASK 0x1Fu
#define BZA_RR_LLR_MASK       0x1F1F1F1Fu
#define BZA_RR_LLR_REFUSED    0x10u
#define BZA_RR_LLR_LO_RESET   0x0104070Cu
#define BZA_RR_LLR_HI_RESET   0x14191C1Fu

/* Result status */
#define BZA_RR_RESULT_RETRY_OK      0u
#define BZA_RR_RESULT_SOFT_OK       1u
#define BZA_RR_RESULT_UNCORRECTABLE 2u
#define BZA_RR_RESULT_READ_FAIL     3u

/* RETRY[p][s]: offset k in bits 8k + 7 to 8k */
#define BZA_RR_RETRY_OFFSET_SHIFT(k) (8u * (k))
#define BZA_RR_RETRY_OFFSET_MASK(k)  (0xFFu << (8u * (k)))

/* Field access */
#define BZA_RR_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define BZA_RR_FIELD_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

#endif /* BZA_RR_REGS_H */
