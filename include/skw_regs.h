/* ============================================================================
 * skw_regs.h : Sekondi-TIADC register map for software
 * ============================================================================ */
#ifndef SKW_REGS_H
#define SKW_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */
#define SKW_ID                          0x000u
#define SKW_CTRL                        0x004u
#define SKW_CMD                         0x008u
#define SKW_WINDOW                      0x00Cu
#define SKW_INTV                        0x010u
#define SKW_STEP                        0x014u
#define SKW_REJECT                      0x018u
#define SKW_CLIP_MAX                    0x01Cu
#define SKW_SUPV                        0x020u
#define SKW_AGREE                       0x024u
#define SKW_STATUS                      0x040u
#define SKW_IRQ_EN                      0x044u
#define SKW_STATE                       0x048u
#define SKW_WINDOW_CNT                  0x04Cu
#define SKW_MISSING_CNT                 0x050u
#define SKW_ET_ERR_CNT                  0x054u
#define SKW_ROT_ERR_CNT                 0x058u
#define SKW_OVERFLOW_CNT                0x05Cu
#define SKW_REJECT_CNT                  0x060u
#define SKW_SAT_CNT                     0x064u
#define SKW_ROLLBACK_CNT                0x068u
#define SKW_REFUSED_CNT                 0x06Cu
#define SKW_DIAG_DERIV                  0x070u
#define SKW_DIAG_RESIDUE                0x074u
#define SKW_DIAG_CAUSE                  0x078u
#define SKW_DIAG_POWER                  0x07Cu

/* arrays, one word per sub-ADC m below M, and ACT_SKEW3 only in builds
 * with the third-order term (N = 14 by default) */
#define SKW_STAGE_SKEW(m)               (0x100u + 4u * (unsigned)(m))
#define SKW_STAGE_OFS(m)                (0x140u + 4u * (unsigned)(m))
#define SKW_STAGE_GAIN(m)               (0x180u + 4u * (unsigned)(m))
#define SKW_ACT_SKEW(m)                 (0x200u + 4u * (unsigned)(m))
#define SKW_ACT_SKEW2(m)                (0x240u + 4u * (unsigned)(m))
#define SKW_ACT_OFS(m)                  (0x280u + 4u * (unsigned)(m))
#define SKW_ACT_GAIN(m)                 (0x2C0u + 4u * (unsigned)(m))
#define SKW_SNAP_SKEW(m)                (0x300u + 4u * (unsigned)(m))
#define SKW_SNAP_OFS(m)                 (0x340u + 4u * (unsigned)(m))
#define SKW_SNAP_GAIN(m)                (0x380u + 4u * (unsigned)(m))
#define SKW_ACT_SKEW3(m)                (0x3C0u + 4u * (unsigned)(m))
#define SKW_ARRAY_ENTRIES               16u

/* ============================================================================
 * Identification
 * ============================================================================ */
#define SKW_ID_MAGIC_SHIFT              16u
#define SKW_ID_MAGIC_MASK               0xFFFF0000u
#define SKW_ID_MAGIC                    0x534Bu
#define SKW_ID_M_SHIFT                  8u
#define SKW_ID_M_MASK                   0x0000FF00u
#define SKW_ID_N_SHIFT                  0u
#define SKW_ID_N_MASK                   0x000000FFu

/* ============================================================================
 * Control and command
 * ============================================================================ */
#define SKW_CTRL_SKEW_EN                (1u << 0)
#define SKW_CTRL_OFS_EN                 (1u << 1)
#define SKW_CTRL_GAIN_EN                (1u << 2)
#define SKW_CTRL_INTV_EN                (1u << 3)
#define SKW_CTRL_FREEZE                 (1u << 4)
#define SKW_CTRL_RESET                  0x0000000Fu

#define SKW_CMD_LOAD                    (1u << 0)
#define SKW_CMD_CLEAR                   (1u << 1)

/* ============================================================================
 * Window and intervention
 * ============================================================================ */
#define SKW_WINDOW_LOG2_L_SHIFT         0u
#define SKW_WINDOW_LOG2_L_MASK          0x0000001Fu
#define SKW_WINDOW_LOG2_L_MIN           10u
#define SKW_WINDOW_LOG2_L_MAX           16u
#define SKW_WINDOW_RESET                13u

/* LOG2_PERIOD runs from 2 to LOG2_L - clog2(M), and PHASE is below 2^LOG2_PERIOD */
#define SKW_INTV_LOG2_PERIOD_SHIFT      0u
#define SKW_INTV_LOG2_PERIOD_MASK       0x0000001Fu
#define SKW_INTV_LOG2_PERIOD_MIN        2u
#define SKW_INTV_PHASE_SHIFT            16u
#define SKW_INTV_PHASE_MASK             0xFFFF0000u
#define SKW_INTV_RESET(log2_m)          (13u - (unsigned)(log2_m))

/* ============================================================================
 * Step sizes
 * ============================================================================ */
#define SKW_STEP_SKEW_SHIFT_SHIFT       0u
#define SKW_STEP_SKEW_SHIFT_MASK        0x0000000Fu
#define SKW_STEP_SKEW_SHIFT_MAX_SHIFT   8u
#define SKW_STEP_SKEW_SHIFT_MAX_MASK    0x00000F00u
#define SKW_STEP_OFS_SHIFT_SHIFT        16u
#define SKW_STEP_OFS_SHIFT_MASK         0x000F0000u
#define SKW_STEP_GAIN_SHIFT_SHIFT       24u
#define SKW_STEP_GAIN_SHIFT_MASK        0x0F000000u
#define SKW_STEP_RESET                  0x02020C01u

