/* ============================================================================
 * cpd_regs.h : Coping-Demod register map for software
 * ============================================================================ */

#ifndef CPD_REGS_H
#define CPD_REGS_H

/* Offsets are from the instance's APB base. A field value is
 * (register & CPD_<REG>_<FIELD>_MASK) >> CPD_<REG>_<FIELD>_SHIFT. */

/* ----------------------------------------------------------------------------
 * Regions
 * ---------------------------------------------------------------------------- */
#define CPD_S0_BASE                              0x1000u
#define CPD_S0_WORDS                             852u
#define CPD_S0_OFFSET(w)                         (0x1000u + 4u * (w))
#define CPD_MER_WINDOW_BASE                      0x4000u
#define CPD_MER_WINDOW_WORDS                     4096u
#define CPD_ECHO_WINDOW_BASE                     0x8000u
#define CPD_ECHO_WINDOW_WORDS                    1024u
#define CPD_INGRESS_WINDOW_BASE                  0x9000u
#define CPD_INGRESS_WINDOW_WORDS                 128u
#define CPD_NUM_NOTCH                            8u

/* ----------------------------------------------------------------------------
 * Events, bit positions in IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING
 * ---------------------------------------------------------------------------- */
#define CPD_EVENT_SYMBOL                         0u
#define CPD_EVENT_PREAMBLE                       1u
#define CPD_EVENT_OVERRUN                        2u
#define CPD_EVENT_FLUSH                          3u
#define CPD_EVENT_INPUT_RATE                     4u
#define CPD_EVENT_CLIP                           5u
#define CPD_EVENT_TIMEOUT                        6u
#define CPD_EVENT_LOCK                           7u
#define CPD_EVENT_LOCK_LOST                      8u
#define CPD_EVENT_GUARD                          9u
#define CPD_EVENT_PILOTS_READY                   10u
#define CPD_EVENT_MER                            11u
#define CPD_EVENT_INGRESS                        12u

/* ----------------------------------------------------------------------------
 * Sequencer states, STATUS.SEQ_STATE
 * ---------------------------------------------------------------------------- */
#define CPD_SEQ_IDLE                             0u
#define CPD_SEQ_AGC                              1u
#define CPD_SEQ_TIMING                           2u
#define CPD_SEQ_CFO                              3u
#define CPD_SEQ_FRAME                            4u
#define CPD_SEQ_PULLIN                           5u
#define CPD_SEQ_FILL                             6u
#define CPD_SEQ_LOCKED                           7u

/* ----------------------------------------------------------------------------
 * Registers
 * ---------------------------------------------------------------------------- */
/* ID */
#define CPD_ID_OFFSET                            0x000u
#define CPD_ID_RESET                             0xC2D00100u
#define CPD_ID_MINOR_SHIFT                       0u
#define CPD_ID_MINOR_MASK                        0x000000FFu
#define CPD_ID_MAJOR_SHIFT                       8u
#define CPD_ID_MAJOR_MASK                        0x0000FF00u
#define CPD_ID_DEVICE_SHIFT                      16u
#define CPD_ID_DEVICE_MASK                       0xFFFF0000u

/* CTRL */
#define CPD_CTRL_OFFSET                          0x004u
#define CPD_CTRL_RESET                           0x00000000u
#define CPD_CTRL_ENABLE_SHIFT                    0u
#define CPD_CTRL_ENABLE_MASK                     0x00000001u
#define CPD_CTRL_SOFT_RESET_SHIFT                1u
#define CPD_CTRL_SOFT_RESET_MASK                 0x00000002u
#define CPD_CTRL_MANUAL_SHIFT                    4u
#define CPD_CTRL_MANUAL_MASK                     0x00000010u
#define CPD_CTRL_GUARD_AUTO_SHIFT                5u
#define CPD_CTRL_GUARD_AUTO_MASK                 0x00000020u
#define CPD_CTRL_GI128_SHIFT                     6u
#define CPD_CTRL_GI128_MASK                      0x00000040u
#define CPD_CTRL_BW6_SHIFT                       7u
#define CPD_CTRL_BW6_MASK                        0x00000080u
#define CPD_CTRL_EST_2D_SHIFT                    8u
#define CPD_CTRL_EST_2D_MASK                     0x00000100u
#define CPD_CTRL_RC_ENABLE_SHIFT                 12u
#define CPD_CTRL_RC_ENABLE_MASK                  0x00001000u

