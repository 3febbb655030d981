/* Compile-time checks of sw/erf_hd_regs.h against addresses worked out by hand from the hard decoder specification */
#include "erf_hd_regs.h"

/* C99 has no static assertion, so a false condition gives an array of negative size */
#define ERF_HD_CHECK(name, condition) typedef char erf_hd_check_##name[(condition) ? 1 : -1]

/* registers */
ERF_HD_CHECK(id_offset, ERF_HD_REG_ID == 0x000u);
ERF_HD_CHECK(err_mask_offset, ERF_HD_REG_ERR_MASK == 0x024u);
ERF_HD_CHECK(id_value, ERF_HD_ID_VALUE == 0x48444310u);
ERF_HD_CHECK(id_fields,
             ((ERF_HD_ID_IDENTIFIER_VALUE << ERF_HD_ID_IDENTIFIER_SHIFT) |
              (ERF_HD_ID_MAJOR_VALUE << ERF_HD_ID_MAJOR_SHIFT) | (ERF_HD_ID_MINOR_VALUE << ERF_HD_ID_MINOR_SHIFT)) ==
                 ERF_HD_ID_VALUE);
ERF_HD_CHECK(id_masks, (ERF_HD_ID_IDENTIFIER_MASK | ERF_HD_ID_MAJOR_MASK | ERF_HD_ID_MINOR_MASK) == 0xFFFFFFFFu);
ERF_HD_CHECK(build_z256,
             ((256u << ERF_HD_BUILD_CIRC_SHIFT) | (ERF_HD_STALE << ERF_HD_BUILD_STALE_SHIFT) |
              (ERF_HD_GROUPS(256) << ERF_HD_BUILD_GROUPS_SHIFT)) == 0x00246100u);
ERF_HD_CHECK(groups_z64, ERF_HD_GROUPS(64) == 9u);
ERF_HD_CHECK(status_reset, ERF_HD_RESET_STATUS == ERF_HD_STATUS_EMPTY);
ERF_HD_CHECK(err_all,
             (ERF_HD_ERR_TABLE_REFUSED | ERF_HD_ERR_ENABLE_REFUSED | ERF_HD_ERR_LENGTH | ERF_HD_ERR_BAD_ACCESS) ==
                 ERF_HD_ERR_ALL);
ERF_HD_CHECK(iter_cap_reset, ERF_HD_RESET_ITER_CAP == 20u);

/* statistics and windows */
ERF_HD_CHECK(stat_clear, ERF_HD_STAT_CLEAR == 0x028u);
ERF_HD_CHECK(stat_outcome_last, ERF_HD_STAT_OUTCOME(ERF_HD_OUT_LENGTH) == 0x058u);
ERF_HD_CHECK(stat_dropped, ERF_HD_STAT_DROPPED == 0x06Cu);
ERF_HD_CHECK(schedule_last, ERF_HD_SCHEDULE_WORD(ERF_HD_SCHEDULE_ENTRIES - 1u) == 0x17Cu);
ERF_HD_CHECK(column_last, ERF_HD_COLUMN_WORD(ERF_HD_COLUMN_ENTRIES - 1u) == 0x18FCu);
ERF_HD_CHECK(column_entry, ERF_HD_COLUMN_ENTRY_WORD(143, 3) == 0x18FCu);
ERF_HD_CHECK(column_count, ERF_HD_BLOCK_COLUMNS * 4u == ERF_HD_COLUMN_ENTRIES);
ERF_HD_CHECK(column_value, ERF_HD_COLUMN_ENTRY(15, 200) == 0x00000FC8u);
ERF_HD_CHECK(schedule_reset, ERF_HD_RESET_SCHEDULE(0) == 4u && ERF_HD_RESET_SCHEDULE(31) == 3u);

/* status record */
ERF_HD_CHECK(record_outcome, ERF_HD_REC_OUTCOME(0x0000000000060000ull) == ERF_HD_OUT_LENGTH);
ERF_HD_CHECK(record_stop, ERF_HD_REC_STOP(0x0000000000180000ull) == ERF_HD_STOP_ITER_CAP);
ERF_HD_CHECK(record_iterations, ERF_HD_REC_ITERATIONS(0x0000000003E00000ull) == 31u);
ERF_HD_CHECK(record_weight_out, ERF_HD_REC_WEIGHT_OUT(0x1FFF000000000000ull) == 0x1FFFu);
ERF_HD_CHECK(record_beats, ERF_HD_REC_BEATS(0x0000FFFF00000000ull) == ERF_HD_REC_BEATS_MAX);
ERF_HD_CHECK(record_flips_down, ERF_HD_REC_FLIPS_DOWN(0x00000000ABCD0000ull) == 0xABCDu);
