// ============================================================================
// pkd_rx_regs.h : pkd_rx register offsets and fields
// ============================================================================
#ifndef PKD_RX_REGS_H
#define PKD_RX_REGS_H

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------
#define PKD_BUILD                     0x000u
#define PKD_ID                        0x004u
#define PKD_CFG_FRAME                 0x010u
#define PKD_CFG_MODE                  0x014u
#define PKD_CFG_PN_VAR                0x018u
#define PKD_COMMIT                    0x01Cu
#define PKD_COMMIT_STATUS             0x020u
#define PKD_COMMIT_ERROR              0x024u
#define PKD_ACTIVE_FRAME              0x030u
#define PKD_ACTIVE_MODE               0x034u
#define PKD_ACTIVE_PN_VAR             0x038u
#define PKD_ACTIVE_RECIP_P            0x03Cu
#define PKD_COND_CTRL                 0x040u
#define PKD_TIM_STEP                  0x044u
#define PKD_SYNC_CTRL                 0x048u
#define PKD_SYNC_THRESHOLD            0x04Cu
#define PKD_FREQ_STEP                 0x050u
#define PKD_N0_DEFAULT                0x054u
#define PKD_SYNC_STATUS               0x060u
#define PKD_TAP_INDEX                 0x070u
#define PKD_TAP_DATA                  0x074u
#define PKD_TAP_CTRL                  0x078u
#define PKD_IRQ_ENABLE                0x080u
#define PKD_IRQ_STATUS                0x084u
#define PKD_LOF_COUNT                 0x090u
#define PKD_DISCARD_COUNT             0x094u
#define PKD_COMMIT_ACCEPT_COUNT       0x098u
#define PKD_COMMIT_REFUSE_COUNT       0x09Cu
#define PKD_COUNTER_CLEAR             0x0A0u
#define PKD_STORE_LOSS_COUNT          0x0A4u
#define PKD_SF_SENT_COUNT             0x0A8u
#define PKD_ACQ_RESTART_COUNT         0x0ACu
#define PKD_SING_RESTART_COUNT        0x0B0u
#define PKD_ALIAS_FIX_COUNT           0x0B4u
#define PKD_PILOT_SLIP_COUNT          0x0B8u
#define PKD_COUNTER_SNAPSHOT          0x0BCu
#define PKD_SEQ_CTRL                  0x0C0u
#define PKD_SEQ_STATUS                0x0C4u
#define PKD_SEQ_TIMEOUT_SETTLE        0x0C8u
#define PKD_SEQ_TIMEOUT_CMA           0x0CCu
#define PKD_SEQ_TIMEOUT_RDE           0x0D0u
#define PKD_SEQ_TIMEOUT_FINE          0x0D4u
#define PKD_SEQ_TIMEOUT_FRAME         0x0D8u
#define PKD_SEQ_ALIAS                 0x0DCu
#define PKD_FREQ_CTRL                 0x0F0u
#define PKD_FREQ_LOOP                 0x0F4u
#define PKD_FREQ_STATUS               0x0F8u
#define PKD_ALIAS_STATUS              0x0FCu
#define PKD_TIM_LOOP                  0x0E0u
#define PKD_TIM_STATUS                0x0E4u
#define PKD_EQ_CTRL                   0x100u
#define PKD_EQ_STEP                   0x104u
#define PKD_EQ_BLOCK                  0x108u
#define PKD_EQ_SING                   0x10Cu
#define PKD_EQ_STATUS                 0x110u
#define PKD_EQ_CONV                   0x114u
#define PKD_EQ_CONV_STATUS            0x118u
#define PKD_EQ_DD                     0x11Cu
#define PKD_MON_CTRL                  0x120u
#define PKD_MON_SNR                   0x124u
#define PKD_MON_EVM_PILOT             0x128u
#define PKD_MON_EVM_DATA              0x12Cu
#define PKD_N0_ESTIMATE               0x130u
#define PKD_MON_STATUS                0x134u

