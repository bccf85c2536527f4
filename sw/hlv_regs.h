/* Houilles-LVP registers */

#ifndef HLV_REGS_H
#define HLV_REGS_H

/* Register offsets */
#define HLV_REG_ID 0x000u
#define HLV_REG_CTRL 0x004u
#define HLV_REG_CAPS 0x008u
#define HLV_REG_INVAL 0x00Cu
#define HLV_REG_STATUS 0x010u
#define HLV_REG_CLEAR 0x014u
#define HLV_REG_WALK_MASK_LO 0x020u
#define HLV_REG_WALK_MASK_HI 0x024u
#define HLV_REG_PEND_MASK_LO 0x028u
#define HLV_REG_PEND_MASK_HI 0x02Cu
#define HLV_REG_OCC0 0x030u
#define HLV_REG_OCC1 0x034u

/* Event counter of a thread, low and high words */
#define HLV_REG_CNT_BASE 0x100u
#define HLV_REG_CNT_THREAD_STRIDE 0x100u
#define HLV_REG_CNT_STRIDE 0x8u
#define HLV_REG_CNT_LO(thread, index) \
  (HLV_REG_CNT_BASE + HLV_REG_CNT_THREAD_STRIDE * (unsigned)(thread) + \
   HLV_REG_CNT_STRIDE * (unsigned)(index))
#define HLV_REG_CNT_HI(thread, index) (HLV_REG_CNT_LO(thread, index) + 0x4u)

/* Reset values */
#define HLV_ID_RESET 0x484C5650u
#define HLV_CTRL_RESET 0x00000004u
#define HLV_CAPS_RESET 0x00000202u
#define HLV_STATUS_RESET 0x00000001u

/* CTRL fields */
#define HLV_CTRL_ENABLE_SHIFT 0u
#define HLV_CTRL_ENABLE_MASK (0x1u << HLV_CTRL_ENABLE_SHIFT)
#define HLV_CTRL_LAST_VALUE_SHIFT 1u
#define HLV_CTRL_LAST_VALUE_MASK (0x1u << HLV_CTRL_LAST_VALUE_SHIFT)
#define HLV_CTRL_PROFILE_SHIFT 2u
#define HLV_CTRL_PROFILE_MASK (0x1u << HLV_CTRL_PROFILE_SHIFT)
#define HLV_CTRL_SHARING_SHIFT 3u
#define HLV_CTRL_SHARING_MASK (0x1u << HLV_CTRL_SHARING_SHIFT)

/* CAPS fields, each saturated at HLV_CAP_MAX */
#define HLV_CAPS_CAP0_SHIFT 0u
#define HLV_CAPS_CAP0_MASK (0x7u << HLV_CAPS_CAP0_SHIFT)
#define HLV_CAPS_CAP1_SHIFT 8u
#define HLV_CAPS_CAP1_MASK (0x7u << HLV_CAPS_CAP1_SHIFT)
#define HLV_CAP_MAX 4u

/* INVAL and CLEAR fields */
#define HLV_INVAL_DOMAIN_SHIFT 0u
#define HLV_INVAL_DOMAIN_MASK (0x3Fu << HLV_INVAL_DOMAIN_SHIFT)
#define HLV_CLEAR_ALL_MASK 0x1u

/* STATUS fields */
#define HLV_STATUS_INIT_BUSY_MASK (0x1u << 0)
#define HLV_STATUS_WALK_BUSY_MASK (0x1u << 1)
#define HLV_STATUS_WALK_PENDING_MASK (0x1u << 2)
#define HLV_STATUS_SHARING_EFFECTIVE_MASK (0x1u << 3)
#define HLV_STATUS_SHARING_PENDING_MASK (0x1u << 4)

/* OCC fields */
#define HLV_OCC_MASK 0x7FFu

/* Event counter indices */
#define HLV_CNT_LOOKUPS 0u
#define HLV_CNT_PREDICTIONS 1u
#define HLV_CNT_CORRECT 2u
#define HLV_CNT_INCORRECT 3u
#define HLV_CNT_COMMITTED 4u
#define HLV_CNT_RSN_OFF 5u
#define HLV_CNT_RSN_INIT 6u
#define HLV_CNT_RSN_SUPPRESSED 7u
#define HLV_CNT_RSN_NO_VPQ 8u
#define HLV_CNT_RSN_BANK_CONFLICT 9u
#define HLV_CNT_RSN_TAG_MISS 10u
#define HLV_CNT_RSN_LOW_CONF 11u
#define HLV_CNT_DROP_QUEUE_FULL 12u
#define HLV_CNT_DROP_STALE 13u
#define HLV_CNT_DROP_SUPPRESSED 14u
#define HLV_CNT_DROP_PROTOCOL 15u
#define HLV_CNT_ALLOCATIONS 16u
#define HLV_CNT_REFUSALS 17u
#define HLV_CNT_TRAINED 18u
#define HLV_NUM_CNT 19u
/* Counter of a reason code from 1 to 7 */
#define HLV_CNT_RSN(reason) (4u + (unsigned)(reason))
#define HLV_CNT_BITS 48u

/* Response reason codes */
#define HLV_RSN_PREDICTED 0u
#define HLV_RSN_OFF 1u
#define HLV_RSN_INIT 2u
#define HLV_RSN_SUPPRESSED 3u
#define HLV_RSN_NO_VPQ 4u
#define HLV_RSN_BANK_CONFLICT 5u
#define HLV_RSN_TAG_MISS 6u
#define HLV_RSN_LOW_CONF 7u

/* Sizes */
#define HLV_NUM_THREADS 2u
#define HLV_NUM_DOMAINS 64u

#endif /* HLV_REGS_H */
