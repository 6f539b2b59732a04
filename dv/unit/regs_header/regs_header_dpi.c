/* ============================================================================
 * regs_header_dpi.c : register header values for the header check
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

#include "eyd_llc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  uint32_t    value;
} named_value_t;

typedef struct {
  const char *name;
  uint32_t    shift;
  uint32_t    mask;
} named_field_t;

#define VALUE(n) {#n, (uint32_t)(n)}
#define FIELD(n) {#n, (uint32_t)(n##_SHIFT), (uint32_t)(n##_MASK)}

/* offsets */
static const named_value_t offsets[] = {
  VALUE(EYD_ID),
  VALUE(EYD_CONFIG),
  VALUE(EYD_STATUS),
  VALUE(EYD_PART_WAYS),
  VALUE(EYD_SRC_PARTS),
  VALUE(EYD_SRC_QUOTA),
  VALUE(EYD_FWD_TIMEOUT),
  VALUE(EYD_EGRESS_TIMEOUT),
  VALUE(EYD_FENCE),
  VALUE(EYD_FENCE_SET),
  VALUE(EYD_FENCE_RELEASE),
  VALUE(EYD_SCRUB_CTRL),
  VALUE(EYD_SCRUB_STATUS),
  VALUE(EYD_SCRUB_COUNT),
  VALUE(EYD_MAINT_CMD),
  VALUE(EYD_MAINT_START_LO),
  VALUE(EYD_MAINT_START_HI),
  VALUE(EYD_MAINT_END_LO),
  VALUE(EYD_MAINT_END_HI),
  VALUE(EYD_MAINT_STATUS),
  VALUE(EYD_DIR_READ_CTRL),
  VALUE(EYD_DIR_READ_STAT),
  VALUE(EYD_DIR_READ_DATA),
  VALUE(EYD_ERR_STATUS),
  VALUE(EYD_ERR_MASK),
  VALUE(EYD_ERR_FIRST_INFO),
  VALUE(EYD_ERR_FIRST_ALO),
  VALUE(EYD_ERR_FIRST_AHI),
  VALUE(EYD_ERR_FIRST_SYND),
  VALUE(EYD_ERR_LOG_STATUS),
  VALUE(EYD_ERR_LOG_POP),
  VALUE(EYD_ERR_LOG_INFO),
  VALUE(EYD_ERR_LOG_ALO),
  VALUE(EYD_ERR_LOG_AHI),
  VALUE(EYD_ERR_LOG_SYND),
  VALUE(EYD_IRQ_STATUS),
  VALUE(EYD_IRQ_ENABLE),
  VALUE(EYD_ERR_COUNT),
  VALUE(EYD_SLICE_STATUS),
};

/* reset values, counts and codes shared with the package */
static const named_value_t values[] = {
  VALUE(EYD_ID_RESET),
  VALUE(EYD_CONFIG_RESET_FULL),
  VALUE(EYD_CONFIG_RESET_LAYOUT),
  VALUE(EYD_PART_WAYS_RESET),
  VALUE(EYD_SRC_PARTS_RESET),
  VALUE(EYD_SRC_QUOTA_RESET),
  VALUE(EYD_FWD_TIMEOUT_RESET),
  VALUE(EYD_EGRESS_TIMEOUT_RESET),
  VALUE(EYD_SCRUB_CTRL_RESET),
  VALUE(EYD_NUM_PARTITIONS),
  VALUE(EYD_NUM_SOURCES),
  VALUE(EYD_NUM_AGENTS),
  VALUE(EYD_NUM_SLICES),
  VALUE(EYD_NUM_WAYS),
  VALUE(EYD_NUM_ERR_CLASSES),
  VALUE(EYD_QUOTA_MAX),
  VALUE(EYD_MAINT_OP_FLUSH),
  VALUE(EYD_MAINT_OP_INVALIDATE),
  VALUE(EYD_MAINT_OP_LOSS_CLEAR),
  VALUE(EYD_MAINT_OP_LOST_CLEAR),
  VALUE(EYD_DIR_I),
  VALUE(EYD_DIR_V),
  VALUE(EYD_DIR_S),
  VALUE(EYD_DIR_E),
  VALUE(EYD_DIR_M),
  VALUE(EYD_DIR_SD),
  VALUE(EYD_DIR_MD),
  VALUE(EYD_DIR_SMA),
  VALUE(EYD_DIR_SIA),
  VALUE(EYD_DIR_EID),
  VALUE(EYD_DIR_MID),
  VALUE(EYD_ERR_PARITY),
  VALUE(EYD_ERR_FORMAT),
  VALUE(EYD_ERR_SOURCE),
  VALUE(EYD_ERR_PARTITION),
  VALUE(EYD_ERR_FENCED),
  VALUE(EYD_ERR_UNEXPECTED),
  VALUE(EYD_ERR_DUPLICATE),
  VALUE(EYD_ERR_FWD_TIMEOUT),
  VALUE(EYD_ERR_EGRESS_TIMEOUT),
  VALUE(EYD_ERR_TAG_CORRECTED),
  VALUE(EYD_ERR_TAG_DOUBLE),
  VALUE(EYD_ERR_DATA_CORRECTED),
  VALUE(EYD_ERR_DATA_DOUBLE),
  VALUE(EYD_ERR_AXI_READ),
  VALUE(EYD_ERR_AXI_WRITE),
  VALUE(EYD_ERR_AXI_WRITE_LOST),
  VALUE(EYD_ERR_BUF_PARITY),
  VALUE(EYD_ERR_SET_LOSS),
};

