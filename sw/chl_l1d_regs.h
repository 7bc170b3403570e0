#ifndef CHL_L1D_REGS_H
#define CHL_L1D_REGS_H

#include <stdint.h>

/* offsets */
#define CHL_L1D_LR_HOLD               ((uint32_t)0x00u)
#define CHL_L1D_ERR_STATUS            ((uint32_t)0x04u)
#define CHL_L1D_ERR_LINE_LO           ((uint32_t)0x08u)
#define CHL_L1D_ERR_LINE_HI           ((uint32_t)0x0Cu)
#define CHL_L1D_BUILD                 ((uint32_t)0x10u)
#define CHL_L1D_LOAD_HITS             ((uint32_t)0x20u)
#define CHL_L1D_LOAD_MISSES           ((uint32_t)0x24u)
#define CHL_L1D_LOADS_REFUSED         ((uint32_t)0x28u)
#define CHL_L1D_STORE_WRITES          ((uint32_t)0x2Cu)
#define CHL_L1D_GETM                  ((uint32_t)0x30u)
#define CHL_L1D_FILLS                 ((uint32_t)0x34u)
#define CHL_L1D_WRITEBACKS            ((uint32_t)0x38u)
#define CHL_L1D_SNOOPS                ((uint32_t)0x3Cu)
#define CHL_L1D_SNOOP_DIRTY           ((uint32_t)0x40u)

/* err_status fields, write one to clear */
#define CHL_L1D_ERR_STORE_DROPPED_BIT       0u
#define CHL_L1D_ERR_OVERFLOW_BIT            1u
#define CHL_L1D_ERR_STORE_DROPPED           ((uint32_t)1u << CHL_L1D_ERR_STORE_DROPPED_BIT)
#define CHL_L1D_ERR_OVERFLOW                ((uint32_t)1u << CHL_L1D_ERR_OVERFLOW_BIT)

/* err_line fields, line address bits 31:0 in LO and 49:32 in HI */
#define CHL_L1D_ERR_LINE_HI_MASK            ((uint32_t)0x0003FFFFu)
#define CHL_L1D_LINE_OFFSET_BITS            6u

/* build fields */
#define CHL_L1D_BUILD_SETS_SHIFT            0u
#define CHL_L1D_BUILD_SETS_MASK             ((uint32_t)0xFFu << CHL_L1D_BUILD_SETS_SHIFT)
#define CHL_L1D_BUILD_WAYS_SHIFT            8u
#define CHL_L1D_BUILD_WAYS_MASK             ((uint32_t)0xFFu << CHL_L1D_BUILD_WAYS_SHIFT)
#define CHL_L1D_BUILD_MSHRS_SHIFT           16u
#define CHL_L1D_BUILD_MSHRS_MASK            ((uint32_t)0xFFu << CHL_L1D_BUILD_MSHRS_SHIFT)
#define CHL_L1D_BUILD_WB_SHIFT              24u
#define CHL_L1D_BUILD_WB_MASK               ((uint32_t)0xFu << CHL_L1D_BUILD_WB_SHIFT)
#define CHL_L1D_BUILD_VERSION_SHIFT         28u
#define CHL_L1D_BUILD_VERSION_MASK          ((uint32_t)0xFu << CHL_L1D_BUILD_VERSION_SHIFT)
#define CHL_L1D_BUILD_VERSION               1u

/* reset values */
#define CHL_L1D_LR_HOLD_RESET               ((uint32_t)0x00000040u)
#define CHL_L1D_ERR_STATUS_RESET            ((uint32_t)0x00000000u)
#define CHL_L1D_ERR_LINE_RESET              ((uint32_t)0x00000000u)
#define CHL_L1D_COUNTER_RESET               ((uint32_t)0x00000000u)

#endif
