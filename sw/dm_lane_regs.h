/* =============================================================================
 * dm_lane_regs.h : receive lane register map for software
 * =============================================================================
 */

#ifndef DM_LANE_REGS_H
#define DM_LANE_REGS_H

/* -----------------------------------------------------------------------------
 * Map
 * ---------------------------------------------------------------------------*/
#define DM_MAP_SIZE                 0x1000u

#define DM_ID                       0x000u
#define DM_CTRL                     0x004u
#define DM_DP_CTRL                  0x008u
#define DM_UPDATE                   0x00Cu
#define DM_STATUS                   0x010u
#define DM_IRQ_STATUS               0x014u
#define DM_IRQ_ENABLE               0x018u
#define DM_LOS_THRESH               0x020u
#define DM_LOS_TIME                 0x024u
#define DM_SLICER_THR_LO            0x030u
#define DM_SLICER_THR_MID           0x034u
#define DM_SLICER_THR_HI            0x038u
#define DM_SLICER_CFG               0x03Cu
#define DM_PRBS_CFG                 0x040u
#define DM_PRBS_ERRORS              0x044u
#define DM_PRBS_BEATS               0x048u
#define DM_PRBS_CTRL                0x04Cu
#define DM_OUT_STATUS               0x050u
#define DM_OUT_DROPS                0x054u
#define DM_OUT_CTRL                 0x058u
#define DM_PI_MANUAL                0x060u
#define DM_COEF_CMD                 0x070u
#define DM_COEF_STATUS              0x074u
#define DM_SHADOW_CURSOR            0x078u
#define DM_STAGING_CURSOR           0x07Cu
#define DM_ACTIVE_CURSOR            0x080u
#define DM_PRESET_CURSOR            0x084u
#define DM_PRESET_SEL               0x088u
#define DM_CDR_CTRL                 0x400u
#define DM_CDR_GAIN                 0x404u
#define DM_CDR_OFFSET               0x408u
#define DM_CDR_FREQ                 0x40Cu
#define DM_CDR_PHASE                0x410u
#define DM_ADAPT_CTRL               0x500u
#define DM_ADAPT_INIT               0x504u
#define DM_ADAPT_TARGET             0x508u
#define DM_ADAPT_UPDATES            0x50Cu
#define DM_SEQ_CTRL                 0x600u
#define DM_SEQ_LOCK                 0x604u
#define DM_SEQ_FREQ                 0x608u
#define DM_SEQ_TIME                 0x60Cu
#define DM_SEQ_LIMIT                0x610u
#define DM_SEQ_STATUS               0x614u
#define DM_SEQ_RELOCKS              0x618u
#define DM_SEQ_CMD                  0x61Cu
#define DM_SEQ_LOCK_TIME            0x620u
#define DM_SEQ_RANK                 0x624u
#define DM_SEQ_EARLY                0x628u
#define DM_SEQ_SCORE01              0x62Cu
#define DM_SEQ_SCORE23              0x630u
#define DM_MLSE_CTRL                0x700u
#define DM_MLSE_CFG                 0x704u
#define DM_MLSE_MERGES              0x708u
#define DM_MLSE_VECTORS             0x70Cu
#define DM_MLSE_CMD                 0x710u
#define DM_LEVEL_CTRL               0x740u
#define DM_LEVEL_INIT               0x744u
#define DM_LEVEL_CMD                0x748u
#define DM_CAL_CTRL                 0x800u
#define DM_CAL_SAT                  0x804u
#define DM_CAL_STATUS               0x808u
#define DM_CAL_SATURATED            0x80Cu
#define DM_CAL_UPDATES              0x810u
#define DM_MON_CMD                  0xA00u
#define DM_HIST_CFG                 0xA04u
#define DM_HIST_POS                 0xA08u
#define DM_HIST_STATUS              0xA0Cu
#define DM_HIST_INDEX               0xA10u
#define DM_HIST_DATA                0xA14u
#define DM_SNR_CFG                  0xA20u
#define DM_MON_VECTORS              0xA40u
#define DM_MON_LOW_REL              0xA44u
#define DM_MON_MLSE_VECTORS         0xA48u
#define DM_MON_DISAGREE             0xA4Cu
#define DM_MON_MERGES               0xA58u
#define DM_MON_RELOCKS              0xA5Cu
#define DM_MON_LOS_EVENTS           0xA60u
#define DM_SNR_SIGNAL_LO            0xA64u
#define DM_SNR_SIGNAL_HI            0xA68u
#define DM_SNR_ERROR_LO             0xA6Cu
#define DM_SNR_ERROR_HI             0xA70u
#define DM_SNR_RESULT               0xA74u

