/* Amlune-EQ register map */

#ifndef AMQ_REGS_H
#define AMQ_REGS_H

/* Register offsets */
#define AMQ_REG_ID                                   0x000u
#define AMQ_REG_CTRL                                 0x004u
#define AMQ_REG_STATUS                               0x010u
#define AMQ_REG_MSE                                  0x014u
#define AMQ_REG_GAIN_PHASE                           0x018u
#define AMQ_REG_LEVEL                                0x01Cu
#define AMQ_REG_TAP_MASK                             0x020u
#define AMQ_REG_TONE_STATUS                          0x024u
#define AMQ_REG_TONE0_FREQ                           0x028u
#define AMQ_REG_TONE1_FREQ                           0x02Cu
#define AMQ_REG_SAT_FLAGS                            0x030u
#define AMQ_REG_IRQ_STATUS                           0x034u
#define AMQ_REG_IRQ_ENABLE                           0x038u
#define AMQ_REG_BETA                                 0x03Cu
#define AMQ_REG_TAP_WRITE                            0x040u
#define AMQ_REG_SHADOW_CTRL                          0x080u
#define AMQ_REG_SHADOW_LEVEL                         0x084u
#define AMQ_REG_SHADOW_MSE                           0x088u
#define AMQ_REG_SHADOW_TONE0_FREQ                    0x08Cu
#define AMQ_REG_SHADOW_TONE0_W                       0x090u
#define AMQ_REG_SHADOW_TONE1_FREQ                    0x094u
#define AMQ_REG_SHADOW_TONE1_W                       0x098u
#define AMQ_REG_MU_FFE                               0x200u
#define AMQ_REG_MU_DFE                               0x204u
#define AMQ_REG_MU_LEVEL                             0x208u
#define AMQ_REG_MU_BLW                               0x20Cu
#define AMQ_REG_MU_RFI                               0x210u
#define AMQ_REG_TR_GAIN                              0x214u
#define AMQ_REG_RFI_PLL                              0x218u
#define AMQ_REG_DECIM                                0x21Cu
#define AMQ_REG_TR_LIMIT                             0x220u
#define AMQ_REG_TR_HOLD                              0x224u
#define AMQ_REG_OFFSET_CFG                           0x228u
#define AMQ_REG_MSE_HANDOVER                         0x240u
#define AMQ_REG_MSE_LOCK                             0x244u
#define AMQ_REG_MSE_ALARM                            0x248u
#define AMQ_REG_MSE_CFG                              0x24Cu
#define AMQ_REG_HANDOVER_DWELL                       0x250u
#define AMQ_REG_LOCK_DWELL                           0x254u
#define AMQ_REG_ALARM_DWELL                          0x258u
#define AMQ_REG_BLIND_TIMEOUT                        0x25Cu
#define AMQ_REG_SETTLE_DWELL                         0x260u
#define AMQ_REG_PRUNE_THR                            0x264u
#define AMQ_REG_PRUNE_GUARD                          0x268u
#define AMQ_REG_PRUNE_WINDOW                         0x26Cu
#define AMQ_REG_PRUNE_SETTLE                         0x270u
#define AMQ_REG_PRESET_CLASS                         0x274u
#define AMQ_REG_ACTIVITY                             0x278u
#define AMQ_REG_AGC_TARGET                           0x280u
#define AMQ_REG_AGC_DEADBAND                         0x284u
#define AMQ_REG_AGC_WINDOW                           0x288u
#define AMQ_REG_AGC_CLIP                             0x28Cu
#define AMQ_REG_SD_THRESHOLD                         0x290u
#define AMQ_REG_SD_DWELL                             0x294u
#define AMQ_REG_ERASE_ABS                            0x2A0u
#define AMQ_REG_ERASE_CFG                            0x2A4u
#define AMQ_REG_RUN_CFG                              0x2ACu
#define AMQ_REG_RUN_HOLDOFF                          0x2B0u
#define AMQ_REG_RFI_DET_THR                          0x2C0u
#define AMQ_REG_RFI_REL_THR                          0x2C4u
#define AMQ_REG_RFI_REL_DWELL                        0x2C8u
#define AMQ_REG_RFI_PULLIN_TIMEOUT                   0x2CCu
#define AMQ_REG_RFI_DUP_DIST                         0x2D0u
#define AMQ_REG_RFI_DUP_DWELL                        0x2D4u
#define AMQ_REG_RFI_PHASE_THR                        0x2D8u
#define AMQ_REG_ACQ_CFG                              0x2E0u
#define AMQ_REG_ACQ_DET_THR                          0x2E4u
#define AMQ_REG_ACQ_REST                             0x2ECu
#define AMQ_REG_ORDER_LIMIT                          0x320u
#define AMQ_REG_LOSS_DWELL                           0x324u
#define AMQ_REG_ACTIVITY_MAX                         0x328u
#define AMQ_REG_RFI_CONFIRM                          0x360u
#define AMQ_REG_RFI_FREEZE                           0x364u
#define AMQ_REG_RFI_CROSS                            0x368u
#define AMQ_REG_RFI_CROSS_PLL                        0x36Cu
#define AMQ_REG_LOSS_HOLDOFF                         0x330u
#define AMQ_REG_ALARM_RELEASE                        0x340u
#define AMQ_REG_BLW_CORNER                           0x3A0u
#define AMQ_REG_BLW_GAIN                             0x3A4u
#define AMQ_REG_BLW_TRIM                             0x3A8u
#define AMQ_REG_SHADOW_FFE(k)                        (0x0C0u + 4u * (unsigned)(k))
#define AMQ_REG_SHADOW_DFE(k)                        (0x100u + 4u * ((unsigned)(k) - 1u))

