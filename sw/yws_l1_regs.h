// ============================================================================
// yws_l1_regs.h : Yucay-WS L1 control register map
// ============================================================================

#ifndef YWS_L1_REGS_H
#define YWS_L1_REGS_H

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------

#define YWS_L1_ID_OFFSET               0x000u
#define YWS_L1_CTRL_OFFSET             0x008u
#define YWS_L1_ERROR_INFO_OFFSET       0x010u
#define YWS_L1_ERROR_ADDR_OFFSET       0x014u
#define YWS_L1_ERROR_COUNT_OFFSET(c)   (0x020u + 4u * (c))
#define YWS_L1_CYCLES_OFFSET           0x040u
#define YWS_L1_REQUESTS_OFFSET(o)      (0x044u + 4u * (o))
#define YWS_L1_ACCESSES_OFFSET         0x060u
#define YWS_L1_REPLAYS_OFFSET          0x064u
#define YWS_L1_SECTOR_HITS_OFFSET      0x068u
#define YWS_L1_SECTOR_MISSES_OFFSET    0x06Cu
#define YWS_L1_MERGES_OFFSET           0x070u
#define YWS_L1_FILLS_OFFSET            0x074u
#define YWS_L1_MEM_READS_OFFSET        0x078u
#define YWS_L1_MEM_WRITES_OFFSET       0x07Cu
#define YWS_L1_CONFLICT_PASSES_OFFSET  0x080u
#define YWS_L1_FENCE_WAIT_OFFSET       0x084u
#define YWS_L1_REJECTS_OFFSET(c)       (0x0A0u + 4u * (c))

#define YWS_L1_ERROR_CAUSES            7u
#define YWS_L1_REQUEST_OPCODES         6u
#define YWS_L1_REJECT_CAUSES           7u

// ----------------------------------------------------------------------------
// ID (read-only)
// ----------------------------------------------------------------------------

#define YWS_L1_ID_LANES_SHIFT          0u
#define YWS_L1_ID_LANES_MASK           0x000000FFu
#define YWS_L1_ID_MAGIC_SHIFT          8u
#define YWS_L1_ID_MAGIC_MASK           0xFFFFFF00u
#define YWS_L1_ID_MAGIC                0x594C3100u

// 32 lanes
#define YWS_L1_ID_RESET                0x594C3120u

// ----------------------------------------------------------------------------
// CTRL (write-one bits, reads as zero)
// ----------------------------------------------------------------------------

#define YWS_L1_CTRL_COUNT_CLEAR_SHIFT  0u
#define YWS_L1_CTRL_COUNT_CLEAR_MASK   0x00000001u
#define YWS_L1_CTRL_ERROR_CLEAR_SHIFT  1u
#define YWS_L1_CTRL_ERROR_CLEAR_MASK   0x00000002u
#define YWS_L1_CTRL_RESET              0x00000000u

// ----------------------------------------------------------------------------
// Error log (read-only)
// ----------------------------------------------------------------------------

#define YWS_L1_ERROR_INFO_LANE_SHIFT   0u
#define YWS_L1_ERROR_INFO_LANE_MASK    0x0000001Fu
#define YWS_L1_ERROR_INFO_WARP_SHIFT   8u
#define YWS_L1_ERROR_INFO_WARP_MASK    0x00003F00u
#define YWS_L1_ERROR_INFO_TAG_SHIFT    16u
#define YWS_L1_ERROR_INFO_TAG_MASK     0x00FF0000u
#define YWS_L1_ERROR_INFO_CAUSE_SHIFT  28u
#define YWS_L1_ERROR_INFO_CAUSE_MASK   0x70000000u
#define YWS_L1_ERROR_INFO_VALID_SHIFT  31u
#define YWS_L1_ERROR_INFO_VALID_MASK   0x80000000u
#define YWS_L1_ERROR_INFO_RESET        0x00000000u

#define YWS_L1_ERROR_ADDR_RESET        0x00000000u

// Error causes, also the index of ERROR_COUNT
#define YWS_L1_ERROR_MISALIGNED        0u
#define YWS_L1_ERROR_WINDOW            1u
#define YWS_L1_ERROR_OPCODE            2u
#define YWS_L1_ERROR_FILL              3u
#define YWS_L1_ERROR_FILL_PROTOCOL     4u
#define YWS_L1_ERROR_ACK_PROTOCOL      5u
#define YWS_L1_ERROR_ACK               6u

// ----------------------------------------------------------------------------
// Counters (read-only, 32-bit, wrapping)
// ----------------------------------------------------------------------------

#define YWS_L1_COUNTER_RESET           0x00000000u

// Opcodes, also the index of REQUESTS
#define YWS_L1_OPCODE_LD               0u
#define YWS_L1_OPCODE_ST               1u
#define YWS_L1_OPCODE_LD_SHARED        2u
#define YWS_L1_OPCODE_ST_SHARED        3u
#define YWS_L1_OPCODE_LD_BYPASS        4u
#define YWS_L1_OPCODE_FENCE            5u

// Reject causes, the index of REJECTS
#define YWS_L1_REJECT_ENTRY            0u
#define YWS_L1_REJECT_WAITER           1u
#define YWS_L1_REJECT_WAY              2u
#define YWS_L1_REJECT_CLOSED           3u
#define YWS_L1_REJECT_COMPLETE         4u
#define YWS_L1_REJECT_HELD             5u
#define YWS_L1_REJECT_BYPASS           6u

#endif  // YWS_L1_REGS_H
