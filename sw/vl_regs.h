/* ============================================================================
 * vl_regs.h : Villarrica-DPD register map for software
 * ============================================================================
 */
#ifndef VL_REGS_H
#define VL_REGS_H

/* ----------------------------------------------------------------------------
 * Global registers, byte offsets from the block base
 * ----------------------------------------------------------------------------
 */
#define VL_ADDR_ID              0x000u
#define VL_ADDR_BUILD           0x004u
#define VL_ADDR_CTRL            0x008u
#define VL_ADDR_CMD             0x00Cu
#define VL_ADDR_FRAME           0x010u
#define VL_ADDR_CFR_CFG         0x014u
#define VL_ADDR_CFR_EFF         0x018u
#define VL_ADDR_LIM_CFG         0x01Cu
#define VL_ADDR_STATUS          0x020u
#define VL_ADDR_IRQ_EN          0x024u
#define VL_ADDR_STATE           0x028u
#define VL_ADDR_FSC_CFG         0x02Cu
#define VL_ADDR_FSC_THR         0x030u
#define VL_ADDR_FSC_GUARD       0x034u
#define VL_ADDR_ADP_CFG         0x040u
#define VL_ADDR_ADP_LAMBDA      0x044u
#define VL_ADDR_ADP_SCHED       0x048u
#define VL_ADDR_CAP_CFG         0x04Cu
#define VL_ADDR_CAP_QUAL        0x050u
#define VL_ADDR_ADP_STAT        0x054u
#define VL_ADDR_ADP_EREF        0x058u
#define VL_ADDR_ADP_ETRIAL      0x05Cu
#define VL_ADDR_ADP_GINV        0x060u
#define VL_ADDR_ADP_PREF        0x064u
#define VL_ADDR_ADP_PTRIAL      0x068u
#define VL_ADDR_ADP_DELAY       0x06Cu

#define VL_ID_VALUE             0x564C4450u

/* ----------------------------------------------------------------------------
 * Event counters, VL_ADDR_CNT_BASE + 4 * index
 * ----------------------------------------------------------------------------
 */
#define VL_ADDR_CNT_BASE        0x080u
#define VL_NUM_CNT              15u
#define VL_CNT_UNDERFLOW        0u
#define VL_CNT_UNSERVED1        1u
#define VL_CNT_UNSERVED2        2u
#define VL_CNT_LIM_CLIP         3u
#define VL_CNT_REJ_CLIP         4u
#define VL_CNT_REJ_GAP          5u
#define VL_CNT_REJ_UFLOW        6u
#define VL_CNT_REJ_BYPASS       7u
#define VL_CNT_REJ_CORR         8u
#define VL_CNT_REJ_GAIN         9u
#define VL_CNT_ROLLBACK         10u
#define VL_CNT_ACCEPT           11u
#define VL_CNT_ITER             12u
#define VL_CNT_SOLVE_FAIL       13u
#define VL_CNT_RESTORE          14u

#define VL_COUNT_MASK           0x7FFFFFFFu
#define VL_COUNT_OVERFLOW       0x80000000u

#define VL_ADDR_CNT(index)      (VL_ADDR_CNT_BASE + 4u * (index))

/* ----------------------------------------------------------------------------
 * Carrier registers, VL_ADDR_CAR_BASE + VL_CAR_STRIDE * carrier + offset
 * ----------------------------------------------------------------------------
 */
#define VL_ADDR_CAR_BASE        0x100u
#define VL_CAR_STRIDE           0x020u
#define VL_CAR_SH_FREQ          0x00u
#define VL_CAR_SH_CFG           0x04u
#define VL_CAR_SH_BUDGET        0x08u
#define VL_CAR_ACT_FREQ         0x0Cu
#define VL_CAR_ACT_CFG          0x10u
#define VL_CAR_ACT_BUDGET       0x14u
#define VL_CAR_WEIGHT           0x18u
#define VL_CAR_SHARE            0x1Cu

#define VL_ADDR_CAR(carrier, offset) \
  (VL_ADDR_CAR_BASE + VL_CAR_STRIDE * (carrier) + (offset))

/* SH_CFG and ACT_CFG */
#define VL_CARCFG_ENABLE        0x00000001u
#define VL_CARCFG_CLASS_SHIFT   4u
#define VL_CARCFG_CLASS_MASK    0x00000030u

/* SH_BUDGET, ACT_BUDGET, WEIGHT and SHARE */
#define VL_BUDGET_MASK          0x0000FFFFu
#define VL_WEIGHT_MASK          0x0000FFFFu
#define VL_SHARE_NOISE_MASK     0x0000FFFFu
#define VL_SHARE_EVM_SHIFT      16u
#define VL_SHARE_EVM_MASK       0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Coefficient, capture and step windows
 * ----------------------------------------------------------------------------
 */