/* Arrays, entry i at base + i * DM_ARRAY_STRIDE */
#define DM_ARRAY_STRIDE             4u
#define DM_INGRESS_SLICE(i)         (0x100u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_SKEW_TRIM(i)             (0x180u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_SHADOW_COEF(i)           (0x200u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_STAGING_COEF(i)          (0x280u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_ACTIVE_COEF(i)           (0x300u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_PRESET_COEF(i)           (0x380u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_LEVEL_TABLE(i)           (0x780u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_CAL_SLICE(i)             (0x880u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_CAL_VALUE(i)             (0x900u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_LEVEL_WIDE(i)            (0xB00u + DM_ARRAY_STRIDE * (unsigned)(i))
#define DM_LEVEL_ENTRIES            16u
#define DM_LEVEL_WIDE_ENTRIES       64u
#define DM_SLICES                   32u
#define DM_TAPS                     32u

/* Addresses of these ranges that name no register complete with PSLVERR */
#define DM_LOOP_RANGE_BASE          0x400u
#define DM_LOOP_RANGE_END           0x700u
#define DM_MLSE_RANGE_BASE          0x700u
#define DM_MLSE_RANGE_END           0x800u
#define DM_CAL_RANGE_BASE           0x800u
#define DM_CAL_RANGE_END            0xA00u
#define DM_MON_RANGE_BASE           0xA00u
#define DM_MON_RANGE_END            0xC00u
/* LEVEL_WIDE lies in the monitor range and is mapped in both builds */

/* -----------------------------------------------------------------------------
 * Fields
 * ---------------------------------------------------------------------------*/
#define DM_ID_VALUE                 0x444D0100u

#define DM_CTRL_LANE_EN             (1u << 0)
#define DM_CTRL_OUT_EN              (1u << 1)
#define DM_CTRL_PRBS_EN             (1u << 2)
#define DM_CTRL_HOST_LOCK           (1u << 3)
#define DM_CTRL_COEF_OWNER          (1u << 8)
#define DM_CTRL_MASK                0x0000010Fu

#define DM_DP_CTRL_PRECODE_EN       (1u << 0)
#define DM_DP_CTRL_PATH_MLSE        (1u << 1)
#define DM_DP_CTRL_THR_DERIVED      (1u << 2)
#define DM_DP_CTRL_MASK             0x00000007u

#define DM_UPDATE_APPLY             (1u << 0)

#define DM_STATUS_LOS               (1u << 0)
#define DM_STATUS_PRBS_LOCK         (1u << 1)
#define DM_STATUS_LOCKED            (1u << 2)
#define DM_STATUS_PATH_MLSE         (1u << 3)
#define DM_STATUS_OWNER             (1u << 4)
#define DM_STATUS_COMMIT_PENDING    (1u << 5)
#define DM_STATUS_LANE_RESET        (1u << 6)
#define DM_STATUS_OUT_ACTIVE        (1u << 7)
#define DM_STATUS_SEQ_BANK          (1u << 8)

#define DM_IRQ_LOS_CHANGE           (1u << 0)
#define DM_IRQ_PRBS_CHANGE          (1u << 1)
#define DM_IRQ_OUT_DROP             (1u << 2)
#define DM_IRQ_COEF_REFUSE          (1u << 3)
#define DM_IRQ_COMMIT_DONE          (1u << 4)
#define DM_IRQ_LOCK_CHANGE          (1u << 5)
#define DM_IRQ_RELOCK               (1u << 6)
#define DM_IRQ_MASK                 0x0000007Fu

#define DM_LOS_THRESH_LOW_LSB       0
#define DM_LOS_THRESH_LOW_MASK      0x000000FFu
#define DM_LOS_THRESH_HIGH_LSB      8
#define DM_LOS_THRESH_HIGH_MASK     0x0000FF00u

