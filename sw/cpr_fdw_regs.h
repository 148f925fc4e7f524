/* ==========================================================================
 * cpr_fdw_regs.h : weighting engine register map for software
 * ========================================================================== */

#ifndef CPR_FDW_REGS_H
#define CPR_FDW_REGS_H

/* --------------------------------------------------------------------------
 * Register offsets, bytes from the engine base
 * -------------------------------------------------------------------------- */
#define FDW_ID                  0x000u
#define FDW_RUN                 0x004u
#define FDW_LAYOUT              0x008u
#define FDW_SHIFT               0x00Cu
#define FDW_CHANNEL_STEP        0x010u
#define FDW_LAG                 0x014u
#define FDW_JUMP                0x018u
#define FDW_IDLE                0x01Cu
#define FDW_COMMIT_SEQ          0x020u
#define FDW_COMMAND             0x024u
#define FDW_STATUS              0x028u
#define FDW_HIGHEST             0x02Cu
#define FDW_BOUNDARY            0x030u
#define FDW_INPUT_STOP          0x034u
#define FDW_IRQ_STATUS          0x040u
#define FDW_IRQ_ENABLE          0x044u
#define FDW_TABLE_INDEX         0x080u
#define FDW_TABLE_OP            0x084u
#define FDW_TABLE_DATA_BASE     0x090u
#define FDW_COUNTER_BASE        0x100u

#define FDW_TABLE_DATA(w)       (FDW_TABLE_DATA_BASE + 4u * (unsigned)(w))
#define FDW_COUNTER(i)          (FDW_COUNTER_BASE + 4u * (unsigned)(i))

#define FDW_ID_VALUE            0x46440100u
#define FDW_TABLE_DATA_WORDS    6u
#define FDW_MAP_ENTRIES         1024u
#define FDW_MODEL_ENTRIES       256u
#define FDW_BACK_LIMIT          4096u

/* --------------------------------------------------------------------------
 * Configuration fields and reset values
 * -------------------------------------------------------------------------- */
#define FDW_RUN_SIZE_SHIFT      0u
#define FDW_RUN_SIZE_MASK       0x00000003u
#define FDW_RUN_VERSION_SHIFT   8u
#define FDW_RUN_VERSION_MASK    0x0000FF00u

#define FDW_SIZE_256            0u
#define FDW_SIZE_512            1u
#define FDW_SIZE_1024           2u

#define FDW_LAYOUT_ANTENNAS_SHIFT 0u
#define FDW_LAYOUT_ANTENNAS_MASK  0x00000007u
#define FDW_LAYOUT_CHANNELS_SHIFT 8u
#define FDW_LAYOUT_CHANNELS_MASK  0x00000700u

#define FDW_LAYOUT_VALUE(log2_antennas, log2_channels) \
  ((((unsigned)(log2_antennas) << FDW_LAYOUT_ANTENNAS_SHIFT) & FDW_LAYOUT_ANTENNAS_MASK) | \
   (((unsigned)(log2_channels) << FDW_LAYOUT_CHANNELS_SHIFT) & FDW_LAYOUT_CHANNELS_MASK))

#define FDW_SHIFT_MASK          0x0000001Fu
#define FDW_LAG_MASK            0x0000FFFFu
#define FDW_JUMP_MASK           0x00FFFFFFu
#define FDW_IDLE_MASK           0x00FFFFFFu
#define FDW_INPUT_STOP_MASK     0x0000FFFFu

/* Range of LAG and JUMP, a write outside it is refused */
#define FDW_LAG_MAX             0x00007FFFu
#define FDW_JUMP_MIN            0x00000001u

#define FDW_RUN_RESET           0x00000102u
#define FDW_LAYOUT_RESET        0x00000000u
#define FDW_SHIFT_RESET         0x00000011u
#define FDW_CHANNEL_STEP_RESET  0x00000000u
#define FDW_LAG_RESET           0x00000010u
#define FDW_JUMP_RESET          0x00000400u
#define FDW_IDLE_RESET          0x00010000u
#define FDW_INPUT_STOP_RESET    0x00000100u

/* --------------------------------------------------------------------------
 * Command
 * -------------------------------------------------------------------------- */
#define FDW_COMMAND_COMMIT      0x00000001u
#define FDW_COMMAND_REBASE      0x00000002u

/* --------------------------------------------------------------------------
 * Status
 * -------------------------------------------------------------------------- */
#define FDW_STATUS_BUSY         0x00000001u
#define FDW_STATUS_ARMED        0x00000002u
#define FDW_STATUS_H_VALID      0x00000004u
#define FDW_STATUS_CLEARED      0x00000008u
#define FDW_STATUS_REFUSED      0x00000010u
#define FDW_STATUS_LATE         0x00000020u
#define FDW_STATUS_EPOCH_SHIFT  16u
#define FDW_STATUS_EPOCH_MASK   0xFFFF0000u

