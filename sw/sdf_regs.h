/* Silkeborg-DFE register map */

#ifndef SDF_REGS_H
#define SDF_REGS_H

/*
 * Byte addresses on the APB4 port. Every register is 32 bits wide and word
 * aligned. The comment after each register offset gives its access type:
 * RW, RO, WO (reads as zero), W1C (write one to clear) or WC (any write
 * clears).
 */

/* Windows */
#define SDF_GLOBAL_BASE                 0x00000u
#define SDF_BRANCH_BASE(b)              (0x01000u + 0x1000u * (b))
#define SDF_BRANCH_STRIDE               0x1000u
#define SDF_LUT_BASE(b)                 (0x10000u + 0x4000u * (b))
#define SDF_LUT_STRIDE                  0x4000u
#define SDF_OPER_BASE(g)                (0x20000u + 0x10000u * (g))
#define SDF_OPER_STRIDE                 0x10000u
#define SDF_OPER_BRANCH_STRIDE          0x1000u
#define SDF_OPER_CARRIER_STRIDE         0x100u
#define SDF_CARRIER_BASE(g, b, c)       (SDF_OPER_BASE(g) + 0x1000u * (b) + 0x100u * (c))
#define SDF_ENG_BASE                    0x08000u
#define SDF_ENG_BRANCH_BASE(b)          (0x08400u + 0x100u * (b))
#define SDF_ENG_BRANCH_STRIDE           0x100u
#define SDF_COEF_BASE(b)                (0x0c000u + 0x400u * (b))
#define SDF_COEF_STRIDE                 0x400u
#define SDF_CAP_WINDOW_BASE             0x0e000u

#define SDF_MAX_BRANCHES                4u
#define SDF_NUM_CARRIERS                4u
#define SDF_NUM_GROUPS                  2u
#define SDF_NUM_CFR_STAGES              2u
#define SDF_DPD_TERMS                   12u

/* Global registers, offsets from SDF_GLOBAL_BASE */
#define SDF_ID                          0x000u /* RO */
#define SDF_ID_RESET                    0x53444645u
#define SDF_VERSION                     0x004u /* RO */
#define SDF_VERSION_RESET               0x00010000u
#define SDF_VERSION_MINOR_SHIFT         0u
#define SDF_VERSION_MINOR_MASK          0x0000ffffu
#define SDF_VERSION_MAJOR_SHIFT         16u
#define SDF_VERSION_MAJOR_MASK          0xffff0000u

#define SDF_BUILD0                      0x008u /* RO */
#define SDF_BUILD0_BRANCHES_SHIFT       0u
#define SDF_BUILD0_BRANCHES_MASK        0x000000ffu
#define SDF_BUILD0_CARRIERS_SHIFT       8u
#define SDF_BUILD0_CARRIERS_MASK        0x0000ff00u
#define SDF_BUILD0_CFR_STAGES_SHIFT     16u
#define SDF_BUILD0_CFR_STAGES_MASK      0x00ff0000u
#define SDF_BUILD0_GROUPS_SHIFT         24u
#define SDF_BUILD0_GROUPS_MASK          0xff000000u

#define SDF_BUILD1                      0x00cu /* RO */
#define SDF_BUILD1_CPG_SHIFT            0u
#define SDF_BUILD1_CPG_MASK             0x000000ffu
#define SDF_BUILD1_DPD_TERMS_SHIFT      8u
#define SDF_BUILD1_DPD_TERMS_MASK       0x0000ff00u
#define SDF_BUILD1_MEM_DEPTH_SHIFT      16u
#define SDF_BUILD1_MEM_DEPTH_MASK       0x00ff0000u
#define SDF_BUILD1_LUT_ENTRIES_SHIFT    24u
#define SDF_BUILD1_LUT_ENTRIES_MASK     0xff000000u

#define SDF_BUILD2                      0x010u /* RO */
#define SDF_BUILD2_PULSE_SPAN_SHIFT     0u
#define SDF_BUILD2_PULSE_SPAN_MASK      0x000000ffu
#define SDF_BUILD2_MAX_BASIS_SHIFT      8u
#define SDF_BUILD2_MAX_BASIS_MASK       0x0000ff00u
#define SDF_BUILD2_MAC_LANES_SHIFT      16u
#define SDF_BUILD2_MAC_LANES_MASK       0x00ff0000u
#define SDF_BUILD2_APB_ADDR_W_SHIFT     24u
#define SDF_BUILD2_APB_ADDR_W_MASK      0xff000000u

#define SDF_BUILD3                      0x014u /* RO */
#define SDF_BUILD3_MAX_CAPTURE_SHIFT    0u
#define SDF_BUILD3_MAX_CAPTURE_MASK     0xffffffffu

#define SDF_IRQ_STATUS                  0x020u /* RO */
#define SDF_IRQ_STATUS_RESET            0x00000000u
#define SDF_IRQ_STATUS_IRQ_SHIFT        0u
#define SDF_IRQ_STATUS_IRQ_MASK         0x0000000fu

#define SDF_SCRATCH                     0x024u /* RW */
#define SDF_SCRATCH_RESET               0x00000000u
#define SDF_SCRATCH_VALUE_SHIFT         0u
#define SDF_SCRATCH_VALUE_MASK          0xffffffffu