// ----------------------------------------------------------------------------
// BUILD
// ----------------------------------------------------------------------------
#define PKD_BUILD_LANES_SHIFT         0u
#define PKD_BUILD_LANES_MASK          0x0000001Fu
#define PKD_BUILD_MIN_SYMBOLS_SHIFT   8u
#define PKD_BUILD_MIN_SYMBOLS_MASK    0x00001F00u
#define PKD_BUILD_STORE_BEATS_SHIFT   16u
#define PKD_BUILD_STORE_BEATS_MASK    0x00FF0000u

// ----------------------------------------------------------------------------
// ID
// ----------------------------------------------------------------------------
#define PKD_ID_MINOR_SHIFT            0u
#define PKD_ID_MINOR_MASK             0x000000FFu
#define PKD_ID_MAJOR_SHIFT            8u
#define PKD_ID_MAJOR_MASK             0x0000FF00u
#define PKD_ID_BLOCK_SHIFT            16u
#define PKD_ID_BLOCK_MASK             0xFFFF0000u
#define PKD_ID_BLOCK_VALUE            0x504Bu

// ----------------------------------------------------------------------------
// CFG_FRAME and ACTIVE_FRAME
// ----------------------------------------------------------------------------
#define PKD_FRAME_P_SHIFT             0u
#define PKD_FRAME_P_MASK              0x000001FFu
#define PKD_FRAME_M_SHIFT             16u
#define PKD_FRAME_M_MASK              0x0FFF0000u
#define PKD_FRAME_RESET               0x00400020u

// ----------------------------------------------------------------------------
// CFG_MODE and ACTIVE_MODE
// ----------------------------------------------------------------------------
#define PKD_MODE_FORMAT_SHIFT         0u
#define PKD_MODE_FORMAT_MASK          0x00000003u
#define PKD_MODE_K_SHIFT              4u
#define PKD_MODE_K_MASK               0x00000070u
#define PKD_MODE_EM_ITER_SHIFT        8u
#define PKD_MODE_EM_ITER_MASK         0x00000300u
#define PKD_MODE_EM_CAND_SHIFT        12u
#define PKD_MODE_EM_CAND_MASK         0x00003000u
#define PKD_MODE_MA_LEN_SHIFT         16u
#define PKD_MODE_MA_LEN_MASK          0x001F0000u
#define PKD_MODE_EQ_TAPS_SHIFT        24u
#define PKD_MODE_EQ_TAPS_MASK         0x0F000000u
#define PKD_MODE_RESET                0x0F071222u

#define PKD_FORMAT_QPSK               0u
#define PKD_FORMAT_QAM16              1u
#define PKD_FORMAT_QAM64              2u
#define PKD_FORMAT_QAM256             3u

#define PKD_EM_CAND_1                 0u
#define PKD_EM_CAND_4                 1u
#define PKD_EM_CAND_9                 2u

// ----------------------------------------------------------------------------
// CFG_PN_VAR, ACTIVE_PN_VAR and ACTIVE_RECIP_P
// ----------------------------------------------------------------------------
#define PKD_PN_VAR_MASK               0x00FFFFFFu
#define PKD_PN_VAR_RESET              0x00292D70u
#define PKD_RECIP_P_MASK              0x0003FFFFu
#define PKD_RECIP_P_RESET             0x00010000u

// ----------------------------------------------------------------------------
// COMMIT, COMMIT_STATUS and COMMIT_ERROR
// ----------------------------------------------------------------------------
#define PKD_COMMIT_REQUEST            0x00000001u

#define PKD_COMMIT_STATUS_PENDING     0x00000001u
#define PKD_COMMIT_STATUS_HELD        0x00000002u
#define PKD_COMMIT_STATUS_FLIP_WAIT   0x00000004u
#define PKD_COMMIT_STATUS_EPOCH       0x00000010u
#define PKD_COMMIT_STATUS_GAINS_BUSY  0x00000020u

#define PKD_COMMIT_ERROR_P_RANGE      0x00000001u
#define PKD_COMMIT_ERROR_K_RANGE      0x00000002u
#define PKD_COMMIT_ERROR_EM_CAND      0x00000004u
#define PKD_COMMIT_ERROR_MA_LEN       0x00000008u
#define PKD_COMMIT_ERROR_EQ_TAPS      0x00000010u
#define PKD_COMMIT_ERROR_L_RANGE      0x00000020u
#define PKD_COMMIT_ERROR_L_SHORT      0x00000040u
#define PKD_COMMIT_ERROR_CAPACITY     0x00000080u

