/*
 * Roselite-TIADC register map, as offsets from the block's APB base address.
 *
 * Build notes
 *   The large build has 4 channels of 8 lanes, 2 calibration groups and pair
 *   mode. The small build has 2 channels of 4 lanes, 1 calibration group and
 *   no pair mode. BUILD tells them apart at run time. Per-channel, per-lane
 *   and per-group registers that a build lacks are unmapped: an access raises
 *   PSLVERR, and a write to them changes nothing.
 *
 *   Every register is a 32-bit word. Reads take one APB wait state and writes
 *   none. A write to a read-only register also raises PSLVERR. Byte strobes
 *   apply to RW, RWS, W1C and CMD, while any write clears an RC counter.
 *
 *   RWS registers are shadows. Write them, then set CMD.COMMIT and wait for
 *   STATUS.COMMIT_PENDING to clear (or for IRQ COMMIT_DONE): the whole shadow
 *   set is copied at the next local frame boundary.
 */
#ifndef RSL_REGS_H
#define RSL_REGS_H

/* Builds */
#define RSL_LARGE_NUM_CH            4u
#define RSL_LARGE_NUM_LANES         8u
#define RSL_LARGE_PAIR_EN           1u
#define RSL_SMALL_NUM_CH            2u
#define RSL_SMALL_NUM_LANES         4u
#define RSL_SMALL_PAIR_EN           0u
#define RSL_MAX_LANES               8u

/* Identification */
#define RSL_ID                      0x000u
#define RSL_ID_VALUE                0x52534C01u
#define RSL_ID_RESET                0x52534C01u

#define RSL_BUILD                   0x004u
#define RSL_BUILD_C_SHIFT           0u
#define RSL_BUILD_C_MASK            0x0000000Fu
#define RSL_BUILD_L_SHIFT           4u
#define RSL_BUILD_L_MASK            0x000000F0u
#define RSL_BUILD_PAIR_EN_SHIFT     8u
#define RSL_BUILD_PAIR_EN_MASK      0x00000100u
#define RSL_BUILD_RESET(num_ch, num_lanes, pair_en) \
  ((num_ch) | ((num_lanes) << 4) | ((pair_en) << 8))

/* Commands, write-only */
#define RSL_CMD                     0x008u
#define RSL_CMD_COMMIT_SHIFT        0u
#define RSL_CMD_COMMIT_MASK         0x00000001u
#define RSL_CMD_ALIGN_START_SHIFT   1u
#define RSL_CMD_ALIGN_START_MASK    0x00000002u
#define RSL_CMD_ALIGN_STOP_SHIFT    2u
#define RSL_CMD_ALIGN_STOP_MASK     0x00000004u
#define RSL_CMD_RELOCK_SHIFT        3u
#define RSL_CMD_RELOCK_MASK         0x00000008u
#define RSL_CMD_SYSREF_ARM_SHIFT    4u
#define RSL_CMD_SYSREF_ARM_MASK     0x00000010u
#define RSL_CMD_RESET               0x00000000u

/* Status */
#define RSL_STATUS                      0x00Cu
#define RSL_STATUS_COMMIT_PENDING_SHIFT 0u
#define RSL_STATUS_COMMIT_PENDING_MASK  0x00000001u
#define RSL_STATUS_ALIGN_STATE_SHIFT    4u
#define RSL_STATUS_ALIGN_STATE_MASK     0x000000F0u
#define RSL_STATUS_LOCKED_SHIFT         8u
#define RSL_STATUS_LOCKED_MASK          0x00000100u
#define RSL_STATUS_ALIGNED_SHIFT        9u
#define RSL_STATUS_ALIGNED_MASK         0x00000200u
#define RSL_STATUS_CH_RUNNING_SHIFT     16u
#define RSL_STATUS_CH_RUNNING_MASK      0x000F0000u

/* Interrupt status (W1C) and enables */
#define RSL_IRQ_STATUS              0x010u
#define RSL_IRQ_STATUS_RESET        0x00000000u
#define RSL_IRQ_ENABLE              0x014u
#define RSL_IRQ_ENABLE_RESET        0x00000000u
#define RSL_CH_IRQ_STATUS           0x018u
#define RSL_CH_IRQ_STATUS_RESET     0x00000000u
#define RSL_CH_IRQ_ENABLE           0x01Cu
#define RSL_CH_IRQ_ENABLE_RESET     0x00000000u
#define RSL_CAL_IRQ_STATUS          0x020u
#define RSL_CAL_IRQ_STATUS_RESET    0x00000000u
#define RSL_CAL_IRQ_ENABLE          0x024u
#define RSL_CAL_IRQ_ENABLE_RESET    0x00000000u

