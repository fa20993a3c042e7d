/* Kecskemet-LRP register map */
#ifndef KL_REGS_H
#define KL_REGS_H

/* Register offsets from the block base, in bytes */
#define KL_CTRL_OFFSET            0x000u
#define KL_STATUS_OFFSET          0x004u
#define KL_BUILD_OFFSET           0x008u
#define KL_IRQ_STATUS_OFFSET      0x00Cu
#define KL_IRQ_ENABLE_OFFSET      0x010u
#define KL_FRAME_COUNT_OFFSET     0x014u
#define KL_OVERRUN_COUNT_OFFSET   0x018u
#define KL_MISSING_COUNT_OFFSET   0x01Cu
#define KL_DUP_COUNT_OFFSET       0x020u
#define KL_ID_ERROR_COUNT_OFFSET  0x024u
#define KL_FOG_COUNT_OFFSET       0x028u
#define KL_RAIN_COUNT_OFFSET      0x02Cu
#define KL_LAST_FRAME_OFFSET      0x030u
#define KL_FRAME_CFG_OFFSET       0x040u
#define KL_WINDOW_OFFSET          0x044u
#define KL_HOT_CFG_OFFSET         0x048u
#define KL_SHOT_CFG_OFFSET        0x04Cu
#define KL_PILEUP_CFG_OFFSET      0x050u
#define KL_TAPS_OFFSET            0x054u
#define KL_FILTER_OFFSET          0x058u
#define KL_MIN_HEIGHT_OFFSET      0x05Cu
#define KL_NOISE_MIN_OFFSET       0x060u
#define KL_CLASS_CFG_OFFSET       0x064u
#define KL_WEATHER_CFG_OFFSET     0x068u
#define KL_RANGE_CFG_OFFSET       0x06Cu
#define KL_SNAP_CFG_OFFSET        0x070u
#define KL_DETECT_CFG_OFFSET      0x074u

/* Drop counters: lane 0 to 15, reason 0 to 4 */
#define KL_DROP_BASE_OFFSET       0x100u
#define KL_DROP_LANE_STRIDE       32u
#define KL_DROP_REASON_STRIDE     4u
#define KL_DROP_OFFSET(lane, reason) \
  (KL_DROP_BASE_OFFSET + KL_DROP_LANE_STRIDE * (unsigned)(lane) + \
   KL_DROP_REASON_STRIDE * (unsigned)(reason))
#define KL_LANES                  16u
#define KL_DROP_REASONS           5u
#define KL_DROP_PARITY            0u
#define KL_DROP_WINDOW            1u
#define KL_DROP_HOT               2u
#define KL_DROP_OVERRUN           3u
#define KL_DROP_FIFO              4u

/* Reset values */
#define KL_CTRL_RESET             0x00000000u
#define KL_STATUS_RESET           0x00000000u
#define KL_IRQ_STATUS_RESET       0x00000000u
#define KL_IRQ_ENABLE_RESET       0x00000000u
#define KL_FRAME_COUNT_RESET      0x00000000u
#define KL_OVERRUN_COUNT_RESET    0x00000000u
#define KL_MISSING_COUNT_RESET    0x00000000u
#define KL_DUP_COUNT_RESET        0x00000000u
#define KL_ID_ERROR_COUNT_RESET   0x00000000u
#define KL_FOG_COUNT_RESET        0x00000000u
#define KL_RAIN_COUNT_RESET       0x00000000u
#define KL_LAST_FRAME_RESET       0x00000000u
#define KL_FRAME_CFG_RESET        0x02BC0040u
#define KL_WINDOW_RESET           0x07FF0000u
#define KL_HOT_CFG_RESET          0x00000000u
#define KL_SHOT_CFG_RESET         0x00010004u
#define KL_PILEUP_CFG_RESET       0x00000008u
#define KL_TAPS_RESET             0x01030301u
#define KL_FILTER_RESET           0xC0304003u
#define KL_MIN_HEIGHT_RESET       0x00000030u
#define KL_NOISE_MIN_RESET        0x00000010u
#define KL_CLASS_CFG_RESET        0xA0500C06u
#define KL_WEATHER_CFG_RESET      0x0004014Du
#define KL_RANGE_CFG_RESET        0xFFF895E5u
#define KL_SNAP_CFG_RESET         0x00000000u
#define KL_DETECT_CFG_RESET       0x00000008u
#define KL_DROP_RESET             0x00000000u

