/* Register map of the trace testbench, taken from the software header */

#include <string.h>

#include "hlv_regs.h"

/* Verilator builds this file with the C++ compiler */
#ifdef __cplusplus
extern "C" {
#endif

struct tb_register_entry {
  const char *name;
  unsigned value;
};

static const struct tb_register_entry tb_registers[] = {
    {"REG_ID", HLV_REG_ID},
    {"REG_CTRL", HLV_REG_CTRL},
    {"REG_CAPS", HLV_REG_CAPS},
    {"REG_STATUS", HLV_REG_STATUS},
    {"REG_CLEAR", HLV_REG_CLEAR},
    {"ID_RESET", HLV_ID_RESET},
    {"CTRL_ENABLE", HLV_CTRL_ENABLE_MASK},
    {"CTRL_PROFILE", HLV_CTRL_PROFILE_MASK},
    {"CTRL_SHARING", HLV_CTRL_SHARING_MASK},
    {"CAPS_CAP0_SHIFT", HLV_CAPS_CAP0_SHIFT},
    {"CAPS_CAP1_SHIFT", HLV_CAPS_CAP1_SHIFT},
    {"STATUS_INIT_BUSY", HLV_STATUS_INIT_BUSY_MASK},
    {"STATUS_SHARING_EFFECTIVE", HLV_STATUS_SHARING_EFFECTIVE_MASK},
    {"CLEAR_ALL", HLV_CLEAR_ALL_MASK},
    {"NUM_CNT", HLV_NUM_CNT},
    {"CNT_BITS", HLV_CNT_BITS},
    {"CNT_LOOKUPS", HLV_CNT_LOOKUPS},
    {"CNT_PREDICTIONS", HLV_CNT_PREDICTIONS},
    {"CNT_CORRECT", HLV_CNT_CORRECT},
    {"CNT_INCORRECT", HLV_CNT_INCORRECT},
    {"CNT_COMMITTED", HLV_CNT_COMMITTED},
    {"CNT_RSN_OFF", HLV_CNT_RSN_OFF},
    {"CNT_RSN_INIT", HLV_CNT_RSN_INIT},
    {"CNT_RSN_SUPPRESSED", HLV_CNT_RSN_SUPPRESSED},
    {"CNT_RSN_NO_VPQ", HLV_CNT_RSN_NO_VPQ},
    {"CNT_RSN_BANK_CONFLICT", HLV_CNT_RSN_BANK_CONFLICT},
    {"CNT_RSN_TAG_MISS", HLV_CNT_RSN_TAG_MISS},
    {"CNT_RSN_LOW_CONF", HLV_CNT_RSN_LOW_CONF},
    {"CNT_DROP_QUEUE_FULL", HLV_CNT_DROP_QUEUE_FULL},
    {"CNT_DROP_STALE", HLV_CNT_DROP_STALE},
    {"CNT_DROP_SUPPRESSED", HLV_CNT_DROP_SUPPRESSED},
    {"CNT_DROP_PROTOCOL", HLV_CNT_DROP_PROTOCOL},
    {"CNT_ALLOCATIONS", HLV_CNT_ALLOCATIONS},
    {"CNT_REFUSALS", HLV_CNT_REFUSALS},
    {"CNT_TRAINED", HLV_CNT_TRAINED},
};

/* Look a field up by name, or return all ones for an unknown name */
unsigned tb_register(const char *name) {
  for (unsigned i = 0; i < sizeof tb_registers / sizeof tb_registers[0]; i++) {
    if (strcmp(tb_registers[i].name, name) == 0) return tb_registers[i].value;
  }
  return ~0u;
}

unsigned tb_counter_low(unsigned thread, unsigned index) { return HLV_REG_CNT_LO(thread, index); }

unsigned tb_counter_high(unsigned thread, unsigned index) { return HLV_REG_CNT_HI(thread, index); }

#ifdef __cplusplus
}
#endif