// ----------------------------------------------------------------------------
// Live controls
// ----------------------------------------------------------------------------
#define PKD_COND_ENABLE_SHIFT         0u
#define PKD_COND_ENABLE_MASK          0x00000007u
#define PKD_COND_ENABLE_DC            0x00000001u
#define PKD_COND_ENABLE_IQ            0x00000002u
#define PKD_COND_ENABLE_AGC           0x00000004u
#define PKD_COND_DC_SHIFT_SHIFT       4u
#define PKD_COND_DC_SHIFT_MASK        0x000000F0u
#define PKD_COND_IQ_SHIFT_SHIFT       8u
#define PKD_COND_IQ_SHIFT_MASK        0x00000F00u
#define PKD_COND_AGC_SHIFT_SHIFT      12u
#define PKD_COND_AGC_SHIFT_MASK       0x0000F000u
#define PKD_COND_AGC_TARGET_SHIFT     16u
#define PKD_COND_AGC_TARGET_MASK      0x03FF0000u
#define PKD_COND_CTRL_RESET           0x005B6887u

#define PKD_TIM_STEP_MASK             0x00FFFFFFu
#define PKD_TIM_STEP_RESET            0x00444444u

#define PKD_SYNC_ENABLE               0x00000001u
#define PKD_SYNC_CONFIRM_SHIFT        8u
#define PKD_SYNC_CONFIRM_MASK         0x00001F00u
#define PKD_SYNC_MISS_LIMIT_SHIFT     16u
#define PKD_SYNC_MISS_LIMIT_MASK      0x000F0000u
#define PKD_SYNC_CTRL_RESET           0x00030801u

#define PKD_SYNC_THRESHOLD_MASK       0x0000FFFFu
#define PKD_SYNC_THRESHOLD_RESET      0x00004000u

#define PKD_FREQ_STEP_MASK            0x0000FFFFu
#define PKD_FREQ_STEP_RESET           0x00000000u

#define PKD_N0_DEFAULT_MASK           0x00FFFFFFu
#define PKD_N0_DEFAULT_RESET          0x000028C4u

// ----------------------------------------------------------------------------
// FREQ_CTRL, FREQ_LOOP, FREQ_STATUS and ALIAS_STATUS
// ----------------------------------------------------------------------------
#define PKD_FREQ_ACQUIRE              0x00000001u
#define PKD_FREQ_LOOP_ENABLE          0x00000002u
#define PKD_FREQ_ALIAS                0x00000004u
#define PKD_FREQ_STEP_ALIAS           0x00000010u
#define PKD_FREQ_STEP_DOWN            0x00000020u
#define PKD_FREQ_ALIAS_LENGTH_SHIFT   8u
#define PKD_FREQ_ALIAS_LENGTH_MASK    0x00000F00u
#define PKD_FREQ_ALIAS_THRESHOLD_SHIFT 12u
#define PKD_FREQ_ALIAS_THRESHOLD_MASK 0x0000F000u
#define PKD_FREQ_CTRL_MASK            0x0000FF27u
#define PKD_FREQ_CTRL_RESET           0x00002800u

#define PKD_FREQ_KP_SHIFT             0u
#define PKD_FREQ_KP_MASK              0x0000000Fu
#define PKD_FREQ_KI_SHIFT             8u
#define PKD_FREQ_KI_MASK              0x00000F00u
#define PKD_FREQ_LOOP_MASK            0x00000F0Fu
#define PKD_FREQ_LOOP_RESET           0x00000600u

#define PKD_FREQ_STATUS_STEP_MASK     0x00FFFFFFu
#define PKD_FREQ_STATUS_ACQ_PENDING   0x01000000u
#define PKD_FREQ_STATUS_LOOP_ACTIVE   0x02000000u
#define PKD_FREQ_STATUS_ACQ_COUNT_SHIFT 28u
#define PKD_FREQ_STATUS_ACQ_COUNT_MASK 0xF0000000u

