/* Hard decoder registers, table windows and status record as seen by firmware */
#ifndef ERF_HD_REGS_H
#define ERF_HD_REGS_H

#include <stdint.h>

/* register offsets */
#define ERF_HD_REG_ID              0x000u
#define ERF_HD_REG_BUILD           0x004u
#define ERF_HD_REG_CTRL            0x008u
#define ERF_HD_REG_STATUS          0x00Cu
#define ERF_HD_REG_CODE_VALID      0x010u
#define ERF_HD_REG_ITER_CAP        0x014u
#define ERF_HD_REG_ERASED_LIMIT    0x018u
#define ERF_HD_REG_ZERO_LIMIT      0x01Cu
#define ERF_HD_REG_ERR_CAUSE       0x020u
#define ERF_HD_REG_ERR_MASK        0x024u

/* ID, release 1.0 */
#define ERF_HD_ID_VALUE                0x48444310u
#define ERF_HD_ID_IDENTIFIER_SHIFT     8
#define ERF_HD_ID_IDENTIFIER_MASK      0xFFFFFF00u
#define ERF_HD_ID_IDENTIFIER_VALUE     0x00484443u
#define ERF_HD_ID_MAJOR_SHIFT          4
#define ERF_HD_ID_MAJOR_MASK           0x000000F0u
#define ERF_HD_ID_MAJOR_VALUE          1u
#define ERF_HD_ID_MINOR_SHIFT          0
#define ERF_HD_ID_MINOR_MASK           0x0000000Fu
#define ERF_HD_ID_MINOR_VALUE          0u

/* BUILD */
#define ERF_HD_BUILD_CIRC_SHIFT        0
#define ERF_HD_BUILD_CIRC_MASK         0x000001FFu
#define ERF_HD_BUILD_STALE_SHIFT       12
#define ERF_HD_BUILD_STALE_MASK        0x0000F000u
#define ERF_HD_BUILD_GROUPS_SHIFT      16
#define ERF_HD_BUILD_GROUPS_MASK       0x003F0000u
#define ERF_HD_STALE                   6u
/* core groups of 1,024 cells in a codeword of 144 Z cells */
#define ERF_HD_GROUPS(circ)            (144u * (uint32_t)(circ) / 1024u)

/* CTRL */
#define ERF_HD_CTRL_ENABLE             0x00000001u

/* STATUS */
#define ERF_HD_STATUS_ENABLED          0x00000001u
#define ERF_HD_STATUS_CODE_VALID       0x00000002u
#define ERF_HD_STATUS_EMPTY            0x00000004u
#define ERF_HD_STATUS_FRAMES_SHIFT     4
#define ERF_HD_STATUS_FRAMES_MASK      0x00000070u

/* CODE_VALID, cleared by every accepted column write */
#define ERF_HD_CODE_VALID_LOADED       0x00000001u

/* settings */
#define ERF_HD_ITER_CAP_MASK           0x0000001Fu
#define ERF_HD_ERASED_LIMIT_MASK       0x0000FFFFu
#define ERF_HD_ZERO_LIMIT_MASK         0x0000FFFFu

/* ERR_CAUSE and ERR_MASK, ERR_CAUSE is write-one-to-clear */
#define ERF_HD_ERR_TABLE_REFUSED       0x00000001u
#define ERF_HD_ERR_ENABLE_REFUSED      0x00000002u
#define ERF_HD_ERR_LENGTH              0x00000004u
#define ERF_HD_ERR_BAD_ACCESS          0x00000008u
#define ERF_HD_ERR_ALL                 0x0000000Fu

/* reset values */
#define ERF_HD_RESET_STATUS            0x00000004u
#define ERF_HD_RESET_ITER_CAP          0x00000014u
#define ERF_HD_RESET_ERASED_LIMIT      0x00000200u
#define ERF_HD_RESET_ZERO_LIMIT        0x00000200u
#define ERF_HD_RESET_THRESHOLD_FIRST   4u
#define ERF_HD_RESET_THRESHOLD         3u
#define ERF_HD_RESET_SCHEDULE(i) \
  ((uint32_t)(i) == 0u ? ERF_HD_RESET_THRESHOLD_FIRST : ERF_HD_RESET_THRESHOLD)

