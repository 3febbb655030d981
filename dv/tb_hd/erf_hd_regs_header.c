/* The values of sw/erf_hd_regs.h by macro name, for the hard decoder's register test through DPI-C */
#include <stdint.h>
#include <string.h>

#include "../../sw/erf_hd_regs.h"

#ifdef __cplusplus
#define ERF_HD_DPI extern "C"
#else
#define ERF_HD_DPI
#endif

struct erf_hd_header_constant {
  const char *name;
  unsigned long long value;
};

#define ERF_HD_CONSTANT(macro) {#macro, (unsigned long long)(macro)}

static const struct erf_hd_header_constant erf_hd_header_constants[] = {
    ERF_HD_CONSTANT(ERF_HD_REG_ID),
    ERF_HD_CONSTANT(ERF_HD_REG_BUILD),
    ERF_HD_CONSTANT(ERF_HD_REG_CTRL),
    ERF_HD_CONSTANT(ERF_HD_REG_STATUS),
    ERF_HD_CONSTANT(ERF_HD_REG_CODE_VALID),
    ERF_HD_CONSTANT(ERF_HD_REG_ITER_CAP),
    ERF_HD_CONSTANT(ERF_HD_REG_ERASED_LIMIT),
    ERF_HD_CONSTANT(ERF_HD_REG_ZERO_LIMIT),
    ERF_HD_CONSTANT(ERF_HD_REG_ERR_CAUSE),
    ERF_HD_CONSTANT(ERF_HD_REG_ERR_MASK),
    ERF_HD_CONSTANT(ERF_HD_ID_VALUE),
    ERF_HD_CONSTANT(ERF_HD_ID_IDENTIFIER_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_ID_IDENTIFIER_MASK),
    ERF_HD_CONSTANT(ERF_HD_ID_IDENTIFIER_VALUE),
    ERF_HD_CONSTANT(ERF_HD_ID_MAJOR_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_ID_MAJOR_MASK),
    ERF_HD_CONSTANT(ERF_HD_ID_MAJOR_VALUE),
    ERF_HD_CONSTANT(ERF_HD_ID_MINOR_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_ID_MINOR_MASK),
    ERF_HD_CONSTANT(ERF_HD_ID_MINOR_VALUE),
    ERF_HD_CONSTANT(ERF_HD_BUILD_CIRC_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_BUILD_CIRC_MASK),
    ERF_HD_CONSTANT(ERF_HD_BUILD_STALE_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_BUILD_STALE_MASK),
    ERF_HD_CONSTANT(ERF_HD_BUILD_GROUPS_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_BUILD_GROUPS_MASK),
    ERF_HD_CONSTANT(ERF_HD_STALE),
    ERF_HD_CONSTANT(ERF_HD_CTRL_ENABLE),
    ERF_HD_CONSTANT(ERF_HD_STATUS_ENABLED),
    ERF_HD_CONSTANT(ERF_HD_STATUS_CODE_VALID),
    ERF_HD_CONSTANT(ERF_HD_STATUS_EMPTY),
    ERF_HD_CONSTANT(ERF_HD_STATUS_FRAMES_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_STATUS_FRAMES_MASK),
    ERF_HD_CONSTANT(ERF_HD_CODE_VALID_LOADED),
    ERF_HD_CONSTANT(ERF_HD_ITER_CAP_MASK),
    ERF_HD_CONSTANT(ERF_HD_ERASED_LIMIT_MASK),
    ERF_HD_CONSTANT(ERF_HD_ZERO_LIMIT_MASK),
    ERF_HD_CONSTANT(ERF_HD_ERR_TABLE_REFUSED),
    ERF_HD_CONSTANT(ERF_HD_ERR_ENABLE_REFUSED),
    ERF_HD_CONSTANT(ERF_HD_ERR_LENGTH),
    ERF_HD_CONSTANT(ERF_HD_ERR_BAD_ACCESS),
    ERF_HD_CONSTANT(ERF_HD_ERR_ALL),
    ERF_HD_CONSTANT(ERF_HD_RESET_STATUS),
    ERF_HD_CONSTANT(ERF_HD_RESET_ITER_CAP),
    ERF_HD_CONSTANT(ERF_HD_RESET_ERASED_LIMIT),
    ERF_HD_CONSTANT(ERF_HD_RESET_ZERO_LIMIT),
    ERF_HD_CONSTANT(ERF_HD_RESET_THRESHOLD_FIRST),
    ERF_HD_CONSTANT(ERF_HD_RESET_THRESHOLD),
    ERF_HD_CONSTANT(ERF_HD_STAT_CLEAR),
    ERF_HD_CONSTANT(ERF_HD_STAT_ITERATIONS),
    ERF_HD_CONSTANT(ERF_HD_STAT_IN_STALL),
    ERF_HD_CONSTANT(ERF_HD_STAT_OUT_HOLD),
    ERF_HD_CONSTANT(ERF_HD_STAT_DROPPED),
    ERF_HD_CONSTANT(ERF_HD_STAT_MAX),
    ERF_HD_CONSTANT(ERF_HD_WIN_STAT_OUTCOME),
    ERF_HD_CONSTANT(ERF_HD_WIN_SCHEDULE),
    ERF_HD_CONSTANT(ERF_HD_WIN_COLUMN),
    ERF_HD_CONSTANT(ERF_HD_OUTCOMES),
    ERF_HD_CONSTANT(ERF_HD_SCHEDULE_ENTRIES),
    ERF_HD_CONSTANT(ERF_HD_COLUMN_ENTRIES),
    ERF_HD_CONSTANT(ERF_HD_BLOCK_COLUMNS),
    ERF_HD_CONSTANT(ERF_HD_LAYERS),
    ERF_HD_CONSTANT(ERF_HD_SCHEDULE_THRESHOLD_MASK),
    ERF_HD_CONSTANT(ERF_HD_COLUMN_SHIFT_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_COLUMN_SHIFT_MASK),
    ERF_HD_CONSTANT(ERF_HD_COLUMN_LAYER_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_COLUMN_LAYER_MASK),
    ERF_HD_CONSTANT(ERF_HD_OUT_CLEAN),
    ERF_HD_CONSTANT(ERF_HD_OUT_CORRECTED),
    ERF_HD_CONSTANT(ERF_HD_OUT_UNCORRECTABLE),
    ERF_HD_CONSTANT(ERF_HD_OUT_CRC_MISMATCH),
    ERF_HD_CONSTANT(ERF_HD_OUT_ERASED),
    ERF_HD_CONSTANT(ERF_HD_OUT_ALL_ZERO),
    ERF_HD_CONSTANT(ERF_HD_OUT_LENGTH),
    ERF_HD_CONSTANT(ERF_HD_STOP_NONE),
    ERF_HD_CONSTANT(ERF_HD_STOP_ZERO_SYNDROME),
    ERF_HD_CONSTANT(ERF_HD_STOP_NO_PROGRESS),
    ERF_HD_CONSTANT(ERF_HD_STOP_ITER_CAP),
    ERF_HD_CONSTANT(ERF_HD_TUSER_FIRST),
    ERF_HD_CONSTANT(ERF_HD_TUSER_TAG_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_TUSER_RECORD_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_TAG_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_TAG_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_OUTCOME_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_OUTCOME_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_STOP_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_STOP_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_ITERATIONS_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_ITERATIONS_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_WEIGHT_IN_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_WEIGHT_IN_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_WEIGHT_OUT_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_WEIGHT_OUT_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_FLIPS_UP_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_FLIPS_UP_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_FLIPS_DOWN_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_FLIPS_DOWN_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_BEATS_SHIFT),
    ERF_HD_CONSTANT(ERF_HD_REC_BEATS_WIDTH),
    ERF_HD_CONSTANT(ERF_HD_REC_BEATS_MAX),
};

