/* Hronov-EME register map and memory formats */

#ifndef HEM_REGS_H
#define HEM_REGS_H

/* Identification */
#define HEM_ID_VALUE 0x454D0102u
/* Value of the release with the ground unit */
#define HEM_ID_GROUND 0x454D0103u

/* Control and status */
#define HEM_REG_ID           0x000u
#define HEM_REG_CTRL         0x004u
#define HEM_REG_STATUS       0x008u
#define HEM_REG_IRQ_STATUS   0x00Cu
#define HEM_REG_IRQ_ENABLE   0x010u
#define HEM_REG_FRAME_COUNT  0x014u
#define HEM_REG_FRAME_CYCLES 0x018u

#define HEM_CTRL_START_SHIFT 0u
#define HEM_CTRL_START_MASK  0x00000001u

#define HEM_STATUS_BUSY_SHIFT     0u
#define HEM_STATUS_BUSY_MASK      0x00000001u
#define HEM_STATUS_CFG_ERR_SHIFT  1u
#define HEM_STATUS_CFG_ERR_MASK   0x00000002u
#define HEM_STATUS_BUSY_ERR_SHIFT 2u
#define HEM_STATUS_BUSY_ERR_MASK  0x00000004u
#define HEM_STATUS_AXI_ERR_SHIFT  3u
#define HEM_STATUS_AXI_ERR_MASK   0x00000008u

#define HEM_IRQ_FRAME_DONE_SHIFT 0u
#define HEM_IRQ_FRAME_DONE_MASK  0x00000001u
#define HEM_IRQ_START_ERR_SHIFT  1u
#define HEM_IRQ_START_ERR_MASK   0x00000002u
#define HEM_IRQ_AXI_ERR_SHIFT    2u
#define HEM_IRQ_AXI_ERR_MASK     0x00000004u
#define HEM_IRQ_FILTER_DONE_SHIFT 3u
#define HEM_IRQ_FILTER_DONE_MASK  0x00000008u
#define HEM_IRQ_FILTER_ERR_SHIFT  4u
#define HEM_IRQ_FILTER_ERR_MASK   0x00000010u
#define HEM_IRQ_CAL_DONE_SHIFT    5u
#define HEM_IRQ_CAL_DONE_MASK     0x00000020u

/* Frame configuration, shadowed */
#define HEM_REG_MODE         0x040u
#define HEM_REG_BUDGET       0x044u
#define HEM_REG_SEED         0x048u
#define HEM_REG_DESC_ADDR_LO 0x04Cu
#define HEM_REG_DESC_ADDR_HI 0x050u
#define HEM_REG_EGO_ADDR_LO  0x054u
#define HEM_REG_EGO_ADDR_HI  0x058u
#define HEM_REG_GATE_RANGE   0x05Cu
#define HEM_REG_GATE_SNR     0x060u
#define HEM_REG_GATE_ELEV    0x064u
#define HEM_REG_INLIER_THR   0x068u
#define HEM_REG_MOVE_THR     0x06Cu
#define HEM_REG_SPREAD_COS   0x070u
#define HEM_REG_COND_THR     0x074u
#define HEM_REG_SPAN_MIN     0x078u
#define HEM_REG_PRIOR_SPEED  0x07Cu
#define HEM_REG_PRIOR_YAW    0x080u
#define HEM_REG_ENVELOPE     0x084u
#define HEM_REG_ALIAS_STEP   0x088u
#define HEM_REG_CONSENSUS    0x08Cu
#define HEM_REG_MIN_INLIERS  0x090u
#define HEM_REG_NOISE_VAR    0x094u
#define HEM_REG_HUBER        0x098u
#define HEM_REG_MONITOR      0x09Cu
#define HEM_REG_MONITOR_THR  0x0A0u

#define HEM_MODE_FIT3D_SHIFT        0u
#define HEM_MODE_FIT3D_MASK         0x00000001u
#define HEM_MODE_UNFOLD_SHIFT       1u
#define HEM_MODE_UNFOLD_MASK        0x00000002u
#define HEM_MODE_EARLY_STOP_SHIFT   2u
#define HEM_MODE_EARLY_STOP_MASK    0x00000004u
#define HEM_MODE_PRIOR_VALID_SHIFT  3u
#define HEM_MODE_PRIOR_VALID_MASK   0x00000008u
#define HEM_MODE_SENSOR_COUNT_SHIFT 4u
#define HEM_MODE_SENSOR_COUNT_MASK  0x00000070u
#define HEM_MODE_ALIAS_K_SHIFT      8u
#define HEM_MODE_ALIAS_K_MASK       0x00000300u