/* WINDOW_START */
#define CPD_WINDOW_START_OFFSET                  0x008u
#define CPD_WINDOW_START_RESET                   0x00000000u
#define CPD_WINDOW_START_WINDOW_START_SHIFT      0u
#define CPD_WINDOW_START_WINDOW_START_MASK       0x000FFFFFu
#define CPD_WINDOW_START_MIN                     96u
#define CPD_WINDOW_START_MAX                     1045072u

/* KMIN */
#define CPD_KMIN_OFFSET                          0x00Cu
#define CPD_KMIN_RESET                           0x00000000u
#define CPD_KMIN_KMIN_SHIFT                      0u
#define CPD_KMIN_KMIN_MASK                       0x000FFFFFu

/* KMAX */
#define CPD_KMAX_OFFSET                          0x010u
#define CPD_KMAX_RESET                           0x00000000u
#define CPD_KMAX_KMAX_SHIFT                      0u
#define CPD_KMAX_KMAX_MASK                       0x000FFFFFu

/* NOTCH_ENABLE */
#define CPD_NOTCH_ENABLE_OFFSET                  0x014u
#define CPD_NOTCH_ENABLE_RESET                   0x00000000u
#define CPD_NOTCH_ENABLE_ENABLE_SHIFT            0u
#define CPD_NOTCH_ENABLE_ENABLE_MASK             0x000000FFu

/* NOTCH_START */
#define CPD_NOTCH_START_OFFSET(n)                (0x020u + 8u * (n))
#define CPD_NOTCH_START_RESET                    0x00000000u
#define CPD_NOTCH_START_START_SHIFT              0u
#define CPD_NOTCH_START_START_MASK               0x000FFFFFu

/* NOTCH_STOP */
#define CPD_NOTCH_STOP_OFFSET(n)                 (0x024u + 8u * (n))
#define CPD_NOTCH_STOP_RESET                     0x00000000u
#define CPD_NOTCH_STOP_STOP_SHIFT                0u
#define CPD_NOTCH_STOP_STOP_MASK                 0x000FFFFFu

/* MAN_TIMING */
#define CPD_MAN_TIMING_OFFSET                    0x060u
#define CPD_MAN_TIMING_RESET                     0x00000000u
#define CPD_MAN_TIMING_MAN_TIMING_SHIFT          0u
#define CPD_MAN_TIMING_MAN_TIMING_MASK           0x00001FFFu

/* MAN_NCO */
#define CPD_MAN_NCO_OFFSET                       0x064u
#define CPD_MAN_NCO_RESET                        0x00000000u
#define CPD_MAN_NCO_MAN_NCO_SHIFT                0u
#define CPD_MAN_NCO_MAN_NCO_MASK                 0x00FFFFFFu

/* MAN_STEP */
#define CPD_MAN_STEP_OFFSET                      0x068u
#define CPD_MAN_STEP_RESET                       0x20000000u
#define CPD_MAN_STEP_MAN_STEP_SHIFT              0u
#define CPD_MAN_STEP_MAN_STEP_MASK               0xFFFFFFFFu

/* MAN_CTRL */
#define CPD_MAN_CTRL_OFFSET                      0x06Cu
#define CPD_MAN_CTRL_RESET                       0x00000000u
#define CPD_MAN_CTRL_MAN_LMOD_SHIFT              0u
#define CPD_MAN_CTRL_MAN_LMOD_MASK               0x00000003u
#define CPD_MAN_CTRL_MAN_FCLASS_SHIFT            4u
#define CPD_MAN_CTRL_MAN_FCLASS_MASK             0x00000070u
#define CPD_MAN_CTRL_FCLASS_FORCE_SHIFT          8u
#define CPD_MAN_CTRL_FCLASS_FORCE_MASK           0x00000100u