#define RSL_IRQ_COMMIT_DONE         0u
#define RSL_IRQ_LOCKED              1u
#define RSL_IRQ_ALIGN_ERROR         2u
#define RSL_IRQ_PHASE_MOVE          3u
#define RSL_IRQ_MARGIN              4u
#define RSL_IRQ_PERIOD_ERROR        5u
#define RSL_IRQ_GAP                 6u
#define RSL_IRQ_CONFIG_ERROR        7u
#define RSL_IRQ_LOCK_LOST           8u

#define RSL_CH_IRQ_SLIP             0u
#define RSL_CH_IRQ_OVERFLOW         1u
#define RSL_CH_IRQ_UNDERFLOW        2u
#define RSL_CH_IRQ_LOST             3u
#define RSL_CH_IRQ_DROP             4u
#define RSL_CH_IRQ_DRIFT            5u
#define RSL_CH_IRQ_BIT(c, i)        (8u * (c) + (i))

#define RSL_CAL_IRQ_CONVERGED       0u
#define RSL_CAL_IRQ_FREEZE_ON       1u
#define RSL_CAL_IRQ_FREEZE_OFF      2u
#define RSL_CAL_IRQ_TRIM_RANGE      3u
#define RSL_CAL_IRQ_TRIM_TIMEOUT    4u
#define RSL_CAL_IRQ_TAP_RANGE       5u
#define RSL_CAL_IRQ_BIT(g, i)       (8u * (g) + (i))

/* Alignment, taken by the FSM at the next alignment start */
#define RSL_ALIGN_CTRL                    0x040u
#define RSL_ALIGN_CTRL_EDGES_N_SHIFT      0u
#define RSL_ALIGN_CTRL_EDGES_N_MASK       0x0000000Fu
#define RSL_ALIGN_CTRL_MODE_SHIFT         4u
#define RSL_ALIGN_CTRL_MODE_MASK          0x00000030u
#define RSL_ALIGN_CTRL_POLICY_SHIFT       6u
#define RSL_ALIGN_CTRL_POLICY_MASK        0x00000040u
#define RSL_ALIGN_CTRL_MARGIN_SIDE_SHIFT  7u
#define RSL_ALIGN_CTRL_MARGIN_SIDE_MASK   0x00000080u
#define RSL_ALIGN_CTRL_REF_PERIODS_SHIFT  8u
#define RSL_ALIGN_CTRL_REF_PERIODS_MASK   0x00000F00u
#define RSL_ALIGN_CTRL_MOVE_CONFIRM_SHIFT 12u
#define RSL_ALIGN_CTRL_MOVE_CONFIRM_MASK  0x0000F000u
#define RSL_ALIGN_CTRL_CH_ENABLE_SHIFT    16u
#define RSL_ALIGN_CTRL_CH_ENABLE_MASK     0x000F0000u
#define RSL_ALIGN_CTRL_PAIR_MODE_SHIFT    20u
#define RSL_ALIGN_CTRL_PAIR_MODE_MASK     0x00300000u
#define RSL_ALIGN_MODE_PERIODIC           0u
#define RSL_ALIGN_MODE_GAPPED             1u
#define RSL_ALIGN_MODE_ONE_SHOT           2u
#define RSL_ALIGN_POLICY_ALARM            0u
#define RSL_ALIGN_POLICY_RELOCK           1u
#define RSL_ALIGN_MARGIN_LATE             0u
#define RSL_ALIGN_MARGIN_EARLY            1u
#define RSL_ALIGN_CTRL_RESET(num_ch) \
  (0x00002102u | ((((1u << (num_ch)) - 1u)) << 16))

#define RSL_FRAME_LEN                     0x044u
#define RSL_FRAME_LEN_F_M1_SHIFT          0u
#define RSL_FRAME_LEN_F_M1_MASK           0x0000FFFFu
#define RSL_FRAME_LEN_RESET               0x000003FFu

#define RSL_MFRAME_LEN                    0x048u
#define RSL_MFRAME_LEN_P_M1_SHIFT         0u
#define RSL_MFRAME_LEN_P_M1_MASK          0x00FFFFFFu
#define RSL_MFRAME_LEN_RESET              0x00001FFFu