#define SDF_NCO_SYNC                    0x030u /* WO */
#define SDF_NCO_SYNC_RESET              0x00000000u
#define SDF_NCO_SYNC_BRANCH_SHIFT       0u
#define SDF_NCO_SYNC_BRANCH_MASK        0x0000000fu
#define SDF_NCO_SYNC_CARRIER_SHIFT      8u
#define SDF_NCO_SYNC_CARRIER_MASK       0x00000f00u

/* Branch registers, offsets from SDF_BRANCH_BASE(b) */
#define SDF_BR_CTRL                     0x000u /* RW */
#define SDF_BR_CTRL_RESET               0x00000000u
#define SDF_BR_CTRL_SOFT_RESET_SHIFT    0u
#define SDF_BR_CTRL_SOFT_RESET_MASK     0x00000001u

#define SDF_BR_CMD                      0x004u /* WO */
#define SDF_BR_CMD_RESET                0x00000000u
#define SDF_BR_CMD_SWAP_SHIFT           0u
#define SDF_BR_CMD_SWAP_MASK            0x00000001u
#define SDF_BR_CMD_ROLLBACK_SHIFT       1u
#define SDF_BR_CMD_ROLLBACK_MASK        0x00000002u
#define SDF_BR_CMD_TRIP_CLEAR_SHIFT     2u
#define SDF_BR_CMD_TRIP_CLEAR_MASK      0x00000004u
#define SDF_BR_CMD_GROUP_TRIP_CLEAR_SHIFT 3u
#define SDF_BR_CMD_GROUP_TRIP_CLEAR_MASK 0x00000018u

#define SDF_BR_STATUS                   0x008u /* RO */
#define SDF_BR_STATUS_SWAP_BUSY_SHIFT   0u
#define SDF_BR_STATUS_SWAP_BUSY_MASK    0x00000001u
#define SDF_BR_STATUS_ACTIVE_BANK_SHIFT 1u
#define SDF_BR_STATUS_ACTIVE_BANK_MASK  0x00000002u
#define SDF_BR_STATUS_BYPASS_SHIFT      2u
#define SDF_BR_STATUS_BYPASS_MASK       0x00000004u
#define SDF_BR_STATUS_ROLLBACK_VALID_SHIFT 3u
#define SDF_BR_STATUS_ROLLBACK_VALID_MASK 0x00000008u
#define SDF_BR_STATUS_ROLLBACK_BYPASS_SHIFT 4u
#define SDF_BR_STATUS_ROLLBACK_BYPASS_MASK 0x00000010u
#define SDF_BR_STATUS_TRIPPED_SHIFT     5u
#define SDF_BR_STATUS_TRIPPED_MASK      0x00000020u
#define SDF_BR_STATUS_GROUP_TRIPPED_SHIFT 6u
#define SDF_BR_STATUS_GROUP_TRIPPED_MASK 0x000000c0u
#define SDF_BR_STATUS_ENGINE_OWN_SHIFT  8u
#define SDF_BR_STATUS_ENGINE_OWN_MASK   0x00000100u
#define SDF_BR_STATUS_GAIN_UNITY_SHIFT  9u
#define SDF_BR_STATUS_GAIN_UNITY_MASK   0x00000200u

#define SDF_BR_GROUP                    0x00cu /* RW */
#define SDF_BR_GROUP_RESET              0x00000000u
#define SDF_BR_GROUP_CARRIER_SHIFT      0u
#define SDF_BR_GROUP_CARRIER_MASK       0x0000000fu

/* Event bits, shared by SDF_BR_EVT_FLAG, SDF_BR_EVT_ENABLE and SDF_BR_EVT_PENDING */
#define SDF_BR_EVT_FLAG                 0x010u /* W1C */
#define SDF_BR_EVT_FLAG_RESET           0x00000000u
#define SDF_BR_EVT_ENABLE               0x014u /* RW */
#define SDF_BR_EVT_ENABLE_RESET         0x00000000u
#define SDF_BR_EVT_PENDING              0x018u /* RO */
#define SDF_BR_EVT_PENDING_RESET        0x00000000u
#define SDF_EVT_UNDERFLOW_SHIFT         0u
#define SDF_EVT_UNDERFLOW_MASK          0x0000000fu
#define SDF_EVT_SUM_SAT_SHIFT           4u
#define SDF_EVT_SUM_SAT_MASK            0x00000010u
#define SDF_EVT_DPD_SAT_SHIFT           5u
#define SDF_EVT_DPD_SAT_MASK            0x00000020u
#define SDF_EVT_SWAP_DONE_SHIFT         6u
#define SDF_EVT_SWAP_DONE_MASK          0x00000040u
#define SDF_EVT_TRIP_SHIFT              7u
#define SDF_EVT_TRIP_MASK               0x00000080u
#define SDF_EVT_GROUP_TRIP_SHIFT        8u
#define SDF_EVT_GROUP_TRIP_MASK         0x00000300u
#define SDF_EVT_PEAK_DROP_SHIFT         12u
#define SDF_EVT_PEAK_DROP_MASK          0x0000f000u
#define SDF_EVT_BUDGET_REFUSAL_SHIFT    16u
#define SDF_EVT_BUDGET_REFUSAL_MASK     0x00ff0000u
#define SDF_EVT_ENG_OUTCOME_SHIFT       24u
#define SDF_EVT_ENG_OUTCOME_MASK        0x01000000u
#define SDF_EVT_ENG_SWAP_SHIFT          25u
#define SDF_EVT_ENG_SWAP_MASK           0x02000000u
#define SDF_EVT_ENG_ROLLBACK_SHIFT      26u
#define SDF_EVT_ENG_ROLLBACK_MASK       0x04000000u
#define SDF_EVT_ALL_MASK                0x07fff3ffu
/* Bit of the peak drop of stage s and group g, and of the refusal of stage s and carrier c */
#define SDF_EVT_PEAK_DROP_BIT(s, g)     (12u + 2u * (s) + (g))
#define SDF_EVT_BUDGET_REFUSAL_BIT(s, c) (16u + 4u * (s) + (c))