#define HEM_BUDGET_SHIFT            0u
#define HEM_BUDGET_MASK             0x000001FFu
#define HEM_ADDR_HI_SHIFT           0u
#define HEM_ADDR_HI_MASK            0x000000FFu
#define HEM_ADDR_LO_ALIGN_MASK      0x0000007Fu
#define HEM_GATE_RANGE_MIN_SHIFT    0u
#define HEM_GATE_RANGE_MIN_MASK     0x0000FFFFu
#define HEM_GATE_RANGE_MAX_SHIFT    16u
#define HEM_GATE_RANGE_MAX_MASK     0xFFFF0000u
#define HEM_GATE_SNR_MIN_SHIFT      0u
#define HEM_GATE_SNR_MIN_MASK       0x0000FFFFu
#define HEM_GATE_ELEV_MAX_SHIFT     0u
#define HEM_GATE_ELEV_MAX_MASK      0x0000FFFFu
#define HEM_INLIER_THR_SHIFT        0u
#define HEM_INLIER_THR_MASK         0x00003FFFu
#define HEM_MOVE_THR_SHIFT          0u
#define HEM_MOVE_THR_MASK           0x00003FFFu
#define HEM_SPREAD_COS_SHIFT        0u
#define HEM_SPREAD_COS_MASK         0x0003FFFFu
#define HEM_COND_THR_SHIFT          0u
#define HEM_COND_THR_MASK           0x0000FFFFu
#define HEM_SPAN_MIN_AZ_SHIFT       0u
#define HEM_SPAN_MIN_AZ_MASK        0x0000003Fu
#define HEM_SPAN_MIN_EL_SHIFT       8u
#define HEM_SPAN_MIN_EL_MASK        0x00003F00u
#define HEM_PRIOR_SPEED_SHIFT       0u
#define HEM_PRIOR_SPEED_MASK        0x000FFFFFu
#define HEM_PRIOR_YAW_SHIFT         0u
#define HEM_PRIOR_YAW_MASK          0x000FFFFFu
#define HEM_ENVELOPE_SHIFT          0u
#define HEM_ENVELOPE_MASK           0x000FFFFFu
#define HEM_ALIAS_STEP_SHIFT        0u
#define HEM_ALIAS_STEP_MASK         0x0000FFFFu
#define HEM_CONSENSUS_PRIOR_REJECT_SHIFT 0u
#define HEM_CONSENSUS_PRIOR_REJECT_MASK  0x000000FFu
#define HEM_CONSENSUS_LOW_CONS_SHIFT     8u
#define HEM_CONSENSUS_LOW_CONS_MASK      0x0000FF00u
#define HEM_MIN_INLIERS_SHIFT       0u
#define HEM_MIN_INLIERS_MASK        0x00001FFFu
#define HEM_NOISE_VAR_SHIFT         0u
#define HEM_NOISE_VAR_MASK          0x0000FFFFu
#define HEM_HUBER_SHIFT             0u
#define HEM_HUBER_MASK              0x00003FFFu
#define HEM_MONITOR_ALPHA_SHIFT     0u
#define HEM_MONITOR_ALPHA_MASK      0x0000000Fu
#define HEM_MONITOR_MIN_SPEED_SHIFT 16u
#define HEM_MONITOR_MIN_SPEED_MASK  0xFFFF0000u
#define HEM_MONITOR_THR_SHIFT       0u
#define HEM_MONITOR_THR_MASK        0x0000FFFFu

/* Reset values of the frame configuration */
#define HEM_MODE_RESET        0x00000010u
#define HEM_BUDGET_RESET      0x00000100u
#define HEM_GATE_RANGE_RESET  0xFFFF0000u
#define HEM_GATE_ELEV_RESET   0x00004000u
#define HEM_INLIER_THR_RESET  0x00000080u
#define HEM_MOVE_THR_RESET    0x00000100u
#define HEM_SPREAD_COS_RESET  0x0001F839u
#define HEM_COND_THR_RESET    0x00000800u
#define HEM_SPAN_MIN_RESET    0x00000104u
#define HEM_ENVELOPE_RESET    0x00000800u
#define HEM_CONSENSUS_RESET   0x00004D20u
#define HEM_MIN_INLIERS_RESET 0x00000008u
#define HEM_NOISE_VAR_RESET   0x00000010u
#define HEM_HUBER_RESET       0x00000040u
#define HEM_MONITOR_RESET     0x0A000004u
#define HEM_MONITOR_THR_RESET 0x000000B6u

/* Per-sensor configuration, shadowed */
#define HEM_SENSORS           6u
#define HEM_SENSOR_BASE       0x100u
#define HEM_SENSOR_STRIDE     0x020u
#define HEM_S_MOUNT_X         0x000u
#define HEM_S_MOUNT_Y         0x004u
#define HEM_S_MOUNT_Z         0x008u
#define HEM_S_MOUNT_YAW       0x00Cu
#define HEM_S_MOUNT_PITCH     0x010u
#define HEM_S_MOUNT_ROLL      0x014u
#define HEM_S_VUNAMB          0x018u
#define HEM_SENSOR_REG(s, r)  (HEM_SENSOR_BASE + HEM_SENSOR_STRIDE * (s) + (r))
#define HEM_SENSOR_FIELD_MASK 0x0000FFFFu

/* Error and drop counters */
#define HEM_REG_ERR_BUSY     0x200u
#define HEM_REG_ERR_CONFIG   0x204u
#define HEM_REG_ERR_DESC     0x208u
#define HEM_REG_ERR_RRESP    0x20Cu
#define HEM_REG_ERR_BRESP    0x210u
#define HEM_REG_DROP_INVALID 0x220u
#define HEM_REG_DROP_RANGE   0x224u
#define HEM_REG_DROP_SNR     0x228u
#define HEM_REG_DROP_ELEV    0x22Cu
#define HEM_DROP_MASK        0x0000FFFFu

/* Per-sensor read-outs */
#define HEM_RESULT_BASE       0x300u
#define HEM_RESULT_STRIDE     0x020u
#define HEM_R_VX              0x000u
#define HEM_R_VY              0x004u
#define HEM_R_VZ              0x008u
#define HEM_R_FIT             0x00Cu
#define HEM_R_SETS            0x010u
#define HEM_R_SPAN            0x014u
#define HEM_R_YAW_ERR         0x018u
#define HEM_RESULT_REG(s, r)  (HEM_RESULT_BASE + HEM_RESULT_STRIDE * (s) + (r))

