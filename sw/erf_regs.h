/* Suhl-ERF registers, table windows and record formats as seen by firmware */
#ifndef ERF_REGS_H
#define ERF_REGS_H

#include <stdint.h>

/* register offsets */
#define ERF_REG_ID               0x000u
#define ERF_REG_CONFIG           0x004u
#define ERF_REG_CTRL             0x008u
#define ERF_REG_TABLE_VALID      0x00Cu
#define ERF_REG_STATUS           0x010u
#define ERF_REG_ERR_CAUSE        0x014u
#define ERF_REG_ERR_MASK         0x018u
#define ERF_REG_ABORT            0x01Cu
#define ERF_REG_QUARANTINE       0x020u
#define ERF_REG_QUAR_CLEAR       0x024u
#define ERF_REG_ERASED_LIMIT     0x028u
#define ERF_REG_ZERO_LIMIT       0x02Cu
#define ERF_REG_SYND_LIMIT       0x030u
#define ERF_REG_DEC_OFFSET       0x034u
#define ERF_REG_FLAT_LIMIT       0x038u
#define ERF_REG_CYCLE            0x03Cu
#define ERF_REG_CAP(c)           (0x040u + 4u * (uint32_t)(c))
#define ERF_CHANNELS             16u

/* ID, release 1.0 */
#define ERF_ID_VALUE             0x45524610u
#define ERF_ID_IDENTIFIER_SHIFT  8
#define ERF_ID_IDENTIFIER_MASK   0xFFFFFF00u
#define ERF_ID_IDENTIFIER_VALUE  0x00455246u
#define ERF_ID_MAJOR_SHIFT       4
#define ERF_ID_MAJOR_MASK        0x000000F0u
#define ERF_ID_MAJOR_VALUE       1u
#define ERF_ID_MINOR_SHIFT       0
#define ERF_ID_MINOR_MASK        0x0000000Fu
#define ERF_ID_MINOR_VALUE       0u

/* CONFIG */
#define ERF_CONFIG_CIRC_SHIFT        0
#define ERF_CONFIG_CIRC_MASK         0x000003FFu
#define ERF_CONFIG_CONTEXTS_SHIFT    10
#define ERF_CONFIG_CONTEXTS_MASK     0x0000FC00u
#define ERF_CONFIG_SOFT_BITS_SHIFT   16
#define ERF_CONFIG_SOFT_BITS_MASK    0x00030000u
#define ERF_CONFIG_STRIPE_MAX_SHIFT  18
#define ERF_CONFIG_STRIPE_MAX_MASK   0x00FC0000u

/* CTRL */
#define ERF_CTRL_ENABLE          0x00000001u

/* TABLE_VALID */
#define ERF_TABLE_CODE           0x00000001u
#define ERF_TABLE_PROGRAMS       0x00000002u
#define ERF_TABLE_OFFSET_SETS    0x00000004u
#define ERF_TABLE_LLR            0x00000008u
#define ERF_TABLE_BIAS           0x00000010u
#define ERF_TABLE_RETRY          0x00000020u
#define ERF_TABLE_STRIPE         0x00000040u
#define ERF_TABLE_DEFECT         0x00000080u

/* STATUS */
#define ERF_STATUS_IDLE              0x00000001u
#define ERF_STATUS_QUARANTINE        0x00000002u
#define ERF_STATUS_GUARD             0x00000004u
#define ERF_STATUS_BUSY_SHIFT        8
#define ERF_STATUS_BUSY_MASK         0x0000FF00u

/* ERR_CAUSE and ERR_MASK, ERR_CAUSE is write-one-to-clear */
#define ERF_ERR_STALE_TAG        0x00000001u
#define ERF_ERR_SHORT            0x00000002u
#define ERF_ERR_LONG             0x00000004u
#define ERF_ERR_FAIL_STATUS      0x00000008u
#define ERF_ERR_BAD_JOB          0x00000010u
#define ERF_ERR_DRAM             0x00000020u
#define ERF_ERR_ALL              0x0000003Fu

