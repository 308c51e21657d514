#ifndef STG_PAM4RX_REGS_H
#define STG_PAM4RX_REGS_H

/* Masks are given in place, so a field reads as (word & MASK) >> SHIFT. */

/* REGISTER ADDRESSES */
#define STG_REG_ID              0x000u
#define STG_REG_CONFIG          0x004u
#define STG_REG_COMMIT          0x008u
#define STG_REG_COMMIT_STATUS   0x00Cu
#define STG_REG_IRQ_STATUS      0x010u
#define STG_REG_IRQ_ENABLE      0x014u
#define STG_REG_CMD             0x018u
#define STG_REG_CMD_STATUS      0x01Cu
#define STG_REG_SNAP_CDR        0x020u
#define STG_REG_SNAP_FREQ       0x024u
#define STG_REG_SNAP_AGC        0x028u
#define STG_REG_SNAP_SET        0x02Cu
#define STG_REG_SNAP_PRBS_ERR   0x030u
#define STG_REG_SNAP_PRBS_BITS  0x034u
#define STG_REG_SNAP_SNR_SIG    0x038u
#define STG_REG_SNAP_SNR_ERR    0x03Cu
#define STG_REG_HIST_ADDR       0x040u
#define STG_REG_HIST_DATA       0x044u
#define STG_REG_SNAP_BRINGUP    0x048u
#define STG_REG_SNAP_OFFSET(s)  (0x080u + 4u * (unsigned)(s))
#define STG_REG_BANK0(w)        (0x100u + 4u * (unsigned)(w))
#define STG_REG_BANK1(w)        (0x180u + 4u * (unsigned)(w))
#define STG_REG_BANK(b, w)      (0x100u + 0x80u * (unsigned)(b) + 4u * (unsigned)(w))
#define STG_REG_CTRL(w)         (0x200u + 4u * (unsigned)(w))

/* SIZES */
#define STG_ID_VALUE            0x53544701u
#define STG_NT_LR               24u
#define STG_NT_SR               8u
#define STG_SLICES              32u
#define STG_BANK_WORDS          32u
#define STG_CTRL_WORDS          29u
#define STG_HIST_BINS           512u

/* CONFIG */
#define STG_CONFIG_LANES_SHIFT      0u
#define STG_CONFIG_LANES_MASK       0x0000FFFFu
#define STG_CONFIG_NT_SHIFT         16u
#define STG_CONFIG_NT_MASK          0x001F0000u
#define STG_CONFIG_VARIANT_SHIFT    24u
#define STG_CONFIG_VARIANT_MASK     0x01000000u
#define STG_VARIANT_LR              0u
#define STG_VARIANT_SR              1u

/* COMMIT GROUPS */
#define STG_GRP_COEF            (1u << 0)
#define STG_GRP_SHAPE           (1u << 1)
#define STG_GRP_MLSE            (1u << 2)
#define STG_GRP_GEAR            (1u << 3)
#define STG_GRP_CTRL            (1u << 4)
#define STG_GRP_BANK            (STG_GRP_COEF | STG_GRP_SHAPE | STG_GRP_MLSE | STG_GRP_GEAR)

/* COMMIT */
#define STG_COMMIT_GROUPS_SHIFT     0u
#define STG_COMMIT_GROUPS_MASK      0x0000001Fu
#define STG_COMMIT_BANK_SHIFT       8u
#define STG_COMMIT_BANK_MASK        0x00000100u

