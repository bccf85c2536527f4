/* Register map for the testbench */

#include <stdint.h>

#include "hlv_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Keys, in the order of hlv_reg_key_e in the testbench package */
static const uint32_t key_values[] = {
    HLV_REG_ID,
    HLV_REG_CTRL,
    HLV_REG_CAPS,
    HLV_REG_INVAL,
    HLV_REG_STATUS,
    HLV_REG_CLEAR,
    HLV_REG_WALK_MASK_LO,
    HLV_REG_WALK_MASK_HI,
    HLV_REG_PEND_MASK_LO,
    HLV_REG_PEND_MASK_HI,
    HLV_REG_OCC0,
    HLV_REG_OCC1,
    HLV_ID_RESET,
    HLV_CTRL_RESET,
    HLV_CAPS_RESET,
    HLV_STATUS_RESET,
    HLV_CTRL_ENABLE_MASK,
    HLV_CTRL_LAST_VALUE_MASK,
    HLV_CTRL_PROFILE_MASK,
    HLV_CTRL_SHARING_MASK,
    HLV_CAPS_CAP0_SHIFT,
    HLV_CAPS_CAP1_SHIFT,
    HLV_CAPS_CAP0_MASK >> HLV_CAPS_CAP0_SHIFT,
    HLV_INVAL_DOMAIN_MASK,
    HLV_CLEAR_ALL_MASK,
    HLV_STATUS_INIT_BUSY_MASK,
    HLV_STATUS_WALK_BUSY_MASK,
    HLV_STATUS_WALK_PENDING_MASK,
    HLV_STATUS_SHARING_EFFECTIVE_MASK,
    HLV_STATUS_SHARING_PENDING_MASK,
    HLV_OCC_MASK,
    HLV_NUM_CNT,
    HLV_CNT_LOOKUPS,
    HLV_CNT_PREDICTIONS,
    HLV_CNT_CORRECT,
    HLV_CNT_INCORRECT,
    HLV_CNT_COMMITTED,
    HLV_CNT_RSN_OFF,
    HLV_CNT_RSN_INIT,
    HLV_CNT_RSN_SUPPRESSED,
    HLV_CNT_RSN_NO_VPQ,
    HLV_CNT_RSN_BANK_CONFLICT,
    HLV_CNT_RSN_TAG_MISS,
    HLV_CNT_RSN_LOW_CONF,
    HLV_CNT_DROP_QUEUE_FULL,
    HLV_CNT_DROP_STALE,
    HLV_CNT_DROP_SUPPRESSED,
    HLV_CNT_DROP_PROTOCOL,
    HLV_CNT_ALLOCATIONS,
    HLV_CNT_REFUSALS,
    HLV_CNT_TRAINED,
};

int hlv_regs_num_keys(void) { return (int)(sizeof(key_values) / sizeof(key_values[0])); }

int hlv_regs_value(int key) {
  if (key < 0 || key >= hlv_regs_num_keys()) return -1;
  return (int)key_values[key];
}

int hlv_regs_counter_offset(int thread, int index, int high) {
  return (int)(high ? HLV_REG_CNT_HI(thread, index) : HLV_REG_CNT_LO(thread, index));
}

#ifdef __cplusplus
}
#endif