#define RSL_RELEASE                       0x04Cu
#define RSL_RELEASE_R_SHIFT               0u
#define RSL_RELEASE_R_MASK                0x000003FFu
#define RSL_RELEASE_OCC_MIN_SHIFT         16u
#define RSL_RELEASE_OCC_MIN_MASK          0x001F0000u
#define RSL_RELEASE_OCC_MAX_SHIFT         24u
#define RSL_RELEASE_OCC_MAX_MASK          0x1F000000u
#define RSL_RELEASE_RESET(num_lanes)      (0x0B010000u | (8u * (num_lanes)))

#define RSL_SETTLE                        0x050u
#define RSL_SETTLE_SETTLE_TIME_SHIFT      0u
#define RSL_SETTLE_SETTLE_TIME_MASK       0x0000FFFFu
#define RSL_SETTLE_ACK_TIMEOUT_SHIFT      16u
#define RSL_SETTLE_ACK_TIMEOUT_MASK       0xFFFF0000u
#define RSL_SETTLE_RESET                  0x01000010u

#define RSL_SEARCH_TIMEOUT                0x054u
#define RSL_SEARCH_TIMEOUT_MULTIFRAMES_SHIFT 0u
#define RSL_SEARCH_TIMEOUT_MULTIFRAMES_MASK  0x0000FFFFu
#define RSL_SEARCH_TIMEOUT_RESET          0x00000010u

#define RSL_ALIGN_STATUS                  0x060u
#define RSL_ALIGN_STATUS_STATE_SHIFT      0u
#define RSL_ALIGN_STATUS_STATE_MASK       0x0000000Fu
#define RSL_ALIGN_STATUS_CAUSE_SHIFT      4u
#define RSL_ALIGN_STATUS_CAUSE_MASK       0x000000F0u
#define RSL_ALIGN_STATUS_LOCKED_SHIFT     8u
#define RSL_ALIGN_STATUS_LOCKED_MASK      0x00000100u
#define RSL_ALIGN_STATUS_ALIGNED_SHIFT    9u
#define RSL_ALIGN_STATUS_ALIGNED_MASK     0x00000200u
#define RSL_ALIGN_STATUS_REF_LANE_SHIFT   12u
#define RSL_ALIGN_STATUS_REF_LANE_MASK    0x00007000u
#define RSL_ALIGN_STATUS_EDGE_COUNT_SHIFT 16u
#define RSL_ALIGN_STATUS_EDGE_COUNT_MASK  0x000F0000u
#define RSL_ALIGN_STATUS_DIVRESET_TRIES_SHIFT 20u
#define RSL_ALIGN_STATUS_DIVRESET_TRIES_MASK  0x00F00000u

#define RSL_ALIGN_STATE_IDLE              0u
#define RSL_ALIGN_STATE_SEARCH            1u
#define RSL_ALIGN_STATE_DIVRESET          2u
#define RSL_ALIGN_STATE_SETTLE            3u
#define RSL_ALIGN_STATE_START             4u
#define RSL_ALIGN_STATE_RELEASE           5u
#define RSL_ALIGN_STATE_LOCKED            6u
#define RSL_ALIGN_STATE_ERROR             7u

#define RSL_ALIGN_CAUSE_NONE              0u
#define RSL_ALIGN_CAUSE_CONFIG            1u
#define RSL_ALIGN_CAUSE_SEARCH_TIMEOUT    2u
#define RSL_ALIGN_CAUSE_ACK_TIMEOUT       3u
#define RSL_ALIGN_CAUSE_START_LATE        4u
#define RSL_ALIGN_CAUSE_HEAD_WORD         5u
#define RSL_ALIGN_CAUSE_OCCUPANCY         6u
#define RSL_ALIGN_CAUSE_LOCK_LOST         7u

#define RSL_SYSREF_STATUS                     0x064u
#define RSL_SYSREF_STATUS_NOMINAL_LANE_SHIFT  0u
#define RSL_SYSREF_STATUS_NOMINAL_LANE_MASK   0x00000007u
#define RSL_SYSREF_STATUS_RESOLVED_LANE_SHIFT 4u
#define RSL_SYSREF_STATUS_RESOLVED_LANE_MASK  0x00000070u
#define RSL_SYSREF_STATUS_DELTA_SHIFT         8u
#define RSL_SYSREF_STATUS_DELTA_MASK          0x00000300u
#define RSL_SYSREF_STATUS_MARGIN_SHIFT        12u
#define RSL_SYSREF_STATUS_MARGIN_MASK         0x00001000u
#define RSL_SYSREF_STATUS_ARMED_SHIFT         16u
#define RSL_SYSREF_STATUS_ARMED_MASK          0x00010000u