/* ABORT, QUARANTINE, QUAR_CLEAR */
#define ERF_ABORT_TAG_MASK       0x0000FFFFu
#define ERF_QUARANTINE_MASK      0x00FFFFFFu
#define ERF_QUAR_CLEAR_ALL       0x00000001u

/* limits and caps */
#define ERF_ERASED_LIMIT_MASK    0x0000FFFFu
#define ERF_ZERO_LIMIT_MASK      0x0000FFFFu
#define ERF_SYND_LIMIT_MASK      0x0000FFFFu
#define ERF_DEC_OFFSET_MASK      0x00000033u
#define ERF_DEC_OFFSET_B         0x00000003u
#define ERF_DEC_OFFSET_SCALE     0x00000010u
#define ERF_DEC_OFFSET_FINE      0x00000020u
#define ERF_FLAT_LIMIT_MASK      0x0000FFFFu
#define ERF_CAP_MASK             0x0000003Fu

/* reset values */
#define ERF_RESET_STATUS         0x00000001u
/* QUARANTINE takes its reset value from rst_por only and keeps its value through rst */
#define ERF_RESET_QUARANTINE     0x00010000u
#define ERF_RESET_ERASED_LIMIT   0x00000200u
#define ERF_RESET_ZERO_LIMIT     0x00000200u
#define ERF_RESET_SYND_LIMIT     0x0000FFFFu
#define ERF_RESET_DEC_OFFSET     0x00000001u
#define ERF_RESET_CAP            0x00000004u

/* statistics, 32-bit saturating counters, read-only but STAT_CLEAR */
#define ERF_STAT_CLEAR           0x100u
#define ERF_STAT_CLEAR_ALL       0x00000001u
#define ERF_STAT_PAGE_READS      0x104u
#define ERF_STAT_LEVEL_SENSES    0x108u
#define ERF_STAT_RESP_GOOD       0x10Cu
#define ERF_STAT_RESP_SHORT      0x110u
#define ERF_STAT_RESP_LONG       0x114u
#define ERF_STAT_RESP_FAIL       0x118u
#define ERF_STAT_RESP_DROPPED    0x11Cu
#define ERF_STAT_DECODES         0x120u
#define ERF_STAT_DECODE_RESULTS  0x124u
#define ERF_STAT_ITERATIONS      0x128u
#define ERF_STAT_STALLS          0x12Cu
#define ERF_STAT_EARLY           0x130u
#define ERF_STAT_BUF_WAIT        0x134u
#define ERF_STAT_BUF_WAIT_SUM    0x138u
#define ERF_STAT_ERRORS          0x13Cu
#define ERF_STAT_JOBS(outcome)   (0x140u + 4u * (uint32_t)(outcome))
#define ERF_STAT_LATENCY(bin)    (0x160u + 4u * (uint32_t)(bin))
#define ERF_STAT_LATENCY_BINS    16u
#define ERF_STAT_MAX             0xFFFFFFFFu

/* table windows, byte offsets of one 32-bit word */
#define ERF_WIN_PROGRAMS         0x0400u
#define ERF_WIN_OFFSET_SETS      0x0800u
#define ERF_WIN_LLR              0x0A00u
#define ERF_WIN_BIAS             0x0B00u
#define ERF_WIN_RETRY            0x1000u
#define ERF_WIN_CODE_P1          0x2000u
#define ERF_WIN_CODE_P2          0x3000u
#define ERF_WIN_STRIPE           0x4000u
#define ERF_WIN_STRIPE_MEMBER    0x5000u
#define ERF_WIN_DEFECT           0x8000u
#define ERF_WIN_DEFECT_STRIDE    0x2000u

#define ERF_WORD(base, index)    ((uint32_t)(base) + 4u * (uint32_t)(index))

/* half 0 holds step bits 31:0, half 1 bits 63:32 */
#define ERF_PROGRAM_WORD(program, step, half) \
  ERF_WORD(ERF_WIN_PROGRAMS, ((uint32_t)(program) * 16u + (uint32_t)(step)) * 2u + (uint32_t)(half))