/* BUILD is fixed by the build: the default build has every option, the minimal build none */
#define KL_BUILD_DEFAULT          0x08001007u
#define KL_BUILD_MINIMAL          0x08001000u

/* CTRL */
#define KL_CTRL_ENABLE_SHIFT      0u
#define KL_CTRL_ENABLE_MASK       0x00000001u
#define KL_CTRL_STAT_CLEAR_SHIFT  1u
#define KL_CTRL_STAT_CLEAR_MASK   0x00000002u

/* STATUS */
#define KL_STATUS_INIT_DONE_SHIFT   0u
#define KL_STATUS_INIT_DONE_MASK    0x00000001u
#define KL_STATUS_FRAME_OPEN_SHIFT  1u
#define KL_STATUS_FRAME_OPEN_MASK   0x00000002u
#define KL_STATUS_PROCESSING_SHIFT  2u
#define KL_STATUS_PROCESSING_MASK   0x00000004u
#define KL_STATUS_TOKENS_SHIFT      4u
#define KL_STATUS_TOKENS_MASK       0x000000F0u

/* BUILD */
#define KL_BUILD_PILEUP_EN_SHIFT    0u
#define KL_BUILD_PILEUP_EN_MASK     0x00000001u
#define KL_BUILD_WEATHER_EN_SHIFT   1u
#define KL_BUILD_WEATHER_EN_MASK    0x00000002u
#define KL_BUILD_SNAPSHOT_EN_SHIFT  2u
#define KL_BUILD_SNAPSHOT_EN_MASK   0x00000004u
#define KL_BUILD_LANES_SHIFT        8u
#define KL_BUILD_LANES_MASK         0x00001F00u
#define KL_BUILD_BINS_SHIFT         16u
#define KL_BUILD_BINS_MASK          0x0FFF0000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define KL_IRQ_FRAME_DONE_SHIFT     0u
#define KL_IRQ_FRAME_DONE_MASK      0x00000001u
#define KL_IRQ_OVERRUN_SHIFT        1u
#define KL_IRQ_OVERRUN_MASK         0x00000002u
#define KL_IRQ_PARITY_SHIFT         2u
#define KL_IRQ_PARITY_MASK          0x00000004u
#define KL_IRQ_HOT_SHIFT            3u
#define KL_IRQ_HOT_MASK             0x00000008u
#define KL_IRQ_SHOT_ID_SHIFT        4u
#define KL_IRQ_SHOT_ID_MASK         0x00000010u
#define KL_IRQ_SATURATION_SHIFT     5u
#define KL_IRQ_SATURATION_MASK      0x00000020u
#define KL_IRQ_SNAPSHOT_SHIFT       6u
#define KL_IRQ_SNAPSHOT_MASK        0x00000040u
#define KL_IRQ_ALL_MASK             0x0000007Fu

/* Statistics counters, DROP included, saturate at KL_COUNT_MAX */
#define KL_COUNT_SHIFT              0u
#define KL_COUNT_MASK               0x00000FFFu
#define KL_COUNT_MAX                4095u

/* LAST_FRAME */
#define KL_LAST_FRAME_SHIFT         0u
#define KL_LAST_FRAME_MASK          0x0000FFFFu

/* FRAME_CFG */
#define KL_FRAME_CFG_SHOTS_PER_FRAME_SHIFT  0u
#define KL_FRAME_CFG_SHOTS_PER_FRAME_MASK   0x000001FFu
#define KL_FRAME_CFG_SHOTS_PER_FRAME_MIN    1u
#define KL_FRAME_CFG_SHOTS_PER_FRAME_MAX    400u
#define KL_FRAME_CFG_LISTEN_TIMEOUT_SHIFT   16u
#define KL_FRAME_CFG_LISTEN_TIMEOUT_MASK    0xFFFF0000u

/* WINDOW */
#define KL_WINDOW_BLANK_END_SHIFT     0u
#define KL_WINDOW_BLANK_END_MASK      0x000007FFu
#define KL_WINDOW_RANGE_LIMIT_SHIFT   16u
#define KL_WINDOW_RANGE_LIMIT_MASK    0x07FF0000u

/* HOT_CFG */
#define KL_HOT_CFG_HOT_LIMIT_SHIFT    0u
#define KL_HOT_CFG_HOT_LIMIT_MASK     0x0000FFFFu

