/* ==========================================================================
 * cpr_dd_regs.h : dedispersion engine register map for software
 * ========================================================================== */

#ifndef CPR_DD_REGS_H
#define CPR_DD_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets, bytes from the engine base
 * -------------------------------------------------------------------------- */
#define DD_ID                   0x000u
#define DD_RUN                  0x004u
#define DD_LAYOUT               0x008u
#define DD_PSHIFT               0x00Cu
#define DD_NSHIFT               0x010u
#define DD_MEAN_RATE            0x014u
#define DD_D0                   0x018u
#define DD_KLIM                 0x01Cu
#define DD_JUMP                 0x020u
#define DD_INPUT_STOP           0x024u
#define DD_THRESH               0x028u
#define DD_RUN_MAX              0x02Cu
#define DD_SCALE_BASE           0x030u
#define DD_CONTROL              0x048u
#define DD_COMMIT_SEQ           0x04Cu
#define DD_COMMAND              0x050u
#define DD_STATUS               0x054u
#define DD_HIGHEST              0x058u
#define DD_BOUNDARY             0x05Cu
#define DD_NEWEST               0x060u
#define DD_NEXT_OUTPUT          0x064u
#define DD_EXPECT               0x068u
#define DD_IRQ_STATUS           0x070u
#define DD_IRQ_ENABLE           0x074u
#define DD_TABLE_INDEX          0x080u
#define DD_TABLE_OP             0x084u
#define DD_TABLE_DATA_BASE      0x088u
#define DD_COUNTER_BASE         0x100u

#define DD_SCALE(i)             (DD_SCALE_BASE + 4u * (unsigned)(i))
#define DD_TABLE_DATA(w)        (DD_TABLE_DATA_BASE + 4u * (unsigned)(w))
#define DD_COUNTER(i)           (DD_COUNTER_BASE + 4u * (unsigned)(i))

#define DD_ID_VALUE             0x44440100u
#define DD_MAP_ENTRIES          1024u
#define DD_CHANNELS             256u
#define DD_TRIALS               64u
#define DD_WIDTHS               6u
#define DD_RING_BINS            512u
#define DD_OPEN_BINS            4u
#define DD_BACK_LIMIT           4096u
#define DD_RECORD_BYTES         16u

/* --------------------------------------------------------------------------
 * Configuration fields and reset values
 * -------------------------------------------------------------------------- */
#define DD_RUN_SIZE_SHIFT       0u
#define DD_RUN_SIZE_MASK        0x00000003u
#define DD_RUN_VERSION_SHIFT    8u
#define DD_RUN_VERSION_MASK     0x0000FF00u

#define DD_SIZE_256             0u
#define DD_SIZE_512             1u
#define DD_SIZE_1024            2u

#define DD_LAYOUT_INPUTS_SHIFT   0u
#define DD_LAYOUT_INPUTS_MASK    0x00000007u
#define DD_LAYOUT_CHANNELS_SHIFT 8u
#define DD_LAYOUT_CHANNELS_MASK  0x00000700u

#define DD_LAYOUT_VALUE(log2_inputs, log2_channels) \
  ((((unsigned)(log2_inputs) << DD_LAYOUT_INPUTS_SHIFT) & DD_LAYOUT_INPUTS_MASK) | \
   (((unsigned)(log2_channels) << DD_LAYOUT_CHANNELS_SHIFT) & DD_LAYOUT_CHANNELS_MASK))

#define DD_PSHIFT_MASK          0x0000001Fu
#define DD_NSHIFT_MASK          0x0000001Fu
#define DD_MEAN_RATE_MASK       0x0000000Fu
#define DD_D0_MASK              0x00000FFFu
#define DD_KLIM_MASK            0x000001FFu
#define DD_JUMP_MASK            0x0000FFFFu
#define DD_INPUT_STOP_MASK      0x0000FFFFu
#define DD_THRESH_MASK          0x0000FFFFu
#define DD_RUN_MAX_MASK         0x000000FFu
#define DD_SCALE_MASK           0x0000FFFFu