#define DM_LOS_TIME_WIN_LOG2_LSB        0
#define DM_LOS_TIME_WIN_LOG2_MASK       0x0000000Fu
#define DM_LOS_TIME_ASSERT_COUNT_LSB    8
#define DM_LOS_TIME_ASSERT_COUNT_MASK   0x0000FF00u
#define DM_LOS_TIME_RELEASE_COUNT_LSB   16
#define DM_LOS_TIME_RELEASE_COUNT_MASK  0x00FF0000u

/* Thresholds are signed 10-bit and read back sign-extended */
#define DM_SLICER_THR_LSB           0
#define DM_SLICER_THR_MASK          0x000003FFu
#define DM_SLICER_THR_BITS          10

#define DM_SLICER_CFG_SCALE_LSB     0
#define DM_SLICER_CFG_SCALE_MASK    0x000001FFu
#define DM_SLICER_CFG_MARGIN_LSB    16
#define DM_SLICER_CFG_MARGIN_MASK   0x01FF0000u
#define DM_SLICER_CFG_FOLLOW        (1u << 31)

#define DM_PRBS_CFG_BURST_LSB       0
#define DM_PRBS_CFG_BURST_MASK      0x000001FFu

#define DM_PRBS_CTRL_CLEAR          (1u << 0)

#define DM_OUT_STATUS_OCCUPANCY_LSB   0
#define DM_OUT_STATUS_OCCUPANCY_MASK  0x00000007u

#define DM_OUT_CTRL_CLEAR           (1u << 0)

#define DM_PI_MANUAL_CODE_LSB       0
#define DM_PI_MANUAL_CODE_MASK      0x0000007Fu

#define DM_COEF_CMD_COMMIT          (1u << 0)
#define DM_COEF_CMD_PUBLISH         (1u << 1)
#define DM_COEF_CMD_INDEX_LSB       4
#define DM_COEF_CMD_INDEX_MASK      0x00000030u

/* PRESET_CURSOR and PRESET_COEF read the preset that INDEX selects */
#define DM_PRESET_SEL_INDEX_LSB     0
#define DM_PRESET_SEL_INDEX_MASK    0x00000003u
#define DM_PRESET_SEL_MASK          0x00000003u
#define DM_PRESET_LIST              4u

#define DM_COEF_STATUS_PENDING           (1u << 0)
#define DM_COEF_STATUS_LAST_SOURCE_LSB   1
#define DM_COEF_STATUS_LAST_SOURCE_MASK  0x0000000Eu
#define DM_COEF_STATUS_COUNT_LSB         16
#define DM_COEF_STATUS_COUNT_MASK        0xFFFF0000u

/* Values of COEF_STATUS.LAST_SOURCE */
#define DM_SOURCE_NONE              0u
#define DM_SOURCE_SEQ_PRESET        1u
#define DM_SOURCE_SEQ_SHADOW        2u
#define DM_SOURCE_HOST              3u
#define DM_SOURCE_ADAPT             4u

#define DM_CURSOR_LSB               0
#define DM_CURSOR_MASK              0x0000001Fu

/* Offset is signed within its byte, bits 15:8 read 0 */
#define DM_INGRESS_SLICE_OFFSET_LSB   0
#define DM_INGRESS_SLICE_OFFSET_MASK  0x000000FFu
#define DM_INGRESS_SLICE_GAIN_LSB     16
#define DM_INGRESS_SLICE_GAIN_MASK    0x03FF0000u
#define DM_INGRESS_SLICE_ALIGN        (1u << 31)
#define DM_INGRESS_SLICE_MASK         0x83FF00FFu

#define DM_SKEW_TRIM_LSB            0
#define DM_SKEW_TRIM_MASK           0x0000003Fu

/* Taps are signed 10-bit, 256 is unity, and read back sign-extended */
#define DM_COEF_LSB                 0
#define DM_COEF_MASK                0x000003FFu
#define DM_COEF_BITS                10
#define DM_COEF_UNITY               0x100u

#define DM_CDR_CTRL_FREEZE            (1u << 0)
#define DM_CDR_CTRL_UPDATE_LOG2_LSB   4
#define DM_CDR_CTRL_UPDATE_LOG2_MASK  0x00000070u
#define DM_CDR_CTRL_MAX_STEP_LSB      8
#define DM_CDR_CTRL_MAX_STEP_MASK     0x00003F00u
#define DM_CDR_CTRL_MASK              0x00003F71u