#define HEM_R_FIT_INLIERS_SHIFT 0u
#define HEM_R_FIT_INLIERS_MASK  0x00001FFFu
#define HEM_R_FIT_HYPS_SHIFT    16u
#define HEM_R_FIT_HYPS_MASK     0x01FF0000u
#define HEM_R_SETS_SHIFT        0u
#define HEM_R_SETS_MASK         0x000007FFu
#define HEM_R_SETS_FLAGS_SHIFT  16u
#define HEM_R_SETS_FLAGS_MASK   0x00FF0000u
#define HEM_R_SPAN_AZ_SHIFT     0u
#define HEM_R_SPAN_AZ_MASK      0x0000003Fu
#define HEM_R_SPAN_EL_SHIFT     8u
#define HEM_R_SPAN_EL_MASK      0x00003F00u
#define HEM_R_SPAN_ACCEPTED_SHIFT 16u
#define HEM_R_SPAN_ACCEPTED_MASK  0x1FFF0000u
/* R_YAW_ERR is a signed binary angle, sign-extended to 32 bits */
#define HEM_R_YAW_ERR_MASK        0xFFFFFFFFu

/* Refined read-outs */
#define HEM_REFINED_BASE      0x400u
#define HEM_REFINED_STRIDE    0x040u
#define HEM_RF_VX             0x000u
#define HEM_RF_VY             0x004u
#define HEM_RF_VZ             0x008u
#define HEM_RF_VAR            0x00Cu
#define HEM_RF_STAT           0x010u
#define HEM_RF_COV            0x014u
#define HEM_RF_COV_WORDS      6u
#define HEM_REFINED_REG(s, r) (HEM_REFINED_BASE + HEM_REFINED_STRIDE * (s) + (r))

#define HEM_RF_STAT_INLIERS_SHIFT 0u
#define HEM_RF_STAT_INLIERS_MASK  0x00001FFFu
#define HEM_RF_STAT_FIXED_SHIFT   16u
#define HEM_RF_STAT_FIXED_MASK    0x00070000u
#define HEM_RF_STAT_REFINED_SHIFT 24u
#define HEM_RF_STAT_REFINED_MASK  0x01000000u
#define HEM_RF_STAT_USABLE_SHIFT  25u
#define HEM_RF_STAT_USABLE_MASK   0x02000000u

/* Twist filter configuration, shadowed */
#define HEM_REG_KF_CTRL        0x600u
#define HEM_REG_KF_FRAME_TIME  0x604u
#define HEM_REG_KF_REC_ADDR_LO 0x608u
#define HEM_REG_KF_REC_ADDR_HI 0x60Cu
#define HEM_REG_KF_TICK        0x610u
#define HEM_REG_KF_GAP         0x614u
#define HEM_REG_KF_TIMEOUT     0x618u
#define HEM_REG_KF_GATE        0x61Cu
#define HEM_REG_KF_Q_ACC       0x620u
#define HEM_REG_KF_Q_ATT       0x624u
#define HEM_REG_KF_Q_ABIAS     0x628u
#define HEM_REG_KF_Q_GBIAS     0x62Cu
#define HEM_REG_KF_R_GYRO      0x630u
#define HEM_REG_KF_R_VZ        0x634u
#define HEM_REG_KF_P0_VEL      0x638u
#define HEM_REG_KF_P0_ATT      0x63Cu
#define HEM_REG_KF_P0_ABIAS    0x640u
#define HEM_REG_KF_P0_GBIAS    0x644u
#define HEM_REG_KF_ATT_INIT    0x648u

#define HEM_KF_CTRL_EN_SHIFT          0u
#define HEM_KF_CTRL_EN_MASK           0x00000001u
#define HEM_KF_CTRL_OUT_EN_SHIFT      1u
#define HEM_KF_CTRL_OUT_EN_MASK       0x00000002u
#define HEM_KF_CTRL_REJECT_MAX_SHIFT  8u
#define HEM_KF_CTRL_REJECT_MAX_MASK   0x00000F00u
#define HEM_KF_REC_ADDR_ALIGN_MASK    0x0000003Fu
/* KF_GAP must lie in 1 to HEM_KF_GAP_MAX while KF_EN is set */
#define HEM_KF_GAP_MAX                0x7FFFFFFFu
/* S16 settings: value M 2^E with M in bits 15:0 (unsigned) and E in bits 23:16 (signed) */
#define HEM_KF_S16_M_SHIFT            0u
#define HEM_KF_S16_M_MASK             0x0000FFFFu
#define HEM_KF_S16_E_SHIFT            16u
#define HEM_KF_S16_E_MASK             0x00FF0000u
/* KF_TICK: value M 2^E with M in bits 23:0 (unsigned) and E in bits 31:24 (signed) */
#define HEM_KF_TICK_M_SHIFT           0u
#define HEM_KF_TICK_M_MASK            0x00FFFFFFu
#define HEM_KF_TICK_E_SHIFT           24u
#define HEM_KF_TICK_E_MASK            0xFF000000u
#define HEM_KF_ATT_INIT_ROLL_SHIFT    0u
#define HEM_KF_ATT_INIT_ROLL_MASK     0x0000FFFFu
#define HEM_KF_ATT_INIT_PITCH_SHIFT   16u
#define HEM_KF_ATT_INIT_PITCH_MASK    0xFFFF0000u

