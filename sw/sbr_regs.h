#ifndef SBR_REGS_H
#define SBR_REGS_H

/* byte offsets in the AXI4-Lite window; every register is 32 bits */

#define SBR_ID                           0x000u
#define SBR_BUILD                        0x004u
#define SBR_CTRL                         0x008u
#define SBR_FE_SKEW_INT                  0x010u
#define SBR_FE_SKEW_FRAC                 0x014u
#define SBR_FE_CFG                       0x018u
#define SBR_LOS_CFG                      0x01Cu
#define SBR_CD_TARGET                    0x020u
#define SBR_CD_STEP                      0x024u
#define SBR_SCAN_RANGE                   0x028u
#define SBR_SCAN_STEP                    0x02Cu
#define SBR_TR_CFG                       0x030u
#define SBR_EQA_CFG                      0x034u
#define SBR_FOE_CFG                      0x038u
#define SBR_CPR_FS_CFG                   0x03Cu
#define SBR_SEQ_TO0                      0x040u
#define SBR_SEQ_TO1                      0x044u
#define SBR_SEQ_TO2                      0x048u
#define SBR_SEQ_TO3                      0x04Cu
#define SBR_SEQ_TO4                      0x050u
#define SBR_HEALTH                       0x054u
#define SBR_SHADOW                       0x080u
#define SBR_COMMIT                       0x084u
#define SBR_CMT_STATUS                   0x088u
#define SBR_CMT_APPLIED                  0x08Cu
#define SBR_ACTIVE                       0x090u
#define SBR_STATUS                       0x100u
#define SBR_FRAME                        0x104u
#define SBR_SEQ_INFO                     0x108u
#define SBR_FS_STATUS                    0x10Cu
#define SBR_CNT_OVR_X                    0x120u
#define SBR_CNT_OVR_Y                    0x124u
#define SBR_CNT_NODATA                   0x128u
#define SBR_CNT_EQA                      0x12Cu
#define SBR_CNT_CPR_FS                   0x130u
#define SBR_CNT_SWAP                     0x134u
#define SBR_MON_NVAR                     0x140u
#define SBR_MON_SNR                      0x144u
#define SBR_MON_CD                       0x148u
#define SBR_MON_FOE                      0x14Cu
#define SBR_MON_TR                       0x150u
#define SBR_MON_EQA                      0x154u
#define SBR_IRQ_STATUS                   0x180u
#define SBR_IRQ_ENABLE                   0x184u

/* fields: _SHIFT is the lowest bit, _MASK is in place */

#define SBR_BUILD_P_SHIFT                    0u
#define SBR_BUILD_P_MASK                     0x000000FFu
#define SBR_BUILD_VARIANT_SHIFT              8u
#define SBR_BUILD_VARIANT_MASK               0x00000100u
#define SBR_BUILD_NTAPS_SHIFT                16u
#define SBR_BUILD_NTAPS_MASK                 0x003F0000u

#define SBR_CTRL_SOFT_RST_SHIFT              0u
#define SBR_CTRL_SOFT_RST_MASK               0x00000001u
#define SBR_CTRL_ACQ_START_SHIFT             1u
#define SBR_CTRL_ACQ_START_MASK              0x00000002u
#define SBR_CTRL_ACQ_STOP_SHIFT              2u
#define SBR_CTRL_ACQ_STOP_MASK               0x00000004u
#define SBR_CTRL_CNT_CLEAR_SHIFT             3u
#define SBR_CTRL_CNT_CLEAR_MASK              0x00000008u
#define SBR_CTRL_IRQ_EN_SHIFT                8u
#define SBR_CTRL_IRQ_EN_MASK                 0x00000100u
#define SBR_CTRL_SCAN_EN_SHIFT               9u
#define SBR_CTRL_SCAN_EN_MASK                0x00000200u