/* ============================================================================
 * Rejection thresholds
 * ============================================================================ */
#define SKW_REJECT_PWR_MIN_EXP_SHIFT    0u
#define SKW_REJECT_PWR_MIN_EXP_MASK     0x0000003Fu
#define SKW_REJECT_DEXP_MIN_SHIFT       8u
#define SKW_REJECT_DEXP_MIN_MASK        0x00003F00u
#define SKW_REJECT_DEXP_MAX_SHIFT       16u
#define SKW_REJECT_DEXP_MAX_MASK        0x003F0000u
#define SKW_REJECT_RESET(n)             (0x003F0800u | (2u * (unsigned)(n) - 14u))

#define SKW_CLIP_MAX_SHIFT              0u
#define SKW_CLIP_MAX_MASK               0x0001FFFFu
#define SKW_CLIP_MAX_RESET              64u

/* ============================================================================
 * Supervisor
 * ============================================================================ */
#define SKW_SUPV_REF_SHIFT_SHIFT        0u
#define SKW_SUPV_REF_SHIFT_MASK         0x0000000Fu
#define SKW_SUPV_SNAP_RUN_SHIFT         8u
#define SKW_SUPV_SNAP_RUN_MASK          0x00000F00u
#define SKW_SUPV_ROLL_RUN_SHIFT         16u
#define SKW_SUPV_ROLL_RUN_MASK          0x000F0000u
#define SKW_SUPV_GROWTH_SHIFT_SHIFT     24u
#define SKW_SUPV_GROWTH_SHIFT_MASK      0x07000000u
#define SKW_SUPV_GEAR_RUN_SHIFT         28u
#define SKW_SUPV_GEAR_RUN_MASK          0xF0000000u
#define SKW_SUPV_RESET                  0x12030402u

/* ============================================================================
 * Agreement check
 * ============================================================================ */
#define SKW_AGREE_SHIFT_SHIFT           0u
#define SKW_AGREE_SHIFT_MASK            0x0000000Fu
#define SKW_AGREE_HOLD_LIMIT_SHIFT      4u
#define SKW_AGREE_HOLD_LIMIT_MASK       0x000000F0u
#define SKW_AGREE_RESET                 0x00000021u

/* ============================================================================
 * Status and interrupt enables
 * ============================================================================ */
#define SKW_STATUS_LOCK_TIMEOUT         (1u << 0)
#define SKW_STATUS_MISSING              (1u << 1)
#define SKW_STATUS_ET_ERR               (1u << 2)
#define SKW_STATUS_ROT_ERR              (1u << 3)
#define SKW_STATUS_OVERFLOW             (1u << 4)
#define SKW_STATUS_WIN_DONE             (1u << 5)
#define SKW_STATUS_WIN_REJECT           (1u << 6)
#define SKW_STATUS_SATURATE             (1u << 7)
#define SKW_STATUS_LOAD_DONE            (1u << 8)
#define SKW_STATUS_LOAD_REFUSED         (1u << 9)
#define SKW_STATUS_ROLLBACK             (1u << 10)
#define SKW_STATUS_SNAPSHOT             (1u << 11)
#define SKW_STATUS_HOLD                 (1u << 12)
#define SKW_STATUS_ALL                  0x00001FFFu

/* ============================================================================
 * State
 * ============================================================================ */
#define SKW_STATE_LOCKED                (1u << 0)
#define SKW_STATE_LOAD_PENDING          (1u << 1)
#define SKW_STATE_BANK                  (1u << 2)
#define SKW_STATE_ROT_FAULT             (1u << 3)
#define SKW_STATE_ROT_SHIFT             4u
#define SKW_STATE_ROT_MASK              0x000000F0u
#define SKW_STATE_GEAR_SHIFT            8u
#define SKW_STATE_GEAR_MASK             0x00000F00u

/* ============================================================================
 * Diagnostics of the last window
 * ============================================================================ */
#define SKW_DIAG_DERIV_K_SHIFT          0u
#define SKW_DIAG_DERIV_K_MASK           0x0000003Fu
#define SKW_DIAG_DERIV_S_POS            (1u << 8)

#define SKW_CAUSE_BAD_FRAME             (1u << 0)
#define SKW_CAUSE_ROTATION              (1u << 1)
#define SKW_CAUSE_LOW_POWER             (1u << 2)
#define SKW_CAUSE_CLIP                  (1u << 3)
#define SKW_CAUSE_STUCK                 (1u << 4)
#define SKW_CAUSE_DERIVATIVE            (1u << 5)
#define SKW_CAUSE_SKEW_HOLD             (1u << 6)
#define SKW_CAUSE_OFS_HOLD              (1u << 7)
#define SKW_CAUSE_GAIN_HOLD             (1u << 8)
#define SKW_CAUSE_REJECT_MASK           0x0000003Fu
#define SKW_CAUSE_HOLD_MASK             0x000001C0u

#define SKW_DIAG_POWER_EP_MASK          0x0000003Fu

/* ============================================================================
 * Coefficient formats, sign-extended to 32 bits in the arrays
 * ============================================================================ */
#define SKW_SKEW_WIDTH                  22u
#define SKW_SKEW_FRAC                   24u
#define SKW_SKEW2_WIDTH                 16u
#define SKW_SKEW2_FRAC                  22u
#define SKW_SKEW3_WIDTH                 17u
#define SKW_SKEW3_FRAC                  27u
#define SKW_OFS_WIDTH                   16u
#define SKW_OFS_FRAC                    6u
#define SKW_GAIN_WIDTH                  16u
#define SKW_GAIN_FRAC                   16u

#endif /* SKW_REGS_H */