/* SHOT_CFG */
#define KL_SHOT_CFG_SKIP_MAX_SHIFT    0u
#define KL_SHOT_CFG_SKIP_MAX_MASK     0x000000FFu
#define KL_SHOT_CFG_SPAD_COUNT_SHIFT  16u
#define KL_SHOT_CFG_SPAD_COUNT_MASK   0x001F0000u
#define KL_SHOT_CFG_SPAD_COUNT_MIN    1u
#define KL_SHOT_CFG_SPAD_COUNT_MAX    16u

/* PILEUP_CFG */
#define KL_PILEUP_CFG_PILEUP_DMIN_SHIFT  0u
#define KL_PILEUP_CFG_PILEUP_DMIN_MASK   0x0000FFFFu

/* TAPS */
#define KL_TAPS_TAP0_SHIFT            0u
#define KL_TAPS_TAP0_MASK             0x000000FFu
#define KL_TAPS_TAP1_SHIFT            8u
#define KL_TAPS_TAP1_MASK             0x0000FF00u
#define KL_TAPS_TAP2_SHIFT            16u
#define KL_TAPS_TAP2_MASK             0x00FF0000u
#define KL_TAPS_TAP3_SHIFT            24u
#define KL_TAPS_TAP3_MASK             0xFF000000u

/* FILTER, each K in UQ4.4 */
#define KL_FILTER_SHIFT_SHIFT         0u
#define KL_FILTER_SHIFT_MASK          0x0000000Fu
#define KL_FILTER_THR_K_SHIFT         8u
#define KL_FILTER_THR_K_MASK          0x0000FF00u
#define KL_FILTER_PROM_K_SHIFT        16u
#define KL_FILTER_PROM_K_MASK         0x00FF0000u
#define KL_FILTER_KEEP_K_SHIFT        24u
#define KL_FILTER_KEEP_K_MASK         0xFF000000u

/* MIN_HEIGHT and NOISE_MIN, UQ16.4 */
#define KL_MIN_HEIGHT_SHIFT           0u
#define KL_MIN_HEIGHT_MASK            0x000FFFFFu
#define KL_NOISE_MIN_SHIFT            0u
#define KL_NOISE_MIN_MASK             0x000FFFFFu

/* CLASS_CFG, ratios in UQ4.4 */
#define KL_CLASS_CFG_HARD_WIDTH_SHIFT  0u
#define KL_CLASS_CFG_HARD_WIDTH_MASK   0x0000003Fu
#define KL_CLASS_CFG_SOFT_WIDTH_SHIFT  8u
#define KL_CLASS_CFG_SOFT_WIDTH_MASK   0x00003F00u
#define KL_CLASS_CFG_HARD_RATIO_SHIFT  16u
#define KL_CLASS_CFG_HARD_RATIO_MASK   0x00FF0000u
#define KL_CLASS_CFG_SOFT_RATIO_SHIFT  24u
#define KL_CLASS_CFG_SOFT_RATIO_MASK   0xFF000000u

/* WEATHER_CFG */
#define KL_WEATHER_CFG_NEAR_BIN_SHIFT  0u
#define KL_WEATHER_CFG_NEAR_BIN_MASK   0x000007FFu
#define KL_WEATHER_CFG_FOG_K_SHIFT     16u
#define KL_WEATHER_CFG_FOG_K_MASK      0x001F0000u
#define KL_WEATHER_CFG_FOG_K_MIN       1u
#define KL_WEATHER_CFG_FOG_K_MAX       16u

/* RANGE_CFG, RANGE_SCALE in UQ9.7 and RANGE_OFFSET signed Q11.4 */
#define KL_RANGE_CFG_RANGE_SCALE_SHIFT   0u
#define KL_RANGE_CFG_RANGE_SCALE_MASK    0x0000FFFFu
#define KL_RANGE_CFG_RANGE_OFFSET_SHIFT  16u
#define KL_RANGE_CFG_RANGE_OFFSET_MASK   0xFFFF0000u

/* SNAP_CFG */
#define KL_SNAP_CFG_PIXEL_SHIFT       0u
#define KL_SNAP_CFG_PIXEL_MASK        0x0000000Fu
#define KL_SNAP_CFG_ENABLE_SHIFT      8u
#define KL_SNAP_CFG_ENABLE_MASK       0x00000100u