#define VL_ADDR_COEF_BANK0      0x400u
#define VL_ADDR_COEF_BANK1      0x600u
#define VL_ADDR_CAP_ADDR        0x800u
#define VL_ADDR_CAP_DATA        0x804u
#define VL_ADDR_STEP_BASE       0x900u

/* coefficient a[k][m] of bank b, k from 1 */
#define VL_ADDR_COEF(bank, k, m) \
  (VL_ADDR_COEF_BANK0 + ((VL_ADDR_COEF_BANK1 - VL_ADDR_COEF_BANK0) * (bank)) + \
   4u * (8u * ((k) - 1u) + (m)))

#define VL_COEF_I_MASK          0x0000FFFFu
#define VL_COEF_Q_SHIFT         16u
#define VL_COEF_Q_MASK          0xFFFF0000u

#define VL_CAPADDR_INDEX_MASK   0x0000FFFFu
#define VL_CAPADDR_MEM_SHIFT    16u
#define VL_CAPADDR_MEM_MASK     0x00030000u
#define VL_CAPMEM_U             0u
#define VL_CAPMEM_RAW           1u
#define VL_CAPMEM_ALIGNED       2u

/* step delta[p] as binary32, p = (k-1)*DPD_MEMORY + m */
#define VL_ADDR_STEP_RE(p)      (VL_ADDR_STEP_BASE + 8u * (p))
#define VL_ADDR_STEP_IM(p)      (VL_ADDR_STEP_BASE + 8u * (p) + 4u)

/* ----------------------------------------------------------------------------
 * CTRL and CMD bit numbers
 * ----------------------------------------------------------------------------
 */
#define VL_CTRL_ENABLE          0u
#define VL_CTRL_CFR_EN          1u
#define VL_CTRL_BYPASS          2u
#define VL_CTRL_LIM_EN          3u
#define VL_CTRL_ADAPT_EN        4u
#define VL_CTRL_ADAPT_CONT      5u
#define VL_CTRL_STEP_ONLY       6u
#define VL_CTRL_RESET           0x00000001u

#define VL_CMD_COMMIT           0u
#define VL_CMD_SWAP             1u

#define VL_FSC_CFG_EN           8u

/* ----------------------------------------------------------------------------
 * STATUS and IRQ_EN bit numbers
 * ----------------------------------------------------------------------------
 */
#define VL_ST_UNDERFLOW         0u
#define VL_ST_UNSERVED          1u
#define VL_ST_LIM_CLIP          2u
#define VL_ST_COMMIT_DONE       3u
#define VL_ST_THR_RAISED        4u
#define VL_ST_SILENT            5u
#define VL_ST_CAP_REJECT        6u
#define VL_ST_REJ_LIMIT         7u
#define VL_ST_SOLVE_FAIL        8u
#define VL_ST_ROLLBACK          9u
#define VL_ST_ACCEPT            10u
#define VL_ST_ITER_DONE         11u
#define VL_ST_CNT_OVF           12u
#define VL_ST_SWAP_DONE         13u
#define VL_NUM_STATUS           14u

/* ----------------------------------------------------------------------------
 * STATE bit numbers and fields
 * ----------------------------------------------------------------------------
 */
#define VL_STATE_COMMIT_PEND    0u
#define VL_STATE_SYNTH_BUSY     1u
#define VL_STATE_PULSE_BANK     2u
#define VL_STATE_PULSE_VALID    3u
#define VL_STATE_COEF_ACTIVE    4u
#define VL_STATE_COEF_COMMIT    5u
#define VL_STATE_TRIAL          6u
#define VL_STATE_HOST_LOADED    8u
#define VL_STATE_UPDATE_PEND    10u
#define VL_STATE_ENGINE         12u

#define VL_HOST_LOADED_MASK     0x00000300u
#define VL_ENGINE_MASK          0x0000F000u
#define VL_ENGINE_IDLE          0u
#define VL_ENGINE_WAIT          1u
#define VL_ENGINE_CAPTURE       2u
#define VL_ENGINE_ALIGN         3u
#define VL_ENGINE_GRAM          4u
#define VL_ENGINE_SOLVE         5u
#define VL_ENGINE_WRITE         6u
#define VL_ENGINE_REF           7u
#define VL_ENGINE_EVAL          8u
#define VL_ENGINE_JUDGE         9u

/* ----------------------------------------------------------------------------
 * Fields of the other global registers
 * ----------------------------------------------------------------------------
 */
#define VL_BUILD_CARRIERS_MASK  0x0000000Fu
#define VL_BUILD_ORDER_SHIFT    4u
#define VL_BUILD_ORDER_MASK     0x000000F0u
#define VL_BUILD_MEMORY_SHIFT   8u
#define VL_BUILD_MEMORY_MASK    0x00000F00u
#define VL_BUILD_CAP_LOG2_SHIFT 12u
#define VL_BUILD_CAP_LOG2_MASK  0x0000F000u