/* FE_CTRL */
#define CPD_FE_CTRL_OFFSET                       0x070u
#define CPD_FE_CTRL_RESET                        0x000CCC00u
#define CPD_FE_CTRL_DC_FREEZE_SHIFT              0u
#define CPD_FE_CTRL_DC_FREEZE_MASK               0x00000001u
#define CPD_FE_CTRL_DC_OVERRIDE_SHIFT            1u
#define CPD_FE_CTRL_DC_OVERRIDE_MASK             0x00000002u
#define CPD_FE_CTRL_IQ_FREEZE_SHIFT              2u
#define CPD_FE_CTRL_IQ_FREEZE_MASK               0x00000004u
#define CPD_FE_CTRL_IQ_OVERRIDE_SHIFT            3u
#define CPD_FE_CTRL_IQ_OVERRIDE_MASK             0x00000008u
#define CPD_FE_CTRL_AGC_FREEZE_SHIFT             4u
#define CPD_FE_CTRL_AGC_FREEZE_MASK              0x00000010u
#define CPD_FE_CTRL_AGC_OVERRIDE_SHIFT           5u
#define CPD_FE_CTRL_AGC_OVERRIDE_MASK            0x00000020u
#define CPD_FE_CTRL_DC_SHIFT_SHIFT               8u
#define CPD_FE_CTRL_DC_SHIFT_MASK                0x00000F00u
#define CPD_FE_CTRL_IQ_SHIFT_SHIFT               12u
#define CPD_FE_CTRL_IQ_SHIFT_MASK                0x0000F000u
#define CPD_FE_CTRL_AGC_SHIFT_SHIFT              16u
#define CPD_FE_CTRL_AGC_SHIFT_MASK               0x000F0000u

/* FE_DC */
#define CPD_FE_DC_OFFSET                         0x074u
#define CPD_FE_DC_RESET                          0x00000000u
#define CPD_FE_DC_DC_I_SHIFT                     0u
#define CPD_FE_DC_DC_I_MASK                      0x0000FFFFu
#define CPD_FE_DC_DC_Q_SHIFT                     16u
#define CPD_FE_DC_DC_Q_MASK                      0xFFFF0000u

/* FE_IQ */
#define CPD_FE_IQ_OFFSET                         0x078u
#define CPD_FE_IQ_RESET                          0x00000000u
#define CPD_FE_IQ_IQ_GAIN_SHIFT                  0u
#define CPD_FE_IQ_IQ_GAIN_MASK                   0x0000FFFFu
#define CPD_FE_IQ_IQ_PHASE_SHIFT                 16u
#define CPD_FE_IQ_IQ_PHASE_MASK                  0xFFFF0000u

/* FE_AGC */
#define CPD_FE_AGC_OFFSET                        0x07Cu
#define CPD_FE_AGC_RESET                         0x10001000u
#define CPD_FE_AGC_AGC_GAIN_SHIFT                0u
#define CPD_FE_AGC_AGC_GAIN_MASK                 0x0000FFFFu
#define CPD_FE_AGC_AGC_TARGET_SHIFT              16u
#define CPD_FE_AGC_AGC_TARGET_MASK               0xFFFF0000u

/* LOOP_SHIFT */
#define CPD_LOOP_SHIFT_OFFSET                    0x080u
#define CPD_LOOP_SHIFT_RESET                     0x0C060A04u
#define CPD_LOOP_SHIFT_CL_KP_SHIFT_SHIFT         0u
#define CPD_LOOP_SHIFT_CL_KP_SHIFT_MASK          0x0000001Fu
#define CPD_LOOP_SHIFT_CL_KI_SHIFT_SHIFT         8u
#define CPD_LOOP_SHIFT_CL_KI_SHIFT_MASK          0x00001F00u
#define CPD_LOOP_SHIFT_SL_KP_SHIFT_SHIFT         16u
#define CPD_LOOP_SHIFT_SL_KP_SHIFT_MASK          0x001F0000u
#define CPD_LOOP_SHIFT_SL_KI_SHIFT_SHIFT         24u
#define CPD_LOOP_SHIFT_SL_KI_SHIFT_MASK          0x1F000000u