#define SBR_FE_SKEW_INT_XI_SHIFT             0u
#define SBR_FE_SKEW_INT_XI_MASK              0x0000003Fu
#define SBR_FE_SKEW_INT_XQ_SHIFT             8u
#define SBR_FE_SKEW_INT_XQ_MASK              0x00003F00u
#define SBR_FE_SKEW_INT_YI_SHIFT             16u
#define SBR_FE_SKEW_INT_YI_MASK              0x003F0000u
#define SBR_FE_SKEW_INT_YQ_SHIFT             24u
#define SBR_FE_SKEW_INT_YQ_MASK              0x3F000000u

#define SBR_FE_SKEW_FRAC_XI_SHIFT            0u
#define SBR_FE_SKEW_FRAC_XI_MASK             0x0000001Fu
#define SBR_FE_SKEW_FRAC_XQ_SHIFT            8u
#define SBR_FE_SKEW_FRAC_XQ_MASK             0x00001F00u
#define SBR_FE_SKEW_FRAC_YI_SHIFT            16u
#define SBR_FE_SKEW_FRAC_YI_MASK             0x001F0000u
#define SBR_FE_SKEW_FRAC_YQ_SHIFT            24u
#define SBR_FE_SKEW_FRAC_YQ_MASK             0x1F000000u

#define SBR_FE_CFG_DC_SHIFT_SHIFT            0u
#define SBR_FE_CFG_DC_SHIFT_MASK             0x0000000Fu
#define SBR_FE_CFG_GS_EN_SHIFT               4u
#define SBR_FE_CFG_GS_EN_MASK                0x00000010u
#define SBR_FE_CFG_GS_SHIFT_SHIFT            8u
#define SBR_FE_CFG_GS_SHIFT_MASK             0x00000F00u

#define SBR_LOS_CFG_LOS_LEN_SHIFT            0u
#define SBR_LOS_CFG_LOS_LEN_MASK             0x0000FFFFu

#define SBR_CD_TARGET_TARGET_SHIFT           0u
#define SBR_CD_TARGET_TARGET_MASK            0x0000FFFFu

#define SBR_CD_STEP_STEP_MAX_SHIFT           0u
#define SBR_CD_STEP_STEP_MAX_MASK            0x0000FFFFu
#define SBR_CD_STEP_STEP_GAP_SHIFT           16u
#define SBR_CD_STEP_STEP_GAP_MASK            0xFFFF0000u

#define SBR_SCAN_RANGE_START_SHIFT           0u
#define SBR_SCAN_RANGE_START_MASK            0x0000FFFFu
#define SBR_SCAN_RANGE_STOP_SHIFT            16u
#define SBR_SCAN_RANGE_STOP_MASK             0xFFFF0000u

#define SBR_SCAN_STEP_STEP_SHIFT             0u
#define SBR_SCAN_STEP_STEP_MASK              0x0000FFFFu
#define SBR_SCAN_STEP_DWELL_SHIFT            16u
#define SBR_SCAN_STEP_DWELL_MASK             0xFFFF0000u

#define SBR_TR_CFG_KP_SHIFT                  0u
#define SBR_TR_CFG_KP_MASK                   0x0000000Fu
#define SBR_TR_CFG_KI_SHIFT                  8u
#define SBR_TR_CFG_KI_MASK                   0x00000F00u

#define SBR_EQA_CFG_DIV_THRESH_SHIFT         0u
#define SBR_EQA_CFG_DIV_THRESH_MASK          0x0000FFFFu
#define SBR_EQA_CFG_DIV_WINDOW_SHIFT         16u
#define SBR_EQA_CFG_DIV_WINDOW_MASK          0xFFFF0000u

#define SBR_FOE_CFG_LOG2N_SHIFT              0u
#define SBR_FOE_CFG_LOG2N_MASK               0x0000001Fu
#define SBR_FOE_CFG_FINE_SHIFT_SHIFT         8u
#define SBR_FOE_CFG_FINE_SHIFT_MASK          0x00000F00u

