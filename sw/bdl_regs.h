/* Register map of the Badalona-TIADC calibration engine. */
#ifndef BDL_REGS_H
#define BDL_REGS_H

#define BDL_ID_VALUE 0x42444C01u
#define BDL_LANES 16u

/* CONTROL AND STATUS */
#define BDL_ID 0x000u
#define BDL_VARIANT 0x004u
#define BDL_CTRL 0x008u
#define BDL_STATUS 0x00Cu
#define BDL_IRQ_EN 0x010u
#define BDL_WINDOW_COUNT 0x014u
#define BDL_L_APPLY 0x018u

#define BDL_VARIANT_TRIM_ONLY (1u << 0)
#define BDL_CTRL_CAL_RESTART (1u << 0)

/* TIMEBASE */
#define BDL_TB_COUNT_LO 0x020u
#define BDL_TB_COUNT_HI 0x024u
#define BDL_SYSREF_CTRL 0x028u
#define BDL_SYSREF_PERIOD 0x02Cu
#define BDL_RELOAD_LO 0x030u
#define BDL_RELOAD_HI 0x034u
#define BDL_SYSREF_CAPT_LO 0x038u
#define BDL_SYSREF_CAPT_HI 0x03Cu
#define BDL_MARKER_SHIFT 0x040u

#define BDL_SYSREF_MODE_OFF 0u
#define BDL_SYSREF_MODE_ONE_SHOT 1u
#define BDL_SYSREF_MODE_CONTINUOUS 2u
#define BDL_SYSREF_MODE_MASK 0x3u
#define BDL_SYSREF_ARM (1u << 4)

/* COMMITS */
#define BDL_COMMIT_N_LO 0x050u
#define BDL_COMMIT_N_HI 0x054u
#define BDL_COMMIT_CTRL 0x058u
#define BDL_DIRTY_OFS 0x060u
#define BDL_DIRTY_GAIN 0x064u
#define BDL_DIRTY_SKEW 0x068u
#define BDL_DIRTY_DTC 0x06Cu
#define BDL_DIRTY_CFG 0x070u

#define BDL_COMMIT_ARM (1u << 0)
#define BDL_COMMIT_NOW (1u << 1)
#define BDL_COMMIT_CANCEL (1u << 2)
#define BDL_COMMIT_ARMED (1u << 0)
#define BDL_COMMIT_FIRED (1u << 1)
#define BDL_COMMIT_STOPPED (1u << 2)
#define BDL_COMMIT_MIN_LEAD 1024u

/* OUT-OF-BAND SOLVER STATUS */
#define BDL_GUARD_COUNT 0x074u
#define BDL_SOLVER_STATUS 0x078u
#define BDL_SOLVER_FALLBACK(m) (1u << (m)) /* pattern m = 1 to 8 */
#define BDL_SOLVER_FALLBACK_MASK 0x1FEu
#define BDL_SOLVER_HELD(lane) (1u << (16u + (lane)))
#define BDL_SOLVER_HELD_MASK 0xFFFF0000u

/* CALIBRATION CONFIGURATION, SHADOWED */
#define BDL_CAL_CTRL 0x080u
#define BDL_OFS_STEP 0x084u
#define BDL_OFS_GEAR 0x088u
#define BDL_GAIN_STEP 0x08Cu
#define BDL_GAIN_GEAR 0x090u
#define BDL_SKEW_STEP 0x094u
#define BDL_SKEW_GEAR 0x098u
#define BDL_PWR_FLOOR 0x09Cu
#define BDL_QUAL_SHIFT 0x0A0u
#define BDL_MEAN_SPREAD 0x0A4u
#define BDL_OFS_DELTA 0x0A8u
#define BDL_TRIM_WIN 0x0ACu
#define BDL_TRIM_Q 0x0B0u
#define BDL_TRIM_HOLD 0x0B4u
#define BDL_SOLVER_CFG 0x0B8u
#define BDL_CFG_DIRTY_BIT(offset) (((offset) - BDL_CAL_CTRL) / 4u)

#define BDL_CAL_OFS_EN (1u << 0)
#define BDL_CAL_GAIN_EN (1u << 1)
#define BDL_CAL_SKEW_EN (1u << 2)
#define BDL_CAL_TRIM_EN (1u << 3)
#define BDL_CAL_DC_REMOVE (1u << 4)
#define BDL_CAL_MODE(mode) (((mode) & 0x3u) << 5)
#define BDL_CAL_MODE_MASK (0x3u << 5)
#define BDL_MODE_STATISTICS 0u
#define BDL_MODE_HYBRID 1u
#define BDL_MODE_OUT_OF_BAND 2u
#define BDL_CAL_WIN_LOG2(w) (((w) & 0x1Fu) << 8)
#define BDL_CAL_CTRL_RESET 0x0C2Fu

#define BDL_STEP(start_exp, final_exp, leak_shift) \
  (((start_exp) & 0x1Fu) | (((final_exp) & 0x1Fu) << 8) | (((leak_shift) & 0x1Fu) << 16))
#define BDL_QUAL(sens_shift, pwr_spread_shift) \
  (((sens_shift) & 0x3Fu) | (((pwr_spread_shift) & 0x3Fu) << 8))
#define BDL_SOLVER(det_shift, p2_shift, moment_leak, gear_slack, warm_up)                \
  (((det_shift) & 0x3Fu) | (((p2_shift) & 0x3Fu) << 8) | (((moment_leak) & 0x7u) << 16) | \
   (((gear_slack) & 0xFu) << 20) | (((warm_up) & 0xFFu) << 24))