ERF_HD_DPI int erf_hd_header_constant(const char *name, unsigned long long *value) {
  size_t i;
  for (i = 0; i < sizeof(erf_hd_header_constants) / sizeof(erf_hd_header_constants[0]); i++) {
    if (strcmp(name, erf_hd_header_constants[i].name) == 0) {
      *value = erf_hd_header_constants[i].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}

/* function-like macros with their arguments: word addresses, column entries, reset thresholds and groups */
ERF_HD_DPI int erf_hd_header_macro(const char *name, unsigned int a, unsigned int b, unsigned int *value) {
  int found = 1;
  if (strcmp(name, "ERF_HD_STAT_OUTCOME") == 0) {
    *value = ERF_HD_STAT_OUTCOME(a);
  } else if (strcmp(name, "ERF_HD_SCHEDULE_WORD") == 0) {
    *value = ERF_HD_SCHEDULE_WORD(a);
  } else if (strcmp(name, "ERF_HD_COLUMN_WORD") == 0) {
    *value = ERF_HD_COLUMN_WORD(a);
  } else if (strcmp(name, "ERF_HD_COLUMN_ENTRY_WORD") == 0) {
    *value = ERF_HD_COLUMN_ENTRY_WORD(a, b);
  } else if (strcmp(name, "ERF_HD_COLUMN_ENTRY") == 0) {
    *value = ERF_HD_COLUMN_ENTRY(a, b);
  } else if (strcmp(name, "ERF_HD_RESET_SCHEDULE") == 0) {
    *value = ERF_HD_RESET_SCHEDULE(a);
  } else if (strcmp(name, "ERF_HD_GROUPS") == 0) {
    *value = ERF_HD_GROUPS(a);
  } else {
    *value = 0;
    found = 0;
  }
  return found;
}

/* a field of a status record through the header's extraction macro, lo holding record bits 63:0 and hi 127:64 */
ERF_HD_DPI int erf_hd_header_record(const char *name, unsigned long long lo, unsigned long long hi,
                                    unsigned int *value) {
  int found = 1;
  if (strcmp(name, "TAG") == 0) {
    *value = ERF_HD_REC_TAG(lo);
  } else if (strcmp(name, "OUTCOME") == 0) {
    *value = ERF_HD_REC_OUTCOME(lo);
  } else if (strcmp(name, "STOP") == 0) {
    *value = ERF_HD_REC_STOP(lo);
  } else if (strcmp(name, "ITERATIONS") == 0) {
    *value = ERF_HD_REC_ITERATIONS(lo);
  } else if (strcmp(name, "WEIGHT_IN") == 0) {
    *value = ERF_HD_REC_WEIGHT_IN(lo);
  } else if (strcmp(name, "WEIGHT_OUT") == 0) {
    *value = ERF_HD_REC_WEIGHT_OUT(lo);
  } else if (strcmp(name, "FLIPS_UP") == 0) {
    *value = ERF_HD_REC_FLIPS_UP(hi);
  } else if (strcmp(name, "FLIPS_DOWN") == 0) {
    *value = ERF_HD_REC_FLIPS_DOWN(hi);
  } else if (strcmp(name, "BEATS") == 0) {
    *value = ERF_HD_REC_BEATS(hi);
  } else {
    *value = 0;
    found = 0;
  }
  return found;
}