#define PKD_ALIAS_STATUS_FALSE        0x00000001u
#define PKD_ALIAS_STATUS_DOWN         0x00000002u
#define PKD_ALIAS_STATUS_COUNT_SHIFT  8u
#define PKD_ALIAS_STATUS_COUNT_MASK   0x0000FF00u
#define PKD_ALIAS_STATUS_METRIC_SHIFT 16u
#define PKD_ALIAS_STATUS_METRIC_MASK  0xFFFF0000u

// ----------------------------------------------------------------------------
// SYNC_STATUS
// ----------------------------------------------------------------------------
#define PKD_SYNC_STATE_SHIFT          0u
#define PKD_SYNC_STATE_MASK           0x00000003u
#define PKD_SYNC_STATE_HUNT           0u
#define PKD_SYNC_STATE_CONFIRM        1u
#define PKD_SYNC_STATE_LOCK           2u
#define PKD_SYNC_HYPOTHESIS_SHIFT     4u
#define PKD_SYNC_HYPOTHESIS_MASK      0x00000030u
#define PKD_SYNC_XY_OFFSET_SHIFT      8u
#define PKD_SYNC_XY_OFFSET_MASK       0x00000F00u
#define PKD_SYNC_LOCK_GEN_SHIFT       16u
#define PKD_SYNC_LOCK_GEN_MASK        0x00070000u

// ----------------------------------------------------------------------------
// Tap window
// ----------------------------------------------------------------------------
#define PKD_TAP_INDEX_TAP_SHIFT       0u
#define PKD_TAP_INDEX_TAP_MASK        0x0000000Fu
#define PKD_TAP_INDEX_INPUT           0x00000010u
#define PKD_TAP_INDEX_OUTPUT          0x00000020u
#define PKD_TAP_INDEX_OF(out, in, tap) (((out) << 5) | ((in) << 4) | (tap))
#define PKD_TAP_BUSY_CYCLES           12u
#define PKD_TAP_DATA_I_SHIFT          0u
#define PKD_TAP_DATA_I_MASK           0x0000FFFFu
#define PKD_TAP_DATA_Q_SHIFT          16u
#define PKD_TAP_DATA_Q_MASK           0xFFFF0000u

#define PKD_TAP_CTRL_BANK_RESET       0x00000001u
#define PKD_TAP_CTRL_ROW_RELOAD       0x00000002u
#define PKD_TAP_CTRL_ROW_SHIFT        0x00000004u
#define PKD_TAP_CTRL_SHIFT_SHIFT      8u
#define PKD_TAP_CTRL_SHIFT_MASK       0x00000F00u

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
#define PKD_IRQ_COMMIT_REFUSED        0x00000001u
#define PKD_IRQ_EPOCH_FLIP            0x00000002u
#define PKD_IRQ_LOSS_OF_FRAME         0x00000004u
#define PKD_IRQ_SF_DISCARD            0x00000008u
#define PKD_IRQ_SINGULARITY           0x00000010u
#define PKD_IRQ_SEQ_LOCKED            0x00000020u
#define PKD_IRQ_SEQ_TIMEOUT           0x00000040u
#define PKD_IRQ_STORE_LOSS            0x00000080u
#define PKD_IRQ_LOCK_LOSS             0x00000100u
#define PKD_IRQ_COMMIT_ACCEPTED       0x00000200u
#define PKD_IRQ_ALIAS_FIX             0x00000400u

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
#define PKD_CLEAR_LOF_COUNT           0x00000001u
#define PKD_CLEAR_DISCARD_COUNT       0x00000002u
#define PKD_CLEAR_COMMIT_ACCEPT       0x00000004u
#define PKD_CLEAR_COMMIT_REFUSE       0x00000008u
#define PKD_CLEAR_STORE_LOSS_COUNT    0x00000010u
#define PKD_CLEAR_SF_SENT_COUNT       0x00000020u
#define PKD_CLEAR_ACQ_RESTART_COUNT   0x00000040u
#define PKD_CLEAR_SING_RESTART_COUNT  0x00000080u
#define PKD_CLEAR_ALIAS_FIX_COUNT     0x00000100u
#define PKD_CLEAR_PILOT_SLIP_COUNT    0x00000200u
#define PKD_CLEAR_ALL                 0x000003FFu

