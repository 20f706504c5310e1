/* =============================================================================
 * dm_tx_regs.h : transmit lane register map for software
 * =============================================================================
 */

#ifndef DM_TX_REGS_H
#define DM_TX_REGS_H

/* -----------------------------------------------------------------------------
 * Map
 * ---------------------------------------------------------------------------*/
#define DM_TX_MAP_SIZE                0x1000u

#define DM_TX_ID                      0x000u
#define DM_TX_CTRL                    0x004u
#define DM_TX_ENC_CTRL                0x008u
#define DM_TX_UPDATE                  0x00Cu
#define DM_TX_STATUS                  0x010u
#define DM_TX_IRQ_STATUS              0x014u
#define DM_TX_IRQ_ENABLE              0x018u
#define DM_TX_INFO                    0x01Cu
#define DM_TX_UNDERFLOWS              0x020u
#define DM_TX_UNDERFLOW_CTRL          0x024u
#define DM_TX_PRBS_SEED               0x030u
#define DM_TX_PATTERN_LO              0x038u
#define DM_TX_PATTERN_HI              0x03Cu
#define DM_TX_COMMIT                  0x040u
#define DM_TX_COMMIT_STATUS           0x044u
#define DM_TX_FFE_SHADOW_CURSOR       0x048u
#define DM_TX_FFE_ACTIVE_CURSOR       0x04Cu

/* Arrays, entry i at the base plus 4 * i */
#define DM_TX_ARRAY_STRIDE            4u
#define DM_TX_FFE_SHADOW_COEF(i)      (0x080u + DM_TX_ARRAY_STRIDE * (unsigned)(i))
#define DM_TX_FFE_ACTIVE_COEF(i)      (0x0A0u + DM_TX_ARRAY_STRIDE * (unsigned)(i))
#define DM_TX_PD_SHADOW(i)            (0x100u + DM_TX_ARRAY_STRIDE * (unsigned)(i))
#define DM_TX_PD_ACTIVE(i)            (0x180u + DM_TX_ARRAY_STRIDE * (unsigned)(i))
#define DM_TX_TAPS                    8u
#define DM_TX_PD_POINTS               17u

/* -----------------------------------------------------------------------------
 * Fields
 * ---------------------------------------------------------------------------*/
#define DM_TX_ID_VALUE                0x444D5401u

#define DM_TX_CTRL_LANE_EN            (1u << 0)
#define DM_TX_CTRL_MASK               0x00000001u

/* A write that sets SOURCE to 3 is refused with PSLVERR */
#define DM_TX_ENC_CTRL_SOURCE_LSB     0
#define DM_TX_ENC_CTRL_SOURCE_MASK    0x00000003u
#define DM_TX_ENC_CTRL_PRECODE        (1u << 4)
#define DM_TX_ENC_CTRL_MASK           0x00000013u

/* Values of ENC_CTRL.SOURCE and STATUS.SOURCE */
#define DM_TX_SOURCE_STREAM           0u
#define DM_TX_SOURCE_PRBS             1u
#define DM_TX_SOURCE_PATTERN          2u

#define DM_TX_UPDATE_APPLY            (1u << 0)

#define DM_TX_STATUS_RUNNING          (1u << 0)
#define DM_TX_STATUS_STARTED          (1u << 1)
#define DM_TX_STATUS_SOURCE_LSB       4
#define DM_TX_STATUS_SOURCE_MASK      0x00000030u
#define DM_TX_STATUS_PRECODE          (1u << 8)

#define DM_TX_IRQ_UNDERFLOW           (1u << 0)
#define DM_TX_IRQ_FFE_DONE            (1u << 1)
#define DM_TX_IRQ_PD_DONE             (1u << 2)
#define DM_TX_IRQ_MASK                0x00000007u

#define DM_TX_INFO_WIDTH_LSB          0
#define DM_TX_INFO_WIDTH_MASK         0x000001FFu
#define DM_TX_INFO_LATENCY_LSB        16
#define DM_TX_INFO_LATENCY_MASK       0x001F0000u
#define DM_TX_LATENCY                 14u

#define DM_TX_UNDERFLOW_CTRL_CLEAR    (1u << 0)

/* A write that sets SEED to 0 is refused with PSLVERR */
#define DM_TX_PRBS_SEED_MASK          0x7FFFFFFFu

#define DM_TX_COMMIT_FFE              (1u << 0)
#define DM_TX_COMMIT_PD               (1u << 1)

#define DM_TX_COMMIT_STATUS_FFE_PENDING  (1u << 0)
#define DM_TX_COMMIT_STATUS_PD_PENDING   (1u << 1)

#define DM_TX_FFE_CURSOR_LSB          0
#define DM_TX_FFE_CURSOR_MASK         0x00000007u

/* Taps and breakpoint codes are signed 9-bit and read back sign-extended */
#define DM_TX_FFE_COEF_MASK           0x000001FFu
#define DM_TX_FFE_COEF_BITS           9
#define DM_TX_PD_CODE_MASK            0x000001FFu
#define DM_TX_PD_CODE_BITS            9

/* Cycles from the COMMIT write to the end of the pending window */
#define DM_TX_FFE_COMMIT_LAG          6u
#define DM_TX_PD_COMMIT_LAG           10u

/* -----------------------------------------------------------------------------
 * Reset values (after presetn)
 * ---------------------------------------------------------------------------*/
#define DM_TX_CTRL_RESET              0x00000000u
#define DM_TX_ENC_CTRL_RESET          0x00000000u
#define DM_TX_STATUS_RESET            0x00000000u
#define DM_TX_IRQ_STATUS_RESET        0x00000000u
#define DM_TX_IRQ_ENABLE_RESET        0x00000000u
#define DM_TX_INFO_RESET(width)       (((unsigned)(width) & DM_TX_INFO_WIDTH_MASK) | (DM_TX_LATENCY << 16))
#define DM_TX_UNDERFLOWS_RESET        0x00000000u
#define DM_TX_PRBS_SEED_RESET         0x7FFFFFFFu
#define DM_TX_PATTERN_LO_RESET        0xE4E4E4E4u
#define DM_TX_PATTERN_HI_RESET        0xE4E4E4E4u
#define DM_TX_COMMIT_STATUS_RESET     0x00000000u
#define DM_TX_FFE_CURSOR_RESET        0x00000000u
/* Tap 0 resets to 128 and the others to 0, in both banks */
#define DM_TX_FFE_COEF_RESET(i)       ((i) == 0 ? 0x00000080u : 0x00000000u)
/* Entry i of both banks resets to -128 + 16 i, read back sign-extended */
#define DM_TX_PD_RESET(i)             ((unsigned)(-128 + 16 * (int)(i)))

#endif