/* CFR stage s */
#define SDF_BR_CFR_STRIDE               0x010u
#define SDF_BR_CFR_THRESHOLD(s)         (0x020u + 0x010u * (s)) /* RW */
#define SDF_BR_CFR_THRESHOLD_RESET      0x0000ffffu
#define SDF_BR_CFR_THRESHOLD_VALUE_SHIFT 0u
#define SDF_BR_CFR_THRESHOLD_VALUE_MASK 0x0000ffffu
#define SDF_BR_CFR_PULSE(s)             (0x024u + 0x010u * (s)) /* RW */
#define SDF_BR_CFR_PULSE_RESET          0x00000a08u
#define SDF_BR_CFR_PULSE_LEN_SHIFT      0u
#define SDF_BR_CFR_PULSE_LEN_MASK       0x0000001fu
#define SDF_BR_CFR_PULSE_LEAK_SHIFT_SHIFT 8u
#define SDF_BR_CFR_PULSE_LEAK_SHIFT_MASK 0x00001f00u
#define SDF_BR_CFR_SHARE(s)             (0x028u + 0x010u * (s)) /* RW */
#define SDF_BR_CFR_SHARE_RESET          0x00008000u
#define SDF_BR_CFR_SHARE_VALUE_SHIFT    0u
#define SDF_BR_CFR_SHARE_VALUE_MASK     0x0000ffffu
#define SDF_BR_CFR_GUARANTEE(s)         (0x02cu + 0x010u * (s)) /* RW */
#define SDF_BR_CFR_GUARANTEE_RESET      0x00000044u
#define SDF_BR_CFR_GUARANTEE_GROUP0_SHIFT 0u
#define SDF_BR_CFR_GUARANTEE_GROUP0_MASK 0x0000000fu
#define SDF_BR_CFR_GUARANTEE_GROUP1_SHIFT 4u
#define SDF_BR_CFR_GUARANTEE_GROUP1_MASK 0x000000f0u

/* DPD term j, reset lags m = j mod 4 and l = (j mod 4 + j / 4) mod 4 */
#define SDF_BR_DPD_LAG(j)               (0x040u + 0x004u * (j)) /* RW */
#define SDF_BR_DPD_LAG_RESET(j)         ((((j) % 4u) << 0) | (((((j) % 4u) + (j) / 4u) % 4u) << 4))
#define SDF_BR_DPD_LAG_MEM_SHIFT        0u
#define SDF_BR_DPD_LAG_MEM_MASK         0x00000003u
#define SDF_BR_DPD_LAG_ENV_SHIFT        4u
#define SDF_BR_DPD_LAG_ENV_MASK         0x00000030u

/* Power monitor and PA protection */
#define SDF_BR_PROT_WINDOW              0x080u /* RW */
#define SDF_BR_PROT_WINDOW_RESET        0x0000000au
#define SDF_BR_PROT_WINDOW_LOG2_SHIFT   0u
#define SDF_BR_PROT_WINDOW_LOG2_MASK    0x0000001fu
#define SDF_BR_PROT_MEAN_LIMIT          0x084u /* RW */
#define SDF_BR_PROT_MEAN_LIMIT_RESET    0x00000000u
#define SDF_BR_PROT_MEAN_LIMIT_VALUE_SHIFT 0u
#define SDF_BR_PROT_MEAN_LIMIT_VALUE_MASK 0xffffffffu
#define SDF_BR_PROT_PEAK_LIMIT          0x088u /* RW */
#define SDF_BR_PROT_PEAK_LIMIT_RESET    0x00000000u
#define SDF_BR_PROT_PEAK_LIMIT_VALUE_SHIFT 0u
#define SDF_BR_PROT_PEAK_LIMIT_VALUE_MASK 0xffffffffu
#define SDF_BR_PROT_RAMP                0x08cu /* RW */
#define SDF_BR_PROT_RAMP_RESET          0x00000040u
#define SDF_BR_PROT_RAMP_LEN_SHIFT      0u
#define SDF_BR_PROT_RAMP_LEN_MASK       0x0000ffffu