#define VL_FRAME_LOG2_MASK      0x0000001Fu
#define VL_FRAME_LOG2_MIN       10u
#define VL_FRAME_LOG2_MAX       20u

#define VL_THRESH_MASK          0x0000FFFFu
#define VL_WINDOW_SHIFT         16u
#define VL_WINDOW_MASK          0x000F0000u
#define VL_WINDOW_MIN           1u
#define VL_WINDOW_MAX           8u
#define VL_EFF_ACTIVE           20u
#define VL_EFF_BANK             21u
#define VL_EFF_BANK_VALID       22u

#define VL_LIMIT_MASK           0x0000FFFFu

#define VL_WEIGHT_STEP_MASK     0x000000FFu
#define VL_SIGNAL_FLOOR_SHIFT   16u
#define VL_SIGNAL_FLOOR_MASK    0xFFFF0000u

#define VL_THR_STEP_MASK        0x0000FFFFu
#define VL_THR_MAX_SHIFT        16u
#define VL_THR_MAX_MASK         0xFFFF0000u

#define VL_RAISE_MASK           0x0000FFFFu
#define VL_LOWER_SHIFT          16u
#define VL_LOWER_MASK           0xFFFF0000u

#define VL_MU_MASK              0x0000FFFFu
#define VL_MARGIN_SHIFT         16u
#define VL_MARGIN_MASK          0xFFFF0000u

#define VL_LAMBDA_MASK          0x00FFFFFFu
#define VL_LAMBDA_FLOOR         0x00008000u

#define VL_CAPTURE_INTERVAL_MASK  0x000000FFu
#define VL_FREEZE_FRAMES_SHIFT    8u
#define VL_FREEZE_FRAMES_MASK     0x0000FF00u
#define VL_REJECT_LIMIT_SHIFT     16u
#define VL_REJECT_LIMIT_MASK      0x00FF0000u

#define VL_PLANT_DELAY_MASK     0x000003FFu
#define VL_CLIP_LIMIT_SHIFT     16u
#define VL_CLIP_LIMIT_MASK      0xFFFF0000u

#define VL_CORR_MIN_MASK        0x0000FFFFu
#define VL_GAIN_MIN_SHIFT       16u
#define VL_GAIN_MIN_MASK        0x00FF0000u
#define VL_GAIN_MAX_SHIFT       24u
#define VL_GAIN_MAX_MASK        0xFF000000u

#define VL_REJECT_REASON_MASK   0x0000000Fu
#define VL_TRIAL_REASON_SHIFT   4u
#define VL_TRIAL_REASON_MASK    0x000000F0u
#define VL_ITERATIONS_SHIFT     8u
#define VL_ITERATIONS_MASK      0x0000FF00u
#define VL_HALVINGS_SHIFT       16u
#define VL_HALVINGS_MASK        0x000F0000u

/* ADP_STAT reject reasons */
#define VL_REASON_CLIP          1u
#define VL_REASON_GAP           2u
#define VL_REASON_UFLOW         3u
#define VL_REASON_BYPASS        4u
#define VL_REASON_CORR          5u
#define VL_REASON_GAIN          6u

/* ADP_GINV, Q2.14 each, and ADP_DELAY, signed Q8.8 */
#define VL_GINV_RE_MASK         0x0000FFFFu
#define VL_GINV_IM_SHIFT        16u
#define VL_GINV_IM_MASK         0xFFFF0000u
#define VL_DELAY_MASK           0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define VL_THRESH_RESET         0x4000u
#define VL_WINDOW_RESET         4u
#define VL_LIMIT_RESET          0x7FFFu
#define VL_FRAME_RESET          15u
#define VL_RAISE_RESET          0xCB59u
#define VL_LOWER_RESET          0x8FF6u

#define VL_RESET_FRAME          0x0000000Fu
#define VL_RESET_CFR_CFG        0x00044000u
#define VL_RESET_CFR_EFF        0x00044000u
#define VL_RESET_LIM_CFG        0x00007FFFu
#define VL_RESET_STATUS         0x00000000u
#define VL_RESET_IRQ_EN         0x00000000u
#define VL_RESET_STATE          0x00000000u
#define VL_RESET_FSC_CFG        0x01000108u
#define VL_RESET_FSC_THR        0x7FFF0100u
#define VL_RESET_FSC_GUARD      0x8FF6CB59u
#define VL_RESET_ADP_CFG        0x0CCD8000u
#define VL_RESET_ADP_LAMBDA     0x00008000u
#define VL_RESET_ADP_SCHED      0x00040201u
#define VL_RESET_CAP_CFG        0x00000080u
#define VL_RESET_CAP_QUAL       0x80208000u

#endif /* VL_REGS_H */
