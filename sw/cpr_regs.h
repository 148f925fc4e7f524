/* ==========================================================================
 * cpr_regs.h : Campobasso-PR register map for software
 * ========================================================================== */

#ifndef CPR_REGS_H
#define CPR_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets, bytes from the block base
 * -------------------------------------------------------------------------- */
#define CPR_ID                  0x0000u
#define CPR_RUN                 0x0004u
#define CPR_TICK                0x0008u
#define CPR_LAG                 0x000Cu
#define CPR_TIMEOUT             0x0010u
#define CPR_JUMP                0x0014u
#define CPR_ADMIT               0x0018u
#define CPR_STREAM_CAP          0x001Cu
#define CPR_OUTPUT_CAP          0x0020u
#define CPR_STALL_LIMIT         0x0024u
#define CPR_OUTPUT_EN           0x0028u
#define CPR_BOUNDARY            0x0030u
#define CPR_COMMAND             0x0034u
#define CPR_STATUS              0x0040u
#define CPR_STATION_SEQ         0x0044u
#define CPR_ARMED_BOUNDARY      0x0048u
#define CPR_IRQ_STATUS          0x0050u
#define CPR_IRQ_ENABLE          0x0054u
#define CPR_OUTPUT_STALL        0x0058u
#define CPR_COUNTER_BASE        0x0080u
#define CPR_SHADOW_BASE         0x1000u
#define CPR_ACTIVE_BASE         0x2000u

#define CPR_COUNTER(i)          (CPR_COUNTER_BASE + 4u * (unsigned)(i))
#define CPR_SHADOW(e)           (CPR_SHADOW_BASE + 4u * (unsigned)(e))
#define CPR_ACTIVE(e)           (CPR_ACTIVE_BASE + 4u * (unsigned)(e))

#define CPR_ID_VALUE            0x43505201u
#define CPR_TABLE_ENTRIES       1024u

/* --------------------------------------------------------------------------
 * Configuration fields and reset values
 * -------------------------------------------------------------------------- */
#define CPR_RUN_SIZE_SHIFT      0u
#define CPR_RUN_SIZE_MASK       0x00000003u
#define CPR_RUN_VERSION_SHIFT   8u
#define CPR_RUN_VERSION_MASK    0x0000FF00u

#define CPR_SIZE_256            0u
#define CPR_SIZE_512            1u
#define CPR_SIZE_1024           2u

#define CPR_TICK_MASK           0x0000FFFFu
#define CPR_LAG_MASK            0x0000001Fu
#define CPR_TIMEOUT_MASK        0x000003FFu
#define CPR_JUMP_MASK           0x0000001Fu
#define CPR_ADMIT_MASK          0x0000FFFFu
#define CPR_CAP_MASK            0x000001FFu
#define CPR_STALL_LIMIT_MASK    0x000FFFFFu
#define CPR_OUTPUT_EN_MASK      0x0000000Fu
#define CPR_OUTPUT_STALL_MASK   0x0000000Fu

#define CPR_LAG_MIN             1u
#define CPR_LAG_MAX             16u
#define CPR_TIMEOUT_MIN         1u
#define CPR_TIMEOUT_MAX         1000u
#define CPR_ADMIT_MIN           64u
#define CPR_CAP_MAX             256u

#define CPR_RUN_RESET           0x00000102u
#define CPR_TICK_RESET          64u
#define CPR_LAG_RESET           4u
#define CPR_TIMEOUT_RESET       100u
#define CPR_JUMP_RESET          4u
#define CPR_ADMIT_RESET         1024u
#define CPR_STREAM_CAP_RESET    16u
#define CPR_OUTPUT_CAP_RESET    96u
#define CPR_STALL_LIMIT_RESET   4096u
#define CPR_OUTPUT_EN_RESET     0x0000000Fu

/* --------------------------------------------------------------------------
 * Command
 * -------------------------------------------------------------------------- */
#define CPR_COMMAND_COMMIT      0x00000001u
#define CPR_COMMAND_FLUSH       0x00000002u
#define CPR_COMMAND_STREAM_SHIFT 8u
#define CPR_COMMAND_STREAM_MASK 0x00003F00u