#define AMQ_ID_VALUE                                 0x414D5101u
#define AMQ_FFE_TAPS                                 16u
#define AMQ_DFE_TAPS                                 10u

/* Sequencer states in STATUS.STATE */
#define AMQ_STATE_IDLE                               0u
#define AMQ_STATE_AGC                                1u
#define AMQ_STATE_BLIND                              2u
#define AMQ_STATE_TRAIN                              3u
#define AMQ_STATE_TRACK                              4u
#define AMQ_STATE_MANUAL                             5u

/* Tap write indices */
#define AMQ_TAP_FFE(k)                               ((unsigned)(k))
#define AMQ_TAP_DFE(k)                               (16u + (unsigned)(k) - 1u)
#define AMQ_TAP_LEVEL                                26u
#define AMQ_TAP_BETA                                 27u

/* CTRL (RW) */
#define AMQ_CTRL_ENABLE_SHIFT                        0u
#define AMQ_CTRL_ENABLE_MASK                         0x00000001u
#define AMQ_CTRL_MANUAL_SHIFT                        1u
#define AMQ_CTRL_MANUAL_MASK                         0x00000002u
#define AMQ_CTRL_FREEZE_SHIFT                        2u
#define AMQ_CTRL_FREEZE_MASK                         0x00000004u
#define AMQ_CTRL_ACQ_EN_SHIFT                        3u
#define AMQ_CTRL_ACQ_EN_MASK                         0x00000008u
#define AMQ_CTRL_RFI_EN_SHIFT                        4u
#define AMQ_CTRL_RFI_EN_MASK                         0x00000010u
#define AMQ_CTRL_PRUNE_EN_SHIFT                      5u
#define AMQ_CTRL_PRUNE_EN_MASK                       0x00000020u
#define AMQ_CTRL_BLW_EN_SHIFT                        6u
#define AMQ_CTRL_BLW_EN_MASK                         0x00000040u
#define AMQ_CTRL_TR_EN_SHIFT                         7u
#define AMQ_CTRL_TR_EN_MASK                          0x00000080u
#define AMQ_CTRL_AGC_EN_SHIFT                        8u
#define AMQ_CTRL_AGC_EN_MASK                         0x00000100u
#define AMQ_CTRL_RESTART_SHIFT                       16u
#define AMQ_CTRL_RESTART_MASK                        0x00010000u
#define AMQ_CTRL_RESET                               0x000001F9u

/* STATUS (RO) */
#define AMQ_STATUS_STATE_SHIFT                       0u
#define AMQ_STATUS_STATE_MASK                        0x00000007u
#define AMQ_STATUS_LOCK_SHIFT                        4u
#define AMQ_STATUS_LOCK_MASK                         0x00000010u
#define AMQ_STATUS_SIGNAL_DETECT_SHIFT               5u
#define AMQ_STATUS_SIGNAL_DETECT_MASK                0x00000020u
#define AMQ_STATUS_DEC_VALID_SHIFT                   6u
#define AMQ_STATUS_DEC_VALID_MASK                    0x00000040u
#define AMQ_STATUS_GEAR_SHIFT                        7u
#define AMQ_STATUS_GEAR_MASK                         0x00000080u
#define AMQ_STATUS_CABLE_CLASS_SHIFT                 8u
#define AMQ_STATUS_CABLE_CLASS_MASK                  0x00000300u
#define AMQ_STATUS_RUN_FLAG_SHIFT                    10u
#define AMQ_STATUS_RUN_FLAG_MASK                     0x00000400u
#define AMQ_STATUS_TIMING_HOLD_SHIFT                 11u
#define AMQ_STATUS_TIMING_HOLD_MASK                  0x00000800u
#define AMQ_STATUS_BLW_FAST_SHIFT                    12u
#define AMQ_STATUS_BLW_FAST_MASK                     0x00001000u
#define AMQ_STATUS_TAP_WRITE_OK_SHIFT                13u
#define AMQ_STATUS_TAP_WRITE_OK_MASK                 0x00002000u

/* MSE (RO) */
#define AMQ_MSE_MSE_SHIFT                            0u
#define AMQ_MSE_MSE_MASK                             0x0000FFFFu

/* GAIN_PHASE (RO) */
#define AMQ_GAIN_PHASE_PGA_GAIN_SHIFT                0u
#define AMQ_GAIN_PHASE_PGA_GAIN_MASK                 0x0000001Fu
#define AMQ_GAIN_PHASE_PI_CODE_SHIFT                 8u
#define AMQ_GAIN_PHASE_PI_CODE_MASK                  0x00007F00u

/* LEVEL (RO) */
#define AMQ_LEVEL_LEVEL_SHIFT                        0u
#define AMQ_LEVEL_LEVEL_MASK                         0x00001FFFu

/* TAP_MASK (RO) */
#define AMQ_TAP_MASK_LIVE_SHIFT                      0u
#define AMQ_TAP_MASK_LIVE_MASK                       0x03FFFFFFu