#define RSL_LOCK_COUNT                    0x068u
#define RSL_LOCK_COUNT_RESET              0x00000000u

/* Data path, shadowed */
#define RSL_DP_CTRL                       0x080u
#define RSL_DP_CTRL_RAMP_EN_SHIFT         0u
#define RSL_DP_CTRL_RAMP_EN_MASK          0x0000000Fu
#define RSL_DP_CTRL_RESET                 0x00000000u

#define RSL_SKEW_CTRL                     0x084u
#define RSL_SKEW_CTRL_WINDOW_FRAMES_SHIFT 0u
#define RSL_SKEW_CTRL_WINDOW_FRAMES_MASK  0x0000FFFFu
#define RSL_SKEW_CTRL_DRIFT_MAX_SHIFT     16u
#define RSL_SKEW_CTRL_DRIFT_MAX_MASK      0x00FF0000u
#define RSL_SKEW_CTRL_RESET               0x00100100u

#define RSL_SKEW_WINDOW                   0x088u
#define RSL_SKEW_WINDOW_OCC_LOW_SHIFT     0u
#define RSL_SKEW_WINDOW_OCC_LOW_MASK      0x000000FFu
#define RSL_SKEW_WINDOW_OCC_HIGH_SHIFT    8u
#define RSL_SKEW_WINDOW_OCC_HIGH_MASK     0x0000FF00u
#define RSL_SKEW_WINDOW_RESET             0x0000FF00u

/* Per channel c */
#define RSL_SKEW_STAT(c)                  (0x0A0u + 4u * (c))
#define RSL_SKEW_STAT_MIN_SHIFT           0u
#define RSL_SKEW_STAT_MIN_MASK            0x000000FFu
#define RSL_SKEW_STAT_MAX_SHIFT           8u
#define RSL_SKEW_STAT_MAX_MASK            0x0000FF00u
#define RSL_SKEW_STAT_LOCK_REF_SHIFT      16u
#define RSL_SKEW_STAT_LOCK_REF_MASK       0x00FF0000u
#define RSL_SKEW_STAT_LAST_SHIFT          24u
#define RSL_SKEW_STAT_LAST_MASK           0xFF000000u
#define RSL_SKEW_STAT_RESET               0x00000000u

#define RSL_DROP_COUNT(c)                 (0x0C0u + 4u * (c))
#define RSL_DROP_COUNT_RESET              0x00000000u

/* Per channel c and lane k; the active sets share the shadow layout */
#define RSL_COEF(c, k)                    (0x100u + 4u * (8u * (c) + (k)))
#define RSL_COEF_OFFSET_SHIFT             0u
#define RSL_COEF_OFFSET_MASK              0x000003FFu
#define RSL_COEF_GAIN_SHIFT               16u
#define RSL_COEF_GAIN_MASK                0xFFFF0000u
#define RSL_COEF_RESET                    0x40000000u
#define RSL_GAIN_UNITY                    16384u

/* Tap coefficient s_k, 12-bit two's complement in units of 2^-18 */
#define RSL_TAP(c, k)                     (0x180u + 4u * (8u * (c) + (k)))
#define RSL_TAP_TAP_SHIFT                 0u
#define RSL_TAP_TAP_MASK                  0x00000FFFu
#define RSL_TAP_RESET                     0x00000000u

#define RSL_COEF_ACTIVE(c, k)             (0x200u + 4u * (8u * (c) + (k)))

#define RSL_TAP_ACTIVE(c, k)              (0x280u + 4u * (8u * (c) + (k)))
#define RSL_TAP_ACTIVE_TAP_SHIFT          0u
#define RSL_TAP_ACTIVE_TAP_MASK           0x00000FFFu

#define RSL_TRIM(c, k)                    (0x300u + 4u * (8u * (c) + (k)))
#define RSL_TRIM_CODE_SHIFT               0u
#define RSL_TRIM_CODE_MASK                0x000000FFu
#define RSL_TRIM_RESET                    0x00000080u