/* Group power limits */
#define SDF_BR_GLIM_WINDOW              0x090u /* RW */
#define SDF_BR_GLIM_WINDOW_RESET        0x0000000au
#define SDF_BR_GLIM_WINDOW_LOG2_SHIFT   0u
#define SDF_BR_GLIM_WINDOW_LOG2_MASK    0x0000001fu
#define SDF_BR_GLIM_LIMIT(g)            (0x094u + 0x004u * (g)) /* RW */
#define SDF_BR_GLIM_LIMIT_RESET         0x00000000u
#define SDF_BR_GLIM_LIMIT_VALUE_SHIFT   0u
#define SDF_BR_GLIM_LIMIT_VALUE_MASK    0xffffffffu

/* Power readback */
#define SDF_BR_MEAN_POWER               0x0a0u /* RO */
#define SDF_BR_PEAK_POWER               0x0a4u /* RO */
#define SDF_BR_GROUP_POWER(g)           (0x0a8u + 0x004u * (g)) /* RO */
#define SDF_BR_CARRIER_POWER(c)         (0x0b0u + 0x004u * (c)) /* RO */

/* NCO phase of each carrier, loaded by SDF_NCO_SYNC */
#define SDF_BR_NCO_PHASE(c)             (0x0d0u + 0x004u * (c)) /* RW */
#define SDF_BR_NCO_PHASE_RESET          0x00000000u
#define SDF_BR_NCO_PHASE_VALUE_SHIFT    0u
#define SDF_BR_NCO_PHASE_VALUE_MASK     0xffffffffu

/* Event counters, 16-bit saturating, cleared by any write */
#define SDF_CNT_WIDTH                   16u
#define SDF_CNT_MAX                     0x0000ffffu
#define SDF_CNT_RESET                   0x00000000u
#define SDF_CNT_VALUE_SHIFT             0u
#define SDF_CNT_VALUE_MASK              0x0000ffffu
#define SDF_BR_CNT_UNDERFLOW(c)         (0x100u + 0x004u * (c)) /* WC */
#define SDF_BR_CNT_SUM_SAT              0x110u /* WC */
#define SDF_BR_CNT_DPD_SAT              0x114u /* WC */
#define SDF_BR_CNT_PEAK_DROP(s, g)      (0x120u + 0x004u * (2u * (s) + (g))) /* WC */
#define SDF_BR_CNT_BUDGET_REFUSAL(s, c) (0x140u + 0x004u * (4u * (s) + (c))) /* WC */

/* Energy of carrier c's CFR pulse in the band of carrier d and the bound of the cross term
   there, each Q6.10, for both stages. The entries with c equal to d read zero and ignore writes. */
#define SDF_BR_CFR_SPILL(c, d)          (0x180u + 0x004u * (4u * (c) + (d))) /* RW */
#define SDF_BR_CFR_SPILL_RESET          0x00000000u
#define SDF_BR_CFR_SPILL_SPILL_SHIFT    0u
#define SDF_BR_CFR_SPILL_SPILL_MASK     0x0000ffffu
#define SDF_BR_CFR_SPILL_CROSS_SHIFT    16u
#define SDF_BR_CFR_SPILL_CROSS_MASK     0xffff0000u
#define SDF_BR_CFR_SPILL_WRITABLE(c, d) (0xffffffffu * ((c) != (d)))

/* Carriers whose spill entries are stale after an operator write, bit c for carrier c */
#define SDF_BR_CFR_STALE                0x1c0u /* W1C */
#define SDF_BR_CFR_STALE_RESET          0x00000000u
#define SDF_BR_CFR_STALE_CARRIER_SHIFT  0u
#define SDF_BR_CFR_STALE_CARRIER_MASK   0x0000000fu

/* DPD LUT window, offsets from SDF_LUT_BASE(b) */
#define SDF_LUT_SHADOW                  0x0000u /* RW */
#define SDF_LUT_ACTIVE                  0x2000u /* RO */
#define SDF_LUT_OFFSET(term, entry, part) (0x004u * (((term) << 7) | ((entry) << 1) | (part)))
#define SDF_LUT_PART_I                  0u
#define SDF_LUT_PART_Q                  1u
#define SDF_LUT_VALUE_SHIFT             0u
#define SDF_LUT_VALUE_MASK              0x0003ffffu

/* Engine settings, offsets from SDF_ENG_BASE. ENG_BASIS_COUNT and ENG_CAP_LEN reset to CFG.max_basis
   and CFG.max_capture, given here for the default build. */