#define DM_CDR_GAIN_KP_ACQ_LSB      0
#define DM_CDR_GAIN_KP_ACQ_MASK     0x0000001Fu
#define DM_CDR_GAIN_KI_ACQ_LSB      8
#define DM_CDR_GAIN_KI_ACQ_MASK     0x00001F00u
#define DM_CDR_GAIN_KP_TRK_LSB      16
#define DM_CDR_GAIN_KP_TRK_MASK     0x001F0000u
#define DM_CDR_GAIN_KI_TRK_LSB      24
#define DM_CDR_GAIN_KI_TRK_MASK     0x1F000000u
#define DM_CDR_GAIN_MASK            0x1F1F1F1Fu

/* Offset and frequency are signed 16-bit and read back without extension */
#define DM_CDR_OFFSET_LSB           0
#define DM_CDR_OFFSET_MASK          0x0000FFFFu
#define DM_CDR_FREQ_LSB             0
#define DM_CDR_FREQ_MASK            0x0000FFFFu
#define DM_CDR_FREQ_BITS            16

/* Phase accumulator, code in bits 18:12 */
#define DM_CDR_PHASE_LSB            0
#define DM_CDR_PHASE_MASK           0x0007FFFFu
#define DM_CDR_PHASE_CODE_LSB       12
#define DM_CDR_PHASE_CODE_MASK      0x0007F000u

#define DM_ADAPT_CTRL_FREEZE            (1u << 0)
#define DM_ADAPT_CTRL_ALPHA_EN          (1u << 1)
#define DM_ADAPT_CTRL_DITHER            (1u << 2)
#define DM_ADAPT_CTRL_MU_LSB            4
#define DM_ADAPT_CTRL_MU_MASK           0x000000F0u
#define DM_ADAPT_CTRL_MU_TARGET_LSB     8
#define DM_ADAPT_CTRL_MU_TARGET_MASK    0x00000F00u
#define DM_ADAPT_CTRL_COMMIT_LOG2_LSB   12
#define DM_ADAPT_CTRL_COMMIT_LOG2_MASK  0x0000F000u
#define DM_ADAPT_CTRL_GEAR_MU_LSB       16
#define DM_ADAPT_CTRL_GEAR_MU_MASK      0x000F0000u
#define DM_ADAPT_CTRL_GEAR_TARGET_LSB   20
#define DM_ADAPT_CTRL_GEAR_TARGET_MASK  0x00F00000u
#define DM_ADAPT_CTRL_GEAR_TIME_LSB     24
#define DM_ADAPT_CTRL_GEAR_TIME_MASK    0xFF000000u
#define DM_ADAPT_CTRL_MASK              0xFFFFFFF7u

/* ADAPT_INIT and ADAPT_TARGET share one layout, alpha 256 is 1.0. BETA is
 * signed, 256 is 1.0, and exists in the eight-state build only. In the
 * four-state build it reads 0 and ignores writes, and DM_ADAPT_INIT_MASK
 * leaves it out. */
#define DM_ADAPT_SCALE_LSB          0
#define DM_ADAPT_SCALE_MASK         0x000001FFu
#define DM_ADAPT_ALPHA_LSB          16
#define DM_ADAPT_ALPHA_MASK         0x00FF0000u
#define DM_ADAPT_BETA_LSB           24
#define DM_ADAPT_BETA_MASK          0xFF000000u
#define DM_ADAPT_BETA_BITS          8
#define DM_ADAPT_INIT_MASK          0x00FF01FFu

#define DM_SEQ_CTRL_AUTO            (1u << 0)
#define DM_SEQ_CTRL_MLSE            (1u << 1)
#define DM_SEQ_CTRL_PRBS_LOL        (1u << 2)
#define DM_SEQ_CTRL_TRACK           (1u << 3)
#define DM_SEQ_CTRL_MASK            0x0000000Fu

#define DM_SEQ_LOCK_WIN_LOG2_LSB    0
#define DM_SEQ_LOCK_WIN_LOG2_MASK   0x0000000Fu
#define DM_SEQ_LOCK_DRIFT_LSB       8
#define DM_SEQ_LOCK_DRIFT_MASK      0x0000FF00u
#define DM_SEQ_LOCK_THRESH_LSB      16
#define DM_SEQ_LOCK_THRESH_MASK     0xFFFF0000u