#define RSL_TRIM_ACTIVE(c, k)             (0x380u + 4u * (8u * (c) + (k)))
#define RSL_TRIM_ACTIVE_CODE_SHIFT        0u
#define RSL_TRIM_ACTIVE_CODE_MASK         0x000000FFu

/* Calibration group g */
#define RSL_CAL_BASE(g)                   (0x400u + 0x40u * (g))

#define RSL_CAL_CTRL(g)                   (RSL_CAL_BASE(g) + 0x00u)
#define RSL_CAL_CTRL_ENABLE_SHIFT         0u
#define RSL_CAL_CTRL_ENABLE_MASK          0x00000001u
#define RSL_CAL_CTRL_HOLD_SHIFT           1u
#define RSL_CAL_CTRL_HOLD_MASK            0x00000002u
#define RSL_CAL_CTRL_WINDOW_LOG2_M10_SHIFT 4u
#define RSL_CAL_CTRL_WINDOW_LOG2_M10_MASK 0x000000F0u
#define RSL_CAL_CTRL_TRACK_INTERVAL_SHIFT 8u
#define RSL_CAL_CTRL_TRACK_INTERVAL_MASK  0x0000FF00u
#define RSL_CAL_CTRL_OFFSET_EN_SHIFT      16u
#define RSL_CAL_CTRL_OFFSET_EN_MASK       0x00010000u
#define RSL_CAL_CTRL_GAIN_EN_SHIFT        17u
#define RSL_CAL_CTRL_GAIN_EN_MASK         0x00020000u
#define RSL_CAL_CTRL_SKEW_EN_SHIFT        18u
#define RSL_CAL_CTRL_SKEW_EN_MASK         0x00040000u
#define RSL_CAL_CTRL_TAP_EN_SHIFT         19u
#define RSL_CAL_CTRL_TAP_EN_MASK          0x00080000u
#define RSL_CAL_CTRL_RESET                0x00071000u

/* Gear step tables: gear n in byte n */
#define RSL_CAL_GEAR_SHIFT(n)             (8u * (n))
#define RSL_CAL_GEAR_MASK(n)              (0xFFu << (8u * (n)))

#define RSL_CAL_GEAR_OFFSET(g)            (RSL_CAL_BASE(g) + 0x04u)
#define RSL_CAL_GEAR_OFFSET_RESET         0x01020410u
#define RSL_CAL_GEAR_GAIN(g)              (RSL_CAL_BASE(g) + 0x08u)
#define RSL_CAL_GEAR_GAIN_RESET           0x01041040u
#define RSL_CAL_GEAR_SKEW(g)              (RSL_CAL_BASE(g) + 0x0Cu)
#define RSL_CAL_GEAR_SKEW_RESET           0x01020408u

#define RSL_CAL_REVERSALS(g)              (RSL_CAL_BASE(g) + 0x10u)
#define RSL_CAL_REVERSALS_SHIFT_SHIFT     0u
#define RSL_CAL_REVERSALS_SHIFT_MASK      0x000000FFu
#define RSL_CAL_REVERSALS_CONVERGE_SHIFT  8u
#define RSL_CAL_REVERSALS_CONVERGE_MASK   0x0000FF00u
#define RSL_CAL_REVERSALS_SKEW_AVERAGE_SHIFT 16u
#define RSL_CAL_REVERSALS_SKEW_AVERAGE_MASK  0x000F0000u
#define RSL_CAL_REVERSALS_RESET           0x00020804u

#define RSL_CAL_QUAL_OVR(g)               (RSL_CAL_BASE(g) + 0x14u)
#define RSL_CAL_QUAL_OVR_COUNT_SHIFT      0u
#define RSL_CAL_QUAL_OVR_COUNT_MASK       0x0000FFFFu
#define RSL_CAL_QUAL_OVR_RESET            0x00000010u

#define RSL_CAL_QUAL_POWER(g)             (RSL_CAL_BASE(g) + 0x18u)
#define RSL_CAL_QUAL_POWER_MEAN_SQUARE_SHIFT 0u
#define RSL_CAL_QUAL_POWER_MEAN_SQUARE_MASK  0xFFFFFFFFu
#define RSL_CAL_QUAL_POWER_RESET          0x00000100u