/* ACQ_THRESH */
#define CPD_ACQ_THRESH_OFFSET                    0x084u
#define CPD_ACQ_THRESH_RESET                     0x999A0300u
#define CPD_ACQ_THRESH_PREAMBLE_SHIFT            0u
#define CPD_ACQ_THRESH_PREAMBLE_MASK             0x0000FFFFu
#define CPD_ACQ_THRESH_GUARD_SHIFT               16u
#define CPD_ACQ_THRESH_GUARD_MASK                0xFFFF0000u

/* LOCK_THRESH */
#define CPD_LOCK_THRESH_OFFSET                   0x088u
#define CPD_LOCK_THRESH_RESET                    0x00430400u
#define CPD_LOCK_THRESH_LOCK_SHIFT               0u
#define CPD_LOCK_THRESH_LOCK_MASK                0x0000FFFFu
#define CPD_LOCK_THRESH_LOCK_COUNT_SHIFT         16u
#define CPD_LOCK_THRESH_LOCK_COUNT_MASK          0x000F0000u
#define CPD_LOCK_THRESH_LOSS_COUNT_SHIFT         20u
#define CPD_LOCK_THRESH_LOSS_COUNT_MASK          0x00F00000u

/* TIMEOUT_A */
#define CPD_TIMEOUT_A_OFFSET                     0x08Cu
#define CPD_TIMEOUT_A_RESET                      0x20080604u
#define CPD_TIMEOUT_A_AGC_SHIFT                  0u
#define CPD_TIMEOUT_A_AGC_MASK                   0x000000FFu
#define CPD_TIMEOUT_A_TIMING_SHIFT               8u
#define CPD_TIMEOUT_A_TIMING_MASK                0x0000FF00u
#define CPD_TIMEOUT_A_CFO_SHIFT                  16u
#define CPD_TIMEOUT_A_CFO_MASK                   0x00FF0000u
#define CPD_TIMEOUT_A_PULLIN_SHIFT               24u
#define CPD_TIMEOUT_A_PULLIN_MASK                0xFF000000u

/* TIMEOUT_B */
#define CPD_TIMEOUT_B_OFFSET                     0x090u
#define CPD_TIMEOUT_B_RESET                      0x0000080Cu
#define CPD_TIMEOUT_B_FILL_SHIFT                 0u
#define CPD_TIMEOUT_B_FILL_MASK                  0x000000FFu
#define CPD_TIMEOUT_B_FRAME_SHIFT                8u
#define CPD_TIMEOUT_B_FRAME_MASK                 0x0000FF00u
#define CPD_TIMEOUT_B_HOLD_SHIFT                 16u
#define CPD_TIMEOUT_B_HOLD_MASK                  0x000F0000u

/* MER_CTRL */
#define CPD_MER_CTRL_OFFSET                      0x094u
#define CPD_MER_CTRL_RESET                       0x00000C30u
#define CPD_MER_CTRL_GROUP_SHIFT                 0u
#define CPD_MER_CTRL_GROUP_MASK                  0x0000007Fu
#define CPD_MER_CTRL_QAM_LOG2_SHIFT              8u
#define CPD_MER_CTRL_QAM_LOG2_MASK               0x00000F00u

/* MEAS_CTRL */
#define CPD_MEAS_CTRL_OFFSET                     0x098u
#define CPD_MEAS_CTRL_RESET                      0x00502824u
#define CPD_MEAS_CTRL_MER_AVG_SHIFT              0u
#define CPD_MEAS_CTRL_MER_AVG_MASK               0x00000007u
#define CPD_MEAS_CTRL_ECHO_AVG_SHIFT             4u
#define CPD_MEAS_CTRL_ECHO_AVG_MASK              0x00000070u
#define CPD_MEAS_CTRL_ING_THRESH_SHIFT           8u
#define CPD_MEAS_CTRL_ING_THRESH_MASK            0x0000FF00u
#define CPD_MEAS_CTRL_ECHO_THRESH_SHIFT          16u
#define CPD_MEAS_CTRL_ECHO_THRESH_MASK           0x00FF0000u

/* ECHO_CTRL */
#define CPD_ECHO_CTRL_OFFSET                     0x09Cu
#define CPD_ECHO_CTRL_RESET                      0x00000015u
#define CPD_ECHO_CTRL_BIN_WIDTH_SHIFT            0u
#define CPD_ECHO_CTRL_BIN_WIDTH_MASK             0x0000FFFFu