/* TONE_STATUS (RO) */
#define AMQ_TONE_STATUS_TONE0_LOCK_SHIFT             0u
#define AMQ_TONE_STATUS_TONE0_LOCK_MASK              0x00000001u
#define AMQ_TONE_STATUS_TONE0_BUSY_SHIFT             1u
#define AMQ_TONE_STATUS_TONE0_BUSY_MASK              0x00000002u
#define AMQ_TONE_STATUS_TONE0_TRACK_SHIFT            2u
#define AMQ_TONE_STATUS_TONE0_TRACK_MASK             0x00000004u
#define AMQ_TONE_STATUS_TONE1_LOCK_SHIFT             8u
#define AMQ_TONE_STATUS_TONE1_LOCK_MASK              0x00000100u
#define AMQ_TONE_STATUS_TONE1_BUSY_SHIFT             9u
#define AMQ_TONE_STATUS_TONE1_BUSY_MASK              0x00000200u
#define AMQ_TONE_STATUS_TONE1_TRACK_SHIFT            10u
#define AMQ_TONE_STATUS_TONE1_TRACK_MASK             0x00000400u
#define AMQ_TONE_STATUS_ACQ_BUSY_SHIFT               16u
#define AMQ_TONE_STATUS_ACQ_BUSY_MASK                0x00010000u

/* TONE0_FREQ (RO) */
#define AMQ_TONE0_FREQ_FREQ_SHIFT                    0u
#define AMQ_TONE0_FREQ_FREQ_MASK                     0x00FFFFFFu

/* TONE1_FREQ (RO) */
#define AMQ_TONE1_FREQ_FREQ_SHIFT                    0u
#define AMQ_TONE1_FREQ_FREQ_MASK                     0x00FFFFFFu

/* SAT_FLAGS (W1C) */
#define AMQ_SAT_FLAGS_FE_SHIFT                       0u
#define AMQ_SAT_FLAGS_FE_MASK                        0x00000001u
#define AMQ_SAT_FLAGS_FFE_OUT_SHIFT                  1u
#define AMQ_SAT_FLAGS_FFE_OUT_MASK                   0x00000002u
#define AMQ_SAT_FLAGS_FFE_COEF_SHIFT                 2u
#define AMQ_SAT_FLAGS_FFE_COEF_MASK                  0x00000004u
#define AMQ_SAT_FLAGS_RFI_SHIFT                      3u
#define AMQ_SAT_FLAGS_RFI_MASK                       0x00000008u
#define AMQ_SAT_FLAGS_DFE_OUT_SHIFT                  4u
#define AMQ_SAT_FLAGS_DFE_OUT_MASK                   0x00000010u
#define AMQ_SAT_FLAGS_DFE_COEF_SHIFT                 5u
#define AMQ_SAT_FLAGS_DFE_COEF_MASK                  0x00000020u
#define AMQ_SAT_FLAGS_TR_SHIFT                       6u
#define AMQ_SAT_FLAGS_TR_MASK                        0x00000040u
#define AMQ_SAT_FLAGS_BLW_SHIFT                      7u
#define AMQ_SAT_FLAGS_BLW_MASK                       0x00000080u
#define AMQ_SAT_FLAGS_ACQ_SHIFT                      8u
#define AMQ_SAT_FLAGS_ACQ_MASK                       0x00000100u
#define AMQ_SAT_FLAGS_RESET                          0x00000000u

/* IRQ_STATUS (W1C), one bit per interrupt */
#define AMQ_IRQ_STATUS_LOCK_GAINED_SHIFT             0u
#define AMQ_IRQ_STATUS_LOCK_GAINED_MASK              0x00000001u
#define AMQ_IRQ_STATUS_LOCK_LOST_SHIFT               1u
#define AMQ_IRQ_STATUS_LOCK_LOST_MASK                0x00000002u
#define AMQ_IRQ_STATUS_SIGNAL_LOST_SHIFT             2u
#define AMQ_IRQ_STATUS_SIGNAL_LOST_MASK              0x00000004u
#define AMQ_IRQ_STATUS_RETRAIN_SHIFT                 3u
#define AMQ_IRQ_STATUS_RETRAIN_MASK                  0x00000008u
#define AMQ_IRQ_STATUS_TONE0_ACQUIRED_SHIFT          4u
#define AMQ_IRQ_STATUS_TONE0_ACQUIRED_MASK           0x00000010u
#define AMQ_IRQ_STATUS_TONE0_LOST_SHIFT              5u
#define AMQ_IRQ_STATUS_TONE0_LOST_MASK               0x00000020u
#define AMQ_IRQ_STATUS_TONE1_ACQUIRED_SHIFT          6u
#define AMQ_IRQ_STATUS_TONE1_ACQUIRED_MASK           0x00000040u
#define AMQ_IRQ_STATUS_TONE1_LOST_SHIFT              7u
#define AMQ_IRQ_STATUS_TONE1_LOST_MASK               0x00000080u
#define AMQ_IRQ_STATUS_SATURATION_SHIFT              8u
#define AMQ_IRQ_STATUS_SATURATION_MASK               0x00000100u
#define AMQ_IRQ_STATUS_AGC_LIMIT_SHIFT               9u
#define AMQ_IRQ_STATUS_AGC_LIMIT_MASK                0x00000200u
#define AMQ_IRQ_STATUS_RESET                         0x00000000u