#define RSL_CAL_QUAL_TONE(g)              (RSL_CAL_BASE(g) + 0x1Cu)
#define RSL_CAL_QUAL_TONE_C_SHIFT         0u
#define RSL_CAL_QUAL_TONE_C_MASK          0x0000FFFFu
#define RSL_CAL_QUAL_TONE_RESET           0x0000FFDFu

#define RSL_CAL_TRIM_CTRL(g)              (RSL_CAL_BASE(g) + 0x20u)
#define RSL_CAL_TRIM_CTRL_CENTER_SHIFT    0u
#define RSL_CAL_TRIM_CTRL_CENTER_MASK     0x000000FFu
#define RSL_CAL_TRIM_CTRL_MIN_SHIFT       8u
#define RSL_CAL_TRIM_CTRL_MIN_MASK        0x0000FF00u
#define RSL_CAL_TRIM_CTRL_MAX_SHIFT       16u
#define RSL_CAL_TRIM_CTRL_MAX_MASK        0x00FF0000u
#define RSL_CAL_TRIM_CTRL_ACK_TIMEOUT_SHIFT 24u
#define RSL_CAL_TRIM_CTRL_ACK_TIMEOUT_MASK  0xFF000000u
#define RSL_CAL_TRIM_CTRL_RESET           0x10FF0080u

#define RSL_CAL_STATUS(g)                 (RSL_CAL_BASE(g) + 0x24u)
#define RSL_CAL_STATUS_STATE_SHIFT        0u
#define RSL_CAL_STATUS_STATE_MASK         0x00000003u
#define RSL_CAL_STATUS_GEAR_OFFSET_SHIFT  2u
#define RSL_CAL_STATUS_GEAR_OFFSET_MASK   0x0000000Cu
#define RSL_CAL_STATUS_GEAR_GAIN_SHIFT    4u
#define RSL_CAL_STATUS_GEAR_GAIN_MASK     0x00000030u
#define RSL_CAL_STATUS_GEAR_SKEW_SHIFT    6u
#define RSL_CAL_STATUS_GEAR_SKEW_MASK     0x000000C0u
#define RSL_CAL_STATUS_FROZEN_SHIFT       8u
#define RSL_CAL_STATUS_FROZEN_MASK        0x00000100u
#define RSL_CAL_STATUS_FREEZE_REASON_SHIFT 9u
#define RSL_CAL_STATUS_FREEZE_REASON_MASK  0x00000E00u
#define RSL_CAL_STATUS_CONVERGED_SHIFT    12u
#define RSL_CAL_STATUS_CONVERGED_MASK     0x00001000u
#define RSL_CAL_STATUS_SET_TRACK_SHIFT    13u
#define RSL_CAL_STATUS_SET_TRACK_MASK     0x00006000u
#define RSL_CAL_STATUS_SET_RUNNING_SHIFT  16u
#define RSL_CAL_STATUS_SET_RUNNING_MASK   0x00030000u
#define RSL_CAL_STATUS_SET_LATE_SHIFT     20u
#define RSL_CAL_STATUS_SET_LATE_MASK      0x00300000u
#define RSL_CAL_STATUS_GEAR_TAP_SHIFT     22u
#define RSL_CAL_STATUS_GEAR_TAP_MASK      0x00C00000u

#define RSL_CAL_STATE_IDLE                0u
#define RSL_CAL_STATE_ACQUIRE             1u
#define RSL_CAL_STATE_TRACK               2u
#define RSL_CAL_STATE_HOLD                3u

#define RSL_CAL_WINDOWS(g)                (RSL_CAL_BASE(g) + 0x28u)
#define RSL_CAL_WINDOWS_RESET             0x00000000u

/* Bandwidth loop, tap steps and clamp in units of 2^-18 */
#define RSL_CAL_GEAR_TAP(g)               (RSL_CAL_BASE(g) + 0x2Cu)
#define RSL_CAL_GEAR_TAP_RESET            0x01020408u

#define RSL_CAL_TAP_CTRL(g)               (RSL_CAL_BASE(g) + 0x30u)
#define RSL_CAL_TAP_CTRL_CLAMP_SHIFT      0u
#define RSL_CAL_TAP_CTRL_CLAMP_MASK       0x000007FFu
#define RSL_CAL_TAP_CTRL_SPREAD_SHIFT     16u
#define RSL_CAL_TAP_CTRL_SPREAD_MASK      0x00FF0000u
#define RSL_CAL_TAP_CTRL_RESET            0x00100200u

#endif /* RSL_REGS_H */