/* Ranges, a write outside them is refused */
#define DD_KLIM_MAX             480u
#define DD_JUMP_MIN             1u
#define DD_RUN_MAX_MIN          1u

#define DD_RUN_RESET            0x00000102u
#define DD_LAYOUT_RESET         0x00000301u
#define DD_PSHIFT_RESET         0x00000008u
#define DD_NSHIFT_RESET         0x00000008u
#define DD_MEAN_RATE_RESET      0x00000008u
#define DD_D0_RESET             0x00000000u
#define DD_KLIM_RESET           0x000001E0u
#define DD_JUMP_RESET           0x00000400u
#define DD_INPUT_STOP_RESET     0x00000100u
#define DD_THRESH_RESET         0x00007FFFu
#define DD_RUN_MAX_RESET        0x00000020u
#define DD_SCALE_RESET          0x00001000u

#define DD_CONTROL_ENABLE       0x00000001u

/* --------------------------------------------------------------------------
 * Command
 * -------------------------------------------------------------------------- */
#define DD_COMMAND_COMMIT       0x00000001u
#define DD_COMMAND_REBASE       0x00000002u
#define DD_COMMAND_CLEAR        0x00000004u

/* --------------------------------------------------------------------------
 * Status
 * -------------------------------------------------------------------------- */
#define DD_STATUS_BUSY          0x00000001u
#define DD_STATUS_ARMED         0x00000002u
#define DD_STATUS_H_VALID       0x00000004u
#define DD_STATUS_CLEARED       0x00000008u
#define DD_STATUS_REFUSED       0x00000010u
#define DD_STATUS_LATE          0x00000020u
#define DD_STATUS_EARLY         0x00000040u
#define DD_STATUS_RUNNING       0x00000080u
#define DD_STATUS_EPOCH_SHIFT   16u
#define DD_STATUS_EPOCH_MASK    0xFFFF0000u

#define DD_EXPECT_ACTIVE_MASK   0x000007FFu
#define DD_EXPECT_SHADOW_SHIFT  16u
#define DD_EXPECT_SHADOW_MASK   0x07FF0000u

/* --------------------------------------------------------------------------
 * Interrupt causes, IRQ_STATUS and IRQ_ENABLE
 * -------------------------------------------------------------------------- */
#define DD_IRQ_COMMIT_DONE      0x00000001u
#define DD_IRQ_REFUSED          0x00000002u
#define DD_IRQ_LATE_COMMIT      0x00000004u
#define DD_IRQ_MALFORMED        0x00000008u
#define DD_IRQ_UNMAPPED         0x00000010u
#define DD_IRQ_SEQ_ERROR        0x00000020u
#define DD_IRQ_LATE             0x00000040u
#define DD_IRQ_DUPLICATE        0x00000080u
#define DD_IRQ_MISSING          0x00000100u
#define DD_IRQ_SKIP             0x00000200u
#define DD_IRQ_CLAMP            0x00000400u
#define DD_IRQ_SATURATION       0x00000800u
#define DD_IRQ_RECORD           0x00001000u
#define DD_IRQ_RECORD_DROP      0x00002000u
#define DD_IRQ_ALL              0x00003FFFu

/* --------------------------------------------------------------------------
 * Counter indices
 * -------------------------------------------------------------------------- */