/* Reset values of the twist filter configuration */
#define HEM_KF_CTRL_RESET      0x00000300u
#define HEM_KF_TICK_RESET      0xD58637BDu
#define HEM_KF_GAP_RESET       0x000186A0u
#define HEM_KF_GATE_RESET      0x00000014u
#define HEM_KF_Q_ACC_RESET     0x00F60001u
#define HEM_KF_Q_ATT_RESET     0x00E80001u
#define HEM_KF_Q_ABIAS_RESET   0x00EC0001u
#define HEM_KF_Q_GBIAS_RESET   0x00EC0001u
#define HEM_KF_R_GYRO_RESET    0x00F90001u
#define HEM_KF_R_VZ_RESET      0x00F90001u
#define HEM_KF_P0_VEL_RESET    0x00000001u
#define HEM_KF_P0_ATT_RESET    0x00F70001u
#define HEM_KF_P0_ABIAS_RESET  0x00FB0001u
#define HEM_KF_P0_GBIAS_RESET  0x00FE0001u

/* Twist filter status, counters and snapshot */
#define HEM_REG_KF_STATUS       0x700u
#define HEM_REG_KF_SAMPLES      0x704u
#define HEM_REG_KF_DROP_SAMPLE  0x708u
#define HEM_REG_KF_TB_RESET     0x70Cu
#define HEM_REG_KF_RING_ADV     0x710u
#define HEM_REG_KF_REJECT       0x714u
#define HEM_REG_KF_LATE         0x718u
#define HEM_REG_KF_MEAS_DROP    0x71Cu
#define HEM_REG_KF_OUT_DROP     0x720u
#define HEM_REG_KF_UPDATES      0x724u
#define HEM_REG_KF_FLUSH        0x728u
#define HEM_REG_KF_TIMEOUTS     0x72Cu
#define HEM_REG_KF_WR_ERR       0x730u
#define HEM_REG_KF_SNAP_TIME    0x740u
#define HEM_REG_KF_SNAP_VX      0x744u
#define HEM_REG_KF_SNAP_VY      0x748u
#define HEM_REG_KF_SNAP_VZ      0x74Cu
#define HEM_REG_KF_SNAP_YAW     0x750u
#define HEM_REG_KF_SNAP_PITCH   0x754u
#define HEM_REG_KF_SNAP_UPDATES 0x758u

#define HEM_KF_STATUS_INIT_SHIFT    0u
#define HEM_KF_STATUS_INIT_MASK     0x00000001u
#define HEM_KF_STATUS_HOLD_SHIFT    1u
#define HEM_KF_STATUS_HOLD_MASK     0x00000002u
#define HEM_KF_STATUS_QUEUE_SHIFT   2u
#define HEM_KF_STATUS_QUEUE_MASK    0x0000000Cu
#define HEM_KF_STATUS_WR_ERR_SHIFT  4u
#define HEM_KF_STATUS_WR_ERR_MASK   0x00000010u
#define HEM_KF_STATUS_RING_SHIFT    16u
#define HEM_KF_STATUS_RING_MASK     0x03FF0000u

/* Calibration configuration, shadowed */
#define HEM_REG_CAL_CTRL        0x680u
#define HEM_REG_CAL_CLEAR       0x684u
#define HEM_REG_CAL_REC_ADDR_LO 0x688u
#define HEM_REG_CAL_REC_ADDR_HI 0x68Cu
#define HEM_REG_CAL_SIGMA       0x690u
#define HEM_REG_CAL_GATE        0x694u
#define HEM_REG_CAL_EPS         0x698u
#define HEM_REG_CAL_VAR_THR     0x69Cu
#define HEM_REG_CAL_STEP        0x6A0u
#define HEM_REG_CAL_ALAT        0x6A4u

#define HEM_CAL_CTRL_EN_SHIFT        0u
#define HEM_CAL_CTRL_EN_MASK         0x00000001u
#define HEM_CAL_CTRL_CORR_EN_SHIFT   1u
#define HEM_CAL_CTRL_CORR_EN_MASK    0x00000002u
#define HEM_CAL_CTRL_REC_EN_SHIFT    2u
#define HEM_CAL_CTRL_REC_EN_MASK     0x00000004u
#define HEM_CAL_CTRL_FORGET_SHIFT    8u
#define HEM_CAL_CTRL_FORGET_MASK     0x00000F00u
#define HEM_CAL_CLEAR_MASK           0x0000003Fu
#define HEM_CAL_REC_ADDR_ALIGN_MASK  0x0000007Fu
/* CAL_SIGMA, CAL_EPS and CAL_VAR_THR are S16 values, as the filter's */
#define HEM_CAL_GATE_MASK            0x0000FFFFu
#define HEM_CAL_STEP_STEP_SHIFT      0u
#define HEM_CAL_STEP_STEP_MASK       0x0000FFFFu
#define HEM_CAL_STEP_LIMIT_SHIFT     16u
#define HEM_CAL_STEP_LIMIT_MASK      0x7FFF0000u
#define HEM_CAL_ALAT_MASK            0x0000FFFFu