#define DM_SEQ_FREQ_STEP_LSB        0
#define DM_SEQ_FREQ_STEP_MASK       0x0000FFFFu
#define DM_SEQ_FREQ_BINS_LSB        16
#define DM_SEQ_FREQ_BINS_MASK       0x000F0000u

#define DM_SEQ_TIME_DWELL_LSB       0
#define DM_SEQ_TIME_DWELL_MASK      0x000000FFu
#define DM_SEQ_TIME_LOCK_GOOD_LSB   8
#define DM_SEQ_TIME_LOCK_GOOD_MASK  0x0000FF00u
#define DM_SEQ_TIME_TRAIN_LSB       16
#define DM_SEQ_TIME_TRAIN_MASK      0x00FF0000u
#define DM_SEQ_TIME_MLSE_LSB        24
#define DM_SEQ_TIME_MLSE_MASK       0xFF000000u

#define DM_SEQ_LIMIT_PHASE_TIMEOUT_LSB   0
#define DM_SEQ_LIMIT_PHASE_TIMEOUT_MASK  0x000000FFu
#define DM_SEQ_LIMIT_LOL_COUNT_LSB       8
#define DM_SEQ_LIMIT_LOL_COUNT_MASK      0x0000FF00u
#define DM_SEQ_LIMIT_MASK                0x0000FFFFu

#define DM_SEQ_STATUS_STATE_LSB     0
#define DM_SEQ_STATUS_STATE_MASK    0x00000007u
#define DM_SEQ_STATUS_CAUSE_LSB     4
#define DM_SEQ_STATUS_CAUSE_MASK    0x00000070u
#define DM_SEQ_STATUS_BIN_LSB       8
#define DM_SEQ_STATUS_BIN_MASK      0x00000F00u
#define DM_SEQ_STATUS_PRESET_LSB    12
#define DM_SEQ_STATUS_PRESET_MASK   0x00003000u
#define DM_SEQ_STATUS_LAST_LSB      16
#define DM_SEQ_STATUS_LAST_MASK     0x00030000u
#define DM_SEQ_STATUS_LAST_VALID    (1u << 18)
/* order[i] of the search in bits 25 + 2i : 24 + 2i */
#define DM_SEQ_STATUS_ORDER_LSB     24
#define DM_SEQ_STATUS_ORDER_MASK    0xFF000000u

/* COUNT 0 acts as 1 and above 4 as 4, LOG2 is clamped to 4..10 */
#define DM_SEQ_RANK_COUNT_LSB       0
#define DM_SEQ_RANK_COUNT_MASK      0x00000007u
#define DM_SEQ_RANK_LOG2_LSB        4
#define DM_SEQ_RANK_LOG2_MASK       0x000000F0u
#define DM_SEQ_RANK_STEP_LSB        8
#define DM_SEQ_RANK_STEP_MASK       0x00003F00u
#define DM_SEQ_RANK_MASK            0x00003FF7u

/* THRESH 0 turns the early fail off */
#define DM_SEQ_EARLY_THRESH_LSB     0
#define DM_SEQ_EARLY_THRESH_MASK    0x0000FFFFu
#define DM_SEQ_EARLY_START_LSB      16
#define DM_SEQ_EARLY_START_MASK     0x00FF0000u
#define DM_SEQ_EARLY_MASK           0x00FFFFFFu

/* SEQ_SCORE01 holds presets 0 and 1, SEQ_SCORE23 presets 2 and 3 */
#define DM_SEQ_SCORE_LO_LSB         0
#define DM_SEQ_SCORE_LO_MASK        0x0000FFFFu
#define DM_SEQ_SCORE_HI_LSB         16
#define DM_SEQ_SCORE_HI_MASK        0xFFFF0000u
#define DM_SEQ_SCORE_MAX            0xFFFFu

/* Values of SEQ_STATUS.STATE */
#define DM_STATE_DISABLED           0u
#define DM_STATE_WAIT_SIGNAL        1u
#define DM_STATE_FREQ_SEARCH        2u
#define DM_STATE_PHASE_LOCK         3u
#define DM_STATE_TRAIN              4u
#define DM_STATE_MLSE_ENABLE        5u
#define DM_STATE_LOCKED             6u
#define DM_STATE_RANK               7u

