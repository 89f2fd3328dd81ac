/* Iola-SDM register map */

#ifndef IOL_REGS_H
#define IOL_REGS_H

#include <stdint.h>

/* Register offsets */
#define IOL_ID_OFFSET             0x000u
#define IOL_CONFIG_OFFSET         0x004u
#define IOL_SWAP_OFFSET           0x008u
#define IOL_BANK_OFFSET           0x00Cu
#define IOL_STATUS_OFFSET         0x010u
#define IOL_IRQ_ENABLE_OFFSET     0x014u
#define IOL_LLR_COUNT_OFFSET      0x020u
#define IOL_SAT_COUNT_OFFSET      0x024u
#define IOL_FRAME_COUNT_OFFSET    0x028u
#define IOL_PROFILE_OFFSET(n)     (0x040u + 4u * (uint32_t)(n))
#define IOL_TABLE_I_OFFSET(b, e)  (0x1000u + 0x800u * (uint32_t)(b) + 8u * (uint32_t)(e))
#define IOL_TABLE_Q_OFFSET(b, e)  (0x1004u + 0x800u * (uint32_t)(b) + 8u * (uint32_t)(e))

#define IOL_ID_VALUE              0x494F4C01u
#define IOL_PROFILE_COUNT         8u
#define IOL_TABLE_BANKS           2u

/* CONFIG */
#define IOL_CONFIG_LANES_SHIFT         0u
#define IOL_CONFIG_LANES_MASK          0x7u
#define IOL_CONFIG_MAX_QAM_LOG2_SHIFT  4u
#define IOL_CONFIG_MAX_QAM_LOG2_MASK   0xFu
#define IOL_CONFIG_TABLE_LOG2_SHIFT    8u
#define IOL_CONFIG_TABLE_LOG2_MASK     0xFu
#define IOL_CONFIG_LLR_WIDTH_SHIFT     12u
#define IOL_CONFIG_LLR_WIDTH_MASK      0xFu
#define IOL_CONFIG_PROFILES_SHIFT      16u
#define IOL_CONFIG_PROFILES_MASK       0xFu

/* SWAP */
#define IOL_SWAP_REQUEST               (1u << 0)
#define IOL_SWAP_MATCH                 (1u << 4)
#define IOL_SWAP_PROFILE_SHIFT         8u
#define IOL_SWAP_PROFILE_MASK          0x7u

/* BANK */
#define IOL_BANK_ACTIVE                (1u << 0)
#define IOL_BANK_PENDING               (1u << 1)
#define IOL_BANK_BUSY0                 (1u << 2)
#define IOL_BANK_BUSY1                 (1u << 3)
#define IOL_BANK_VALID                 (1u << 4)

/* STATUS and IRQ_ENABLE */
#define IOL_STATUS_EMPTY_FRAME         (1u << 0)
#define IOL_STATUS_PRIOR_SHORT         (1u << 1)
#define IOL_STATUS_PRIOR_LONG          (1u << 2)
#define IOL_STATUS_LLR_SATURATED       (1u << 3)
#define IOL_STATUS_ORDER_ERROR         (1u << 4)
#define IOL_STATUS_ALL                 0x1Fu

/* PROFILE[n] */
#define IOL_PROFILE_ORDER_SHIFT        0u
#define IOL_PROFILE_ORDER_MASK         0xFu
#define IOL_PROFILE_TABLE              (1u << 4)
#define IOL_PROFILE_ITERATIVE          (1u << 8)
#define IOL_PROFILE_EXTRINSIC          (1u << 9)
#define IOL_PROFILE_MAX_LOG            (1u << 10)
#define IOL_PROFILE_SHIFT_IN_SHIFT     12u
#define IOL_PROFILE_SHIFT_OUT_SHIFT    16u
#define IOL_PROFILE_SHIFT_MASK         0x7u
#define IOL_PROFILE_SHIFT_MIN          (-3)
#define IOL_PROFILE_SHIFT_MAX          1

/* Encode a signed LSB weight exponent into a shift field */
#define IOL_PROFILE_SHIFT_FIELD(s, shift) \
  (((uint32_t)(int32_t)(s) & IOL_PROFILE_SHIFT_MASK) << (shift))

/* TABLE_I and TABLE_Q, signed with 20 fraction bits */
#define IOL_TABLE_VALUE_BITS           22u
#define IOL_TABLE_VALUE_MASK           0x3FFFFFu
#define IOL_TABLE_FRACTION_BITS        20u

#endif /* IOL_REGS_H */