/* Reset values of the calibration configuration */
#define HEM_CAL_CTRL_RESET     0x00000800u
#define HEM_CAL_SIGMA_RESET    0x00F60033u
#define HEM_CAL_GATE_RESET     0x0000038Eu
#define HEM_CAL_EPS_RESET      0x000B0001u
#define HEM_CAL_VAR_THR_RESET  0x00EB0001u
#define HEM_CAL_STEP_RESET     0x038E0004u
#define HEM_CAL_ALAT_RESET     0x00000200u

/* Calibration status, counters and per-sensor read-outs */
#define HEM_REG_CAL_STATUS    0x780u
#define HEM_REG_CAL_STEPS     0x784u
#define HEM_REG_CAL_WR_ERR    0x788u

#define HEM_CAL_STATUS_BUSY_SHIFT   0u
#define HEM_CAL_STATUS_BUSY_MASK    0x00000001u
#define HEM_CAL_STATUS_HOLD_SHIFT   1u
#define HEM_CAL_STATUS_HOLD_MASK    0x00000002u
#define HEM_CAL_STATUS_WR_ERR_SHIFT 2u
#define HEM_CAL_STATUS_WR_ERR_MASK  0x00000004u

#define HEM_CAL_BASE          0x800u
#define HEM_CAL_STRIDE        0x020u
#define HEM_C_EST             0x000u
#define HEM_C_EST_ROLL        0x004u
#define HEM_C_CORR            0x008u
#define HEM_C_CORR_ROLL       0x00Cu
#define HEM_C_FLAGS           0x010u
#define HEM_C_UPDATES         0x014u
#define HEM_C_REJECTS         0x018u
#define HEM_CAL_REG(s, r)     (HEM_CAL_BASE + HEM_CAL_STRIDE * (s) + (r))

/* CAL_EST and CAL_CORR: yaw in bits 15:0 and pitch in bits 31:16, roll in the _ROLL word */
#define HEM_C_YAW_SHIFT       0u
#define HEM_C_YAW_MASK        0x0000FFFFu
#define HEM_C_PITCH_SHIFT     16u
#define HEM_C_PITCH_MASK      0xFFFF0000u
#define HEM_C_ROLL_SHIFT      0u
#define HEM_C_ROLL_MASK       0x0000FFFFu

#define HEM_CAL_FLAG_OBS_YAW      0x01u
#define HEM_CAL_FLAG_OBS_PITCH    0x02u
#define HEM_CAL_FLAG_OBS_ROLL     0x04u
#define HEM_CAL_FLAG_LIMIT        0x08u
#define HEM_CAL_FLAG_UPDATED      0x10u
#define HEM_CAL_FLAG_GATED        0x20u
#define HEM_CAL_FLAG_PRIOR_REF    0x40u
#define HEM_CAL_FLAG_ALAT_REFUSED 0x80u
#define HEM_CAL_FLAG_GND_UPDATED  0x100u
#define HEM_CAL_FLAG_GND_GATED    0x200u

/* Ground configuration, shadowed */
#define HEM_REG_GND_CTRL        0x6C0u
#define HEM_REG_GND_REC_ADDR_LO 0x6C4u
#define HEM_REG_GND_REC_ADDR_HI 0x6C8u
#define HEM_REG_GROUND_Z        0x6CCu
#define HEM_REG_GND_WINDOW      0x6D0u
#define HEM_REG_GND_GATE1       0x6D4u
#define HEM_REG_GND_GATE2       0x6D8u
#define HEM_REG_GND_BAND        0x6DCu
#define HEM_REG_GND_FIT         0x6E0u
#define HEM_REG_GND_NOISE       0x6E4u
#define HEM_REG_GND_STRAY       0x6E8u
#define HEM_REG_GND_SUSPECT     0x6ECu
#define HEM_REG_GND_SIGMA       0x6F0u
#define HEM_REG_GND_FRAME_GATE  0x6F4u
#define HEM_REG_GND_CAL_GATE    0x6F8u

#define HEM_GND_CTRL_EN_SHIFT           0u
#define HEM_GND_CTRL_EN_MASK            0x00000001u
#define HEM_GND_CTRL_GREC_EN_SHIFT      1u
#define HEM_GND_CTRL_GREC_EN_MASK       0x00000002u
#define HEM_GND_CTRL_HEIGHT_SHIFT_SHIFT 8u
#define HEM_GND_CTRL_HEIGHT_SHIFT_MASK  0x00000F00u
#define HEM_GND_CTRL_ROAD_SHIFT_SHIFT   12u
#define HEM_GND_CTRL_ROAD_SHIFT_MASK    0x0000F000u
#define HEM_GND_CTRL_SEED_HOLD_SHIFT    16u
#define HEM_GND_CTRL_SEED_HOLD_MASK     0x000F0000u
#define HEM_GND_REC_ADDR_ALIGN_MASK     0x0000007Fu
#define HEM_GND_REC_ADDR_HI_MASK        0x000000FFu
#define HEM_GROUND_Z_MASK               0x0000FFFFu
#define HEM_GND_WINDOW_MIN_SHIFT        0u
#define HEM_GND_WINDOW_MIN_MASK         0x0000FFFFu
#define HEM_GND_WINDOW_MAX_SHIFT        16u
#define HEM_GND_WINDOW_MAX_MASK         0xFFFF0000u
#define HEM_GND_RANGE_MAX_LIMIT         8192u
/* Angle and floor of GND_GATE1, GND_GATE2, GND_BAND and GND_STRAY, the angle alone of GND_SUSPECT and GND_FRAME_GATE */
#define HEM_GND_ANGLE_SHIFT             0u
#define HEM_GND_ANGLE_MASK              0x00000FFFu
#define HEM_GND_FLOOR_SHIFT             16u
#define HEM_GND_FLOOR_MASK              0xFFFF0000u
#define HEM_GND_FIT_HUBER_SHIFT         0u
#define HEM_GND_FIT_HUBER_MASK          0x00003FFFu
#define HEM_GND_FIT_MIN_COUNT_SHIFT     16u
#define HEM_GND_FIT_MIN_COUNT_MASK      0x1FFF0000u
#define HEM_GND_MIN_COUNT_LEAST         4u
#define HEM_GND_NOISE_MASK              0x0000FFFFu
/* GND_SIGMA is an S16 value, as the filter's */
#define HEM_GND_CAL_GATE_MASK           0x0000FFFFu