#define BDL_SOLVER_CFG_RESET 0x08660A0Fu

/* COUNTERS */
#define BDL_COUNTER(i) (0x0C0u + 4u * (i))
#define BDL_CNT_FRZ_OVR 0u
#define BDL_CNT_FRZ_SAT 1u
#define BDL_CNT_FRZ_POWER 2u
#define BDL_CNT_FRZ_SENS 3u
#define BDL_CNT_FRZ_MEAN_SPREAD 4u
#define BDL_CNT_FRZ_PWR_SPREAD 5u
#define BDL_CNT_FRZ_OFS_DELTA 6u
#define BDL_CNT_UPDATE_DROPPED 7u
#define BDL_CNT_REALIGN 8u
#define BDL_CNT_COMMIT_CANCELLED 9u

/* SNAPSHOT BUFFER */
#define BDL_SNAP_CTRL 0x0E8u
#define BDL_SNAP_STATUS 0x0ECu
#define BDL_SNAP_N_LO 0x0F0u
#define BDL_SNAP_N_HI 0x0F4u
#define BDL_SNAP_FIRST_LO 0x0F8u
#define BDL_SNAP_FIRST_HI 0x0FCu
#define BDL_SNAP_DATA(beat, pair) (0x8000u + 32u * (beat) + 4u * (pair))
#define BDL_SNAP_BEATS 1024u

#define BDL_SNAP_SOURCE_RAW (1u << 0)
#define BDL_SNAP_TRIGGER_IMMEDIATE (0u << 1)
#define BDL_SNAP_TRIGGER_INDEX (1u << 1)
#define BDL_SNAP_TRIGGER_MARKER (2u << 1)
#define BDL_SNAP_TRIGGER_MASK (3u << 1)
#define BDL_SNAP_ARM (1u << 8)
#define BDL_SNAP_CANCEL (1u << 9)
#define BDL_SNAP_ARMED (1u << 0)
#define BDL_SNAP_CAPTURING (1u << 1)
#define BDL_SNAP_DONE (1u << 2)

/* PER-LANE SHADOWS */
#define BDL_OFS(lane) (0x100u + 16u * (lane))
#define BDL_GAIN(lane) (0x104u + 16u * (lane))
#define BDL_SKEW(lane) (0x108u + 16u * (lane))
#define BDL_DTC(lane) (0x10Cu + 16u * (lane))

/* PER-LANE ACTIVE COEFFICIENTS */
#define BDL_ACT_OFS(lane) (0x200u + 16u * (lane))
#define BDL_ACT_GAIN(lane) (0x204u + 16u * (lane))
#define BDL_ACT_SKEW(lane) (0x208u + 16u * (lane))
#define BDL_ACT_TRIM(lane) (0x20Cu + 16u * (lane))

/* PER-LANE STATISTICS, LOW WORD FIRST */
#define BDL_STAT_SUM 0u
#define BDL_STAT_POWER 1u
#define BDL_STAT_MSD 2u
#define BDL_STAT_SENS 3u
#define BDL_STAT_OOB_B 4u /* B_k of the solver statistics */
#define BDL_STAT_OOB_C 5u /* C_k of the solver statistics */
#define BDL_STAT_LO(lane, field) (0x400u + 64u * (lane) + 8u * (field))
#define BDL_STAT_HI(lane, field) (BDL_STAT_LO(lane, field) + 4u)
#define BDL_STAT_OVR(lane) (0x430u + 64u * (lane))
#define BDL_STAT_SAT(lane) (0x434u + 64u * (lane))
#define BDL_SAT_SUM (1u << 0)
#define BDL_SAT_POWER (1u << 1)
#define BDL_SAT_MSD (1u << 2)
#define BDL_SAT_SENS (1u << 3)
#define BDL_SAT_SOLVER (1u << 4) /* any B or C, every lane */
#define BDL_SAT_MOMENT (1u << 5) /* any moment sum, every lane */

/* STATUS BITS */
#define BDL_ST_ACC_SAT (1u << 0)
#define BDL_ST_INT_LIMIT (1u << 1)
#define BDL_ST_TRIM_LIMIT (1u << 2)
#define BDL_ST_FRZ_OVR (1u << 3)
#define BDL_ST_FRZ_SAT (1u << 4)
#define BDL_ST_FRZ_POWER (1u << 5)
#define BDL_ST_FRZ_SENS (1u << 6)
#define BDL_ST_FRZ_MEAN_SPREAD (1u << 7)
#define BDL_ST_FRZ_PWR_SPREAD (1u << 8)
#define BDL_ST_FRZ_OFS_DELTA (1u << 9)
#define BDL_ST_REALIGN (1u << 10)
#define BDL_ST_COMMIT_CANCELLED (1u << 11)
#define BDL_ST_COMMIT_REFUSED (1u << 12)
#define BDL_ST_COMMIT_LANDED (1u << 13)
#define BDL_ST_WINDOW_DONE (1u << 14)
#define BDL_ST_UPDATE_DROPPED (1u << 15)
#define BDL_ST_SNAP_READ_ERR (1u << 16)
#define BDL_ST_APB_ERR (1u << 17)
#define BDL_ST_RESTART_REFUSED (1u << 18)
#define BDL_ST_SNAP_DONE (1u << 19)
#define BDL_ST_SNAP_CANCELLED (1u << 20)
#define BDL_ST_FRZ_GUARD (1u << 21)

#endif