#define SDF_ENG_BASIS_COUNT             0x000u /* RW */
#define SDF_ENG_BASIS_COUNT_RESET       0x00000018u
#define SDF_ENG_BASIS_COUNT_COUNT_SHIFT 0u
#define SDF_ENG_BASIS_COUNT_COUNT_MASK  0x0000003fu
#define SDF_ENG_LAG                     0x004u /* RW */
#define SDF_ENG_LAG_RESET               0x00000430u
#define SDF_ENG_LAG_FIRST_SHIFT         0u
#define SDF_ENG_LAG_FIRST_MASK          0x000000ffu
#define SDF_ENG_LAG_BLOCKS_SHIFT        8u
#define SDF_ENG_LAG_BLOCKS_MASK         0x00000f00u
#define SDF_ENG_QUALITY                 0x008u /* RW */
#define SDF_ENG_QUALITY_RESET           0x00008000u
#define SDF_ENG_QUALITY_VALUE_SHIFT     0u
#define SDF_ENG_QUALITY_VALUE_MASK      0x0000ffffu
#define SDF_ENG_DIAG_FLOOR              0x00cu /* RW */
#define SDF_ENG_DIAG_FLOOR_RESET        0x00000010u
#define SDF_ENG_DIAG_FLOOR_LOG2_SHIFT   0u
#define SDF_ENG_DIAG_FLOOR_LOG2_MASK    0x0000003fu
#define SDF_ENG_LAMBDA                  0x010u /* RW */
#define SDF_ENG_LAMBDA_RESET            0x00000000u
#define SDF_ENG_LAMBDA_VALUE_SHIFT      0u
#define SDF_ENG_LAMBDA_VALUE_MASK       0xffffffffu
#define SDF_ENG_MU                      0x014u /* RW */
#define SDF_ENG_MU_RESET                0x3f000000u
#define SDF_ENG_MU_VALUE_SHIFT          0u
#define SDF_ENG_MU_VALUE_MASK           0xffffffffu
#define SDF_ENG_PIVOT                   0x018u /* RW */
#define SDF_ENG_PIVOT_RESET             0x37800000u
#define SDF_ENG_PIVOT_VALUE_SHIFT       0u
#define SDF_ENG_PIVOT_VALUE_MASK        0xffffffffu
#define SDF_ENG_STEP_LIMIT              0x01cu /* RW */
#define SDF_ENG_STEP_LIMIT_RESET        0x3d800000u
#define SDF_ENG_STEP_LIMIT_VALUE_SHIFT  0u
#define SDF_ENG_STEP_LIMIT_VALUE_MASK   0xffffffffu
#define SDF_ENG_ERR_RATIO               0x020u /* RW */
#define SDF_ENG_ERR_RATIO_RESET         0x40000000u
#define SDF_ENG_ERR_RATIO_VALUE_SHIFT   0u
#define SDF_ENG_ERR_RATIO_VALUE_MASK    0xffffffffu
#define SDF_ENG_GAIN_RE                 0x024u /* RW */
#define SDF_ENG_GAIN_RE_RESET           0x3f800000u
#define SDF_ENG_GAIN_RE_VALUE_SHIFT     0u
#define SDF_ENG_GAIN_RE_VALUE_MASK      0xffffffffu
#define SDF_ENG_GAIN_IM                 0x028u /* RW */
#define SDF_ENG_GAIN_IM_RESET           0x00000000u
#define SDF_ENG_GAIN_IM_VALUE_SHIFT     0u
#define SDF_ENG_GAIN_IM_VALUE_MASK      0xffffffffu
#define SDF_ENG_SLOT_LEN                0x030u /* RW */
#define SDF_ENG_SLOT_LEN_RESET          0x00024000u
#define SDF_ENG_SLOT_LEN_LEN_SHIFT      0u
#define SDF_ENG_SLOT_LEN_LEN_MASK       0x000fffffu
#define SDF_ENG_SETTLE                  0x034u /* RW */
#define SDF_ENG_SETTLE_RESET            0x00000733u
#define SDF_ENG_SETTLE_LEN_SHIFT        0u
#define SDF_ENG_SETTLE_LEN_MASK         0x0000ffffu
#define SDF_ENG_BOUND                   0x038u /* RW */
#define SDF_ENG_BOUND_RESET             0x00000004u
#define SDF_ENG_BOUND_BOUND_SHIFT       0u
#define SDF_ENG_BOUND_BOUND_MASK        0x0000000fu
#define SDF_ENG_CAP_LEN                 0x03cu /* RW */
#define SDF_ENG_CAP_LEN_RESET           0x00002000u
#define SDF_ENG_CAP_LEN_LENGTH_SHIFT    0u
#define SDF_ENG_CAP_LEN_LENGTH_MASK     0x00003fffu
#define SDF_ENG_CAP_LEN_MIN             1024u
#define SDF_ENG_CLIP                    0x040u /* RW */
#define SDF_ENG_CLIP_RESET              0x00007fffu
#define SDF_ENG_CLIP_LEVEL_SHIFT        0u
#define SDF_ENG_CLIP_LEVEL_MASK         0x0000ffffu
#define SDF_ENG_CLIP_LIMIT_SHIFT        16u
#define SDF_ENG_CLIP_LIMIT_MASK         0xffff0000u
#define SDF_ENG_REF_FLOOR               0x044u /* RW */
#define SDF_ENG_REF_FLOOR_RESET         0x00010000u
#define SDF_ENG_REF_FLOOR_VALUE_SHIFT   0u
#define SDF_ENG_REF_FLOOR_VALUE_MASK    0xffffffffu
#define SDF_ENG_OBS_FLOOR               0x048u /* RW */
#define SDF_ENG_OBS_FLOOR_RESET         0x00010000u
#define SDF_ENG_OBS_FLOOR_VALUE_SHIFT   0u
#define SDF_ENG_OBS_FLOOR_VALUE_MASK    0xffffffffu
#define SDF_ENG_CAP_HOLD                0x04cu /* RW */
#define SDF_ENG_CAP_HOLD_RESET          0x00000000u
#define SDF_ENG_CAP_HOLD_HOLD_SHIFT     0u
#define SDF_ENG_CAP_HOLD_HOLD_MASK      0x00000001u
#define SDF_ENG_CAP_PAGE                0x050u /* RW */
#define SDF_ENG_CAP_PAGE_RESET          0x00000000u
#define SDF_ENG_CAP_PAGE_BUFFER_SHIFT   0u
#define SDF_ENG_CAP_PAGE_BUFFER_MASK    0x00000001u
#define SDF_ENG_CAP_PAGE_STREAM_SHIFT   1u
#define SDF_ENG_CAP_PAGE_STREAM_MASK    0x00000002u
#define SDF_ENG_CAP_PAGE_PAGE_SHIFT     2u
#define SDF_ENG_CAP_PAGE_PAGE_MASK      0x0000000cu
#define SDF_ENG_CAP_CMD                 0x054u /* WO */
#define SDF_ENG_CAP_CMD_RESET           0x00000000u
#define SDF_ENG_CAP_CMD_FREE_SHIFT      0u
#define SDF_ENG_CAP_CMD_FREE_MASK       0x00000003u
#define SDF_ENG_CAP_STATUS              0x058u /* RO */
#define SDF_ENG_CAP_STATUS_STATE0_SHIFT 0u
#define SDF_ENG_CAP_STATUS_STATE0_MASK  0x00000007u
#define SDF_ENG_CAP_STATUS_STATE1_SHIFT 4u
#define SDF_ENG_CAP_STATUS_STATE1_MASK  0x00000070u
#define SDF_ENG_CAP_STATUS_BRANCH0_SHIFT 8u
#define SDF_ENG_CAP_STATUS_BRANCH0_MASK 0x00000300u
#define SDF_ENG_CAP_STATUS_BRANCH1_SHIFT 12u
#define SDF_ENG_CAP_STATUS_BRANCH1_MASK 0x00003000u
#define SDF_CAP_FREE                    0u
#define SDF_CAP_FILLING                 1u
#define SDF_CAP_FULL                    2u
#define SDF_CAP_CONSUMING               3u
#define SDF_CAP_HELD                    4u
#define SDF_ENG_SLOT_STATUS             0x060u /* RO */
#define SDF_ENG_SLOT_STATUS_BUSY_SHIFT  0u
#define SDF_ENG_SLOT_STATUS_BUSY_MASK   0x00000001u
#define SDF_ENG_SLOT_STATUS_BRANCH_SHIFT 4u
#define SDF_ENG_SLOT_STATUS_BRANCH_MASK 0x00000030u
#define SDF_ENG_SLOT_STATUS_COUNT_SHIFT 16u
#define SDF_ENG_SLOT_STATUS_COUNT_MASK  0xffff0000u