/* Ground configuration reset values */
#define HEM_GND_CTRL_RESET       0x00044600u
#define HEM_GND_WINDOW_RESET     0x14000280u
#define HEM_GND_GATE1_RESET      0x002600B6u
#define HEM_GND_GATE2_RESET      0x0013005Bu
#define HEM_GND_BAND_RESET       0x0013005Bu
#define HEM_GND_FIT_RESET        0x0014000Du
#define HEM_GND_NOISE_RESET      0x00000004u
#define HEM_GND_STRAY_RESET      0x00260222u
#define HEM_GND_SUSPECT_RESET    0x00000024u
#define HEM_GND_SIGMA_RESET      0x00F60001u
#define HEM_GND_FRAME_GATE_RESET 0x0000005Bu
#define HEM_GND_CAL_GATE_RESET   0x0000038Eu

/* Ground status and counters */
#define HEM_REG_GND_STATUS    0x790u
#define HEM_REG_GND_FRAMES    0x794u
#define HEM_REG_GND_GATED     0x798u
#define HEM_REG_GND_WR_ERR    0x79Cu

#define HEM_GND_STATUS_BUSY_SHIFT   0u
#define HEM_GND_STATUS_BUSY_MASK    0x00000001u
#define HEM_GND_STATUS_WR_ERR_SHIFT 1u
#define HEM_GND_STATUS_WR_ERR_MASK  0x00000002u
#define HEM_GND_STATUS_GATED_SHIFT  2u
#define HEM_GND_STATUS_GATED_MASK   0x00000004u

/* Ground read-outs of sensor s */
#define HEM_GND_BASE          0x900u
#define HEM_GND_STRIDE        0x020u
#define HEM_G_HEIGHT          0x000u
#define HEM_G_SLOPE_X         0x004u
#define HEM_G_SLOPE_Y         0x008u
#define HEM_G_STAT            0x00Cu
#define HEM_G_FLAGS           0x010u
#define HEM_G_VAR             0x014u
#define HEM_G_HEIGHT_ERR      0x018u
#define HEM_G_CAL             0x01Cu
#define HEM_GND_REG(s, r)     (HEM_GND_BASE + HEM_GND_STRIDE * (s) + (r))

#define HEM_G_STAT_N2_SHIFT        0u
#define HEM_G_STAT_N2_MASK         0x00001FFFu
#define HEM_G_STAT_N1_SHIFT        16u
#define HEM_G_STAT_N1_MASK         0x1FFF0000u
#define HEM_G_CAL_UPDATES_SHIFT    0u
#define HEM_G_CAL_UPDATES_MASK     0x0000FFFFu
#define HEM_G_CAL_REJECTS_SHIFT    16u
#define HEM_G_CAL_REJECTS_MASK     0xFFFF0000u

#define HEM_G_FLAG_RUN          0x01u
#define HEM_G_FLAG_VALID        0x02u
#define HEM_G_FLAG_HELD_X       0x04u
#define HEM_G_FLAG_HELD_Y       0x08u
#define HEM_G_FLAG_SEED_NOMINAL 0x10u
#define HEM_G_FLAG_SUSPECT      0x20u
#define HEM_G_FLAG_REF          0x40u
#define HEM_G_FLAG_ROWS         0x80u

/* Road read-outs */
#define HEM_REG_ROAD_HEIGHT   0x9C0u
#define HEM_REG_ROAD_SLOPE_X  0x9C4u
#define HEM_REG_ROAD_SLOPE_Y  0x9C8u
#define HEM_REG_ROAD_STAT     0x9CCu
#define HEM_REG_ROAD_VAR_H    0x9D0u
#define HEM_REG_ROAD_VAR_X    0x9D4u
#define HEM_REG_ROAD_COV_XY   0x9D8u
#define HEM_REG_ROAD_VAR_Y    0x9DCu
#define HEM_REG_ROAD_MEAN_X   0x9E0u
#define HEM_REG_ROAD_MEAN_Y   0x9E4u

#define HEM_ROAD_STAT_VALID_MASK     0x00000001u
#define HEM_ROAD_STAT_HELD_X_MASK    0x00000002u
#define HEM_ROAD_STAT_HELD_Y_MASK    0x00000004u
#define HEM_ROAD_STAT_GATE_PASS_MASK 0x00000008u
#define HEM_ROAD_STAT_PLANES_SHIFT   8u
#define HEM_ROAD_STAT_PLANES_MASK    0x00003F00u
#define HEM_ROAD_STAT_USED_SHIFT     16u
#define HEM_ROAD_STAT_USED_MASK      0x003F0000u
#define HEM_ROAD_STAT_SUSPECTS_SHIFT 24u
#define HEM_ROAD_STAT_SUSPECTS_MASK  0x3F000000u