/* fields whose width follows a package width */
static const named_field_t fields[] = {
  FIELD(EYD_CONFIG_SET_BITS),
  FIELD(EYD_STATUS_SWEEP),
  FIELD(EYD_SLICE_STATUS_TRK_LIVE),
  FIELD(EYD_SLICE_STATUS_WB_LIVE),
  FIELD(EYD_SLICE_STATUS_READS_LIVE),
  FIELD(EYD_PART_WAYS_WAYS),
  FIELD(EYD_SRC_PARTS_PARTS),
  FIELD(EYD_SRC_QUOTA_QUOTA),
  FIELD(EYD_FWD_TIMEOUT_CYCLES),
  FIELD(EYD_EGRESS_TIMEOUT_LIMIT),
  FIELD(EYD_FENCE_FENCED),
  FIELD(EYD_FENCE_RELEASED),
  FIELD(EYD_FENCE_SET_FENCE),
  FIELD(EYD_FENCE_RELEASE_RELEASE),
  FIELD(EYD_SCRUB_CTRL_INTERVAL),
  FIELD(EYD_SCRUB_STATUS_RUNNING),
  FIELD(EYD_MAINT_CMD_OP),
  FIELD(EYD_MAINT_CMD_SLICES),
  FIELD(EYD_MAINT_CMD_SET),
  FIELD(EYD_MAINT_STATUS_BUSY),
  FIELD(EYD_MAINT_STATUS_DONE),
  FIELD(EYD_DIR_READ_CTRL_SET),
  FIELD(EYD_DIR_READ_CTRL_SLICE),
  FIELD(EYD_DIR_TAG),
  FIELD(EYD_DIR_STATE),
  FIELD(EYD_DIR_OWNER),
  FIELD(EYD_DIR_SHARERS),
  FIELD(EYD_DIR_RRIP),
  FIELD(EYD_ERR_INFO_CLASS),
  FIELD(EYD_ERR_INFO_SOURCE),
  FIELD(EYD_ERR_INFO_SLICE),
  FIELD(EYD_ERR_LOG_STATUS_COUNT),
};

#define COUNT(a) ((int)(sizeof(a) / sizeof((a)[0])))

static int lookup(const named_value_t *table, int count, const char *name, uint32_t *value) {
  for (int i = 0; i < count; i++) {
    if (strcmp(table[i].name, name) == 0) {
      *value = table[i].value;
      return 1;
    }
  }
  return 0;
}

int eyd_hdr_offset_count(void) { return COUNT(offsets); }
int eyd_hdr_value_count(void) { return COUNT(values); }
int eyd_hdr_field_count(void) { return COUNT(fields); }

int eyd_hdr_offset(const char *name, int *value) {
  uint32_t v = 0;
  int found = lookup(offsets, COUNT(offsets), name, &v);
  *value = (int)v;
  return found;
}

int eyd_hdr_value(const char *name, int *value) {
  uint32_t v = 0;
  int found = lookup(values, COUNT(values), name, &v);
  *value = (int)v;
  return found;
}

/* Width of a field, or -1 when its mask is not one run of ones at its shift. */
int eyd_hdr_field_width(const char *name) {
  for (int i = 0; i < COUNT(fields); i++) {
    if (strcmp(fields[i].name, name) != 0) continue;
    uint32_t mask = fields[i].mask;
    uint32_t shift = fields[i].shift;
    if (shift > 31u || mask == 0u || ((mask >> shift) << shift) != mask) return -1;
    uint32_t run = mask >> shift;
    if ((run & (run + 1u)) != 0u) return -1;
    int width = 0;
    while (run != 0u) {
      width++;
      run >>= 1;
    }
    return width;
  }
  return -2;
}

#ifdef __cplusplus
}
#endif