/* IRQ_ENABLE (RW), one bit per interrupt */
#define AMQ_IRQ_ENABLE_LOCK_GAINED_SHIFT             0u
#define AMQ_IRQ_ENABLE_LOCK_GAINED_MASK              0x00000001u
#define AMQ_IRQ_ENABLE_LOCK_LOST_SHIFT               1u
#define AMQ_IRQ_ENABLE_LOCK_LOST_MASK                0x00000002u
#define AMQ_IRQ_ENABLE_SIGNAL_LOST_SHIFT             2u
#define AMQ_IRQ_ENABLE_SIGNAL_LOST_MASK              0x00000004u
#define AMQ_IRQ_ENABLE_RETRAIN_SHIFT                 3u
#define AMQ_IRQ_ENABLE_RETRAIN_MASK                  0x00000008u
#define AMQ_IRQ_ENABLE_TONE0_ACQUIRED_SHIFT          4u
#define AMQ_IRQ_ENABLE_TONE0_ACQUIRED_MASK           0x00000010u
#define AMQ_IRQ_ENABLE_TONE0_LOST_SHIFT              5u
#define AMQ_IRQ_ENABLE_TONE0_LOST_MASK               0x00000020u
#define AMQ_IRQ_ENABLE_TONE1_ACQUIRED_SHIFT          6u
#define AMQ_IRQ_ENABLE_TONE1_ACQUIRED_MASK           0x00000040u
#define AMQ_IRQ_ENABLE_TONE1_LOST_SHIFT              7u
#define AMQ_IRQ_ENABLE_TONE1_LOST_MASK               0x00000080u
#define AMQ_IRQ_ENABLE_SATURATION_SHIFT              8u
#define AMQ_IRQ_ENABLE_SATURATION_MASK               0x00000100u
#define AMQ_IRQ_ENABLE_AGC_LIMIT_SHIFT               9u
#define AMQ_IRQ_ENABLE_AGC_LIMIT_MASK                0x00000200u
#define AMQ_IRQ_ENABLE_RESET                         0x00000000u

/* BETA (RO) */
#define AMQ_BETA_BETA_SHIFT                          0u
#define AMQ_BETA_BETA_MASK                           0x000003FFu

/* TAP_WRITE (RW) */
#define AMQ_TAP_WRITE_VALUE_SHIFT                    0u
#define AMQ_TAP_WRITE_VALUE_MASK                     0x00003FFFu
#define AMQ_TAP_WRITE_INDEX_SHIFT                    16u
#define AMQ_TAP_WRITE_INDEX_MASK                     0x001F0000u
#define AMQ_TAP_WRITE_RESET                          0x00000000u

/* SHADOW_CTRL (WO) */
#define AMQ_SHADOW_CTRL_CAPTURE_SHIFT                0u
#define AMQ_SHADOW_CTRL_CAPTURE_MASK                 0x00000001u
#define AMQ_SHADOW_CTRL_RESET                        0x00000000u

/* SHADOW_LEVEL (RO) */
#define AMQ_SHADOW_LEVEL_LEVEL_SHIFT                 0u
#define AMQ_SHADOW_LEVEL_LEVEL_MASK                  0x00001FFFu
#define AMQ_SHADOW_LEVEL_RESET                       0x00000000u

/* SHADOW_MSE (RO) */
#define AMQ_SHADOW_MSE_MSE_SHIFT                     0u
#define AMQ_SHADOW_MSE_MSE_MASK                      0x0000FFFFu
#define AMQ_SHADOW_MSE_RESET                         0x00000000u

/* SHADOW_TONE0_FREQ (RO) */
#define AMQ_SHADOW_TONE0_FREQ_FREQ_SHIFT             0u
#define AMQ_SHADOW_TONE0_FREQ_FREQ_MASK              0x00FFFFFFu
#define AMQ_SHADOW_TONE0_FREQ_RESET                  0x00000000u

/* SHADOW_TONE0_W (RO) */
#define AMQ_SHADOW_TONE0_W_RE_SHIFT                  0u
#define AMQ_SHADOW_TONE0_W_RE_MASK                   0x0000FFFFu
#define AMQ_SHADOW_TONE0_W_IM_SHIFT                  16u
#define AMQ_SHADOW_TONE0_W_IM_MASK                   0xFFFF0000u
#define AMQ_SHADOW_TONE0_W_RESET                     0x00000000u

/* SHADOW_TONE1_FREQ (RO) */
#define AMQ_SHADOW_TONE1_FREQ_FREQ_SHIFT             0u
#define AMQ_SHADOW_TONE1_FREQ_FREQ_MASK              0x00FFFFFFu
#define AMQ_SHADOW_TONE1_FREQ_RESET                  0x00000000u

/* SHADOW_TONE1_W (RO) */
#define AMQ_SHADOW_TONE1_W_RE_SHIFT                  0u
#define AMQ_SHADOW_TONE1_W_RE_MASK                   0x0000FFFFu
#define AMQ_SHADOW_TONE1_W_IM_SHIFT                  16u
#define AMQ_SHADOW_TONE1_W_IM_MASK                   0xFFFF0000u
#define AMQ_SHADOW_TONE1_W_RESET                     0x00000000u

/* MU_FFE (RW) */
#define AMQ_MU_FFE_ACQ_SHIFT                         0u
#define AMQ_MU_FFE_ACQ_MASK                          0x0000001Fu
#define AMQ_MU_FFE_TRACK_SHIFT                       8u
#define AMQ_MU_FFE_TRACK_MASK                        0x00001F00u
#define AMQ_MU_FFE_RESET                             0x00000D09u