/* --------------------------------------------------------------------------
 * Interrupt causes, IRQ_STATUS and IRQ_ENABLE
 * -------------------------------------------------------------------------- */
#define FDW_IRQ_COMMIT_DONE     0x00000001u
#define FDW_IRQ_REFUSED         0x00000002u
#define FDW_IRQ_LATE_COMMIT     0x00000004u
#define FDW_IRQ_MALFORMED       0x00000008u
#define FDW_IRQ_SEQ_ERROR       0x00000010u
#define FDW_IRQ_UNMAPPED        0x00000020u
#define FDW_IRQ_STALE           0x00000040u
#define FDW_IRQ_RANGE           0x00000080u
#define FDW_IRQ_SATURATION      0x00000100u
#define FDW_IRQ_INPUT_STOP      0x00000200u
#define FDW_IRQ_ALL             0x000003FFu

/* --------------------------------------------------------------------------
 * Counter indices
 * -------------------------------------------------------------------------- */
#define FDW_CNT_PACKETS_IN      0u
#define FDW_CNT_PACKETS_OUT     1u
#define FDW_CNT_MALFORMED       2u
#define FDW_CNT_SEQ_ERROR       3u
#define FDW_CNT_UNMAPPED        4u
#define FDW_CNT_STALE           5u
#define FDW_CNT_RANGE           6u
#define FDW_CNT_SATURATED       7u
#define FDW_CNT_LATE_COMMITS    8u
#define FDW_CNT_REFUSED         9u
#define FDW_COUNTERS            10u

/* --------------------------------------------------------------------------
 * Table access
 * -------------------------------------------------------------------------- */
#define FDW_TABLE_INDEX_MASK    0x000003FFu
#define FDW_TABLE_INDEX_MODEL   0x00010000u

#define FDW_TABLE_OP_NONE        0u
#define FDW_TABLE_OP_WRITE       1u
#define FDW_TABLE_OP_READ_ACTIVE 2u
#define FDW_TABLE_OP_READ_SHADOW 3u

/* Map index from header source and group */
#define FDW_MAP_INDEX(source, group) \
  ((((unsigned)(source) & 0xFu) << 6) | ((unsigned)(group) & 0x3Fu))

/* TABLE_INDEX value of a map entry or an antenna model */
#define FDW_TABLE_INDEX_MAP(index)     ((unsigned)(index) & FDW_TABLE_INDEX_MASK)
#define FDW_TABLE_INDEX_ANTENNA(a)     (FDW_TABLE_INDEX_MODEL | ((unsigned)(a) & 0xFFu))

/* --------------------------------------------------------------------------
 * Map entry staging words
 * -------------------------------------------------------------------------- */
/* Word 0: F0 bits 31:0, in units of 2^-10 Hz */
#define FDW_MAP_W1_F0_HIGH_SHIFT 0u
#define FDW_MAP_W1_F0_HIGH_MASK  0x000000FFu
#define FDW_MAP_W1_A0_SHIFT      16u
#define FDW_MAP_W1_A0_MASK       0x00FF0000u
#define FDW_MAP_W1_VALID         0x80000000u

#define FDW_MAP_WORD0(f0)        ((unsigned)((unsigned long long)(f0) & 0xFFFFFFFFull))
#define FDW_MAP_WORD1(valid, a0, f0) \
  (((valid) ? FDW_MAP_W1_VALID : 0u) | \
   (((unsigned)(a0) << FDW_MAP_W1_A0_SHIFT) & FDW_MAP_W1_A0_MASK) | \
   ((unsigned)((unsigned long long)(f0) >> 32) & FDW_MAP_W1_F0_HIGH_MASK))

/* --------------------------------------------------------------------------
 * Antenna model staging words
 * -------------------------------------------------------------------------- */
/* Word 0: gain g, 2^-16 */
#define FDW_MODEL_W0_GAIN_MASK       0x0000FFFFu
/* Word 1: phase offset theta, 2^-32 turn */
/* Word 2: reference slice n0 */
/* Word 3: rate tau1, signed, 2^-60 s per slice */
/* Word 4: delay tau0 bits 31:0, 2^-52 s */
/* Word 5: delay tau0 bits 43:32 */
#define FDW_MODEL_W5_DELAY_HIGH_MASK 0x00000FFFu

#define FDW_MODEL_WORD4(tau0)        ((unsigned)((unsigned long long)(tau0) & 0xFFFFFFFFull))
#define FDW_MODEL_WORD5(tau0) \
  ((unsigned)((unsigned long long)(tau0) >> 32) & FDW_MODEL_W5_DELAY_HIGH_MASK)

#endif /* CPR_FDW_REGS_H */