#define PKD_SNAPSHOT_HOLD             0x00000001u
#define PKD_SNAPSHOT_CLEAR            0x00000002u

// ----------------------------------------------------------------------------
// Acquisition sequencer
// ----------------------------------------------------------------------------
#define PKD_SEQ_CTRL_ENABLE           0x00000001u
#define PKD_SEQ_CTRL_RESTART          0x00000002u

#define PKD_SEQ_STATE_SHIFT           0u
#define PKD_SEQ_STATE_MASK            0x00000007u
#define PKD_SEQ_STATE_SETTLE          0u
#define PKD_SEQ_STATE_CMA             1u
#define PKD_SEQ_STATE_RDE             2u
#define PKD_SEQ_STATE_FRAME           3u
#define PKD_SEQ_STATE_FINE            4u
#define PKD_SEQ_STATE_LOCKED          5u
#define PKD_SEQ_STATE_MANUAL          7u
#define PKD_SEQ_STATUS_FREQ_DONE      0x00000010u
#define PKD_SEQ_STATUS_SHIFT_WAIT     0x00000020u
#define PKD_SEQ_STATUS_AGC_SETTLED    0x00000040u
#define PKD_SEQ_ALIAS_FIXES_SHIFT     8u
#define PKD_SEQ_ALIAS_FIXES_MASK      0x00000F00u
#define PKD_SEQ_COND_GEAR_SHIFT       12u
#define PKD_SEQ_COND_GEAR_MASK        0x00007000u
#define PKD_SEQ_TIMER_SHIFT           16u
#define PKD_SEQ_TIMER_MASK            0xFFFF0000u

#define PKD_SEQ_TIMEOUT_MASK          0x0000FFFFu
#define PKD_SEQ_TIMEOUT_FRAME_MASK    0x000003FFu
#define PKD_SEQ_TIMEOUT_UNIT          256u
#define PKD_SEQ_TIMEOUT_SETTLE_RESET  40u
#define PKD_SEQ_TIMEOUT_CMA_RESET     192u
#define PKD_SEQ_TIMEOUT_RDE_RESET     160u
#define PKD_SEQ_TIMEOUT_FINE_RESET    96u

#define PKD_SEQ_ALIAS_LIMIT_MASK      0x0000000Fu
#define PKD_SEQ_ALIAS_LIMIT_RESET     4u

// ----------------------------------------------------------------------------
// Timing loop
// ----------------------------------------------------------------------------
#define PKD_TIM_LOOP_ENABLE           0x00000001u
#define PKD_TIM_LOOP_KP_SHIFT_SHIFT   8u
#define PKD_TIM_LOOP_KP_SHIFT_MASK    0x00001F00u
#define PKD_TIM_LOOP_KI_SHIFT_SHIFT   16u
#define PKD_TIM_LOOP_KI_SHIFT_MASK    0x001F0000u
#define PKD_TIM_LOOP_RESET            0x000D0100u
#define PKD_TIM_STATUS_LOCK           0x00000001u
#define PKD_TIM_STATUS_INTEGRAL_SHIFT 16u
#define PKD_TIM_STATUS_INTEGRAL_MASK  0xFFFF0000u

// ----------------------------------------------------------------------------
// Equalizer adaptation
// ----------------------------------------------------------------------------
#define PKD_EQ_CTRL_MODE_SHIFT        0u
#define PKD_EQ_CTRL_MODE_MASK         0x00000003u
#define PKD_EQ_MODE_AUTO              0u
#define PKD_EQ_MODE_CMA               1u
#define PKD_EQ_MODE_RDE               2u
#define PKD_EQ_MODE_DD                3u
#define PKD_EQ_CTRL_FREEZE            0x00000010u

#define PKD_EQ_STEP_CMA_SHIFT         0u
#define PKD_EQ_STEP_RDE_SHIFT         8u
#define PKD_EQ_STEP_DD_SHIFT          16u
#define PKD_EQ_STEP_PILOT_GAIN_SHIFT  24u
#define PKD_EQ_STEP_FIELD_MASK        0x1Fu
#define PKD_EQ_STEP_PILOT_GAIN_MASK   0x03000000u
#define PKD_EQ_STEP_RESET             0x02080504u