#define SBR_CPR_FS_CFG_SLIP_N_SHIFT          0u
#define SBR_CPR_FS_CFG_SLIP_N_MASK           0x00000007u
#define SBR_CPR_FS_CFG_LOCK_N_SHIFT          8u
#define SBR_CPR_FS_CFG_LOCK_N_MASK           0x00000F00u
#define SBR_CPR_FS_CFG_UNLOCK_N_SHIFT        12u
#define SBR_CPR_FS_CFG_UNLOCK_N_MASK         0x0000F000u

#define SBR_SEQ_TO0_SETTLE_SHIFT             0u
#define SBR_SEQ_TO0_SETTLE_MASK              0x0000FFFFu
#define SBR_SEQ_TO0_CD_TO_SHIFT              16u
#define SBR_SEQ_TO0_CD_TO_MASK               0xFFFF0000u

#define SBR_SEQ_TO1_SCAN_TO_SHIFT            0u
#define SBR_SEQ_TO1_SCAN_TO_MASK             0x0000FFFFu
#define SBR_SEQ_TO1_TR_TO_SHIFT              16u
#define SBR_SEQ_TO1_TR_TO_MASK               0xFFFF0000u

#define SBR_SEQ_TO2_CMA_TO_SHIFT             0u
#define SBR_SEQ_TO2_CMA_TO_MASK              0x0000FFFFu
#define SBR_SEQ_TO2_FOE_TO_SHIFT             16u
#define SBR_SEQ_TO2_FOE_TO_MASK              0xFFFF0000u

#define SBR_SEQ_TO3_CPR_TO_SHIFT             0u
#define SBR_SEQ_TO3_CPR_TO_MASK              0x0000FFFFu
#define SBR_SEQ_TO3_FS_TO_SHIFT              16u
#define SBR_SEQ_TO3_FS_TO_MASK               0xFFFF0000u

#define SBR_SEQ_TO4_RDE_DWELL_SHIFT          0u
#define SBR_SEQ_TO4_RDE_DWELL_MASK           0x0000FFFFu
#define SBR_SEQ_TO4_TRACK_DWELL_SHIFT        16u
#define SBR_SEQ_TO4_TRACK_DWELL_MASK         0xFFFF0000u

/* SNR_MIN is signed, 1/16 dB; FRAMES = 0 disables the condition */
#define SBR_HEALTH_SNR_MIN_SHIFT             0u
#define SBR_HEALTH_SNR_MIN_MASK              0x0000FFFFu
#define SBR_HEALTH_FRAMES_SHIFT              16u
#define SBR_HEALTH_FRAMES_MASK               0x00FF0000u
#define SBR_HEALTH_RESTART_EN_SHIFT          24u
#define SBR_HEALTH_RESTART_EN_MASK           0x01000000u

#define SBR_SHADOW_MOD_SHIFT                 0u
#define SBR_SHADOW_MOD_MASK                  0x00000001u
#define SBR_SHADOW_NTAPS_SHIFT               8u
#define SBR_SHADOW_NTAPS_MASK                0x00003F00u
#define SBR_SHADOW_MU_ACQ_SHIFT              16u
#define SBR_SHADOW_MU_ACQ_MASK               0x000F0000u
#define SBR_SHADOW_MU_TRACK_SHIFT            20u
#define SBR_SHADOW_MU_TRACK_MASK             0x00F00000u

#define SBR_COMMIT_FRAME_SHIFT               0u
#define SBR_COMMIT_FRAME_MASK                0x0000FFFFu
#define SBR_COMMIT_IMM_SHIFT                 16u
#define SBR_COMMIT_IMM_MASK                  0x00010000u