#define ERF_OFFSET_SET_WORD(set, page_type) \
  ERF_WORD(ERF_WIN_OFFSET_SETS, (uint32_t)(set) * 4u + (uint32_t)(page_type))
/* byte (class % 4) of the word holds the 5-bit LLR of the class */
#define ERF_LLR_WORD(table, cls) \
  ERF_WORD(ERF_WIN_LLR, (uint32_t)(table) * 4u + (uint32_t)(cls) / 4u)
/* byte (bin % 4) of the word holds the signed amount of the bin */
#define ERF_BIAS_WORD(page_type, threshold, bin) \
  ERF_WORD(ERF_WIN_BIAS, (uint32_t)(page_type) * 16u + (uint32_t)(threshold) * 4u + (uint32_t)(bin) / 4u)
#define ERF_RETRY_WORD(channel, die, plane, page_type) \
  ERF_WORD(ERF_WIN_RETRY, ((uint32_t)(channel) << 6) | ((uint32_t)(die) << 3) | ((uint32_t)(plane) << 2) | \
                          (uint32_t)(page_type))
#define ERF_CODE_P1_WORD(circulant)  ERF_WORD(ERF_WIN_CODE_P1, (circulant))
#define ERF_CODE_P2_WORD(layer, slot) \
  ERF_WORD(ERF_WIN_CODE_P2, (uint32_t)(layer) * 36u + (uint32_t)(slot))
#define ERF_STRIPE_GROUP_WORD(channel, die) \
  ERF_WORD(ERF_WIN_STRIPE, (uint32_t)(channel) * 8u + (uint32_t)(die))
#define ERF_STRIPE_MEMBER_WORD(group, member) \
  ERF_WORD(ERF_WIN_STRIPE_MEMBER, (uint32_t)(group) * 32u + (uint32_t)(member))
/* cells 32 w to 32 w + 31 of defect slot s, cell 32 w in bit 0 */
#define ERF_DEFECT_WORD(s, w) \
  ERF_WORD(ERF_WIN_DEFECT + ERF_WIN_DEFECT_STRIDE * (uint32_t)(s), (w))

/* four signed 8-bit offsets in one word, slot k in bits 8k + 7 : 8k */
#define ERF_OFFSETS(o0, o1, o2, o3) \
  ((uint32_t)(uint8_t)(o0) | ((uint32_t)(uint8_t)(o1) << 8) | ((uint32_t)(uint8_t)(o2) << 16) | \
   ((uint32_t)(uint8_t)(o3) << 24))

/* code table, pass 1 entry */
#define ERF_CODE_COLUMN_SHIFT    0
#define ERF_CODE_COLUMN_MASK     0x000000FFu
#define ERF_CODE_SHIFT_SHIFT     8
#define ERF_CODE_SHIFT_MASK      0x0000FF00u
#define ERF_CODE_LAST            0x00010000u
#define ERF_CODE_P2_POS_MASK     0x0000003Fu
#define ERF_CODE_CIRCULANTS      576u
#define ERF_CODE_LAYER_CIRCS     36u

/* stripe group and member entries */
#define ERF_STRIPE_GROUP_MASK           0x0000001Fu
#define ERF_STRIPE_GROUP_VALID          0x00000100u
#define ERF_STRIPE_MEMBER_CHANNEL_MASK  0x0000000Fu
#define ERF_STRIPE_MEMBER_DIE_SHIFT     4
#define ERF_STRIPE_MEMBER_DIE_MASK      0x00000070u
#define ERF_STRIPE_MEMBER_VALID         0x00000100u
#define ERF_STRIPE_MEMBER_PARITY        0x00000200u