#define CPR_COMMAND_FLUSH_STREAM(k) \
  (CPR_COMMAND_FLUSH | (((unsigned)(k) << CPR_COMMAND_STREAM_SHIFT) & CPR_COMMAND_STREAM_MASK))

/* --------------------------------------------------------------------------
 * Status
 * -------------------------------------------------------------------------- */
#define CPR_STATUS_ARMED        0x00000001u
#define CPR_STATUS_RETIRING     0x00000002u
#define CPR_STATUS_COPYING      0x00000004u
#define CPR_STATUS_FLUSH        0x00000008u
#define CPR_STATUS_G_VALID      0x00000010u
#define CPR_STATUS_CLEARING     0x00000020u
#define CPR_STATUS_ATTACHED     0x00000040u
#define CPR_STATUS_FLUSH_ERROR  0x00000080u
#define CPR_STATUS_EPOCH_SHIFT  16u
#define CPR_STATUS_EPOCH_MASK   0xFFFF0000u

#define CPR_STATUS_IN_PROGRESS  (CPR_STATUS_ARMED | CPR_STATUS_RETIRING | CPR_STATUS_COPYING)

/* --------------------------------------------------------------------------
 * Interrupt causes, IRQ_STATUS and IRQ_ENABLE
 * -------------------------------------------------------------------------- */
#define CPR_IRQ_COMMIT_DONE     0x00000001u
#define CPR_IRQ_REFUSED         0x00000002u
#define CPR_IRQ_LATE_COMMIT     0x00000004u
#define CPR_IRQ_MALFORMED       0x00000008u
#define CPR_IRQ_SEQ_ERROR       0x00000010u
#define CPR_IRQ_NO_SLOT         0x00000020u
#define CPR_IRQ_OVERRUN         0x00000040u
#define CPR_IRQ_OUTPUT_STALL    0x00000080u
#define CPR_IRQ_ALL             0x000000FFu

/* --------------------------------------------------------------------------
 * Counter indices
 * -------------------------------------------------------------------------- */
#define CPR_CNT_MALFORMED       0u
#define CPR_CNT_UNROUTED        1u
#define CPR_CNT_SEQ_ERROR       2u
#define CPR_CNT_NO_SLOT         3u
#define CPR_CNT_LATE            4u
#define CPR_CNT_DUPLICATE       5u
#define CPR_CNT_OVERRUN         6u
#define CPR_CNT_FILLS           7u
#define CPR_CNT_DISCARDED       8u
#define CPR_CNT_LATE_COMMITS    9u
#define CPR_CNT_REFUSED         10u
#define CPR_CNT_FLUSHES         11u
#define CPR_COUNTERS            12u

/* --------------------------------------------------------------------------
 * Table entry, shadow and active
 * -------------------------------------------------------------------------- */
#define CPR_ENTRY_VALID         0x80000000u
#define CPR_ENTRY_STREAM_SHIFT  24u
#define CPR_ENTRY_STREAM_MASK   0x3F000000u
#define CPR_ENTRY_PORT_SHIFT    16u
#define CPR_ENTRY_PORT_MASK     0x00030000u
#define CPR_ENTRY_DEST_SHIFT    0u
#define CPR_ENTRY_DEST_MASK     0x0000FFFFu

#define CPR_ENTRY(stream, port, dest) \
  (CPR_ENTRY_VALID | \
   (((unsigned)(stream) << CPR_ENTRY_STREAM_SHIFT) & CPR_ENTRY_STREAM_MASK) | \
   (((unsigned)(port) << CPR_ENTRY_PORT_SHIFT) & CPR_ENTRY_PORT_MASK) | \
   (((unsigned)(dest) << CPR_ENTRY_DEST_SHIFT) & CPR_ENTRY_DEST_MASK))

/* Table index from header source and group */
#define CPR_TABLE_INDEX(source, group) \
  ((((unsigned)(source) & 0xFu) << 6) | ((unsigned)(group) & 0x3Fu))

#endif /* CPR_REGS_H */