/* Basis term t, below CFG.max_basis: terms 0 to 3 at power 0, then every DPD term at powers 1 to 3 */
#define SDF_ENG_BASIS(t)                (0x100u + 0x004u * (t)) /* RW */
#define SDF_ENG_BASIS_RESET(t)          ((((t) + 8u * ((t) >= 4u)) % 12u) | ((((t) + 8u) / 12u) << 4))
#define SDF_ENG_BASIS_TERM_SHIFT        0u
#define SDF_ENG_BASIS_TERM_MASK         0x0000000fu
#define SDF_ENG_BASIS_POWER_SHIFT       4u
#define SDF_ENG_BASIS_POWER_MASK        0x00000070u

/* Engine branch registers, offsets from SDF_ENG_BRANCH_BASE(b) */
#define SDF_ENG_BR_CMD                  0x000u /* WO */
#define SDF_ENG_BR_CMD_RESET            0x00000000u
#define SDF_ENG_BR_CMD_BUILD_SHIFT      0u
#define SDF_ENG_BR_CMD_BUILD_MASK       0x00000001u
#define SDF_ENG_BR_STATUS               0x004u /* RO */
#define SDF_ENG_BR_STATUS_RESET         0x00000000u
#define SDF_ENG_BR_STATUS_C_VALID_SHIFT 0u
#define SDF_ENG_BR_STATUS_C_VALID_MASK  0x00000001u
#define SDF_ENG_BR_STATUS_PREV_VALID_SHIFT 1u
#define SDF_ENG_BR_STATUS_PREV_VALID_MASK 0x00000002u
#define SDF_ENG_BR_STATUS_COMPARE_PENDING_SHIFT 2u
#define SDF_ENG_BR_STATUS_COMPARE_PENDING_MASK 0x00000004u
#define SDF_ENG_BR_STATUS_BUILD_BUSY_SHIFT 3u
#define SDF_ENG_BR_STATUS_BUILD_BUSY_MASK 0x00000008u
#define SDF_ENG_BR_STATUS_CUR_SHIFT     4u
#define SDF_ENG_BR_STATUS_CUR_MASK      0x00000010u
#define SDF_ENG_BR_OUTCOME              0x008u /* RO */
#define SDF_ENG_BR_OUTCOME_RESET        0x00000000u
#define SDF_ENG_BR_OUTCOME_CODE_SHIFT   0u
#define SDF_ENG_BR_OUTCOME_CODE_MASK    0x0000000fu
#define SDF_ENG_BR_OUTCOME_CLAMPED_SHIFT 4u
#define SDF_ENG_BR_OUTCOME_CLAMPED_MASK 0x00003ff0u
#define SDF_ENG_BR_OUTCOME_COUNT_SHIFT  16u
#define SDF_ENG_BR_OUTCOME_COUNT_MASK   0xffff0000u
#define SDF_ENG_BR_DELAY                0x00cu /* RO */
#define SDF_ENG_BR_DELAY_RESET          0x00000000u
#define SDF_ENG_BR_DELAY_EIGHTHS_SHIFT  0u
#define SDF_ENG_BR_DELAY_EIGHTHS_MASK   0x00000fffu
#define SDF_ENG_BR_DELAY_ENVELOPE_SHIFT 16u
#define SDF_ENG_BR_DELAY_ENVELOPE_MASK  0x01ff0000u
#define SDF_ENG_BR_DELAY_HELD_SHIFT     30u
#define SDF_ENG_BR_DELAY_HELD_MASK      0x40000000u
#define SDF_ENG_BR_DELAY_AMBIGUOUS_SHIFT 31u
#define SDF_ENG_BR_DELAY_AMBIGUOUS_MASK 0x80000000u
#define SDF_ENG_BR_INV_GAIN_RE          0x010u /* RO */
#define SDF_ENG_BR_INV_GAIN_RE_RESET    0x00000000u
#define SDF_ENG_BR_INV_GAIN_IM          0x014u /* RO */
#define SDF_ENG_BR_INV_GAIN_IM_RESET    0x00000000u
#define SDF_ENG_BR_X_ENERGY_LO          0x018u /* RO */
#define SDF_ENG_BR_X_ENERGY_LO_RESET    0x00000000u
#define SDF_ENG_BR_X_ENERGY_HI          0x01cu /* RO */
#define SDF_ENG_BR_X_ENERGY_HI_RESET    0x00000000u
#define SDF_ENG_BR_X_ENERGY_HI_VALUE_SHIFT 0u
#define SDF_ENG_BR_X_ENERGY_HI_VALUE_MASK 0x0003ffffu
#define SDF_ENG_BR_E_ENERGY_LO          0x020u /* RO */
#define SDF_ENG_BR_E_ENERGY_LO_RESET    0x00000000u
#define SDF_ENG_BR_E_ENERGY_HI          0x024u /* RO */
#define SDF_ENG_BR_E_ENERGY_HI_RESET    0x00000000u
#define SDF_ENG_BR_E_ENERGY_HI_VALUE_SHIFT 0u
#define SDF_ENG_BR_E_ENERGY_HI_VALUE_MASK 0x0003ffffu
#define SDF_ENG_BR_NERR                 0x028u /* RO */
#define SDF_ENG_BR_NERR_RESET           0x00000000u
#define SDF_ENG_BR_NERR_REF             0x02cu /* RO */
#define SDF_ENG_BR_NERR_REF_RESET       0x00000000u
#define SDF_ENG_BR_CTRL                 0x030u /* RW */
#define SDF_ENG_BR_CTRL_RESET           0x00000010u
#define SDF_ENG_BR_CTRL_ENABLE_SHIFT    0u
#define SDF_ENG_BR_CTRL_ENABLE_MASK     0x00000001u
#define SDF_ENG_BR_CTRL_WEIGHT_SHIFT    4u
#define SDF_ENG_BR_CTRL_WEIGHT_MASK     0x000000f0u
#define SDF_ENG_BR_LAG                  0x034u /* RW */
#define SDF_ENG_BR_LAG_RESET            0x00000000u
#define SDF_ENG_BR_LAG_WRITABLE         0x00010fffu
#define SDF_ENG_BR_LAG_EIGHTHS_SHIFT    0u
#define SDF_ENG_BR_LAG_EIGHTHS_MASK     0x00000fffu
#define SDF_ENG_BR_LAG_VALID_SHIFT      16u
#define SDF_ENG_BR_LAG_VALID_MASK       0x00010000u
#define SDF_ENG_BR_LAG_PROBE_SHIFT      17u
#define SDF_ENG_BR_LAG_PROBE_MASK       0x00020000u
#define SDF_ENG_BR_LAG_PROBED_SHIFT     18u
#define SDF_ENG_BR_LAG_PROBED_MASK      0x00040000u