/* STATUS */
#define CPD_STATUS_OFFSET                        0x100u
#define CPD_STATUS_INST_ID_SHIFT                 0u
#define CPD_STATUS_INST_ID_MASK                  0x0000000Fu
#define CPD_STATUS_SEQ_STATE_SHIFT               4u
#define CPD_STATUS_SEQ_STATE_MASK                0x00000070u
#define CPD_STATUS_LOOPS_OPEN_SHIFT              7u
#define CPD_STATUS_LOOPS_OPEN_MASK               0x00000080u
#define CPD_STATUS_DP_RUNNING_SHIFT              8u
#define CPD_STATUS_DP_RUNNING_MASK               0x00000100u
#define CPD_STATUS_S0_FREE_SHIFT                 9u
#define CPD_STATUS_S0_FREE_MASK                  0x00000200u
#define CPD_STATUS_TIMING_LOCK_SHIFT             10u
#define CPD_STATUS_TIMING_LOCK_MASK              0x00000400u
#define CPD_STATUS_FREQ_LOCK_SHIFT               11u
#define CPD_STATUS_FREQ_LOCK_MASK                0x00000800u
#define CPD_STATUS_FRAME_LOCK_SHIFT              12u
#define CPD_STATUS_FRAME_LOCK_MASK               0x00001000u
#define CPD_STATUS_INPUT_RATE_ERROR_SHIFT        16u
#define CPD_STATUS_INPUT_RATE_ERROR_MASK         0x00010000u
#define CPD_STATUS_OVERRUN_ERROR_SHIFT           17u
#define CPD_STATUS_OVERRUN_ERROR_MASK            0x00020000u

/* NOTCH_STAT */
#define CPD_NOTCH_STAT_OFFSET                    0x104u
#define CPD_NOTCH_STAT_RESET                     0x00000000u
#define CPD_NOTCH_STAT_ACTIVE_SHIFT              0u
#define CPD_NOTCH_STAT_ACTIVE_MASK               0x000000FFu

/* FE_DC_STAT */
#define CPD_FE_DC_STAT_OFFSET                    0x110u
#define CPD_FE_DC_STAT_RESET                     0x00000000u
#define CPD_FE_DC_STAT_DC_I_SHIFT                0u
#define CPD_FE_DC_STAT_DC_I_MASK                 0x0000FFFFu
#define CPD_FE_DC_STAT_DC_Q_SHIFT                16u
#define CPD_FE_DC_STAT_DC_Q_MASK                 0xFFFF0000u

/* FE_IQ_STAT */
#define CPD_FE_IQ_STAT_OFFSET                    0x114u
#define CPD_FE_IQ_STAT_RESET                     0x00000000u
#define CPD_FE_IQ_STAT_IQ_GAIN_SHIFT             0u
#define CPD_FE_IQ_STAT_IQ_GAIN_MASK              0x0000FFFFu
#define CPD_FE_IQ_STAT_IQ_PHASE_SHIFT            16u
#define CPD_FE_IQ_STAT_IQ_PHASE_MASK             0xFFFF0000u

/* FE_AGC_STAT */
#define CPD_FE_AGC_STAT_OFFSET                   0x118u
#define CPD_FE_AGC_STAT_RESET                    0x00000000u
#define CPD_FE_AGC_STAT_AGC_GAIN_SHIFT           0u
#define CPD_FE_AGC_STAT_AGC_GAIN_MASK            0x0000FFFFu
#define CPD_FE_AGC_STAT_AGC_SETTLED_SHIFT        16u
#define CPD_FE_AGC_STAT_AGC_SETTLED_MASK         0x00010000u
#define CPD_FE_AGC_STAT_AGC_GEARED_SHIFT         17u
#define CPD_FE_AGC_STAT_AGC_GEARED_MASK          0x00020000u

/* TS_STAT */
#define CPD_TS_STAT_OFFSET                       0x120u
#define CPD_TS_STAT_RESET                        0x00000000u
#define CPD_TS_STAT_GUARD_FOUND_SHIFT            0u
#define CPD_TS_STAT_GUARD_FOUND_MASK             0x00000001u
#define CPD_TS_STAT_GI128_SHIFT                  1u
#define CPD_TS_STAT_GI128_MASK                   0x00000002u
#define CPD_TS_STAT_TIMING_SHIFT                 16u
#define CPD_TS_STAT_TIMING_MASK                  0x1FFF0000u