/* DETECT_CFG */
#define KL_DETECT_CFG_BASE_HALF_SHIFT  0u
#define KL_DETECT_CFG_BASE_HALF_MASK   0x0000003Fu
#define KL_DETECT_CFG_BASE_HALF_MIN    1u
#define KL_DETECT_CFG_BASE_HALF_MAX    32u

/* Coded-shot correlator kl_xcorr, a separate APB slave: offsets from its base, in bytes */
#define KL_XC_CTRL_OFFSET             0x000u
#define KL_XC_STATUS_OFFSET           0x004u
#define KL_XC_IRQ_STATUS_OFFSET       0x008u
#define KL_XC_IRQ_ENABLE_OFFSET       0x00Cu
#define KL_XC_MON_CFG_OFFSET          0x010u
#define KL_XC_SHOT_COUNT_OFFSET       0x014u
#define KL_XC_MON_COUNT_OFFSET        0x018u
#define KL_XC_MON_PEAK_OFFSET         0x020u
#define KL_XC_MON_MEAN_OFFSET         0x024u
#define KL_XC_MON_TOTAL_A_OFFSET      0x028u
#define KL_XC_MON_TOTAL_B_OFFSET      0x02Cu
#define KL_XC_MON_SHOTS_OFFSET        0x030u

/* Lane counters, lane 0 to 15, and code table entries, 0 to 255 */
#define KL_XC_LANES                   16u
#define KL_XC_FWD_BASE_OFFSET         0x100u
#define KL_XC_EARLY_BASE_OFFSET       0x140u
#define KL_XC_LANE_STRIDE             4u
#define KL_XC_FWD_OFFSET(lane) \
  (KL_XC_FWD_BASE_OFFSET + KL_XC_LANE_STRIDE * (unsigned)(lane))
#define KL_XC_EARLY_OFFSET(lane) \
  (KL_XC_EARLY_BASE_OFFSET + KL_XC_LANE_STRIDE * (unsigned)(lane))
#define KL_XC_CODE_ENTRIES            256u
#define KL_XC_TABLE_BASE_OFFSET       0x400u
#define KL_XC_TABLE_STRIDE            4u
#define KL_XC_TABLE_OFFSET(entry) \
  (KL_XC_TABLE_BASE_OFFSET + KL_XC_TABLE_STRIDE * (unsigned)(entry))

/* Reset values */
#define KL_XC_CTRL_RESET              0x00000000u
#define KL_XC_STATUS_RESET            0x00000000u
#define KL_XC_IRQ_STATUS_RESET        0x00000000u
#define KL_XC_IRQ_ENABLE_RESET        0x00000000u
#define KL_XC_MON_CFG_RESET           0x00604040u
#define KL_XC_SHOT_COUNT_RESET        0x00000000u
#define KL_XC_MON_COUNT_RESET         0x00000000u
#define KL_XC_MON_PEAK_RESET          0x00000000u
#define KL_XC_MON_MEAN_RESET          0x00000000u
#define KL_XC_MON_TOTAL_A_RESET       0x00000000u
#define KL_XC_MON_TOTAL_B_RESET       0x00000000u
#define KL_XC_MON_SHOTS_RESET         0x00000000u
#define KL_XC_FWD_RESET               0x00000000u
#define KL_XC_EARLY_RESET             0x00000000u
#define KL_XC_TABLE_RESET             0x00000000u

/* CTRL. SPAN is log2 of the span in ns, and 11 to 15 act as 10. SEQ_CLEAR and STAT_CLEAR read 0 */
#define KL_XC_CTRL_CODE_EN_SHIFT      0u
#define KL_XC_CTRL_CODE_EN_MASK       0x00000001u
#define KL_XC_CTRL_MON_EN_SHIFT       1u
#define KL_XC_CTRL_MON_EN_MASK        0x00000002u
#define KL_XC_CTRL_SPAN_SHIFT         4u
#define KL_XC_CTRL_SPAN_MASK          0x000000F0u
#define KL_XC_CTRL_SPAN_MAX           10u
#define KL_XC_CTRL_SEQ_CLEAR_SHIFT    8u
#define KL_XC_CTRL_SEQ_CLEAR_MASK     0x00000100u
#define KL_XC_CTRL_STAT_CLEAR_SHIFT   9u
#define KL_XC_CTRL_STAT_CLEAR_MASK    0x00000200u