/* MU_DFE (RW) */
#define AMQ_MU_DFE_ACQ_SHIFT                         0u
#define AMQ_MU_DFE_ACQ_MASK                          0x0000001Fu
#define AMQ_MU_DFE_TRACK_SHIFT                       8u
#define AMQ_MU_DFE_TRACK_MASK                        0x00001F00u
#define AMQ_MU_DFE_RESET                             0x00000D09u

/* MU_LEVEL (RW) */
#define AMQ_MU_LEVEL_ACQ_SHIFT                       0u
#define AMQ_MU_LEVEL_ACQ_MASK                        0x0000001Fu
#define AMQ_MU_LEVEL_TRACK_SHIFT                     8u
#define AMQ_MU_LEVEL_TRACK_MASK                      0x00001F00u
#define AMQ_MU_LEVEL_RESET                           0x00000D09u

/* MU_BLW (RW) */
#define AMQ_MU_BLW_GAIN_FAST_SHIFT                   0u
#define AMQ_MU_BLW_GAIN_FAST_MASK                    0x0000001Fu
#define AMQ_MU_BLW_GAIN_SLOW_SHIFT                   8u
#define AMQ_MU_BLW_GAIN_SLOW_MASK                    0x00001F00u
#define AMQ_MU_BLW_TRIM_SHIFT                        16u
#define AMQ_MU_BLW_TRIM_MASK                         0x001F0000u
#define AMQ_MU_BLW_RESET                             0x000A0808u

/* MU_RFI (RW) */
#define AMQ_MU_RFI_W_PULLIN_SHIFT                    0u
#define AMQ_MU_RFI_W_PULLIN_MASK                     0x0000001Fu
#define AMQ_MU_RFI_W_TRACK_SHIFT                     8u
#define AMQ_MU_RFI_W_TRACK_MASK                      0x00001F00u
#define AMQ_MU_RFI_LEAK_SHIFT                        16u
#define AMQ_MU_RFI_LEAK_MASK                         0x001F0000u
#define AMQ_MU_RFI_RESET                             0x00100805u

/* TR_GAIN (RW) */
#define AMQ_TR_GAIN_KP_ACQ_SHIFT                     0u
#define AMQ_TR_GAIN_KP_ACQ_MASK                      0x0000001Fu
#define AMQ_TR_GAIN_KI_ACQ_SHIFT                     8u
#define AMQ_TR_GAIN_KI_ACQ_MASK                      0x00001F00u
#define AMQ_TR_GAIN_KP_TRACK_SHIFT                   16u
#define AMQ_TR_GAIN_KP_TRACK_MASK                    0x001F0000u
#define AMQ_TR_GAIN_KI_TRACK_SHIFT                   24u
#define AMQ_TR_GAIN_KI_TRACK_MASK                    0x1F000000u
#define AMQ_TR_GAIN_RESET                            0x13080E06u

/* RFI_PLL (RW) */
#define AMQ_RFI_PLL_KP_PULLIN_SHIFT                  0u
#define AMQ_RFI_PLL_KP_PULLIN_MASK                   0x0000001Fu
#define AMQ_RFI_PLL_KI_PULLIN_SHIFT                  8u
#define AMQ_RFI_PLL_KI_PULLIN_MASK                   0x00001F00u
#define AMQ_RFI_PLL_KP_TRACK_SHIFT                   16u
#define AMQ_RFI_PLL_KP_TRACK_MASK                    0x001F0000u
#define AMQ_RFI_PLL_KI_TRACK_SHIFT                   24u
#define AMQ_RFI_PLL_KI_TRACK_MASK                    0x1F000000u
#define AMQ_RFI_PLL_RESET                            0x140C110Au

/* DECIM (RW) */
#define AMQ_DECIM_DECIM_SHIFT                        0u
#define AMQ_DECIM_DECIM_MASK                         0x000000FFu
#define AMQ_DECIM_RESET                              0x00000010u

/* TR_LIMIT (RW) */
#define AMQ_TR_LIMIT_INTERVAL_SHIFT                  0u
#define AMQ_TR_LIMIT_INTERVAL_MASK                   0x000000FFu
#define AMQ_TR_LIMIT_RESET                           0x00000010u

/* TR_HOLD (RW) */
#define AMQ_TR_HOLD_LENGTH_SHIFT                     0u
#define AMQ_TR_HOLD_LENGTH_MASK                      0x0000FFFFu
#define AMQ_TR_HOLD_RESET                            0x0000001Cu

/* OFFSET_CFG (RW) */
#define AMQ_OFFSET_CFG_SHIFT_SHIFT                   0u
#define AMQ_OFFSET_CFG_SHIFT_MASK                    0x0000001Fu
#define AMQ_OFFSET_CFG_RESET                         0x00000010u

/* MSE_HANDOVER (RW) */
#define AMQ_MSE_HANDOVER_THRESHOLD_SHIFT             0u
#define AMQ_MSE_HANDOVER_THRESHOLD_MASK              0x0000FFFFu
#define AMQ_MSE_HANDOVER_RESET                       0x0000199Au

/* MSE_LOCK (RW) */
#define AMQ_MSE_LOCK_THRESHOLD_SHIFT                 0u
#define AMQ_MSE_LOCK_THRESHOLD_MASK                  0x0000FFFFu
#define AMQ_MSE_LOCK_RESET                           0x00000A3Du