/* Values of SEQ_STATUS.CAUSE */
#define DM_CAUSE_NONE               0u
#define DM_CAUSE_LOS                1u
#define DM_CAUSE_SEARCH             2u
#define DM_CAUSE_TIMEOUT            3u
#define DM_CAUSE_LOL                4u
#define DM_CAUSE_HOST               5u

#define DM_SEQ_CMD_RELOCK           (1u << 0)

/* STATES is read-only, so the mask of the writable bits leaves it out */
#define DM_MLSE_CTRL_ENABLE         (1u << 0)
#define DM_MLSE_CTRL_STATES_LSB     8
#define DM_MLSE_CTRL_STATES_MASK    0x00000F00u
#define DM_MLSE_CTRL_MASK           0x00000001u

#define DM_MLSE_CFG_MARGIN_LSB      0
#define DM_MLSE_CFG_MARGIN_MASK     0x000007FFu
#define DM_MLSE_CFG_SHIFT_LSB       16
#define DM_MLSE_CFG_SHIFT_MASK      0x00070000u
#define DM_MLSE_CFG_MASK            0x000707FFu

#define DM_MLSE_CMD_CLEAR           (1u << 0)

#define DM_LEVEL_CTRL_FREEZE        (1u << 0)
#define DM_LEVEL_CTRL_STEP_LSB      4
#define DM_LEVEL_CTRL_STEP_MASK     0x00000070u
#define DM_LEVEL_CTRL_MASK          0x00000071u

#define DM_LEVEL_INIT_SCALE_LSB     0
#define DM_LEVEL_INIT_SCALE_MASK    0x000001FFu
#define DM_LEVEL_INIT_ALPHA_LSB     16
#define DM_LEVEL_INIT_ALPHA_MASK    0x00FF0000u
/* BETA follows the rules of ADAPT_INIT.BETA */
#define DM_LEVEL_INIT_BETA_LSB      24
#define DM_LEVEL_INIT_BETA_MASK     0xFF000000u
#define DM_LEVEL_INIT_MASK          0x00FF01FFu

#define DM_LEVEL_CMD_INIT           (1u << 0)

/* Entries are signed 16-bit in 1/64 of a y LSB and read back sign-extended.
 * LEVEL_WIDE has the same layout. */
#define DM_LEVEL_TABLE_LSB          0
#define DM_LEVEL_TABLE_MASK         0x0000FFFFu
#define DM_LEVEL_TABLE_BITS         16
#define DM_LEVEL_FRAC               6

#define DM_CAL_CTRL_ENABLE            (1u << 0)
#define DM_CAL_CTRL_FREEZE            (1u << 1)
#define DM_CAL_CTRL_OFFSET_EN         (1u << 4)
#define DM_CAL_CTRL_GAIN_EN           (1u << 5)
#define DM_CAL_CTRL_SKEW_EN           (1u << 6)
#define DM_CAL_CTRL_DECIDED           (1u << 7)
#define DM_CAL_CTRL_WIN_LOG2_LSB      8
#define DM_CAL_CTRL_WIN_LOG2_MASK     0x00000F00u
#define DM_CAL_CTRL_OFFSET_STEP_LSB   16
#define DM_CAL_CTRL_OFFSET_STEP_MASK  0x00070000u
#define DM_CAL_CTRL_GAIN_STEP_LSB     20
#define DM_CAL_CTRL_GAIN_STEP_MASK    0x00700000u
#define DM_CAL_CTRL_TRIM_STEP_LSB     24
#define DM_CAL_CTRL_TRIM_STEP_MASK    0x07000000u
#define DM_CAL_CTRL_MASK              0x07770FF3u

#define DM_CAL_SAT_LEVEL_LSB          0
#define DM_CAL_SAT_LEVEL_MASK         0x000000FFu
#define DM_CAL_SAT_COUNT_LSB          16
#define DM_CAL_SAT_COUNT_MASK         0xFFFF0000u
#define DM_CAL_SAT_MASK               0xFFFF00FFu

#define DM_CAL_STATUS_LEVEL_MASK      0x0000007Fu

/* CAL_SLICE and CAL_VALUE share one layout. CAL_VALUE reads back its offset
 * and trim sign-extended, the trim through bits 15:8. */