/* statistics, 32-bit saturating counters, read-only, cleared by any write to STAT_CLEAR */
#define ERF_HD_STAT_CLEAR              0x028u
#define ERF_HD_STAT_ITERATIONS         0x060u
#define ERF_HD_STAT_IN_STALL           0x064u
#define ERF_HD_STAT_OUT_HOLD           0x068u
#define ERF_HD_STAT_DROPPED            0x06Cu
#define ERF_HD_STAT_MAX                0xFFFFFFFFu

/* windows, byte offsets of one 32-bit word */
#define ERF_HD_WIN_STAT_OUTCOME        0x0040u
#define ERF_HD_WIN_SCHEDULE            0x0100u
#define ERF_HD_WIN_COLUMN              0x1000u
#define ERF_HD_OUTCOMES                7u
#define ERF_HD_SCHEDULE_ENTRIES        32u
#define ERF_HD_COLUMN_ENTRIES          576u
#define ERF_HD_BLOCK_COLUMNS           144u
#define ERF_HD_LAYERS                  16u

#define ERF_HD_WORD(base, index)       ((uint32_t)(base) + 4u * (uint32_t)(index))
#define ERF_HD_STAT_OUTCOME(outcome)   ERF_HD_WORD(ERF_HD_WIN_STAT_OUTCOME, (outcome))
#define ERF_HD_SCHEDULE_WORD(iteration) ERF_HD_WORD(ERF_HD_WIN_SCHEDULE, (iteration))
#define ERF_HD_COLUMN_WORD(entry)      ERF_HD_WORD(ERF_HD_WIN_COLUMN, (entry))
/* entry k of block column c, in any order of k */
#define ERF_HD_COLUMN_ENTRY_WORD(column, k) \
  ERF_HD_COLUMN_WORD((uint32_t)(column) * 4u + (uint32_t)(k))

/* SCHEDULE entry */
#define ERF_HD_SCHEDULE_THRESHOLD_MASK 0x00000007u

/* COLUMN entry, the shift reads back modulo Z */
#define ERF_HD_COLUMN_SHIFT_SHIFT      0
#define ERF_HD_COLUMN_SHIFT_MASK       0x000000FFu
#define ERF_HD_COLUMN_LAYER_SHIFT      8
#define ERF_HD_COLUMN_LAYER_MASK       0x00000F00u
#define ERF_HD_COLUMN_ENTRY(layer, shift) \
  ((((uint32_t)(layer) << ERF_HD_COLUMN_LAYER_SHIFT) & ERF_HD_COLUMN_LAYER_MASK) | \
   (((uint32_t)(shift) << ERF_HD_COLUMN_SHIFT_SHIFT) & ERF_HD_COLUMN_SHIFT_MASK))

/* outcomes */
#define ERF_HD_OUT_CLEAN               0u
#define ERF_HD_OUT_CORRECTED           1u
#define ERF_HD_OUT_UNCORRECTABLE       2u
#define ERF_HD_OUT_CRC_MISMATCH        3u
#define ERF_HD_OUT_ERASED              4u
#define ERF_HD_OUT_ALL_ZERO            5u
#define ERF_HD_OUT_LENGTH              6u

/* stop rules */
#define ERF_HD_STOP_NONE               0u
#define ERF_HD_STOP_ZERO_SYNDROME      1u
#define ERF_HD_STOP_NO_PROGRESS        2u
#define ERF_HD_STOP_ITER_CAP           3u

/* stream sideband: TUSER bit 0 flags the first beat, the input tag and the output record follow it */
#define ERF_HD_TUSER_FIRST             0x1u
#define ERF_HD_TUSER_TAG_SHIFT         1
#define ERF_HD_TUSER_RECORD_SHIFT      1