/* STATUS */
#define KL_XC_STATUS_INDEX_SHIFT        0u
#define KL_XC_STATUS_INDEX_MASK         0x000000FFu
#define KL_XC_STATUS_NEXT_DELAY_SHIFT   8u
#define KL_XC_STATUS_NEXT_DELAY_MASK    0x0003FF00u
#define KL_XC_STATUS_WINDOW_OPEN_SHIFT  20u
#define KL_XC_STATUS_WINDOW_OPEN_MASK   0x00100000u
#define KL_XC_STATUS_FLAG_SHIFT         21u
#define KL_XC_STATUS_FLAG_MASK          0x00200000u
#define KL_XC_STATUS_UNDECIDED_SHIFT    22u
#define KL_XC_STATUS_UNDECIDED_MASK     0x00400000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define KL_XC_IRQ_INTERFERENCE_SHIFT  0u
#define KL_XC_IRQ_INTERFERENCE_MASK   0x00000001u
#define KL_XC_IRQ_WINDOW_SHIFT        1u
#define KL_XC_IRQ_WINDOW_MASK         0x00000002u
#define KL_XC_IRQ_SATURATION_SHIFT    2u
#define KL_XC_IRQ_SATURATION_MASK     0x00000004u
#define KL_XC_IRQ_EARLY_SHIFT         3u
#define KL_XC_IRQ_EARLY_MASK          0x00000008u
#define KL_XC_IRQ_UNDECIDED_SHIFT     4u
#define KL_XC_IRQ_UNDECIDED_MASK      0x00000010u
#define KL_XC_IRQ_ALL_MASK            0x0000001Fu

/* MON_CFG: WINDOW in shots (0 acts as 1), K in UQ4.4, MIN in counts */
#define KL_XC_MON_CFG_WINDOW_SHIFT    0u
#define KL_XC_MON_CFG_WINDOW_MASK     0x000000FFu
#define KL_XC_MON_CFG_K_SHIFT         8u
#define KL_XC_MON_CFG_K_MASK          0x0000FF00u
#define KL_XC_MON_CFG_MIN_SHIFT       16u
#define KL_XC_MON_CFG_MIN_MASK        0x0FFF0000u

/* SHOT_COUNT, both halves of MON_COUNT, FWD and EARLY saturate at KL_XC_COUNT_MAX */
#define KL_XC_COUNT_SHIFT             0u
#define KL_XC_COUNT_MASK              0x0000FFFFu
#define KL_XC_COUNT_MAX               65535u
#define KL_XC_MON_COUNT_ENDED_SHIFT   0u
#define KL_XC_MON_COUNT_ENDED_MASK    0x0000FFFFu
#define KL_XC_MON_COUNT_FLAGGED_SHIFT 16u
#define KL_XC_MON_COUNT_FLAGGED_MASK  0xFFFF0000u

/* MON_PEAK: largest per-bin minimum of the two shot sets in the last window, and its bin */
#define KL_XC_MON_PEAK_SHIFT          0u
#define KL_XC_MON_PEAK_MASK           0x00000FFFu
#define KL_XC_MON_PEAK_BIN_SHIFT      16u
#define KL_XC_MON_PEAK_BIN_MASK       0x00FF0000u
#define KL_XC_MON_BINS                192u

/* MON_MEAN: mean of the per-bin minima and the peak's excess over it */
#define KL_XC_MON_MEAN_SHIFT          0u
#define KL_XC_MON_MEAN_MASK           0x00000FFFu
#define KL_XC_MON_EXCESS_SHIFT        16u
#define KL_XC_MON_EXCESS_MASK         0x0FFF0000u

/* MON_TOTAL_A and MON_TOTAL_B saturate at KL_XC_MON_TOTAL_MAX */
#define KL_XC_MON_TOTAL_SHIFT         0u
#define KL_XC_MON_TOTAL_MASK          0x00FFFFFFu
#define KL_XC_MON_TOTAL_MAX           0x00FFFFFFu

/* MON_SHOTS: shots of each set in the last window */
#define KL_XC_MON_SHOTS_A_SHIFT       0u
#define KL_XC_MON_SHOTS_A_MASK        0x000000FFu
#define KL_XC_MON_SHOTS_B_SHIFT       16u
#define KL_XC_MON_SHOTS_B_MASK        0x00FF0000u

/* CODE_TABLE entry: delay in ns */
#define KL_XC_TABLE_DELAY_SHIFT       0u
#define KL_XC_TABLE_DELAY_MASK        0x000003FFu