#define SBR_CMT_STATUS_FRAME_SHIFT           0u
#define SBR_CMT_STATUS_FRAME_MASK            0x0000FFFFu
#define SBR_CMT_STATUS_PENDING_SHIFT         16u
#define SBR_CMT_STATUS_PENDING_MASK          0x00010000u
#define SBR_CMT_STATUS_SENT_SHIFT            17u
#define SBR_CMT_STATUS_SENT_MASK             0x00020000u
#define SBR_CMT_STATUS_LATE_SHIFT            18u
#define SBR_CMT_STATUS_LATE_MASK             0x00040000u
#define SBR_CMT_STATUS_OVERDUE_SHIFT         19u
#define SBR_CMT_STATUS_OVERDUE_MASK          0x00080000u
#define SBR_CMT_STATUS_ACKS_SHIFT            20u
#define SBR_CMT_STATUS_ACKS_MASK             0x00F00000u

#define SBR_CMT_APPLIED_FRAME_SHIFT          0u
#define SBR_CMT_APPLIED_FRAME_MASK           0x0000FFFFu
#define SBR_CMT_APPLIED_VALID_SHIFT          16u
#define SBR_CMT_APPLIED_VALID_MASK           0x00010000u
#define SBR_CMT_APPLIED_IMM_SHIFT            17u
#define SBR_CMT_APPLIED_IMM_MASK             0x00020000u

#define SBR_ACTIVE_MOD_SHIFT                 0u
#define SBR_ACTIVE_MOD_MASK                  0x00000001u
#define SBR_ACTIVE_NTAPS_SHIFT               8u
#define SBR_ACTIVE_NTAPS_MASK                0x00003F00u
#define SBR_ACTIVE_MU_ACQ_SHIFT              16u
#define SBR_ACTIVE_MU_ACQ_MASK               0x000F0000u
#define SBR_ACTIVE_MU_TRACK_SHIFT            20u
#define SBR_ACTIVE_MU_TRACK_MASK             0x00F00000u

#define SBR_STATUS_SEQ_STATE_SHIFT           0u
#define SBR_STATUS_SEQ_STATE_MASK            0x0000000Fu
#define SBR_STATUS_TR_LOCK_SHIFT             8u
#define SBR_STATUS_TR_LOCK_MASK              0x00000100u
#define SBR_STATUS_EQA_CONV_SHIFT            9u
#define SBR_STATUS_EQA_CONV_MASK             0x00000200u
#define SBR_STATUS_FOE_DONE_SHIFT            10u
#define SBR_STATUS_FOE_DONE_MASK             0x00000400u
#define SBR_STATUS_CPR_LOCK_SHIFT            11u
#define SBR_STATUS_CPR_LOCK_MASK             0x00000800u
#define SBR_STATUS_FS_LOCK_SHIFT             12u
#define SBR_STATUS_FS_LOCK_MASK              0x00001000u
#define SBR_STATUS_FRNUM_OK_SHIFT            13u
#define SBR_STATUS_FRNUM_OK_MASK             0x00002000u
#define SBR_STATUS_GRID_SHIFT                14u
#define SBR_STATUS_GRID_MASK                 0x00004000u
#define SBR_STATUS_CD_BUSY_SHIFT             15u
#define SBR_STATUS_CD_BUSY_MASK              0x00008000u
#define SBR_STATUS_SCAN_BUSY_SHIFT           16u
#define SBR_STATUS_SCAN_BUSY_MASK            0x00010000u
#define SBR_STATUS_SCAN_DONE_SHIFT           17u
#define SBR_STATUS_SCAN_DONE_MASK            0x00020000u
#define SBR_STATUS_NODATA_SHIFT              18u
#define SBR_STATUS_NODATA_MASK               0x00040000u
#define SBR_STATUS_LOS_SHIFT                 19u
#define SBR_STATUS_LOS_MASK                  0x00080000u
#define SBR_STATUS_DP_RST_SHIFT              20u
#define SBR_STATUS_DP_RST_MASK               0x00100000u