/* TS_CFO */
#define CPD_TS_CFO_OFFSET                        0x124u
#define CPD_TS_CFO_RESET                         0x00000000u
#define CPD_TS_CFO_FRAC_CFO_SHIFT                0u
#define CPD_TS_CFO_FRAC_CFO_MASK                 0x0000FFFFu
#define CPD_TS_CFO_CORR_METRIC_SHIFT             16u
#define CPD_TS_CFO_CORR_METRIC_MASK              0xFFFF0000u

/* FFT_STAT */
#define CPD_FFT_STAT_OFFSET                      0x128u
#define CPD_FFT_STAT_RESET                       0x00000000u
#define CPD_FFT_STAT_EXPONENT_SHIFT              0u
#define CPD_FFT_STAT_EXPONENT_MASK               0x0000001Fu
#define CPD_FFT_STAT_OVERRUN_SHIFT               8u
#define CPD_FFT_STAT_OVERRUN_MASK                0x00000100u
#define CPD_FFT_STAT_CIR_SKIP_SHIFT              16u
#define CPD_FFT_STAT_CIR_SKIP_MASK               0x00FF0000u

/* PILOT_STAT */
#define CPD_PILOT_STAT_OFFSET                    0x12Cu
#define CPD_PILOT_STAT_RESET                     0x00000000u
#define CPD_PILOT_STAT_READY_SHIFT               0u
#define CPD_PILOT_STAT_READY_MASK                0x00000001u

/* ACQ_STAT */
#define CPD_ACQ_STAT_OFFSET                      0x130u
#define CPD_ACQ_STAT_RESET                       0x00000000u
#define CPD_ACQ_STAT_INT_CFO_SHIFT               0u
#define CPD_ACQ_STAT_INT_CFO_MASK                0x000000FFu
#define CPD_ACQ_STAT_LMOD_SHIFT                  8u
#define CPD_ACQ_STAT_LMOD_MASK                   0x00000300u
#define CPD_ACQ_STAT_INT_VALID_SHIFT             12u
#define CPD_ACQ_STAT_INT_VALID_MASK              0x00001000u
#define CPD_ACQ_STAT_LIDX_SHIFT                  16u
#define CPD_ACQ_STAT_LIDX_MASK                   0x01FF0000u
#define CPD_ACQ_STAT_PREAMBLE_LAST_SHIFT         28u
#define CPD_ACQ_STAT_PREAMBLE_LAST_MASK          0x10000000u

/* LOOP_STAT */
#define CPD_LOOP_STAT_OFFSET                     0x134u
#define CPD_LOOP_STAT_RESET                      0x00000000u
#define CPD_LOOP_STAT_CARRIER_LOCK_SHIFT         0u
#define CPD_LOOP_STAT_CARRIER_LOCK_MASK          0x00000001u
#define CPD_LOOP_STAT_CLOCK_LOCK_SHIFT           1u
#define CPD_LOOP_STAT_CLOCK_LOCK_MASK            0x00000002u
#define CPD_LOOP_STAT_SETTLED_SHIFT              2u
#define CPD_LOOP_STAT_SETTLED_MASK               0x00000004u
#define CPD_LOOP_STAT_CPE_SHIFT                  16u
#define CPD_LOOP_STAT_CPE_MASK                   0xFFFF0000u

/* LOOP_CFO */
#define CPD_LOOP_CFO_OFFSET                      0x138u
#define CPD_LOOP_CFO_RESET                       0x00000000u
#define CPD_LOOP_CFO_CFO_SHIFT                   0u
#define CPD_LOOP_CFO_CFO_MASK                    0x00FFFFFFu

/* LOOP_SCO */
#define CPD_LOOP_SCO_OFFSET                      0x13Cu
#define CPD_LOOP_SCO_RESET                       0x00000000u
#define CPD_LOOP_SCO_SCO_SHIFT                   0u
#define CPD_LOOP_SCO_SCO_MASK                    0xFFFFFFFFu