#define DD_CNT_PACKETS_IN       0u
#define DD_CNT_TAKEN            1u
#define DD_CNT_MALFORMED        2u
#define DD_CNT_UNMAPPED         3u
#define DD_CNT_SEQ_ERROR        4u
#define DD_CNT_LATE             5u
#define DD_CNT_DUPLICATE        6u
#define DD_CNT_FILL             7u
#define DD_CNT_DISABLED         8u
#define DD_CNT_MISSING          9u
#define DD_CNT_SATURATED        10u
#define DD_CNT_CLAMPED          11u
#define DD_CNT_SKIPPED          12u
#define DD_CNT_RECORDS          13u
#define DD_CNT_RECORD_DROPS     14u
#define DD_CNT_LATE_COMMITS     15u
#define DD_CNT_REFUSED          16u
#define DD_CNT_EARLY_COMMITS    17u
#define DD_CNT_DISCARDED_BINS   18u
#define DD_CNT_DISCARDED_OUTPUTS 19u
#define DD_COUNTERS             20u

/* --------------------------------------------------------------------------
 * Table access
 * -------------------------------------------------------------------------- */
#define DD_TABLE_INDEX_MASK     0x000003FFu
#define DD_TABLE_SHIFT          16u
#define DD_TABLE_MAP            0u
#define DD_TABLE_GAIN           1u
#define DD_TABLE_SLOPE          2u
#define DD_TABLE_MEAN           3u

#define DD_TABLE_OP_NONE         0u
#define DD_TABLE_OP_WRITE        1u
#define DD_TABLE_OP_READ_ACTIVE  2u
#define DD_TABLE_OP_READ_SHADOW  3u

/* Map index from header source and group */
#define DD_MAP_INDEX(source, group) \
  ((((unsigned)(source) & 0xFu) << 6) | ((unsigned)(group) & 0x3Fu))

#define DD_TABLE_INDEX_VALUE(table, index) \
  (((unsigned)(table) << DD_TABLE_SHIFT) | ((unsigned)(index) & DD_TABLE_INDEX_MASK))

/* --------------------------------------------------------------------------
 * Staging words
 * -------------------------------------------------------------------------- */
#define DD_MAP_BASE_MASK        0x000000FFu
#define DD_MAP_VALID            0x80000000u
#define DD_MAP_WORD0(valid, base) \
  (((valid) ? DD_MAP_VALID : 0u) | ((unsigned)(base) & DD_MAP_BASE_MASK))

#define DD_GAIN_MASK            0x0000FFFFu
#define DD_GAIN_RESTART         0x00010000u
#define DD_GAIN_WORD0(gain, restart) \
  (((restart) ? DD_GAIN_RESTART : 0u) | ((unsigned)(gain) & DD_GAIN_MASK))

/* Slope in bins per trial index, 12 fraction bits */
#define DD_SLOPE_MASK           0x0000FFFFu
#define DD_SLOPE_FRACTION_BITS  12u

/* Mean in units of 2^-8 of a power: word 0 bits 31:0, word 1 bits 39:32 */
#define DD_MEAN_W1_HIGH_MASK    0x000000FFu
#define DD_MEAN_W1_PRIMED       0x80000000u

/* --------------------------------------------------------------------------
 * Candidate record, 128 bits as four little-endian words
 * -------------------------------------------------------------------------- */
/* Word 0: peak output t */
/* Word 1: [15:0] figure, signed, [31:16] boxcar bits 15:0 */
/* Word 2: [15:0] boxcar bits 31:16, [31:16] epoch */
/* Word 3: [7:0] run length, [13:8] trial, [18:16] width code, [29:24] flags */
#define DD_REC_W3_LENGTH_MASK   0x000000FFu
#define DD_REC_W3_TRIAL_SHIFT   8u
#define DD_REC_W3_TRIAL_MASK    0x00003F00u
#define DD_REC_W3_WIDTH_SHIFT   16u
#define DD_REC_W3_WIDTH_MASK    0x00070000u
#define DD_REC_W3_CLAMPED       0x01000000u
#define DD_REC_W3_INCOMPLETE    0x02000000u
#define DD_REC_W3_SKIPPED       0x04000000u
#define DD_REC_W3_CUT_SKIP      0x08000000u
#define DD_REC_W3_CUT_REBASE    0x10000000u
#define DD_REC_W3_RUN_MAX       0x20000000u

#endif /* CPR_DD_REGS_H */