/* MSE_ALARM (RW) */
#define AMQ_MSE_ALARM_THRESHOLD_SHIFT                0u
#define AMQ_MSE_ALARM_THRESHOLD_MASK                 0x0000FFFFu
#define AMQ_MSE_ALARM_RESET                          0x0000203Au

/* MSE_CFG (RW) */
#define AMQ_MSE_CFG_SHIFT_SHIFT                      0u
#define AMQ_MSE_CFG_SHIFT_MASK                       0x0000000Fu
#define AMQ_MSE_CFG_RESET                            0x00000008u

/* HANDOVER_DWELL (RW) */
#define AMQ_HANDOVER_DWELL_DWELL_SHIFT               0u
#define AMQ_HANDOVER_DWELL_DWELL_MASK                0x000FFFFFu
#define AMQ_HANDOVER_DWELL_RESET                     0x00001000u

/* LOCK_DWELL (RW) */
#define AMQ_LOCK_DWELL_DWELL_SHIFT                   0u
#define AMQ_LOCK_DWELL_DWELL_MASK                    0x000FFFFFu
#define AMQ_LOCK_DWELL_RESET                         0x00002000u

/* ALARM_DWELL (RW) */
#define AMQ_ALARM_DWELL_DWELL_SHIFT                  0u
#define AMQ_ALARM_DWELL_DWELL_MASK                   0x000FFFFFu
#define AMQ_ALARM_DWELL_RESET                        0x00010000u

/* BLIND_TIMEOUT (RW) */
#define AMQ_BLIND_TIMEOUT_TIMEOUT_SHIFT              0u
#define AMQ_BLIND_TIMEOUT_TIMEOUT_MASK               0x000FFFFFu
#define AMQ_BLIND_TIMEOUT_RESET                      0x0000C000u

/* SETTLE_DWELL (RW) */
#define AMQ_SETTLE_DWELL_DWELL_SHIFT                 0u
#define AMQ_SETTLE_DWELL_DWELL_MASK                  0x000FFFFFu
#define AMQ_SETTLE_DWELL_RESET                       0x00008000u

/* PRUNE_THR (RW) */
#define AMQ_PRUNE_THR_START_SHIFT                    0u
#define AMQ_PRUNE_THR_START_MASK                     0x0000000Fu
#define AMQ_PRUNE_THR_CEILING_SHIFT                  8u
#define AMQ_PRUNE_THR_CEILING_MASK                   0x00000F00u
#define AMQ_PRUNE_THR_STEP_SHIFT                     16u
#define AMQ_PRUNE_THR_STEP_MASK                      0x000F0000u
#define AMQ_PRUNE_THR_RESET                          0x00010507u

/* PRUNE_GUARD (RW) */
#define AMQ_PRUNE_GUARD_GUARD_SHIFT                  0u
#define AMQ_PRUNE_GUARD_GUARD_MASK                   0x0000FFFFu
#define AMQ_PRUNE_GUARD_AVERAGE_SHIFT                16u
#define AMQ_PRUNE_GUARD_AVERAGE_MASK                 0x000F0000u
#define AMQ_PRUNE_GUARD_RESET                        0x000C0080u

/* PRUNE_WINDOW (RW) */
#define AMQ_PRUNE_WINDOW_READAPT_SHIFT               0u
#define AMQ_PRUNE_WINDOW_READAPT_MASK                0x000FFFFFu
#define AMQ_PRUNE_WINDOW_RESET                       0x00004000u

/* PRUNE_SETTLE (RW) */
#define AMQ_PRUNE_SETTLE_SETTLE_SHIFT                0u
#define AMQ_PRUNE_SETTLE_SETTLE_MASK                 0x000FFFFFu
#define AMQ_PRUNE_SETTLE_RESET                       0x00001000u

/* PRESET_CLASS (RW) */
#define AMQ_PRESET_CLASS_GAIN1_SHIFT                 0u
#define AMQ_PRESET_CLASS_GAIN1_MASK                  0x0000001Fu
#define AMQ_PRESET_CLASS_GAIN2_SHIFT                 8u
#define AMQ_PRESET_CLASS_GAIN2_MASK                  0x00001F00u
#define AMQ_PRESET_CLASS_GAIN3_SHIFT                 16u
#define AMQ_PRESET_CLASS_GAIN3_MASK                  0x001F0000u
#define AMQ_PRESET_CLASS_FORCE_SHIFT                 24u
#define AMQ_PRESET_CLASS_FORCE_MASK                  0x01000000u
#define AMQ_PRESET_CLASS_CLASS_SHIFT                 28u
#define AMQ_PRESET_CLASS_CLASS_MASK                  0x30000000u
#define AMQ_PRESET_CLASS_RESET                       0x00070604u

/* ACTIVITY (RW) */
#define AMQ_ACTIVITY_DWELL_SHIFT                     0u
#define AMQ_ACTIVITY_DWELL_MASK                      0x0000FFFFu
#define AMQ_ACTIVITY_MINIMUM_SHIFT                   16u
#define AMQ_ACTIVITY_MINIMUM_MASK                    0x0FFF0000u
#define AMQ_ACTIVITY_RESET                           0x01000800u

/* AGC_TARGET (RW) */
#define AMQ_AGC_TARGET_TARGET_SHIFT                  0u
#define AMQ_AGC_TARGET_TARGET_MASK                   0x000000FFu
#define AMQ_AGC_TARGET_RESET                         0x00000012u