/* EST_STAT */
#define CPD_EST_STAT_OFFSET                      0x140u
#define CPD_EST_STAT_RESET                       0x00000000u
#define CPD_EST_STAT_FCLASS_SHIFT                0u
#define CPD_EST_STAT_FCLASS_MASK                 0x00000007u
#define CPD_EST_STAT_GRID_DROP_SHIFT             8u
#define CPD_EST_STAT_GRID_DROP_MASK              0x0000FF00u
#define CPD_EST_STAT_FLUSHED_SHIFT               16u
#define CPD_EST_STAT_FLUSHED_MASK                0x00FF0000u
#define CPD_EST_STAT_TWO_D_SHIFT                 24u
#define CPD_EST_STAT_TWO_D_MASK                  0x01000000u

/* MEAS_STAT */
#define CPD_MEAS_STAT_OFFSET                     0x144u
#define CPD_MEAS_STAT_RESET                      0x00000000u
#define CPD_MEAS_STAT_DELAY_SPREAD_SHIFT         0u
#define CPD_MEAS_STAT_DELAY_SPREAD_MASK          0x00000FFFu
#define CPD_MEAS_STAT_INGRESS_ANY_SHIFT          16u
#define CPD_MEAS_STAT_INGRESS_ANY_MASK           0x00010000u

/* FMT_STAT */
#define CPD_FMT_STAT_OFFSET                      0x148u
#define CPD_FMT_STAT_RESET                       0x00000000u
#define CPD_FMT_STAT_LEVEL_SHIFT                 0u
#define CPD_FMT_STAT_LEVEL_MASK                  0x00001FFFu
#define CPD_FMT_STAT_FILL_LO_SHIFT               16u
#define CPD_FMT_STAT_FILL_LO_MASK                0x00010000u

/* LOCK_STAT */
#define CPD_LOCK_STAT_OFFSET                     0x14Cu
#define CPD_LOCK_STAT_RESET                      0x00000000u
#define CPD_LOCK_STAT_PHASE_ERROR_SHIFT          0u
#define CPD_LOCK_STAT_PHASE_ERROR_MASK           0x0000FFFFu

/* MER_STAT */
#define CPD_MER_STAT_OFFSET                      0x150u
#define CPD_MER_STAT_RESET                       0x00000000u
#define CPD_MER_STAT_PERIODS_SHIFT               0u
#define CPD_MER_STAT_PERIODS_MASK                0x0000FFFFu
#define CPD_MER_STAT_INGRESS_COUNT_SHIFT         16u
#define CPD_MER_STAT_INGRESS_COUNT_MASK          0x0FFF0000u

/* ECHO_MAIN */
#define CPD_ECHO_MAIN_OFFSET                     0x154u
#define CPD_ECHO_MAIN_RESET                      0x00000000u
#define CPD_ECHO_MAIN_BIN_SHIFT                  0u
#define CPD_ECHO_MAIN_BIN_MASK                   0x000003FFu
#define CPD_ECHO_MAIN_UPDATES_SHIFT              12u
#define CPD_ECHO_MAIN_UPDATES_MASK               0x0000F000u
#define CPD_ECHO_MAIN_LEVEL_SHIFT                16u
#define CPD_ECHO_MAIN_LEVEL_MASK                 0xFFFF0000u

/* ECHO_0 */
#define CPD_ECHO_0_OFFSET                        0x158u
#define CPD_ECHO_0_RESET                         0x00000000u
#define CPD_ECHO_0_DELAY_SHIFT                   0u
#define CPD_ECHO_0_DELAY_MASK                    0x000003FFu
#define CPD_ECHO_0_VALID_SHIFT                   15u
#define CPD_ECHO_0_VALID_MASK                    0x00008000u
#define CPD_ECHO_0_LEVEL_SHIFT                   16u
#define CPD_ECHO_0_LEVEL_MASK                    0xFFFF0000u

/* ECHO_1 */
#define CPD_ECHO_1_OFFSET                        0x15Cu
#define CPD_ECHO_1_RESET                         0x00000000u
#define CPD_ECHO_1_DELAY_SHIFT                   0u
#define CPD_ECHO_1_DELAY_MASK                    0x000003FFu
#define CPD_ECHO_1_VALID_SHIFT                   15u
#define CPD_ECHO_1_VALID_MASK                    0x00008000u
#define CPD_ECHO_1_LEVEL_SHIFT                   16u
#define CPD_ECHO_1_LEVEL_MASK                    0xFFFF0000u