#define DM_CAL_SLICE_OFFSET_MASK      0x000000FFu
#define DM_CAL_SLICE_TRIM_LSB         8
#define DM_CAL_SLICE_TRIM_MASK        0x00003F00u
#define DM_CAL_SLICE_GAIN_LSB         16
#define DM_CAL_SLICE_GAIN_MASK        0x03FF0000u
#define DM_CAL_SLICE_MANUAL           (1u << 31)
#define DM_CAL_SLICE_MASK             0x83FF3FFFu

#define DM_MON_CMD_SNAPSHOT           (1u << 0)
#define DM_MON_CMD_CLEAR              (1u << 1)
#define DM_MON_CMD_HIST_START         (1u << 2)

/* BASE is signed 10-bit and reads back without extension */
#define DM_HIST_CFG_BASE_LSB          0
#define DM_HIST_CFG_BASE_MASK         0x000003FFu
#define DM_HIST_CFG_SHIFT_LSB         12
#define DM_HIST_CFG_SHIFT_MASK        0x00007000u
#define DM_HIST_CFG_LOG2_LSB          16
#define DM_HIST_CFG_LOG2_MASK         0x001F0000u
#define DM_HIST_CFG_MASK              0x001F73FFu

#define DM_HIST_POS_FIRST_LSB         0
#define DM_HIST_POS_FIRST_MASK        0x000000FFu
#define DM_HIST_POS_LAST_LSB          8
#define DM_HIST_POS_LAST_MASK         0x0000FF00u
#define DM_HIST_POS_STRIDE_LSB        16
#define DM_HIST_POS_STRIDE_MASK       0x00FF0000u
#define DM_HIST_POS_MASK              0x00FFFFFFu

#define DM_HIST_STATUS_STATE_MASK     0x00000007u
#define DM_HIST_INDEX_BIN_MASK        0x000000FFu
#define DM_HIST_BINS                  256u

/* Values of HIST_STATUS.STATE */
#define DM_HIST_STATE_IDLE            0u
#define DM_HIST_STATE_CLEAR           1u
#define DM_HIST_STATE_COLLECT         2u
#define DM_HIST_STATE_FLUSH           3u
#define DM_HIST_STATE_DONE            4u

#define DM_SNR_CFG_LOG2_LSB           0
#define DM_SNR_CFG_LOG2_MASK          0x0000001Fu
#define DM_SNR_CFG_MASK               0x0000001Fu

/* DB is signed 16-bit in 1/256 dB and reads back without extension */
#define DM_SNR_SUM_HI_MASK            0x0000FFFFu
#define DM_SNR_RESULT_DB_LSB          0
#define DM_SNR_RESULT_DB_MASK         0x0000FFFFu
#define DM_SNR_RESULT_WINDOWS_LSB     16
#define DM_SNR_RESULT_WINDOWS_MASK    0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Reset values (after presetn)
 * ---------------------------------------------------------------------------*/