/* AGC_DEADBAND (RW) */
#define AMQ_AGC_DEADBAND_ACQ_SHIFT                   0u
#define AMQ_AGC_DEADBAND_ACQ_MASK                    0x000000FFu
#define AMQ_AGC_DEADBAND_TRACK_SHIFT                 8u
#define AMQ_AGC_DEADBAND_TRACK_MASK                  0x0000FF00u
#define AMQ_AGC_DEADBAND_RESET                       0x00000A03u

/* AGC_WINDOW (RW) */
#define AMQ_AGC_WINDOW_WINDOW_SHIFT                  0u
#define AMQ_AGC_WINDOW_WINDOW_MASK                   0x0000000Fu
#define AMQ_AGC_WINDOW_SETTLE_SHIFT                  4u
#define AMQ_AGC_WINDOW_SETTLE_MASK                   0x000000F0u
#define AMQ_AGC_WINDOW_RESET                         0x00000048u

/* AGC_CLIP (RW) */
#define AMQ_AGC_CLIP_LIMIT_SHIFT                     0u
#define AMQ_AGC_CLIP_LIMIT_MASK                      0x000000FFu
#define AMQ_AGC_CLIP_RESET                           0x00000004u

/* SD_THRESHOLD (RW) */
#define AMQ_SD_THRESHOLD_THRESHOLD_SHIFT             0u
#define AMQ_SD_THRESHOLD_THRESHOLD_MASK              0x0000FFFFu
#define AMQ_SD_THRESHOLD_RESET                       0x00000400u

/* SD_DWELL (RW) */
#define AMQ_SD_DWELL_DWELL_SHIFT                     0u
#define AMQ_SD_DWELL_DWELL_MASK                      0x0000FFFFu
#define AMQ_SD_DWELL_RESET                           0x00000800u

/* ERASE_ABS (RW) */
#define AMQ_ERASE_ABS_THRESHOLD_SHIFT                0u
#define AMQ_ERASE_ABS_THRESHOLD_MASK                 0x00001FFFu
#define AMQ_ERASE_ABS_RESET                          0x00000200u

/* ERASE_CFG (RW) */
#define AMQ_ERASE_CFG_RATIO_SHIFT                    0u
#define AMQ_ERASE_CFG_RATIO_MASK                     0x0000000Fu
#define AMQ_ERASE_CFG_GUARD_SHIFT                    8u
#define AMQ_ERASE_CFG_GUARD_MASK                     0x0000FF00u
#define AMQ_ERASE_CFG_RESET                          0x00000806u

/* RUN_CFG (RW) */
#define AMQ_RUN_CFG_THRESHOLD_SHIFT                  0u
#define AMQ_RUN_CFG_THRESHOLD_MASK                   0x000000FFu
#define AMQ_RUN_CFG_SHIFT_SHIFT                      8u
#define AMQ_RUN_CFG_SHIFT_MASK                       0x00000F00u
#define AMQ_RUN_CFG_RESET                            0x000003E0u

/* RUN_HOLDOFF (RW) */
#define AMQ_RUN_HOLDOFF_HOLDOFF_SHIFT                0u
#define AMQ_RUN_HOLDOFF_HOLDOFF_MASK                 0x0000FFFFu
#define AMQ_RUN_HOLDOFF_RESET                        0x00000400u

/* RFI_DET_THR (RW) */
#define AMQ_RFI_DET_THR_THRESHOLD_SHIFT              0u
#define AMQ_RFI_DET_THR_THRESHOLD_MASK               0x0000FFFFu
#define AMQ_RFI_DET_THR_RESET                        0x00000020u

/* RFI_REL_THR (RW) */
#define AMQ_RFI_REL_THR_THRESHOLD_SHIFT              0u
#define AMQ_RFI_REL_THR_THRESHOLD_MASK               0x0000FFFFu
#define AMQ_RFI_REL_THR_RESET                        0x00000010u

/* RFI_REL_DWELL (RW) */
#define AMQ_RFI_REL_DWELL_DWELL_SHIFT                0u
#define AMQ_RFI_REL_DWELL_DWELL_MASK                 0x0000FFFFu
#define AMQ_RFI_REL_DWELL_RESET                      0x00000800u

/* RFI_PULLIN_TIMEOUT (RW) */
#define AMQ_RFI_PULLIN_TIMEOUT_TIMEOUT_SHIFT         0u
#define AMQ_RFI_PULLIN_TIMEOUT_TIMEOUT_MASK          0x000FFFFFu
#define AMQ_RFI_PULLIN_TIMEOUT_RESET                 0x00004000u

/* RFI_DUP_DIST (RW) */
#define AMQ_RFI_DUP_DIST_DISTANCE_SHIFT              0u
#define AMQ_RFI_DUP_DIST_DISTANCE_MASK               0x0000FFFFu
#define AMQ_RFI_DUP_DIST_RESET                       0x00000125u

/* RFI_DUP_DWELL (RW) */
#define AMQ_RFI_DUP_DWELL_DWELL_SHIFT                0u
#define AMQ_RFI_DUP_DWELL_DWELL_MASK                 0x000FFFFFu
#define AMQ_RFI_DUP_DWELL_RESET                      0x00004000u

/* RFI_PHASE_THR (RW) */
#define AMQ_RFI_PHASE_THR_THRESHOLD_SHIFT            0u
#define AMQ_RFI_PHASE_THR_THRESHOLD_MASK             0x00000FFFu
#define AMQ_RFI_PHASE_THR_RESET                      0x00000100u