#define SBR_FRAME_FRAME_SHIFT                0u
#define SBR_FRAME_FRAME_MASK                 0x0000FFFFu
#define SBR_FRAME_KNOWN_SHIFT                16u
#define SBR_FRAME_KNOWN_MASK                 0x00010000u
#define SBR_FRAME_ESTIMATED_SHIFT            17u
#define SBR_FRAME_ESTIMATED_MASK             0x00020000u

#define SBR_SEQ_INFO_CAUSE_SHIFT             0u
#define SBR_SEQ_INFO_CAUSE_MASK              0x0000000Fu
#define SBR_SEQ_INFO_FROM_SHIFT              4u
#define SBR_SEQ_INFO_FROM_MASK               0x000000F0u
#define SBR_SEQ_INFO_TO_SHIFT                8u
#define SBR_SEQ_INFO_TO_MASK                 0x00000F00u
#define SBR_SEQ_INFO_RESTARTS_SHIFT          16u
#define SBR_SEQ_INFO_RESTARTS_MASK           0xFFFF0000u

/* two's complement, bit 11 is the sign */
#define SBR_FS_STATUS_POL_SKEW_SHIFT         0u
#define SBR_FS_STATUS_POL_SKEW_MASK          0x00000FFFu
#define SBR_FS_STATUS_SWAP_SHIFT             16u
#define SBR_FS_STATUS_SWAP_MASK              0x00010000u
#define SBR_FS_STATUS_CONJ_SHIFT             17u
#define SBR_FS_STATUS_CONJ_MASK              0x00020000u
#define SBR_FS_STATUS_QUAD_X_SHIFT           20u
#define SBR_FS_STATUS_QUAD_X_MASK            0x00300000u
#define SBR_FS_STATUS_QUAD_Y_SHIFT           22u
#define SBR_FS_STATUS_QUAD_Y_MASK            0x00C00000u

#define SBR_CNT_OVR_X_XI_SHIFT               0u
#define SBR_CNT_OVR_X_XI_MASK                0x0000FFFFu
#define SBR_CNT_OVR_X_XQ_SHIFT               16u
#define SBR_CNT_OVR_X_XQ_MASK                0xFFFF0000u

#define SBR_CNT_OVR_Y_YI_SHIFT               0u
#define SBR_CNT_OVR_Y_YI_MASK                0x0000FFFFu
#define SBR_CNT_OVR_Y_YQ_SHIFT               16u
#define SBR_CNT_OVR_Y_YQ_MASK                0xFFFF0000u

#define SBR_CNT_NODATA_COUNT_SHIFT           0u
#define SBR_CNT_NODATA_COUNT_MASK            0xFFFFFFFFu

#define SBR_CNT_EQA_ROLLBACK_SHIFT           0u
#define SBR_CNT_EQA_ROLLBACK_MASK            0x0000FFFFu
#define SBR_CNT_EQA_SING_SHIFT               16u
#define SBR_CNT_EQA_SING_MASK                0xFFFF0000u

#define SBR_CNT_CPR_FS_SLIP_SHIFT            0u
#define SBR_CNT_CPR_FS_SLIP_MASK             0x0000FFFFu
#define SBR_CNT_CPR_FS_CHECK_FAIL_SHIFT      16u
#define SBR_CNT_CPR_FS_CHECK_FAIL_MASK       0xFFFF0000u

#define SBR_CNT_SWAP_COUNT_SHIFT             0u
#define SBR_CNT_SWAP_COUNT_MASK              0x0000FFFFu

#define SBR_MON_NVAR_X_SHIFT                 0u
#define SBR_MON_NVAR_X_MASK                  0x0000FFFFu
#define SBR_MON_NVAR_Y_SHIFT                 16u
#define SBR_MON_NVAR_Y_MASK                  0xFFFF0000u

#define SBR_MON_SNR_X_SHIFT                  0u
#define SBR_MON_SNR_X_MASK                   0x0000FFFFu
#define SBR_MON_SNR_Y_SHIFT                  16u
#define SBR_MON_SNR_Y_MASK                   0xFFFF0000u

