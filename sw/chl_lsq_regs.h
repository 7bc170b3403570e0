#ifndef CHL_LSQ_REGS_H
#define CHL_LSQ_REGS_H

#include <stdint.h>

/* offsets */
#define CHL_LSQ_CTRL                  ((uint32_t)0x00u)
#define CHL_LSQ_MDP_CLEAR             ((uint32_t)0x04u)
#define CHL_LSQ_BUILD                 ((uint32_t)0x08u)
#define CHL_LSQ_LOADS                 ((uint32_t)0x10u)
#define CHL_LSQ_STORES                ((uint32_t)0x14u)
#define CHL_LSQ_FORWARDS              ((uint32_t)0x18u)
#define CHL_LSQ_REPLAY_DATA           ((uint32_t)0x1Cu)
#define CHL_LSQ_REPLAY_MISS           ((uint32_t)0x20u)
#define CHL_LSQ_REPLAY_BANK           ((uint32_t)0x24u)
#define CHL_LSQ_REPLAY_OVERLAP        ((uint32_t)0x28u)
#define CHL_LSQ_REPLAY_ADDR           ((uint32_t)0x2Cu)
#define CHL_LSQ_FLUSH_STORE_LOAD      ((uint32_t)0x30u)
#define CHL_LSQ_FLUSH_ORDER           ((uint32_t)0x34u)
#define CHL_LSQ_PRED_WAIT             ((uint32_t)0x38u)

/* ctrl fields */
#define CHL_LSQ_CTRL_CONSERVATIVE_BIT       0u
#define CHL_LSQ_CTRL_MDP_DISABLE_BIT        1u
#define CHL_LSQ_CTRL_COALESCE_DISABLE_BIT   2u
#define CHL_LSQ_CTRL_CONSERVATIVE           ((uint32_t)1u << CHL_LSQ_CTRL_CONSERVATIVE_BIT)
#define CHL_LSQ_CTRL_MDP_DISABLE            ((uint32_t)1u << CHL_LSQ_CTRL_MDP_DISABLE_BIT)
#define CHL_LSQ_CTRL_COALESCE_DISABLE       ((uint32_t)1u << CHL_LSQ_CTRL_COALESCE_DISABLE_BIT)

/* build fields */
#define CHL_LSQ_BUILD_LQ_SHIFT              0u
#define CHL_LSQ_BUILD_LQ_MASK               ((uint32_t)0xFFu << CHL_LSQ_BUILD_LQ_SHIFT)
#define CHL_LSQ_BUILD_SQ_SHIFT              8u
#define CHL_LSQ_BUILD_SQ_MASK               ((uint32_t)0xFFu << CHL_LSQ_BUILD_SQ_SHIFT)
#define CHL_LSQ_BUILD_SB_SHIFT              16u
#define CHL_LSQ_BUILD_SB_MASK               ((uint32_t)0xFFu << CHL_LSQ_BUILD_SB_SHIFT)
#define CHL_LSQ_BUILD_MDP_EN_BIT            24u
#define CHL_LSQ_BUILD_MDP_EN                ((uint32_t)1u << CHL_LSQ_BUILD_MDP_EN_BIT)
#define CHL_LSQ_BUILD_COALESCE_BIT          25u
#define CHL_LSQ_BUILD_COALESCE              ((uint32_t)1u << CHL_LSQ_BUILD_COALESCE_BIT)
#define CHL_LSQ_BUILD_VERSION_SHIFT         28u
#define CHL_LSQ_BUILD_VERSION_MASK          ((uint32_t)0xFu << CHL_LSQ_BUILD_VERSION_SHIFT)
#define CHL_LSQ_BUILD_VERSION               1u

/* reset values */
#define CHL_LSQ_CTRL_RESET                  ((uint32_t)0x00000000u)
#define CHL_LSQ_MDP_CLEAR_RESET             ((uint32_t)0x00100000u)
#define CHL_LSQ_COUNTER_RESET               ((uint32_t)0x00000000u)

#endif