/* step word, 64 bits */
#define ERF_STEP_OPCODE_SHIFT    0
#define ERF_STEP_OPCODE_MASK     0x000000000000000Full
#define ERF_STEP_FAIL_SHIFT      4
#define ERF_STEP_FAIL_MASK       0x00000000000001F0ull
#define ERF_STEP_ITER_SHIFT      9
#define ERF_STEP_ITER_MASK       0x0000000000003E00ull
#define ERF_STEP_LLR_SHIFT       14
#define ERF_STEP_LLR_MASK        0x000000000001C000ull
#define ERF_STEP_ADAPTIVE        0x0000000000020000ull
#define ERF_STEP_OSET_SHIFT      18
#define ERF_STEP_OSET_MASK       0x00000000007C0000ull
#define ERF_STEP_READS_SHIFT     23
#define ERF_STEP_READS_MASK      0x0000000003800000ull
#define ERF_STEP_EXTEND          0x0000000004000000ull
#define ERF_STEP_NEIGHBOR        0x0000000008000000ull
#define ERF_STEP_DELTA_SHIFT     32
#define ERF_STEP_DELTA_MASK      0x000000FF00000000ull
#define ERF_STEP_THR_MASK_SHIFT  40
#define ERF_STEP_THR_MASK_MASK   0x00000F0000000000ull
#define ERF_STEP_SWEEP_SHIFT     44
#define ERF_STEP_SWEEP_MASK      0x000FF00000000000ull
#define ERF_STEP_FAIL_END        16u

#define ERF_OP_END               0u
#define ERF_OP_HARD              1u
#define ERF_OP_SWEEP             2u
#define ERF_OP_SOFT              3u
#define ERF_OP_LLR_CAL           4u
#define ERF_OP_NEIGHBOR          5u
#define ERF_OP_RAID              6u

#define ERF_LLR_HARD             0u
#define ERF_LLR_SOFT3            1u
#define ERF_LLR_SOFT5            2u
#define ERF_LLR_SOFT7            3u
#define ERF_LLR_RAID             4u
#define ERF_LLR_NEIGHBOR         5u
#define ERF_LLR_CALIBRATED       7u

/* job descriptor, three 64-bit beats */
#define ERF_JOB_TAG_SHIFT        0
#define ERF_JOB_PROG_SHIFT       16
#define ERF_JOB_CHAN_SHIFT       20
#define ERF_JOB_DIE_SHIFT        24
#define ERF_JOB_PLANE_SHIFT      28
#define ERF_JOB_PTYPE_SHIFT      30
#define ERF_JOB_BLOCK_SHIFT      32
#define ERF_JOB_WL_SHIFT         48
#define ERF_JOB_BEAT0(tag, program, channel, die, plane, page_type, block, wordline) \
  (((uint64_t)(uint16_t)(tag)) | ((uint64_t)((program) & 0x7u) << ERF_JOB_PROG_SHIFT) | \
   ((uint64_t)((channel) & 0xFu) << ERF_JOB_CHAN_SHIFT) | ((uint64_t)((die) & 0x7u) << ERF_JOB_DIE_SHIFT) | \
   ((uint64_t)((plane) & 0x1u) << ERF_JOB_PLANE_SHIFT) | ((uint64_t)((page_type) & 0x3u) << ERF_JOB_PTYPE_SHIFT) | \
   ((uint64_t)(uint16_t)(block) << ERF_JOB_BLOCK_SHIFT) | ((uint64_t)((wordline) & 0xFFFu) << ERF_JOB_WL_SHIFT))
#define ERF_JOB_DEADLINE_SHIFT   0
#define ERF_JOB_BUDGET_SHIFT     32
#define ERF_JOB_DEFECT_SHIFT     40
#define ERF_JOB_BEAT1(deadline, budget, defect) \
  (((uint64_t)(uint32_t)(deadline)) | ((uint64_t)((budget) & 0x3Fu) << ERF_JOB_BUDGET_SHIFT) | \
   ((uint64_t)((defect) & 0x3u) << ERF_JOB_DEFECT_SHIFT))
#define ERF_JOB_DEFECT_NONE      0u
#define ERF_JOB_DEFECT_SLOT0     1u
#define ERF_JOB_DEFECT_SLOT1     2u
#define ERF_JOB_DRAM_MASK        0x0000FFFFFFFFFFFFull
#define ERF_PAGE_BYTES(circ)     (16u * (uint32_t)(circ))