/* COMMIT_STATUS */
#define STG_COMMIT_STATUS_BUSY_SHIFT            0u
#define STG_COMMIT_STATUS_BUSY_MASK             0x00000001u
#define STG_COMMIT_STATUS_RESULT_SHIFT          1u
#define STG_COMMIT_STATUS_RESULT_MASK           0x00000006u
#define STG_COMMIT_STATUS_ACTIVE_VALID_SHIFT    3u
#define STG_COMMIT_STATUS_ACTIVE_VALID_MASK     0x00000008u
#define STG_COMMIT_STATUS_ACTIVE_BANK_SHIFT     4u
#define STG_COMMIT_STATUS_ACTIVE_BANK_MASK      0x00000010u
#define STG_COMMIT_STATUS_READY_SHIFT           5u
#define STG_COMMIT_STATUS_READY_MASK            0x00000020u
#define STG_COMMIT_STATUS_BANK0_LOCKED_SHIFT    6u
#define STG_COMMIT_STATUS_BANK0_LOCKED_MASK     0x00000040u
#define STG_COMMIT_STATUS_BANK1_LOCKED_SHIFT    7u
#define STG_COMMIT_STATUS_BANK1_LOCKED_MASK     0x00000080u
#define STG_COMMIT_STATUS_SHADOW_LOCKED_SHIFT   8u
#define STG_COMMIT_STATUS_SHADOW_LOCKED_MASK    0x00000100u
#define STG_COMMIT_STATUS_LAST_MASK_SHIFT       9u
#define STG_COMMIT_STATUS_LAST_MASK_MASK        0x00003E00u

#define STG_RESULT_NONE         0u
#define STG_RESULT_DONE         1u
#define STG_RESULT_ABORTED      2u

/* INTERRUPTS (IRQ_STATUS and IRQ_ENABLE) */
#define STG_IRQ_COMMIT          (1u << 0)
#define STG_IRQ_LOS             (1u << 1)
#define STG_IRQ_LOL             (1u << 2)
#define STG_IRQ_BRINGUP_DONE    (1u << 3)
#define STG_IRQ_BRINGUP_FAIL    (1u << 4)
#define STG_IRQ_PRBS            (1u << 5)
#define STG_IRQ_HIST_FULL       (1u << 6)
#define STG_IRQ_ALL             0x0000007Fu

/* COMMANDS (CMD, and CMD_STATUS busy bits) */
#define STG_CMD_START           (1u << 0)
#define STG_CMD_SNAPSHOT        (1u << 1)
#define STG_CMD_CLEAR           (1u << 2)
#define STG_CMD_HIST_RUN        (1u << 3)
#define STG_CMD_HIST_STOP       (1u << 4)
#define STG_CMD_ALL             0x0000001Fu

#define STG_CMD_STATUS_BUSY_SHIFT           0u
#define STG_CMD_STATUS_BUSY_MASK            0x0000001Fu
#define STG_CMD_STATUS_SNAPSHOT_DONE_SHIFT  8u
#define STG_CMD_STATUS_SNAPSHOT_DONE_MASK   0x00000100u
#define STG_CMD_STATUS_NOT_SERVED_SHIFT     16u
#define STG_CMD_STATUS_NOT_SERVED_MASK      0x001F0000u

/* SNAPSHOT */
#define STG_SNAP_CDR_PI_CODE_SHIFT      0u
#define STG_SNAP_CDR_PI_CODE_MASK       0x0000007Fu
#define STG_SNAP_CDR_LOCK_SHIFT         8u
#define STG_SNAP_CDR_LOCK_MASK          0x00000100u
#define STG_SNAP_CDR_GEAR_TRK_SHIFT     9u
#define STG_SNAP_CDR_GEAR_TRK_MASK      0x00000200u
#define STG_SNAP_AGC_VGA_CODE_SHIFT     0u
#define STG_SNAP_AGC_VGA_CODE_MASK      0x0000003Fu
#define STG_SNAP_AGC_SIGNAL_SHIFT       8u
#define STG_SNAP_AGC_SIGNAL_MASK        0x00000100u
#define STG_SNAP_SET_FLIP_COUNT_SHIFT   0u
#define STG_SNAP_SET_FLIP_COUNT_MASK    0x0000FFFFu
#define STG_SNAP_SET_WORK_TAG_SHIFT     16u
#define STG_SNAP_SET_WORK_TAG_MASK      0x00010000u
#define STG_SNAP_SET_SEQ_STATE_SHIFT    20u
#define STG_SNAP_SET_SEQ_STATE_MASK     0x00F00000u
#define STG_SNAP_SET_PRBS_SYNC_SHIFT    24u
#define STG_SNAP_SET_PRBS_SYNC_MASK     0x01000000u
#define STG_SNAP_OFFSET_MASK            0x00000FFFu
#define STG_SNAP_BRINGUP_CYCLES_SHIFT   0u
#define STG_SNAP_BRINGUP_CYCLES_MASK    0x000FFFFFu