/*
 * Status record, m_cw_tuser[128:1] of the last beat. Positions count from record bit 0. Firmware that keeps the
 * record as two 64-bit words passes bits 63:0 as lo and bits 127:64 as hi.
 */
#define ERF_HD_REC_TAG_SHIFT           0
#define ERF_HD_REC_TAG_WIDTH           16
#define ERF_HD_REC_OUTCOME_SHIFT       16
#define ERF_HD_REC_OUTCOME_WIDTH       3
#define ERF_HD_REC_STOP_SHIFT          19
#define ERF_HD_REC_STOP_WIDTH          2
#define ERF_HD_REC_ITERATIONS_SHIFT    21
#define ERF_HD_REC_ITERATIONS_WIDTH    5
#define ERF_HD_REC_WEIGHT_IN_SHIFT     32
#define ERF_HD_REC_WEIGHT_IN_WIDTH     13
#define ERF_HD_REC_WEIGHT_OUT_SHIFT    48
#define ERF_HD_REC_WEIGHT_OUT_WIDTH    13
#define ERF_HD_REC_FLIPS_UP_SHIFT      64
#define ERF_HD_REC_FLIPS_UP_WIDTH      16
#define ERF_HD_REC_FLIPS_DOWN_SHIFT    80
#define ERF_HD_REC_FLIPS_DOWN_WIDTH    16
#define ERF_HD_REC_BEATS_SHIFT         96
#define ERF_HD_REC_BEATS_WIDTH         16
#define ERF_HD_REC_BEATS_MAX           0xFFFFu

#define ERF_HD_REC_BITS(word, shift, width) \
  ((uint32_t)(((uint64_t)(word) >> (shift)) & ((1ull << (width)) - 1ull)))
#define ERF_HD_REC_TAG(lo)        ERF_HD_REC_BITS(lo, ERF_HD_REC_TAG_SHIFT, ERF_HD_REC_TAG_WIDTH)
#define ERF_HD_REC_OUTCOME(lo)    ERF_HD_REC_BITS(lo, ERF_HD_REC_OUTCOME_SHIFT, ERF_HD_REC_OUTCOME_WIDTH)
#define ERF_HD_REC_STOP(lo)       ERF_HD_REC_BITS(lo, ERF_HD_REC_STOP_SHIFT, ERF_HD_REC_STOP_WIDTH)
#define ERF_HD_REC_ITERATIONS(lo) ERF_HD_REC_BITS(lo, ERF_HD_REC_ITERATIONS_SHIFT, ERF_HD_REC_ITERATIONS_WIDTH)
#define ERF_HD_REC_WEIGHT_IN(lo)  ERF_HD_REC_BITS(lo, ERF_HD_REC_WEIGHT_IN_SHIFT, ERF_HD_REC_WEIGHT_IN_WIDTH)
#define ERF_HD_REC_WEIGHT_OUT(lo) ERF_HD_REC_BITS(lo, ERF_HD_REC_WEIGHT_OUT_SHIFT, ERF_HD_REC_WEIGHT_OUT_WIDTH)
#define ERF_HD_REC_FLIPS_UP(hi)   ERF_HD_REC_BITS(hi, ERF_HD_REC_FLIPS_UP_SHIFT - 64, ERF_HD_REC_FLIPS_UP_WIDTH)
#define ERF_HD_REC_FLIPS_DOWN(hi) ERF_HD_REC_BITS(hi, ERF_HD_REC_FLIPS_DOWN_SHIFT - 64, ERF_HD_REC_FLIPS_DOWN_WIDTH)
#define ERF_HD_REC_BEATS(hi)      ERF_HD_REC_BITS(hi, ERF_HD_REC_BEATS_SHIFT - 64, ERF_HD_REC_BEATS_WIDTH)

#endif