/* Eye-safety shot scheduler kl_sched, offsets from its own base */
#define KL_SC_CTRL_OFFSET                 0x000u
#define KL_SC_STATUS_OFFSET               0x004u
#define KL_SC_IRQ_STATUS_OFFSET           0x008u
#define KL_SC_IRQ_ENABLE_OFFSET           0x00Cu
#define KL_SC_FAULT_CAUSE_OFFSET          0x010u
#define KL_SC_PERIOD_OFFSET               0x014u
#define KL_SC_HALF_OFFSET                 0x018u
#define KL_SC_PERIOD_COUNT_OFFSET         0x01Cu
#define KL_SC_T_MIN_OFFSET                0x020u
#define KL_SC_T_MAX_OFFSET                0x024u
#define KL_SC_T_JUMP_OFFSET               0x028u
#define KL_SC_DUTY_TOL_OFFSET             0x02Cu
#define KL_SC_EDGE_TIMEOUT_OFFSET         0x030u
#define KL_SC_TRACK_OFFSET                0x034u
#define KL_SC_OFFSET_OFFSET               0x040u
#define KL_SC_SLOT_MIN_OFFSET             0x044u
#define KL_SC_FRAME_SHOTS_OFFSET          0x048u
#define KL_SC_WINDOWS_OFFSET              0x04Cu
#define KL_SC_PULSE_ENERGY_OFFSET         0x050u
#define KL_SC_REFILL_PERIOD_OFFSET        0x054u
#define KL_SC_REGION_CAP_OFFSET           0x058u
#define KL_SC_REGION_REFILL_OFFSET        0x05Cu
#define KL_SC_GLOBAL_CAP_OFFSET           0x060u
#define KL_SC_GLOBAL_REFILL_OFFSET        0x064u
#define KL_SC_LANDING_LEAD_OFFSET         0x068u
#define KL_SC_STROBE_COUNT_OFFSET         0x080u
#define KL_SC_FIRED_COUNT_OFFSET          0x084u
#define KL_SC_DENIED_COUNT_OFFSET         0x088u
#define KL_SC_LATE_COUNT_OFFSET           0x08Cu
#define KL_SC_SPACING_COUNT_OFFSET        0x090u
#define KL_SC_MISSED_COUNT_OFFSET         0x094u
#define KL_SC_FILL_COUNT_OFFSET           0x098u
#define KL_SC_EMIT_COUNT_OFFSET           0x09Cu
#define KL_SC_MISSING_COUNT_OFFSET        0x0A0u
#define KL_SC_UNEXPECTED_COUNT_OFFSET     0x0A4u
#define KL_SC_LOG_OVERFLOW_COUNT_OFFSET   0x0A8u
#define KL_SC_LOG_GROUP_OFFSET            0x0C0u
#define KL_SC_LOG_PHASE_OFFSET            0x0C4u
#define KL_SC_LOG_COUNTS_OFFSET           0x0C8u
#define KL_SC_GLOBAL_CREDIT_OFFSET        0x0E0u
#define KL_SC_REGION_CREDIT_OFFSET(r)     (0x100u + 4u * (unsigned)(r))
#define KL_SC_SEG_LO_OFFSET(i)            (0x800u + 8u * (unsigned)(i))
#define KL_SC_SEG_HI_OFFSET(i)            (0x804u + 8u * (unsigned)(i))
#define KL_SC_REGIONS                     64u
#define KL_SC_SEGMENTS                    128u
#define KL_SC_SLOT_MIN_FLOOR              834u

/* kl_sched CTRL */
#define KL_SC_CTRL_ENABLE                 (1u << 0)
#define KL_SC_CTRL_FAULT_CLEAR            (1u << 1)
#define KL_SC_CTRL_SWAP                   (1u << 2)
#define KL_SC_CTRL_STAT_CLEAR             (1u << 3)
#define KL_SC_CTRL_LOG_POP                (1u << 4)