/* Descriptor, 16 bytes, as 32-bit words */
#define HEM_DESC_BYTES            16u
#define HEM_DESC_W_LIST_ADDR_LO   0u
#define HEM_DESC_W_LIST_ADDR_HI   1u
#define HEM_DESC_LIST_ADDR_HI_MASK 0x000000FFu
#define HEM_DESC_COUNT_SHIFT      16u
#define HEM_DESC_COUNT_MASK       0xFFFF0000u
#define HEM_DESC_W_LABEL_ADDR_LO  2u
#define HEM_DESC_W_LABEL_ADDR_HI  3u
#define HEM_DESC_LABEL_ADDR_HI_MASK 0x000000FFu
#define HEM_DESC_ENABLE_SHIFT     31u
#define HEM_DESC_ENABLE_MASK      0x80000000u
#define HEM_DESC_ADDR_ALIGN_MASK  0x0000000Fu
#define HEM_DESC_COUNT_MAX        4096u

/* Detection record, 16 bytes, as 16-bit halfwords */
#define HEM_REC_BYTES        16u
#define HEM_REC_H_RANGE      0u
#define HEM_REC_H_AZIMUTH    1u
#define HEM_REC_H_ELEVATION  2u
#define HEM_REC_H_DOPPLER    3u
#define HEM_REC_H_SNR        4u
#define HEM_REC_H_FLAGS      5u
#define HEM_REC_FLAG_INVALID 0x0001u

/* Label word */
#define HEM_LABEL_CLASS_SHIFT      0u
#define HEM_LABEL_CLASS_MASK       0x00000003u
#define HEM_LABEL_GROUND_SHIFT     2u
#define HEM_LABEL_GROUND_MASK      0x00000004u
#define HEM_LABEL_UNFOLD_SHIFT     4u
#define HEM_LABEL_UNFOLD_MASK      0x000000F0u
#define HEM_LABEL_GROUND_VEL_SHIFT 16u
#define HEM_LABEL_GROUND_VEL_MASK  0xFFFF0000u
#define HEM_CLASS_STATIONARY       0u
#define HEM_CLASS_MOVING           1u
#define HEM_CLASS_AMBIGUOUS        2u
#define HEM_CLASS_GATED            3u
#define HEM_UNFOLD_INVALID         0x8u

/* Ego record, 32 words */
#define HEM_EGO_WORDS          32u
#define HEM_EGO_BYTES          128u
#define HEM_EGO_W_FRAME_COUNT  0u
#define HEM_EGO_W_FRAME_FLAGS  1u
#define HEM_EGO_W_VX           2u
#define HEM_EGO_W_VY           3u
#define HEM_EGO_W_VZ           4u
#define HEM_EGO_W_YAW_RATE     5u
#define HEM_EGO_W_PITCH_RATE   6u
#define HEM_EGO_W_TWIST_STATUS 7u
#define HEM_EGO_W_COV          8u
#define HEM_EGO_COV_WORDS      15u
#define HEM_EGO_W_INLIERS      23u
#define HEM_EGO_W_SENSOR_FLAGS 26u
#define HEM_EGO_W_HYPOTHESES   28u

#define HEM_EGO_FRAME_FLAGS_MASK         0x000000FFu
#define HEM_EGO_TWIST_VALID_SHIFT        0u
#define HEM_EGO_TWIST_VALID_MASK         0x00000001u
#define HEM_EGO_FIT3D_SHIFT              1u
#define HEM_EGO_FIT3D_MASK               0x00000002u
#define HEM_EGO_SENSOR_COUNT_SHIFT       8u
#define HEM_EGO_SENSOR_COUNT_MASK        0x00000700u
#define HEM_EGO_FUSED_COUNT_SHIFT        12u
#define HEM_EGO_FUSED_COUNT_MASK         0x00007000u
#define HEM_EGO_FIXED_STATES_SHIFT       16u
#define HEM_EGO_FIXED_STATES_MASK        0x001F0000u
#define HEM_EGO_VOTE_OUT_SHIFT           2u
#define HEM_EGO_VOTE_OUT_MASK            0x000000FCu
#define HEM_EGO_DEPEND_KEPT_SHIFT        21u
#define HEM_EGO_DEPEND_KEPT_MASK         0x00200000u
#define HEM_EGO_RELABEL_SHIFT            24u
#define HEM_EGO_RELABEL_MASK             0x3F000000u
#define HEM_EGO_INLIERS_MASK             0x1FFFu
#define HEM_EGO_HYPOTHESES_MASK          0x01FFu
/* Sensor s: inliers in word 23 + s / 2, hypotheses in word 28 + s / 2, both at bit 16 (s % 2) */
#define HEM_EGO_PAIR_SHIFT(s)            (16u * ((s) % 2u))
/* Sensor s: flags in word 26 + s / 4 at bit 8 (s % 4) */
#define HEM_EGO_FLAGS_SHIFT(s)           (8u * ((s) % 4u))

