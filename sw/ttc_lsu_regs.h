/* ============================================================================
 * ttc_lsu_regs.h
 * Register map of the load-store unit
 * ============================================================================ */

#ifndef TTC_LSU_REGS_H
#define TTC_LSU_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define TTC_LSU_REG_ID              0x000u
#define TTC_LSU_REG_STATUS          0x008u
#define TTC_LSU_REG_ERR_STATUS      0x00cu
#define TTC_LSU_REG_IRQ_ENABLE      0x010u
#define TTC_LSU_REG_CNT_CTRL        0x014u
#define TTC_LSU_REG_CONFIG0         0x018u
#define TTC_LSU_REG_CONFIG1         0x01cu
#define TTC_LSU_REG_CNT_BASE        0x100u
#define TTC_LSU_REG_CNT_STRIDE      0x008u

/* A read of the low half latches the high half of the same counter, so
 * read the low half first. */
#define TTC_LSU_REG_CNT_LO(index)   (TTC_LSU_REG_CNT_BASE + TTC_LSU_REG_CNT_STRIDE * (index))
#define TTC_LSU_REG_CNT_HI(index)   (TTC_LSU_REG_CNT_LO(index) + 0x004u)

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define TTC_LSU_ID_VALUE            0x54544c01u
#define TTC_LSU_STATUS_RESET        0x00000001u
#define TTC_LSU_ERR_STATUS_RESET    0x00000000u
#define TTC_LSU_IRQ_ENABLE_RESET    0x00000000u
#define TTC_LSU_CNT_CTRL_RESET      0x00000001u
#define TTC_LSU_CNT_RESET           0x00000000u

/* ============================================================================
 * STATUS
 * ============================================================================ */

#define TTC_LSU_STATUS_IDLE_SHIFT   0u
#define TTC_LSU_STATUS_IDLE_MASK    0x00000001u

/* ============================================================================
 * ERR_STATUS and IRQ_ENABLE
 * ============================================================================ */

#define TTC_LSU_ERR_MISALIGNED_SHIFT    0u
#define TTC_LSU_ERR_MISALIGNED_MASK     0x00000001u
#define TTC_LSU_ERR_SHARED_RANGE_SHIFT  1u
#define TTC_LSU_ERR_SHARED_RANGE_MASK   0x00000002u
#define TTC_LSU_ERR_READ_RESP_SHIFT     2u
#define TTC_LSU_ERR_READ_RESP_MASK      0x00000004u
#define TTC_LSU_ERR_WRITE_RESP_SHIFT    3u
#define TTC_LSU_ERR_WRITE_RESP_MASK     0x00000008u
#define TTC_LSU_ERR_STRAY_READ_SHIFT    4u
#define TTC_LSU_ERR_STRAY_READ_MASK     0x00000010u
#define TTC_LSU_ERR_STRAY_WRITE_SHIFT   5u
#define TTC_LSU_ERR_STRAY_WRITE_MASK    0x00000020u
#define TTC_LSU_ERR_ILLEGAL_SHIFT       6u
#define TTC_LSU_ERR_ILLEGAL_MASK        0x00000040u
#define TTC_LSU_ERR_ALL_MASK            0x0000007fu

/* Warp of an error that occurs while every error bit is clear or is cleared
 * by the same write, in ERR_STATUS only. It reads zero while no error bit is
 * set. */
#define TTC_LSU_ERR_WARP_SHIFT          16u
#define TTC_LSU_ERR_WARP_MASK           0x001f0000u

/* ============================================================================
 * CNT_CTRL
 * ============================================================================ */

#define TTC_LSU_CNT_CTRL_ENABLE_SHIFT   0u
#define TTC_LSU_CNT_CTRL_ENABLE_MASK    0x00000001u
#define TTC_LSU_CNT_CTRL_CLEAR_SHIFT    1u
#define TTC_LSU_CNT_CTRL_CLEAR_MASK     0x00000002u

/* ============================================================================
 * CONFIG0 and CONFIG1
 * ============================================================================ */

#define TTC_LSU_CONFIG0_WARPS_SHIFT         0u
#define TTC_LSU_CONFIG0_WARPS_MASK          0x000000ffu
#define TTC_LSU_CONFIG0_LANES_SHIFT         8u
#define TTC_LSU_CONFIG0_LANES_MASK          0x0000ff00u
#define TTC_LSU_CONFIG0_BANKS_SHIFT         16u
#define TTC_LSU_CONFIG0_BANKS_MASK          0x00ff0000u
#define TTC_LSU_CONFIG0_SECTOR_BYTES_SHIFT  24u
#define TTC_LSU_CONFIG0_SECTOR_BYTES_MASK   0xff000000u

#define TTC_LSU_CONFIG1_BANK_WORDS_SHIFT    0u
#define TTC_LSU_CONFIG1_BANK_WORDS_MASK     0x0000ffffu
#define TTC_LSU_CONFIG1_ENTRIES_SHIFT       16u
#define TTC_LSU_CONFIG1_ENTRIES_MASK        0x00ff0000u
#define TTC_LSU_CONFIG1_SLOTS_SHIFT         24u
#define TTC_LSU_CONFIG1_SLOTS_MASK          0xff000000u

/* ============================================================================
 * Counter indices
 * ============================================================================ */

#define TTC_LSU_CNT_SHARED_LOADS    0u
#define TTC_LSU_CNT_SHARED_STORES   1u
#define TTC_LSU_CNT_GLOBAL_LOADS    2u
#define TTC_LSU_CNT_GLOBAL_STORES   3u
#define TTC_LSU_CNT_FENCES          4u
#define TTC_LSU_CNT_SHARED_PASSES   5u
#define TTC_LSU_CNT_CONFLICT_PASSES 6u
#define TTC_LSU_CNT_RMW_PASSES      7u
#define TTC_LSU_CNT_SECTOR_READS    8u
#define TTC_LSU_CNT_SECTOR_WRITES   9u
#define TTC_LSU_CNT_GLOBAL_LANES    10u
#define TTC_LSU_CNT_HAZARD_STALLS   11u
#define TTC_LSU_CNT_FULL_STALLS     12u
#define TTC_LSU_CNT_SLOT_STALLS     13u
#define TTC_LSU_CNT_WB_STALLS       14u

/* One error counter per ERR_STATUS bit, at the bit's shift past this base */
#define TTC_LSU_CNT_ERROR_BASE      15u
#define TTC_LSU_CNT_ERRORS(shift)   (TTC_LSU_CNT_ERROR_BASE + (shift))
#define TTC_LSU_NUM_COUNTERS        22u

#endif /* TTC_LSU_REGS_H */
