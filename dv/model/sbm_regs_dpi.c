#include <string.h>

#include "../../sw/sbm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct sbm_regs_entry {
  const char *name;
  long long value;
};

#define ENTRY(macro) {#macro, (long long)(macro)}

static const struct sbm_regs_entry entries[] = {
    ENTRY(SBM_REG_ID),
    ENTRY(SBM_REG_BUILD),
    ENTRY(SBM_REG_STATUS),
    ENTRY(SBM_REG_FREE_CELLS),
    ENTRY(SBM_REG_ERR_STATUS),
    ENTRY(SBM_REG_IRQ_ENABLE),
    ENTRY(SBM_REG_MALFORMED),
    ENTRY(SBM_REG_RESV_BASE),
    ENTRY(SBM_REG_ALPHA_BASE),
    ENTRY(SBM_REG_PORT_LEN_BASE),
    ENTRY(SBM_REG_QUEUE_LEN_BASE),
    ENTRY(SBM_REG_ADMIT_BASE),
    ENTRY(SBM_REG_DROP_BASE),
    ENTRY(SBM_REG_PUSHOUT_BASE),
    ENTRY(SBM_PORTS),
    ENTRY(SBM_CLASSES),
    ENTRY(SBM_QUEUES),
    ENTRY(SBM_ID_VALUE),
    ENTRY(SBM_BUILD_PUSHOUT_SHIFT),
    ENTRY(SBM_BUILD_PUSHOUT_MASK),
    ENTRY(SBM_BUILD_CELL_W_SHIFT),
    ENTRY(SBM_BUILD_CELL_W_MASK),
    ENTRY(SBM_BUILD_READ_LATENCY_SHIFT),
    ENTRY(SBM_BUILD_READ_LATENCY_MASK),
    ENTRY(SBM_STATUS_INIT_DONE_MASK),
    ENTRY(SBM_ERR_MALFORMED_SHIFT),
    ENTRY(SBM_ERR_MALFORMED_MASK),
    ENTRY(SBM_ERR_RESV_SHIFT),
    ENTRY(SBM_ERR_RESV_MASK),
    ENTRY(SBM_ERR_APB_SHIFT),
    ENTRY(SBM_ERR_APB_MASK),
    ENTRY(SBM_ERR_ALL_MASK),
    ENTRY(SBM_RESV_CELLS_MASK),
    ENTRY(SBM_ALPHA_EXP_MASK),
    ENTRY(SBM_ALPHA_MIN),
    ENTRY(SBM_ALPHA_MAX),
    ENTRY(SBM_RST_ERR_STATUS),
    ENTRY(SBM_RST_IRQ_ENABLE),
    ENTRY(SBM_RST_MALFORMED),
    ENTRY(SBM_RST_RESV),
    ENTRY(SBM_RST_ALPHA),
    ENTRY(SBM_RST_COUNTER),
    ENTRY(SBM_VERDICT_ADMIT),
    ENTRY(SBM_VERDICT_ADMIT_PUSHOUT),
    ENTRY(SBM_VERDICT_DROP_POLICY),
    ENTRY(SBM_VERDICT_DROP_THRESHOLD),
    ENTRY(SBM_VERDICT_DROP_MALFORMED),
    ENTRY(SBM_MAX_LEN),
    ENTRY(SBM_MAX_CELLS),
};

static const struct sbm_regs_entry *find(const char *name) {
  for (unsigned i = 0; i < sizeof entries / sizeof entries[0]; i++) {
    if (strcmp(entries[i].name, name) == 0) return &entries[i];
  }
  return 0;
}

int sbm_regs_known(const char *name) { return find(name) != 0; }

int sbm_regs_value(const char *name) {
  const struct sbm_regs_entry *entry = find(name);
  return entry ? (int)entry->value : 0;
}

/* offsets of the indexed registers through the header's own macros */
int sbm_regs_offset(const char *kind, int index) {
  if (strcmp(kind, "RESV") == 0) return (int)SBM_REG_RESV(index);
  if (strcmp(kind, "ALPHA") == 0) return (int)SBM_REG_ALPHA(index);
  if (strcmp(kind, "PORT_LEN") == 0) return (int)SBM_REG_PORT_LEN(index);
  if (strcmp(kind, "QUEUE_LEN") == 0) return (int)SBM_REG_QUEUE_LEN(index);
  if (strcmp(kind, "ADMITS") == 0) return (int)SBM_REG_ADMITS(index);
  if (strcmp(kind, "DROPS") == 0) return (int)SBM_REG_DROPS(index);
  if (strcmp(kind, "PUSHOUTS") == 0) return (int)SBM_REG_PUSHOUTS(index);
  return -1;
}

#ifdef __cplusplus
}
#endif