/* kl_sched STATUS */
#define KL_SC_STATUS_STATE_SHIFT          0u
#define KL_SC_STATUS_STATE_MASK           0x00000003u
#define KL_SC_STATE_OFF                   0u
#define KL_SC_STATE_ACQUIRE               1u
#define KL_SC_STATE_LOCKED                2u
#define KL_SC_STATE_FAULT                 3u
#define KL_SC_STATUS_ACTIVE_BANK          (1u << 2)
#define KL_SC_STATUS_SWAP_PENDING         (1u << 3)
#define KL_SC_STATUS_ARM                  (1u << 4)
#define KL_SC_STATUS_COMPLETING           (1u << 5)
#define KL_SC_STATUS_LOG_LEVEL_SHIFT      8u
#define KL_SC_STATUS_LOG_LEVEL_MASK       0x00001F00u
#define KL_SC_STATUS_GOOD_SHIFT           16u
#define KL_SC_STATUS_GOOD_MASK            0x00FF0000u
#define KL_SC_STATUS_NEXT_ID_SHIFT        24u
#define KL_SC_STATUS_NEXT_ID_MASK         0xFF000000u

/* kl_sched IRQ_STATUS and IRQ_ENABLE */
#define KL_SC_IRQ_FAULT                   (1u << 0)
#define KL_SC_IRQ_LOCK                    (1u << 1)
#define KL_SC_IRQ_MISSING                 (1u << 2)
#define KL_SC_IRQ_UNEXPECTED              (1u << 3)
#define KL_SC_IRQ_DENIED                  (1u << 4)
#define KL_SC_IRQ_SKIP                    (1u << 5)
#define KL_SC_IRQ_LOG                     (1u << 6)
#define KL_SC_IRQ_LOG_OVERFLOW            (1u << 7)
#define KL_SC_IRQ_SATURATION              (1u << 8)

/* kl_sched FAULT_CAUSE */
#define KL_SC_FAULT_RANGE                 (1u << 0)
#define KL_SC_FAULT_JUMP                  (1u << 1)
#define KL_SC_FAULT_DUTY                  (1u << 2)
#define KL_SC_FAULT_STALL                 (1u << 3)
#define KL_SC_FAULT_MIRROR_OK             (1u << 4)
#define KL_SC_FAULT_UNEXPECTED            (1u << 5)

/* kl_sched period registers and TRACK */
#define KL_SC_PERIOD_MASK                 0x07FFFFFFu
#define KL_SC_TRACK_BLANK_SHIFT           0u
#define KL_SC_TRACK_BLANK_MASK            0x0000FFFFu
#define KL_SC_TRACK_LOCK_PERIODS_SHIFT    16u
#define KL_SC_TRACK_LOCK_PERIODS_MASK     0x00FF0000u

/* kl_sched WINDOWS and LANDING_LEAD */
#define KL_SC_WINDOWS_EMIT_SHIFT          0u
#define KL_SC_WINDOWS_EMIT_MASK           0x00000FFFu
#define KL_SC_WINDOWS_LANDING_SHIFT       16u
#define KL_SC_WINDOWS_LANDING_MASK        0x0FFF0000u
#define KL_SC_LANDING_LEAD_SHIFT          0u
#define KL_SC_LANDING_LEAD_MASK           0x00000FFFu

/* kl_sched frame log head */
#define KL_SC_LOG_GROUP_GROUP_MASK        0x0000FFFFu
#define KL_SC_LOG_GROUP_PERIOD_SHIFT      16u
#define KL_SC_LOG_GROUP_PERIOD_MASK       0xFFFF0000u
#define KL_SC_LOG_PHASE_MASK              0x00FFFFFFu
#define KL_SC_LOG_PHASE_VALID             (1u << 31)
#define KL_SC_LOG_FIRED_SHIFT             0u
#define KL_SC_LOG_FIRED_MASK              0x000003FFu
#define KL_SC_LOG_DENIED_SHIFT            10u
#define KL_SC_LOG_DENIED_MASK             0x000FFC00u
#define KL_SC_LOG_FILLED_SHIFT            20u
#define KL_SC_LOG_FILLED_MASK             0x3FF00000u
#define KL_SC_LOG_END_SHIFT               30u
#define KL_SC_LOG_END_MASK                0xC0000000u

/* kl_sched segment entry */
#define KL_SC_SEG_START_MASK              0x00FFFFFFu
#define KL_SC_SEG_REGION_SHIFT            24u
#define KL_SC_SEG_REGION_MASK             0x3F000000u
#define KL_SC_SEG_FIRE                    (1u << 30)
#define KL_SC_SEG_LAST                    (1u << 31)
#define KL_SC_SEG_STEP_MASK               0x00FFFFFFu

#endif /* KL_REGS_H */