#define SBR_MON_CD_CURRENT_SHIFT             0u
#define SBR_MON_CD_CURRENT_MASK              0x0000FFFFu
#define SBR_MON_CD_SCAN_BEST_SHIFT           16u
#define SBR_MON_CD_SCAN_BEST_MASK            0xFFFF0000u

#define SBR_MON_FOE_FREQ_SHIFT               0u
#define SBR_MON_FOE_FREQ_MASK                0xFFFFFFFFu

#define SBR_MON_TR_FREQ_SHIFT                0u
#define SBR_MON_TR_FREQ_MASK                 0xFFFFFFFFu

#define SBR_MON_EQA_ERR_POWER_SHIFT          0u
#define SBR_MON_EQA_ERR_POWER_MASK           0x0000FFFFu

#define SBR_IRQ_STATUS_STATUS_SHIFT          0u
#define SBR_IRQ_STATUS_STATUS_MASK           0x00007FFFu

#define SBR_IRQ_ENABLE_ENABLE_SHIFT          0u
#define SBR_IRQ_ENABLE_ENABLE_MASK           0x00007FFFu

/* interrupt bits, shared by IRQ_STATUS and IRQ_ENABLE */
#define SBR_IRQ_CMT_DONE                     (1u << 0)
#define SBR_IRQ_CMT_LATE                     (1u << 1)
#define SBR_IRQ_CMT_OVERDUE                  (1u << 2)
#define SBR_IRQ_ACQ_LOCKED                   (1u << 3)
#define SBR_IRQ_ACQ_RESTART                  (1u << 4)
#define SBR_IRQ_ACQ_TIMEOUT                  (1u << 5)
#define SBR_IRQ_FRAME_LOST                   (1u << 6)
#define SBR_IRQ_LOS                          (1u << 7)
#define SBR_IRQ_DIVERGE                      (1u << 8)
#define SBR_IRQ_SING                         (1u << 9)
#define SBR_IRQ_SLIP                         (1u << 10)
#define SBR_IRQ_SCAN_DONE                    (1u << 11)
#define SBR_IRQ_DP_RST_DONE                  (1u << 12)
#define SBR_IRQ_POL_SKEW                     (1u << 13)
#define SBR_IRQ_LOW_SNR                      (1u << 14)

#define SBR_ID_VALUE                         0x53420100u
#define SBR_MOD_QPSK                         0u
#define SBR_MOD_16QAM                        1u

/* sequencer states (STATUS.SEQ_STATE) */
#define SBR_SEQ_IDLE                         0u
#define SBR_SEQ_SETTLE                       1u
#define SBR_SEQ_CD                           2u
#define SBR_SEQ_TR                           3u
#define SBR_SEQ_CMA                          4u
#define SBR_SEQ_FOE                          5u
#define SBR_SEQ_CPR                          6u
#define SBR_SEQ_FS                           7u
#define SBR_SEQ_RDE                          8u
#define SBR_SEQ_TRACK                        9u

/* restart causes (SEQ_INFO.CAUSE) */
#define SBR_CAUSE_NONE                       0u
#define SBR_CAUSE_START                      1u
#define SBR_CAUSE_IMMEDIATE                  2u
#define SBR_CAUSE_SOFT_RST                   3u
#define SBR_CAUSE_TIMEOUT                    4u
#define SBR_CAUSE_FRAME_LOST                 5u
#define SBR_CAUSE_DIVERGE                    6u
#define SBR_CAUSE_LOS                        7u
#define SBR_CAUSE_LOW_SNR                    8u
#define SBR_CAUSE_NOT_CONVERGED              9u

/* sequencer times and DIV_WINDOW count units of 2048 symbols, 2048 / P core clock cycles */
#define SBR_SEQ_TIME_UNIT_SYMBOLS            2048u
#define SBR_COMMIT_LEAD_FRAMES               2u
#define SBR_COMMIT_MAX_AHEAD                 0x7FFFu

#endif