/* HISTOGRAM READOUT */
#define STG_HIST_ADDR_BIN_SHIFT         0u
#define STG_HIST_ADDR_BIN_MASK          0x000001FFu
#define STG_HIST_DATA_COUNT_SHIFT       0u
#define STG_HIST_DATA_COUNT_MASK        0x0000FFFFu
#define STG_HIST_DATA_NOT_SERVED_SHIFT  30u
#define STG_HIST_DATA_NOT_SERVED_MASK   0x40000000u
#define STG_HIST_DATA_COMPLETE_SHIFT    31u
#define STG_HIST_DATA_COMPLETE_MASK     0x80000000u

/* BANK WORDS */
#define STG_BANK_FFE            0u   /* words 0 to NT - 1, one tap each */
#define STG_BANK_FEEDBACK       24u
#define STG_BANK_LEVELS         25u
#define STG_BANK_THRESH         26u
#define STG_BANK_SHAPE          27u
#define STG_BANK_MLSE           28u
#define STG_BANK_GEAR0          29u
#define STG_BANK_GEAR1          30u

#define STG_BANK_FFE_TAP_SHIFT          0u
#define STG_BANK_FFE_TAP_MASK           0x000001FFu
#define STG_BANK_FEEDBACK_SHIFT         0u
#define STG_BANK_FEEDBACK_MASK          0x000000FFu
#define STG_BANK_LEVEL_SHIFT(d)         (8u * (unsigned)(d))
#define STG_BANK_LEVEL_MASK(d)          (0xFFu << STG_BANK_LEVEL_SHIFT(d))
#define STG_BANK_MLSE_REL_THR_SHIFT     0u
#define STG_BANK_MLSE_REL_THR_MASK      0x000000FFu
#define STG_BANK_SLICER_MARGIN_SHIFT    8u
#define STG_BANK_SLICER_MARGIN_MASK     0x0000FF00u
#define STG_BANK_NTAPS_SHIFT            0u
#define STG_BANK_NTAPS_MASK             0x0000001Fu
#define STG_BANK_MAIN_SHIFT             8u
#define STG_BANK_MAIN_MASK              0x00001F00u
#define STG_BANK_MLSE_ENABLE_SHIFT      0u
#define STG_BANK_MLSE_ENABLE_MASK       0x00000001u

/* Reset values of the level and threshold words */
#define STG_BANK_LEVELS_RESET_LR        0x4818E8B8u  /* -72, -24, 24, 72 */
#define STG_BANK_LEVELS_RESET_SR        0x6020E0A0u  /* -96, -32, 32, 96 */
#define STG_BANK_THRESH_RESET_LR        0x00000814u  /* mlse_rel_thr 20, slicer_margin 8 */
#define STG_BANK_THRESH_RESET_SR        0x00000808u  /* mlse_rel_thr 8, slicer_margin 8 */

/* Gear words, both in a bank (29, 30) and as presets in the control shadow */
#define STG_GEAR_KP_SHIFT               0u
#define STG_GEAR_KP_MASK                0x0000001Fu
#define STG_GEAR_KI_SHIFT               8u
#define STG_GEAR_KI_MASK                0x00001F00u
#define STG_GEAR_PMAX_SHIFT             16u
#define STG_GEAR_PMAX_MASK              0x00FF0000u
#define STG_GEAR_FAID_EN_SHIFT          24u
#define STG_GEAR_FAID_EN_MASK           0x01000000u
#define STG_GEAR_FAID_STEP_SHIFT        0u
#define STG_GEAR_FAID_STEP_MASK         0x000000FFu

