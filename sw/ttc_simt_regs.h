/* ============================================================================
 * ttc_simt_regs.h
 * Register map of the SIMT reconvergence unit
 * ============================================================================ */

#ifndef TTC_SIMT_REGS_H
#define TTC_SIMT_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define TTC_SIMT_REG_ID             0x000u
#define TTC_SIMT_REG_CTRL           0x004u
#define TTC_SIMT_REG_STATUS         0x008u
#define TTC_SIMT_REG_ERR_STATUS     0x00cu
#define TTC_SIMT_REG_IRQ_ENABLE     0x010u
#define TTC_SIMT_REG_CNT_CTRL       0x014u
#define TTC_SIMT_REG_CONFIG         0x018u
#define TTC_SIMT_REG_CNT_BASE       0x100u
#define TTC_SIMT_REG_CNT_STRIDE     0x008u

/* A read of the low half latches the high half of the same counter, so
 * read the low half first. */
#define TTC_SIMT_REG_CNT_LO(index)  (TTC_SIMT_REG_CNT_BASE + TTC_SIMT_REG_CNT_STRIDE * (index))
#define TTC_SIMT_REG_CNT_HI(index)  (TTC_SIMT_REG_CNT_LO(index) + 0x004u)

/* ============================================================================
 * Reset values
 * ============================================================================ */

/* CTRL resets to the largest fairness limit, which is 255 in the shipped
 * configurations. */
#define TTC_SIMT_ID_VALUE           0x54545301u
#define TTC_SIMT_CTRL_RESET         0x0000ff00u
#define TTC_SIMT_STATUS_RESET       0x00000001u
#define TTC_SIMT_ERR_STATUS_RESET   0x00000000u
#define TTC_SIMT_IRQ_ENABLE_RESET   0x00000000u
#define TTC_SIMT_CNT_CTRL_RESET     0x00000001u
#define TTC_SIMT_CNT_RESET          0x00000000u

/* ============================================================================
 * CTRL
 * ============================================================================ */

#define TTC_SIMT_CTRL_POLICY_SHIFT  0u
#define TTC_SIMT_CTRL_POLICY_MASK   0x00000001u
#define TTC_SIMT_CTRL_LIMIT_SHIFT   8u
#define TTC_SIMT_CTRL_LIMIT_MASK    0x0000ff00u

/* Policy values */
#define TTC_SIMT_POLICY_MIN_PC      0u
#define TTC_SIMT_POLICY_ROUND_ROBIN 1u

/* A write whose limit is zero is refused with an error and changes
 * nothing. */
#define TTC_SIMT_LIMIT_MIN          1u
#define TTC_SIMT_LIMIT_MAX          255u

/* ============================================================================
 * STATUS
 * ============================================================================ */

#define TTC_SIMT_STATUS_IDLE_SHIFT  0u
#define TTC_SIMT_STATUS_IDLE_MASK   0x00000001u

/* ============================================================================
 * ERR_STATUS and IRQ_ENABLE
 * ============================================================================ */

#define TTC_SIMT_ERR_EVENT_DROP_SHIFT   0u
#define TTC_SIMT_ERR_EVENT_DROP_MASK    0x00000001u
#define TTC_SIMT_ERR_LAUNCH_DROP_SHIFT  1u
#define TTC_SIMT_ERR_LAUNCH_DROP_MASK   0x00000002u
#define TTC_SIMT_ERR_FAULT_SHIFT        2u
#define TTC_SIMT_ERR_FAULT_MASK         0x00000004u
#define TTC_SIMT_ERR_ALL_MASK           0x00000007u

/* Warp of an error that occurs while every error bit is clear or is cleared
 * by the same write, in ERR_STATUS only. It reads zero while no error bit is
 * set. */
#define TTC_SIMT_ERR_WARP_SHIFT         16u
#define TTC_SIMT_ERR_WARP_MASK          0x001f0000u

/* ============================================================================
 * CNT_CTRL
 * ============================================================================ */

#define TTC_SIMT_CNT_CTRL_ENABLE_SHIFT  0u
#define TTC_SIMT_CNT_CTRL_ENABLE_MASK   0x00000001u
#define TTC_SIMT_CNT_CTRL_CLEAR_SHIFT   1u
#define TTC_SIMT_CNT_CTRL_CLEAR_MASK    0x00000002u

/* ============================================================================
 * CONFIG
 * ============================================================================ */

#define TTC_SIMT_CONFIG_WARPS_SHIFT     0u
#define TTC_SIMT_CONFIG_WARPS_MASK      0x000000ffu
#define TTC_SIMT_CONFIG_THREADS_SHIFT   8u
#define TTC_SIMT_CONFIG_THREADS_MASK    0x0000ff00u
#define TTC_SIMT_CONFIG_BARRIERS_SHIFT  16u
#define TTC_SIMT_CONFIG_BARRIERS_MASK   0x00ff0000u
#define TTC_SIMT_CONFIG_PC_WIDTH_SHIFT  24u
#define TTC_SIMT_CONFIG_PC_WIDTH_MASK   0xff000000u

/* ============================================================================
 * Operations
 * ============================================================================ */

#define TTC_SIMT_OP_BRA             0u
#define TTC_SIMT_OP_BRX             1u
#define TTC_SIMT_OP_BSSY            2u
#define TTC_SIMT_OP_BSYNC           3u
#define TTC_SIMT_OP_BREAK           4u
#define TTC_SIMT_OP_WARPSYNC        5u
#define TTC_SIMT_OP_YIELD           6u
#define TTC_SIMT_OP_EXIT            7u
#define TTC_SIMT_NUM_OPS            8u

/* ============================================================================
 * Counter indices
 * ============================================================================ */

#define TTC_SIMT_CNT_LAUNCHES       0u
#define TTC_SIMT_CNT_EVENTS(op)     (1u + (op))
#define TTC_SIMT_CNT_DIVERGENT      9u
#define TTC_SIMT_CNT_RELEASES       10u
#define TTC_SIMT_CNT_ROTATIONS      11u
#define TTC_SIMT_CNT_EARLY          12u
#define TTC_SIMT_CNT_GROUPS         13u
#define TTC_SIMT_CNT_ACTIVE         14u
#define TTC_SIMT_CNT_FAULTS         15u
#define TTC_SIMT_CNT_DROPS          16u
#define TTC_SIMT_NUM_COUNTERS       17u

#endif /* TTC_SIMT_REGS_H */