/* Outcome codes of ENG_BR_OUTCOME */
#define SDF_OUTCOME_OK                  0u
#define SDF_OUTCOME_ILL_CONDITIONED     1u
#define SDF_OUTCOME_DIVERGING           2u
#define SDF_OUTCOME_ALIGN_WEAK          3u
#define SDF_OUTCOME_ALIGN_EDGE          4u
#define SDF_OUTCOME_ERROR_GREW          5u
#define SDF_OUTCOME_BAD_SETTINGS        6u
#define SDF_OUTCOME_COEF_INVALID        7u
#define SDF_OUTCOME_NO_BUFFER           8u
#define SDF_OUTCOME_CLIPPED             9u
#define SDF_OUTCOME_LOW_POWER           10u
#define SDF_OUTCOME_TRIPPED             11u
#define SDF_OUTCOME_CANCELLED           12u
#define SDF_OUTCOME_TIMEOUT             13u
#define SDF_OUTCOME_OBS_INVALID         14u
#define SDF_OUTCOME_GAIN_CHANGED        15u

/* Coefficient window, offsets from SDF_COEF_BASE(b), one FP32 word each */
#define SDF_COEF_CURRENT                0x000u /* RW */
#define SDF_COEF_PREVIOUS               0x200u /* RO */
#define SDF_COEF_OFFSET(t, part)        (0x004u * (((t) << 1) | (part)))
#define SDF_COEF_PART_RE                0u
#define SDF_COEF_PART_IM                1u