/* CONTROL SHADOW WORDS */
#define STG_CTRL_TRIM_GAIN      0u   /* words 0 to 7, slices 4w to 4w + 3 */
#define STG_CTRL_TRIM           8u
#define STG_CTRL_AGC            9u
#define STG_CTRL_SIGDET         10u
#define STG_CTRL_DECODE         11u
#define STG_CTRL_EPOCH          12u
#define STG_CTRL_CDR            13u
#define STG_CTRL_EYE            14u
#define STG_CTRL_LOCK0          15u
#define STG_CTRL_LOCK1          16u
#define STG_CTRL_LOCK2          17u
#define STG_CTRL_GEAR_ACQ0      18u
#define STG_CTRL_GEAR_ACQ1      19u
#define STG_CTRL_GEAR_TRK0      20u
#define STG_CTRL_GEAR_TRK1      21u
#define STG_CTRL_ADAPT          22u
#define STG_CTRL_HOLD           23u
#define STG_CTRL_BOUND          24u
#define STG_CTRL_MON            25u
#define STG_CTRL_SEQ0           26u
#define STG_CTRL_SEQ1           27u
#define STG_CTRL_SEQ2           28u

#define STG_CTRL_TRIM_GAIN_SHIFT(s)     (8u * ((unsigned)(s) % 4u))
#define STG_CTRL_TRIM_GAIN_MASK(s)      (0xFFu << STG_CTRL_TRIM_GAIN_SHIFT(s))
#define STG_CTRL_OFS_TRACK_EN_SHIFT     0u
#define STG_CTRL_OFS_TRACK_EN_MASK      0x00000001u
#define STG_CTRL_OFS_MU_SHIFT           8u
#define STG_CTRL_OFS_MU_MASK            0x00000F00u
#define STG_CTRL_AGC_EN_SHIFT           0u
#define STG_CTRL_AGC_EN_MASK            0x00000001u
#define STG_CTRL_AGC_UNGATED_SHIFT      1u
#define STG_CTRL_AGC_UNGATED_MASK       0x00000002u
#define STG_CTRL_AGC_WINDOW_SHIFT       8u
#define STG_CTRL_AGC_WINDOW_MASK        0x00000F00u
#define STG_CTRL_AGC_TARGET_SHIFT       16u
#define STG_CTRL_AGC_TARGET_MASK        0x00FF0000u
#define STG_CTRL_AGC_DEADBAND_SHIFT     24u
#define STG_CTRL_AGC_DEADBAND_MASK      0xFF000000u
#define STG_CTRL_SD_ASSERT_SHIFT        0u
#define STG_CTRL_SD_ASSERT_MASK         0x000000FFu
#define STG_CTRL_SD_DEASSERT_SHIFT      8u
#define STG_CTRL_SD_DEASSERT_MASK       0x0000FF00u
#define STG_CTRL_PRECODE_EN_SHIFT       0u
#define STG_CTRL_PRECODE_EN_MASK        0x00000001u
#define STG_CTRL_LANE_REV_SHIFT         1u
#define STG_CTRL_LANE_REV_MASK          0x00000002u
#define STG_CTRL_BIT_SWAP_SHIFT         2u
#define STG_CTRL_BIT_SWAP_MASK          0x00000004u
#define STG_CTRL_EPOCH_LOG2_SHIFT       0u
#define STG_CTRL_EPOCH_LOG2_MASK        0x0000000Fu
#define STG_CTRL_CDR_MANUAL_SHIFT       0u
#define STG_CTRL_CDR_MANUAL_MASK        0x00000001u
#define STG_CTRL_MANUAL_CODE_SHIFT      8u
#define STG_CTRL_MANUAL_CODE_MASK       0x00007F00u
#define STG_CTRL_CTLE_CODE_SHIFT        16u
#define STG_CTRL_CTLE_CODE_MASK         0x000F0000u
#define STG_CTRL_EYE_THR_SHIFT          0u
#define STG_CTRL_EYE_THR_MASK           0x000000FFu
#define STG_CTRL_EYE_OPEN_SHIFT         8u
#define STG_CTRL_EYE_OPEN_MASK          0x0000FF00u
#define STG_CTRL_EYE_CLOSED_SHIFT       16u
#define STG_CTRL_EYE_CLOSED_MASK        0x00FF0000u
#define STG_CTRL_LOCK_EYE_THR_SHIFT     24u
#define STG_CTRL_LOCK_EYE_THR_MASK      0xFF000000u
#define STG_CTRL_LOCK_WINDOW_SHIFT      0u
#define STG_CTRL_LOCK_WINDOW_MASK       0x0000000Fu
#define STG_CTRL_LOCK_GOOD_SHIFT        4u
#define STG_CTRL_LOCK_GOOD_MASK         0x00000030u
#define STG_CTRL_LOL_SLIPS_SHIFT        8u
#define STG_CTRL_LOL_SLIPS_MASK         0x0000FF00u
#define STG_CTRL_LOCK_PD_THR_SHIFT      16u
#define STG_CTRL_LOCK_PD_THR_MASK       0xFFFF0000u
#define STG_CTRL_LOL_PD_THR_SHIFT       0u
#define STG_CTRL_LOL_PD_THR_MASK        0x0000FFFFu
#define STG_CTRL_LOCK_F_THR_SHIFT       16u
#define STG_CTRL_LOCK_F_THR_MASK        0xFFFF0000u
#define STG_CTRL_LOL_F_THR_SHIFT        0u
#define STG_CTRL_LOL_F_THR_MASK         0x0000FFFFu
#define STG_CTRL_ESC_STEP_SHIFT         16u
#define STG_CTRL_ESC_STEP_MASK          0x00FF0000u
#define STG_CTRL_ADAPT_FREEZE_SHIFT     0u
#define STG_CTRL_ADAPT_FREEZE_MASK      0x00000001u
#define STG_CTRL_MU_FFE_SHIFT           8u
#define STG_CTRL_MU_FFE_MASK            0x00000F00u
#define STG_CTRL_MU_LEVEL_SHIFT         12u
#define STG_CTRL_MU_LEVEL_MASK          0x0000F000u
#define STG_CTRL_MU_FB_SHIFT            16u
#define STG_CTRL_MU_FB_MASK             0x000F0000u
#define STG_CTRL_LEAK_SHIFT             24u
#define STG_CTRL_LEAK_MASK              0x0F000000u
#define STG_CTRL_HOLD_TAP_SHIFT         0u
#define STG_CTRL_HOLD_TAP_MASK          0x00FFFFFFu
#define STG_CTRL_HOLD_FB_SHIFT          24u
#define STG_CTRL_HOLD_FB_MASK           0x01000000u
#define STG_CTRL_HOLD_LEVEL_SHIFT       25u
#define STG_CTRL_HOLD_LEVEL_MASK        0x02000000u
#define STG_CTRL_BOUND_TAP_SHIFT        0u
#define STG_CTRL_BOUND_TAP_MASK         0x000000FFu
#define STG_CTRL_BOUND_FB_SHIFT         8u
#define STG_CTRL_BOUND_FB_MASK          0x00007F00u
#define STG_CTRL_LEVEL_MIN_SHIFT        16u
#define STG_CTRL_LEVEL_MIN_MASK         0x007F0000u
#define STG_CTRL_LEVEL_MAX_SHIFT        24u
#define STG_CTRL_LEVEL_MAX_MASK         0x7F000000u
#define STG_CTRL_PRBS_POLY_SHIFT        0u
#define STG_CTRL_PRBS_POLY_MASK         0x00000003u
#define STG_CTRL_PRBS_EN_SHIFT          2u
#define STG_CTRL_PRBS_EN_MASK           0x00000004u
#define STG_CTRL_HIST_MODE_SHIFT        3u
#define STG_CTRL_HIST_MODE_MASK         0x00000008u
#define STG_CTRL_SNR_WINDOW_SHIFT       8u
#define STG_CTRL_SNR_WINDOW_MASK        0x00000F00u
#define STG_CTRL_T_SIGDET_SHIFT         0u
#define STG_CTRL_T_SIGDET_MASK          0x0000FFFFu
#define STG_CTRL_T_AGC_SHIFT            16u
#define STG_CTRL_T_AGC_MASK             0xFFFF0000u
#define STG_CTRL_T_ACQ_SHIFT            0u
#define STG_CTRL_T_ACQ_MASK             0x0000FFFFu
#define STG_CTRL_T_FFE_SHIFT            16u
#define STG_CTRL_T_FFE_MASK             0xFFFF0000u
#define STG_CTRL_T_TRACK_SHIFT          0u
#define STG_CTRL_T_TRACK_MASK           0x0000FFFFu

#define STG_PRBS_POLY_PRBS7     0u
#define STG_PRBS_POLY_PRBS15    1u
#define STG_PRBS_POLY_PRBS31    2u

#endif
