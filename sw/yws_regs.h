// ============================================================================
// yws_regs.h : Yucay-WS control register map
// ============================================================================

#ifndef YWS_REGS_H
#define YWS_REGS_H

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------

#define YWS_ID_OFFSET              0x000u
#define YWS_CONFIG_OFFSET          0x004u
#define YWS_CTRL_OFFSET            0x008u
#define YWS_FAULT_COUNT_OFFSET     0x010u
#define YWS_FAULT_INFO_OFFSET      0x014u
#define YWS_FAULT_PC_OFFSET        0x018u
#define YWS_PERR_INFO_OFFSET       0x01Cu
#define YWS_CYCLES_OFFSET          0x040u
#define YWS_ISSUED0_OFFSET         0x044u
#define YWS_ISSUED1_OFFSET         0x048u
#define YWS_COLLECT_SUM_OFFSET     0x04Cu
#define YWS_COLLECT_COUNT_OFFSET   0x050u
#define YWS_BANK_CONFLICTS_OFFSET  0x054u
#define YWS_REPLAYS_OFFSET         0x058u
#define YWS_UNITS_HELD0_OFFSET     0x05Cu
#define YWS_UNITS_HELD1_OFFSET     0x060u

// ----------------------------------------------------------------------------
// ID (read-only)
// ----------------------------------------------------------------------------

#define YWS_ID_SCHEDULERS_SHIFT    0u
#define YWS_ID_SCHEDULERS_MASK     0x000000FFu
#define YWS_ID_MAGIC_SHIFT         8u
#define YWS_ID_MAGIC_MASK          0xFFFFFF00u
#define YWS_ID_MAGIC               0x59575300u
#define YWS_ID_RESET_SINGLE        0x59575301u
#define YWS_ID_RESET_DUAL          0x59575302u

// ----------------------------------------------------------------------------
// CONFIG (read-only)
// ----------------------------------------------------------------------------

#define YWS_CONFIG_WARPS_SHIFT           0u
#define YWS_CONFIG_WARPS_MASK            0x000000FFu
#define YWS_CONFIG_LANES_SHIFT           8u
#define YWS_CONFIG_LANES_MASK            0x0000FF00u
#define YWS_CONFIG_SCHEDULERS_SHIFT      16u
#define YWS_CONFIG_SCHEDULERS_MASK       0x000F0000u
#define YWS_CONFIG_LOG2_BANKS_SHIFT      20u
#define YWS_CONFIG_LOG2_BANKS_MASK       0x00F00000u
#define YWS_CONFIG_COLLECTOR_UNITS_SHIFT 24u
#define YWS_CONFIG_COLLECTOR_UNITS_MASK  0xFF000000u

// 48 warps, 32 lanes
#define YWS_CONFIG_RESET_SINGLE          0x08212030u
#define YWS_CONFIG_RESET_DUAL            0x10322030u

// ----------------------------------------------------------------------------
// CTRL (read-write, bits 1 and 2 write-one and read as zero)
// ----------------------------------------------------------------------------

#define YWS_CTRL_COUNT_ENABLE_SHIFT 0u
#define YWS_CTRL_COUNT_ENABLE_MASK  0x00000001u
#define YWS_CTRL_COUNT_CLEAR_SHIFT  1u
#define YWS_CTRL_COUNT_CLEAR_MASK   0x00000002u
#define YWS_CTRL_FAULT_CLEAR_SHIFT  2u
#define YWS_CTRL_FAULT_CLEAR_MASK   0x00000004u
#define YWS_CTRL_RESET              0x00000001u

// ----------------------------------------------------------------------------
// Fault log (read-only)
// ----------------------------------------------------------------------------

#define YWS_FAULT_COUNT_RESET       0x00000000u

#define YWS_FAULT_INFO_WARP_SHIFT   0u
#define YWS_FAULT_INFO_WARP_MASK    0x0000003Fu
#define YWS_FAULT_INFO_CTA_SHIFT    8u
#define YWS_FAULT_INFO_CTA_MASK     0x00000F00u
#define YWS_FAULT_INFO_STATUS_SHIFT 16u
#define YWS_FAULT_INFO_STATUS_MASK  0x00070000u
#define YWS_FAULT_INFO_VALID_SHIFT  31u
#define YWS_FAULT_INFO_VALID_MASK   0x80000000u
#define YWS_FAULT_INFO_RESET        0x00000000u

#define YWS_FAULT_PC_RESET          0x00000000u

// Fault status values
#define YWS_STATUS_EXIT             0u
#define YWS_STATUS_REG_RANGE        1u
#define YWS_STATUS_BAD_OPCODE       2u
#define YWS_STATUS_STACK_OVERFLOW   3u

// ----------------------------------------------------------------------------
// Protocol errors (read-only)
// ----------------------------------------------------------------------------

#define YWS_PERR_INFO_COUNT_SHIFT   0u
#define YWS_PERR_INFO_COUNT_MASK    0x0000FFFFu
#define YWS_PERR_INFO_KIND_SHIFT    16u
#define YWS_PERR_INFO_KIND_MASK     0x00030000u
#define YWS_PERR_INFO_VALID_SHIFT   31u
#define YWS_PERR_INFO_VALID_MASK    0x80000000u
#define YWS_PERR_INFO_RESET         0x00000000u

// Protocol error kinds
#define YWS_PERR_WB_FREE_ENTRY      0u
#define YWS_PERR_ACCEPT_NONE        1u
#define YWS_PERR_CREDIT_OVER        2u

// ----------------------------------------------------------------------------
// Performance counters (read-only, 32-bit, wrapping)
// ----------------------------------------------------------------------------

#define YWS_COUNTER_RESET           0x00000000u

#endif  // YWS_REGS_H