/* Node words of a half, terms 62 and 63: write them after the coefficients, because a coefficient write resets them */
#define SDF_COEF_FIT                    0x1f0u /* RW */
#define SDF_COEF_FIT_RESET              0x0000003fu
#define SDF_COEF_FIT_FIT_SHIFT          0u
#define SDF_COEF_FIT_FIT_MASK           0x0000003fu
#define SDF_COEF_HELD(w)                (0x1f4u + 0x004u * (w)) /* RW */
#define SDF_COEF_HELD_RESET             0x40404040u
#define SDF_COEF_HELD_WORDS             3u
#define SDF_COEF_HELD_SHIFT(j)          (8u * ((j) % 4u))
#define SDF_COEF_HELD_MASK(j)           (0x7fu << SDF_COEF_HELD_SHIFT(j))
#define SDF_COEF_HELD_WORD(j)           ((j) / 4u)

/* Capture window, offsets from SDF_CAP_WINDOW_BASE: sample PAGE * 2048 + w of the page that ENG_CAP_PAGE selects */
#define SDF_CAP_WINDOW_OFFSET(w)        (0x004u * (w)) /* RO */
#define SDF_CAP_WINDOW_WORDS            2048u
#define SDF_CAP_STREAM_REFERENCE        0u
#define SDF_CAP_STREAM_OBSERVATION      1u

/* Carrier registers, offsets from SDF_CARRIER_BASE(g, b, c) */
#define SDF_CAR_CTRL                    0x000u /* RW */
#define SDF_CAR_CTRL_RESET              0x00000000u
#define SDF_CAR_CTRL_ENABLE_SHIFT       0u
#define SDF_CAR_CTRL_ENABLE_MASK        0x00000001u
#define SDF_CAR_GAIN                    0x004u /* RW */
#define SDF_CAR_GAIN_RESET              0x00004000u
#define SDF_CAR_GAIN_VALUE_SHIFT        0u
#define SDF_CAR_GAIN_VALUE_MASK         0x0000ffffu
#define SDF_CAR_FREQ                    0x008u /* RW */
#define SDF_CAR_FREQ_RESET              0x00000000u
#define SDF_CAR_FREQ_VALUE_SHIFT        0u
#define SDF_CAR_FREQ_VALUE_MASK         0xffffffffu
#define SDF_CAR_EVM_BUDGET              0x00cu /* RW */
#define SDF_CAR_EVM_BUDGET_RESET        0x00000666u
#define SDF_CAR_EVM_BUDGET_VALUE_SHIFT  0u
#define SDF_CAR_EVM_BUDGET_VALUE_MASK   0x0000ffffu
#define SDF_CAR_CFR_WEIGHT              0x010u /* RW */
#define SDF_CAR_CFR_WEIGHT_RESET        0x00002000u
#define SDF_CAR_CFR_WEIGHT_VALUE_SHIFT  0u
#define SDF_CAR_CFR_WEIGHT_VALUE_MASK   0x0000ffffu
#define SDF_CAR_PULSE_ENERGY            0x014u /* RW */
#define SDF_CAR_PULSE_ENERGY_RESET      0x00000000u
#define SDF_CAR_PULSE_ENERGY_VALUE_SHIFT 0u
#define SDF_CAR_PULSE_ENERGY_VALUE_MASK 0x0000ffffu
#define SDF_CAR_METER_WINDOW            0x018u /* RW */
#define SDF_CAR_METER_WINDOW_RESET      0x0000000au
#define SDF_CAR_METER_WINDOW_VALUE_SHIFT 0u
#define SDF_CAR_METER_WINDOW_VALUE_MASK 0x0000000fu
#define SDF_CAR_POWER                   0x01cu /* RO */

/* Pulse table of the carrier, entry k of 32 */
#define SDF_CAR_PULSE(k)                (0x080u + 0x004u * (k)) /* RW */
#define SDF_CAR_PULSE_ENTRIES           32u
#define SDF_CAR_PULSE_VALUE_SHIFT       0u
#define SDF_CAR_PULSE_VALUE_MASK        0x0000ffffu

#endif