#define PKD_EQ_BLOCK_LENGTH_MASK      0x000003FFu
#define PKD_EQ_BLOCK_RESET            0x0000000Fu

#define PKD_EQ_SING_ENABLE            0x00000001u
#define PKD_EQ_SING_TRAINING          0x00000002u
#define PKD_EQ_SING_LOG_TERMS_SHIFT   4u
#define PKD_EQ_SING_LOG_TERMS_MASK    0x000000F0u
#define PKD_EQ_SING_THRESHOLD_SHIFT   8u
#define PKD_EQ_SING_THRESHOLD_MASK    0x0000FF00u
#define PKD_EQ_SING_RESET             0x00008083u

#define PKD_EQ_STATUS_MODE_MASK       0x00000003u
#define PKD_EQ_STATUS_MODE_FROZEN     0u
#define PKD_EQ_STATUS_LAG_SHIFT       8u
#define PKD_EQ_STATUS_LAG_MASK        0x00000F00u
#define PKD_EQ_STATUS_RULE            0x00001000u
#define PKD_EQ_STATUS_UPDATES_SHIFT   16u
#define PKD_EQ_STATUS_UPDATES_MASK    0xFFFF0000u

#define PKD_EQ_CONV_LOG_TERMS_MASK    0x0000000Fu
#define PKD_EQ_CONV_THRESHOLD_SHIFT   8u
#define PKD_EQ_CONV_THRESHOLD_MASK    0x0000FF00u
#define PKD_EQ_CONV_HOLD_SHIFT        16u
#define PKD_EQ_CONV_HOLD_MASK         0x000F0000u
#define PKD_EQ_CONV_SETTLE_SHIFT      20u
#define PKD_EQ_CONV_SETTLE_MASK       0x00700000u
#define PKD_EQ_CONV_CEILING_SHIFT     24u
#define PKD_EQ_CONV_CEILING_MASK      0xFF000000u
#define PKD_EQ_CONV_RESET             0x5E445407u

#define PKD_EQ_CONV_MEAN_MASK         0x0000FFFFu
#define PKD_EQ_CONV_RUN_SHIFT         16u
#define PKD_EQ_CONV_RUN_MASK          0x000F0000u
#define PKD_EQ_CONV_CONVERGED         0x00100000u
#define PKD_EQ_CONV_STALL_SHIFT       21u
#define PKD_EQ_CONV_STALL_MASK        0x00E00000u
#define PKD_EQ_CONV_AVG_SHIFT         24u
#define PKD_EQ_CONV_AVG_MASK          0xFF000000u

#define PKD_EQ_DD_REF_SCALE_SHIFT     0u
#define PKD_EQ_DD_REF_SCALE_MASK      0x0000003Fu
#define PKD_EQ_DD_TRACK_SHIFT_SHIFT   8u
#define PKD_EQ_DD_TRACK_SHIFT_MASK    0x00001F00u
#define PKD_EQ_DD_SETTLE_SHIFT        16u
#define PKD_EQ_DD_SETTLE_MASK         0x00FF0000u
#define PKD_EQ_DD_RESET               0x0001060Cu

// ----------------------------------------------------------------------------
// Signal monitors
// ----------------------------------------------------------------------------
#define PKD_MON_CTRL_AVG_LOG2_SHIFT   0u
#define PKD_MON_CTRL_AVG_LOG2_MASK    0x0000000Fu
#define PKD_MON_CTRL_N0_FEEDBACK      0x00000100u
#define PKD_MON_CTRL_RESET            0x00000008u
#define PKD_MON_X_SHIFT               0u
#define PKD_MON_X_MASK                0x0000FFFFu
#define PKD_MON_Y_SHIFT               16u
#define PKD_MON_Y_MASK                0xFFFF0000u
#define PKD_MON_SNR_FRAC_BITS         6u
#define PKD_MON_EVM_FRAC_BITS         16u
#define PKD_N0_ESTIMATE_N0_MASK       0x00FFFFFFu
#define PKD_N0_ESTIMATE_VALID         0x80000000u
#define PKD_MON_STATUS_COUNT_MASK     0x0000FFFFu
#define PKD_MON_ES                    262144u

#endif