#define DM_CTRL_RESET               0x00000000u
#define DM_DP_CTRL_RESET            0x00000000u
/* STATUS.LANE_RESET follows rst_n and is left out here */
#define DM_STATUS_RESET             0x00000001u
#define DM_IRQ_STATUS_RESET         0x00000000u
#define DM_IRQ_ENABLE_RESET         0x00000000u
#define DM_LOS_THRESH_RESET         0x00000804u
#define DM_LOS_TIME_RESET           0x00040408u
#define DM_SLICER_THR_LO_RESET      0xFFFFFF80u
#define DM_SLICER_THR_MID_RESET     0x00000000u
#define DM_SLICER_THR_HI_RESET      0x00000080u
#define DM_SLICER_CFG_RESET         0x80100040u
#define DM_PRBS_CFG_RESET           0x00000040u
#define DM_PRBS_ERRORS_RESET        0x00000000u
#define DM_PRBS_BEATS_RESET         0x00000000u
#define DM_OUT_STATUS_RESET         0x00000000u
#define DM_OUT_DROPS_RESET          0x00000000u
#define DM_PI_MANUAL_RESET          0x00000000u
#define DM_COEF_STATUS_RESET        0x00000000u
#define DM_CURSOR_RESET             0x00000000u
#define DM_PRESET_SEL_RESET         0x00000000u
#define DM_INGRESS_SLICE_RESET      0x02000000u
#define DM_SKEW_TRIM_RESET          0x00000000u
#define DM_COEF0_RESET              0x00000100u
#define DM_COEF_RESET               0x00000000u
/* MLSE_CTRL.STATES reads the build's MLSE_STATES and is left out here */
#define DM_MLSE_CTRL_RESET          0x00000000u
#define DM_MLSE_CFG_RESET           0x00030040u
#define DM_MLSE_MERGES_RESET        0x00000000u
#define DM_MLSE_VECTORS_RESET       0x00000000u
#define DM_LEVEL_CTRL_RESET         0x00000051u
#define DM_LEVEL_INIT_RESET         0x00000040u
#define DM_CDR_CTRL_RESET           0x00002020u
#define DM_CDR_GAIN_RESET           0x0D050902u
#define DM_CDR_OFFSET_RESET         0x00000000u
#define DM_CDR_FREQ_RESET           0x00000000u
#define DM_CDR_PHASE_RESET          0x00000000u
#define DM_ADAPT_CTRL_RESET         0x383386C2u
#define DM_ADAPT_INIT_RESET         0x00000040u
#define DM_ADAPT_TARGET_RESET       0x00000040u
#define DM_ADAPT_UPDATES_RESET      0x00000000u
#define DM_SEQ_CTRL_RESET           0x0000000Au
#define DM_SEQ_LOCK_RESET           0x04CD1008u
#define DM_SEQ_FREQ_RESET           0x000B0DACu
#define DM_SEQ_TIME_RESET           0x04100208u
#define DM_SEQ_LIMIT_RESET          0x00000410u
#define DM_SEQ_STATUS_RESET         0x00000000u
#define DM_SEQ_RELOCKS_RESET        0x00000000u
#define DM_SEQ_LOCK_TIME_RESET      0x00000000u
#define DM_SEQ_RANK_RESET           0x00002084u
#define DM_SEQ_EARLY_RESET          0x00010960u
#define DM_SEQ_SCORE01_RESET        0x00000000u
#define DM_SEQ_SCORE23_RESET        0x00000000u
#define DM_CAL_CTRL_RESET             0x02220CF0u
#define DM_CAL_SAT_RESET              0x01000078u
#define DM_CAL_STATUS_RESET           0x00000000u
#define DM_CAL_SATURATED_RESET        0x00000000u
#define DM_CAL_UPDATES_RESET          0x00000000u
#define DM_CAL_SLICE_RESET            0x02000000u
#define DM_CAL_VALUE_RESET            0x02000000u
#define DM_HIST_CFG_RESET             0x00102200u
#define DM_HIST_POS_RESET             0x0001FF00u
#define DM_HIST_STATUS_RESET          0x00000000u
#define DM_HIST_INDEX_RESET           0x00000000u
#define DM_HIST_DATA_RESET            0x00000000u
#define DM_SNR_CFG_RESET              0x00000010u
#define DM_MON_VECTORS_RESET          0x00000000u
#define DM_MON_LOW_REL_RESET          0x00000000u
#define DM_MON_MLSE_VECTORS_RESET     0x00000000u
#define DM_MON_DISAGREE_RESET         0x00000000u
#define DM_MON_MERGES_RESET           0x00000000u
#define DM_MON_RELOCKS_RESET          0x00000000u
#define DM_MON_LOS_EVENTS_RESET       0x00000000u
#define DM_SNR_SIGNAL_LO_RESET        0x00000000u
#define DM_SNR_SIGNAL_HI_RESET        0x00000000u
#define DM_SNR_ERROR_LO_RESET         0x00000000u
#define DM_SNR_ERROR_HI_RESET         0x00000000u
#define DM_SNR_RESULT_RESET           0x00000000u
/* In the four-state build LEVEL_TABLE entry i resets to 4096 times the
 * level -3, -1, +1, +3 of its current symbol i / 4 (SCALE 64, ALPHA 0) */
#define DM_LEVEL_TABLE_RESET(i)     ((unsigned)(4096 * (2 * ((int)(i) >> 2) - 3)))
/* In the eight-state build entry i of the table resets to 4096 times the
 * level of its current symbol i / 16, and LEVEL_TABLE entry i is LEVEL_WIDE
 * entry i. In the four-state build LEVEL_WIDE entries 0 to 15 are the
 * LEVEL_TABLE entries and entries 16 to 63 read 0. */
#define DM_LEVEL_WIDE_RESET(i)      ((unsigned)(4096 * (2 * ((int)(i) >> 4) - 3)))

#endif