/* ECHO_2 */
#define CPD_ECHO_2_OFFSET                        0x160u
#define CPD_ECHO_2_RESET                         0x00000000u
#define CPD_ECHO_2_DELAY_SHIFT                   0u
#define CPD_ECHO_2_DELAY_MASK                    0x000003FFu
#define CPD_ECHO_2_VALID_SHIFT                   15u
#define CPD_ECHO_2_VALID_MASK                    0x00008000u
#define CPD_ECHO_2_LEVEL_SHIFT                   16u
#define CPD_ECHO_2_LEVEL_MASK                    0xFFFF0000u

/* COUNT_SYMBOL */
#define CPD_COUNT_SYMBOL_OFFSET                  0x180u
#define CPD_COUNT_SYMBOL_RESET                   0x00000000u
#define CPD_COUNT_SYMBOL_COUNT_SHIFT             0u
#define CPD_COUNT_SYMBOL_COUNT_MASK              0xFFFFFFFFu

/* COUNT_PREAMBLE */
#define CPD_COUNT_PREAMBLE_OFFSET                0x184u
#define CPD_COUNT_PREAMBLE_RESET                 0x00000000u
#define CPD_COUNT_PREAMBLE_COUNT_SHIFT           0u
#define CPD_COUNT_PREAMBLE_COUNT_MASK            0xFFFFFFFFu

/* COUNT_OVERRUN */
#define CPD_COUNT_OVERRUN_OFFSET                 0x188u
#define CPD_COUNT_OVERRUN_RESET                  0x00000000u
#define CPD_COUNT_OVERRUN_COUNT_SHIFT            0u
#define CPD_COUNT_OVERRUN_COUNT_MASK             0xFFFFFFFFu

/* COUNT_FLUSH */
#define CPD_COUNT_FLUSH_OFFSET                   0x18Cu
#define CPD_COUNT_FLUSH_RESET                    0x00000000u
#define CPD_COUNT_FLUSH_COUNT_SHIFT              0u
#define CPD_COUNT_FLUSH_COUNT_MASK               0xFFFFFFFFu

/* COUNT_INPUT_RATE */
#define CPD_COUNT_INPUT_RATE_OFFSET              0x190u
#define CPD_COUNT_INPUT_RATE_RESET               0x00000000u
#define CPD_COUNT_INPUT_RATE_COUNT_SHIFT         0u
#define CPD_COUNT_INPUT_RATE_COUNT_MASK          0xFFFFFFFFu

/* COUNT_CLIP */
#define CPD_COUNT_CLIP_OFFSET                    0x194u
#define CPD_COUNT_CLIP_RESET                     0x00000000u
#define CPD_COUNT_CLIP_COUNT_SHIFT               0u
#define CPD_COUNT_CLIP_COUNT_MASK                0xFFFFFFFFu

/* IRQ_STATUS */
#define CPD_IRQ_STATUS_OFFSET                    0x1C0u
#define CPD_IRQ_STATUS_RESET                     0x00000000u
#define CPD_IRQ_STATUS_EVENTS_SHIFT              0u
#define CPD_IRQ_STATUS_EVENTS_MASK               0x00001FFFu

/* IRQ_ENABLE */
#define CPD_IRQ_ENABLE_OFFSET                    0x1C4u
#define CPD_IRQ_ENABLE_RESET                     0x00000000u
#define CPD_IRQ_ENABLE_EVENTS_SHIFT              0u
#define CPD_IRQ_ENABLE_EVENTS_MASK               0x00001FFFu

/* IRQ_PENDING */
#define CPD_IRQ_PENDING_OFFSET                   0x1C8u
#define CPD_IRQ_PENDING_RESET                    0x00000000u
#define CPD_IRQ_PENDING_EVENTS_SHIFT             0u
#define CPD_IRQ_PENDING_EVENTS_MASK              0x00001FFFu

#endif /* CPD_REGS_H */