/* ACQ_CFG (RW) */
#define AMQ_ACQ_CFG_AVERAGE_SHIFT                    0u
#define AMQ_ACQ_CFG_AVERAGE_MASK                     0x00000007u
#define AMQ_ACQ_CFG_FLOOR_RATIO_SHIFT                4u
#define AMQ_ACQ_CFG_FLOOR_RATIO_MASK                 0x000003F0u
#define AMQ_ACQ_CFG_LEVEL_GUARD_SHIFT                12u
#define AMQ_ACQ_CFG_LEVEL_GUARD_MASK                 0x00007000u
#define AMQ_ACQ_CFG_RESET                            0x000010C1u

/* ACQ_DET_THR (RW) */
#define AMQ_ACQ_DET_THR_THRESHOLD_SHIFT              0u
#define AMQ_ACQ_DET_THR_THRESHOLD_MASK               0x00FFFFFFu
#define AMQ_ACQ_DET_THR_RESET                        0x00000800u

/* ACQ_REST (RW) */
#define AMQ_ACQ_REST_REST_SHIFT                      0u
#define AMQ_ACQ_REST_REST_MASK                       0x0000FFFFu
#define AMQ_ACQ_REST_RESET                           0x00000400u

/* ORDER_LIMIT (RW) */
#define AMQ_ORDER_LIMIT_LIMIT_SHIFT                  0u
#define AMQ_ORDER_LIMIT_LIMIT_MASK                   0x00000FFFu
#define AMQ_ORDER_LIMIT_RESET                        0x00000040u

/* LOSS_DWELL (RW) */
#define AMQ_LOSS_DWELL_DWELL_SHIFT                   0u
#define AMQ_LOSS_DWELL_DWELL_MASK                    0x000FFFFFu
#define AMQ_LOSS_DWELL_RESET                         0x00014000u

/* ACTIVITY_MAX (RW) */
#define AMQ_ACTIVITY_MAX_MAXIMUM_SHIFT               0u
#define AMQ_ACTIVITY_MAX_MAXIMUM_MASK                0x00000FFFu
#define AMQ_ACTIVITY_MAX_RESET                       0x00000700u
/* RFI_CONFIRM (RW) */
#define AMQ_RFI_CONFIRM_DWELL_SHIFT                  0u
#define AMQ_RFI_CONFIRM_DWELL_MASK                   0x000FFFFFu
#define AMQ_RFI_CONFIRM_RESET                        0x00001000u

/* RFI_FREEZE (RW) */
#define AMQ_RFI_FREEZE_LENGTH_SHIFT                  0u
#define AMQ_RFI_FREEZE_LENGTH_MASK                   0x000FFFFFu
#define AMQ_RFI_FREEZE_RESET                         0x00002000u

/* RFI_CROSS (RW) */
#define AMQ_RFI_CROSS_DISTANCE_SHIFT                 0u
#define AMQ_RFI_CROSS_DISTANCE_MASK                  0x0000FFFFu
#define AMQ_RFI_CROSS_RESET                          0x000028BEu

/* RFI_CROSS_PLL (RW) */
#define AMQ_RFI_CROSS_PLL_KP_SHIFT                   0u
#define AMQ_RFI_CROSS_PLL_KP_MASK                    0x0000001Fu
#define AMQ_RFI_CROSS_PLL_KI_SHIFT                   8u
#define AMQ_RFI_CROSS_PLL_KI_MASK                    0x00001F00u
#define AMQ_RFI_CROSS_PLL_DRIFT_SHIFT                16u
#define AMQ_RFI_CROSS_PLL_DRIFT_MASK                 0x001F0000u
#define AMQ_RFI_CROSS_PLL_RESET                      0x000C1810u

/* LOSS_HOLDOFF (RW) */
#define AMQ_LOSS_HOLDOFF_HOLDOFF_SHIFT               0u
#define AMQ_LOSS_HOLDOFF_HOLDOFF_MASK                0x000FFFFFu
#define AMQ_LOSS_HOLDOFF_RESET                       0x00010000u

/* ALARM_RELEASE (RW) */
#define AMQ_ALARM_RELEASE_RELEASE_SHIFT              0u
#define AMQ_ALARM_RELEASE_RELEASE_MASK               0x000FFFFFu
#define AMQ_ALARM_RELEASE_RESET                      0x00001000u
/* BLW_CORNER (RW) */
#define AMQ_BLW_CORNER_SHIFT_A_SHIFT                 0u
#define AMQ_BLW_CORNER_SHIFT_A_MASK                  0x0000001Fu
#define AMQ_BLW_CORNER_SHIFT_B_SHIFT                 8u
#define AMQ_BLW_CORNER_SHIFT_B_MASK                  0x00001F00u
#define AMQ_BLW_CORNER_RESET                         0x00000A08u

/* BLW_GAIN (RO) */
#define AMQ_BLW_GAIN_GAIN_SHIFT                      0u
#define AMQ_BLW_GAIN_GAIN_MASK                       0x0000FFFFu
#define AMQ_BLW_GAIN_RESET                           0x00001000u

/* BLW_TRIM (RO) */
#define AMQ_BLW_TRIM_TRIM_SHIFT                      0u
#define AMQ_BLW_TRIM_TRIM_MASK                       0x0000FFFFu
#define AMQ_BLW_TRIM_RESET                           0x00000000u

#endif