/* Filter record, 16 words */
#define HEM_KF_REC_WORDS        16u
#define HEM_KF_REC_BYTES        64u
#define HEM_KF_REC_W_FRAME_TIME 0u
#define HEM_KF_REC_W_FLAGS      1u
#define HEM_KF_REC_W_VX         2u
#define HEM_KF_REC_W_VY         3u
#define HEM_KF_REC_W_VZ         4u
#define HEM_KF_REC_W_YAW_RATE   5u
#define HEM_KF_REC_W_PITCH_RATE 6u
#define HEM_KF_REC_W_ATTITUDE   7u
#define HEM_KF_REC_W_BIAS_XY    8u
#define HEM_KF_REC_W_BIAS_ZP    9u
#define HEM_KF_REC_W_BIAS_YN    10u
#define HEM_KF_REC_W_COV        11u
#define HEM_KF_REC_COV_WORDS    5u

#define HEM_KF_FLAG_APPLIED         0x00000001u
#define HEM_KF_FLAG_REJECTED        0x00000002u
#define HEM_KF_FLAG_INIT            0x00000004u
#define HEM_KF_FLAG_TIMEOUT         0x00000008u
#define HEM_KF_FLAG_REINIT          0x00000010u
#define HEM_KF_FLAG_PSEUDO_VZ       0x00000020u
#define HEM_KF_FLAG_LATE            0x00000040u
#define HEM_KF_FLAG_UNINIT          0x00000080u
#define HEM_KF_FLAGS_MEASURED_SHIFT 8u
#define HEM_KF_FLAGS_MEASURED_MASK  0x00001F00u
#define HEM_KF_FLAGS_UPDATES_SHIFT  16u
#define HEM_KF_FLAGS_UPDATES_MASK   0xFFFF0000u
#define HEM_KF_REC_LO_SHIFT         0u
#define HEM_KF_REC_LO_MASK          0x0000FFFFu
#define HEM_KF_REC_HI_SHIFT         16u
#define HEM_KF_REC_HI_MASK          0xFFFF0000u

/* Calibration record, one 16-byte beat per sensor, as 16-bit halfwords */
#define HEM_CAL_REC_BEAT_BYTES   16u
#define HEM_CAL_REC_ALIGN        128u
#define HEM_CAL_REC_H_EST_YAW    0u
#define HEM_CAL_REC_H_EST_PITCH  1u
#define HEM_CAL_REC_H_EST_ROLL   2u
#define HEM_CAL_REC_H_CORR_YAW   3u
#define HEM_CAL_REC_H_CORR_PITCH 4u
#define HEM_CAL_REC_H_CORR_ROLL  5u
/* FLAGS in bits 9:0 of halfword 6, as CAL_FLAGS bits 9:0 */
#define HEM_CAL_REC_H_FLAGS      6u
#define HEM_CAL_REC_FLAGS_MASK   0x03FFu
#define HEM_CAL_REC_H_UPDATES    7u

/* Ground record: beats 0 and 1 hold the road words, beat 2 + s sensor s */
#define HEM_GND_REC_BEAT_BYTES     16u
#define HEM_GND_REC_ALIGN          128u
#define HEM_GND_REC_ROAD_BEATS     2u
#define HEM_GND_REC_W_HEIGHT_FLAGS 0u
#define HEM_GND_REC_HEIGHT_MASK    0x00FFFFFFu
#define HEM_GND_REC_FLAGS_SHIFT    24u
#define HEM_GND_REC_FLAGS_MASK     0xFF000000u
#define HEM_GND_REC_W_SLOPE_X      1u
#define HEM_GND_REC_W_SLOPE_Y      2u
#define HEM_GND_REC_W_COUNT_ERR    3u
#define HEM_GND_REC_COUNT_MASK     0x00001FFFu
#define HEM_GND_REC_HEIGHT_ERR_SHIFT 16u
#define HEM_GND_REC_HEIGHT_ERR_MASK  0xFFFF0000u

/* IMU sample beat, 128 bits, as 16-bit halfwords after the 32-bit timestamp */
#define HEM_IMU_BEAT_BYTES  16u
#define HEM_IMU_H_FX        2u
#define HEM_IMU_H_FY        3u
#define HEM_IMU_H_FZ        4u
#define HEM_IMU_H_GX        5u
#define HEM_IMU_H_GY        6u
#define HEM_IMU_H_GZ        7u

/* Filter output beat, 128 bits: timestamp, five 18-bit fields and the update count */
#define HEM_KF_OUT_TIME_LSB     0u
#define HEM_KF_OUT_VX_LSB       32u
#define HEM_KF_OUT_VY_LSB       50u
#define HEM_KF_OUT_VZ_LSB       68u
#define HEM_KF_OUT_YAW_LSB      86u
#define HEM_KF_OUT_PITCH_LSB    104u
#define HEM_KF_OUT_FIELD_BITS   18u
#define HEM_KF_OUT_UPDATES_LSB  122u
#define HEM_KF_OUT_UPDATES_BITS 6u

/* Sensor and frame flags */
#define HEM_FLAG_DEGENERATE       0x01u
#define HEM_FLAG_PRIOR_REJECTED   0x02u
#define HEM_FLAG_LOW_CONSENSUS    0x04u
#define HEM_FLAG_SENSOR_MISSING   0x08u
#define HEM_FLAG_MOUNT_MISALIGNED 0x10u
#define HEM_FLAG_READ_ERROR       0x20u
#define HEM_FLAG_WRITE_ERROR      0x40u
#define HEM_FLAG_FALLBACK_2D      0x80u

#endif /* HEM_REGS_H */