/* completion record, four 64-bit beats */
#define ERF_CPL_TAG(b0)          ((uint32_t)((b0) & 0xFFFFu))
#define ERF_CPL_OUTCOME(b0)      ((uint32_t)(((b0) >> 16) & 0x7u))
#define ERF_CPL_REASON(b0)       ((uint32_t)(((b0) >> 20) & 0xFu))
#define ERF_CPL_READS(b0)        ((uint32_t)(((b0) >> 24) & 0x3Fu))
#define ERF_CPL_ITERS(b0)        ((uint32_t)(((b0) >> 32) & 0x1Fu))
#define ERF_CPL_WEIGHT_VALID(b0) ((uint32_t)(((b0) >> 37) & 0x1u))
#define ERF_CPL_STEPS(b0)        ((uint32_t)(((b0) >> 40) & 0xFFu))
#define ERF_CPL_WEIGHT(b0)       ((uint32_t)(((b0) >> 48) & 0xFFFFu))
#define ERF_CPL_LATENCY(b1)      ((uint32_t)((b1) & 0xFFFFFFFFu))
#define ERF_CPL_CNT01(b1)        ((uint32_t)(((b1) >> 32) & 0xFFFFu))
#define ERF_CPL_CNT10(b1)        ((uint32_t)(((b1) >> 48) & 0xFFFFu))
#define ERF_CPL_OFFSETS(b2)      ((uint32_t)((b2) & 0xFFFFFFFFu))
#define ERF_CPL_LAST_STEP(b2)    ((uint32_t)(((b2) >> 32) & 0xFu))
#define ERF_CPL_DECODES(b2)      ((uint32_t)(((b2) >> 40) & 0xFFu))
/* trace entry n (0 newest) of beat 3 */
#define ERF_CPL_TRACE_STEP(b3, n)   ((uint32_t)(((b3) >> (8u * (n) + 4u)) & 0xFu))
#define ERF_CPL_TRACE_RESULT(b3, n) ((uint32_t)(((b3) >> (8u * (n))) & 0xFu))
#define ERF_CPL_TRACE_ENTRIES    8u

/* outcomes */
#define ERF_OUT_CORRECTED        0u
#define ERF_OUT_REBUILT          1u
#define ERF_OUT_ERASED           2u
#define ERF_OUT_UNCORRECTABLE    3u
#define ERF_OUT_BAD_JOB          4u
#define ERF_OUT_TIMEOUT          5u
#define ERF_OUT_ABORTED          6u
#define ERF_OUT_DRAM_ERROR       7u

/* reasons */
#define ERF_RSN_NONE             0u
#define ERF_RSN_EXHAUSTED        1u
#define ERF_RSN_BUDGET           2u
#define ERF_RSN_DEAD_DIE         3u
#define ERF_RSN_RAID_MEMBER      4u
#define ERF_RSN_FIELD            5u
#define ERF_RSN_TLAST            6u
#define ERF_RSN_ALIGN            7u
#define ERF_RSN_UNLOADED         8u
#define ERF_RSN_NOT_IN_GROUP     9u
#define ERF_RSN_BAD_STEP         10u

/* step results in the trace */
#define ERF_TRC_DECODE_OK        0u
#define ERF_TRC_DECODE_FAIL      1u
#define ERF_TRC_CRC_FAIL         2u
#define ERF_TRC_PACKET_RERUN     3u
#define ERF_TRC_PACKET_FAIL      4u
#define ERF_TRC_FAIL_STATUS      5u
#define ERF_TRC_ERASED           6u
#define ERF_TRC_ALL_ZERO         7u
#define ERF_TRC_BUDGET           8u
#define ERF_TRC_SWEEP_OK         9u
#define ERF_TRC_SWEEP_EDGE       10u
#define ERF_TRC_EARLY_RAID       11u
#define ERF_TRC_MEMBER_FAIL      12u
#define ERF_TRC_ABANDONED        13u
#define ERF_TRC_CAL_OK           14u
#define ERF_TRC_READ_OK          15u

#endif
