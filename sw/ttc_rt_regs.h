/* ============================================================================
 * ttc_rt_regs.h
 * Register map of the traversal unit
 * ============================================================================ */

#ifndef TTC_RT_REGS_H
#define TTC_RT_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================ */

#define TTC_RT_REG_ID               0x000u
#define TTC_RT_REG_CONFIG           0x004u
#define TTC_RT_REG_STATUS           0x008u
#define TTC_RT_REG_ERR_STATUS       0x00cu
#define TTC_RT_REG_IRQ_ENABLE       0x010u
#define TTC_RT_REG_CNT_CTRL         0x014u
#define TTC_RT_REG_STEP_LIMIT       0x018u
#define TTC_RT_REG_CNT_BASE         0x100u
#define TTC_RT_REG_CNT_STRIDE       0x008u

/* A read of the low half latches the high half of the same counter, so
 * read the low half first. */
#define TTC_RT_REG_CNT_LO(index)    (TTC_RT_REG_CNT_BASE + TTC_RT_REG_CNT_STRIDE * (index))
#define TTC_RT_REG_CNT_HI(index)    (TTC_RT_REG_CNT_LO(index) + 0x004u)

/* ============================================================================
 * Reset values
 * ============================================================================ */

/* STEP_LIMIT resets to all ones over the step count width of the size,
 * 0xffff at the full and small sizes. */
#define TTC_RT_ID_VALUE             0x54545201u
#define TTC_RT_STATUS_RESET         0x00000001u
#define TTC_RT_ERR_STATUS_RESET     0x00000000u
#define TTC_RT_IRQ_ENABLE_RESET     0x00000000u
#define TTC_RT_CNT_CTRL_RESET       0x00000001u
#define TTC_RT_STEP_LIMIT_RESET     0x0000ffffu
#define TTC_RT_CNT_RESET            0x00000000u

/* ============================================================================
 * CONFIG
 * ============================================================================ */

#define TTC_RT_CONFIG_SLOTS_SHIFT           0u
#define TTC_RT_CONFIG_SLOTS_MASK            0x000000ffu
#define TTC_RT_CONFIG_STACK_RECORDS_SHIFT   8u
#define TTC_RT_CONFIG_STACK_RECORDS_MASK    0x0000ff00u
#define TTC_RT_CONFIG_LEAF_TRIANGLES_SHIFT  16u
#define TTC_RT_CONFIG_LEAF_TRIANGLES_MASK   0x00ff0000u
#define TTC_RT_CONFIG_TAG_BITS_SHIFT        24u
#define TTC_RT_CONFIG_TAG_BITS_MASK         0xff000000u

/* ============================================================================
 * STATUS
 * ============================================================================ */

#define TTC_RT_STATUS_IDLE_SHIFT        0u
#define TTC_RT_STATUS_IDLE_MASK         0x00000001u
#define TTC_RT_STATUS_IN_FLIGHT_SHIFT   8u
#define TTC_RT_STATUS_IN_FLIGHT_MASK    0x00003f00u

/* ============================================================================
 * ERR_STATUS and IRQ_ENABLE
 * ============================================================================ */

#define TTC_RT_ERR_INVALID_SHIFT        0u
#define TTC_RT_ERR_INVALID_MASK         0x00000001u
#define TTC_RT_ERR_REFERENCE_SHIFT      1u
#define TTC_RT_ERR_REFERENCE_MASK       0x00000002u
#define TTC_RT_ERR_MEMORY_SHIFT         2u
#define TTC_RT_ERR_MEMORY_MASK          0x00000004u
#define TTC_RT_ERR_STACK_SHIFT          3u
#define TTC_RT_ERR_STACK_MASK           0x00000008u
#define TTC_RT_ERR_STEP_LIMIT_SHIFT     4u
#define TTC_RT_ERR_STEP_LIMIT_MASK      0x00000010u
#define TTC_RT_ERR_PROTOCOL_SHIFT       5u
#define TTC_RT_ERR_PROTOCOL_MASK        0x00000020u
#define TTC_RT_ERR_ALL_MASK             0x0000003fu

/* Tag of an error that occurs while every error bit is clear or is cleared
 * by the same write, in ERR_STATUS only. It reads zero while no error bit is
 * set, and a protocol error carries tag 0. */
#define TTC_RT_ERR_TAG_SHIFT            16u
#define TTC_RT_ERR_TAG_MASK             0xffff0000u

/* ============================================================================
 * CNT_CTRL
 * ============================================================================ */

#define TTC_RT_CNT_CTRL_ENABLE_SHIFT    0u
#define TTC_RT_CNT_CTRL_ENABLE_MASK     0x00000001u
#define TTC_RT_CNT_CTRL_CLEAR_SHIFT     1u
#define TTC_RT_CNT_CTRL_CLEAR_MASK      0x00000002u

/* ============================================================================
 * STEP_LIMIT
 * ============================================================================ */

/* A write is refused with PSLVERR while any slot is allocated. A limit of
 * 0 acts as 1. */
#define TTC_RT_STEP_LIMIT_SHIFT         0u
#define TTC_RT_STEP_LIMIT_MASK          0x0000ffffu

/* ============================================================================
 * Response error codes
 * ============================================================================ */

#define TTC_RT_RESP_ERR_NONE            0u
#define TTC_RT_RESP_ERR_INVALID         1u
#define TTC_RT_RESP_ERR_REFERENCE       2u
#define TTC_RT_RESP_ERR_MEMORY          3u
#define TTC_RT_RESP_ERR_STACK           4u
#define TTC_RT_RESP_ERR_STEP_LIMIT      5u

/* ============================================================================
 * Counter indices
 * ============================================================================ */

#define TTC_RT_CNT_RAYS                 0u
#define TTC_RT_CNT_OCCLUDED             1u
#define TTC_RT_CNT_ERR_INVALID          2u
#define TTC_RT_CNT_ERR_REFERENCE        3u
#define TTC_RT_CNT_ERR_MEMORY           4u
#define TTC_RT_CNT_ERR_STACK            5u
#define TTC_RT_CNT_ERR_STEP_LIMIT       6u
#define TTC_RT_CNT_NODE_FETCHES         7u
#define TTC_RT_CNT_LEAF_FETCHES         8u
#define TTC_RT_CNT_BOXES_TESTED         9u
#define TTC_RT_CNT_BOXES_HIT            10u
#define TTC_RT_CNT_TRIS_TESTED          11u
#define TTC_RT_CNT_TRIS_HIT             12u
#define TTC_RT_CNT_BEATS                13u
#define TTC_RT_CNT_BEATS_DROPPED        14u
#define TTC_RT_CNT_NO_SLOT_CYCLES       15u
#define TTC_RT_CNT_RESP_STALL_CYCLES    16u
#define TTC_RT_CNT_AR_WAIT_CYCLES       17u
#define TTC_RT_NUM_COUNTERS             18u

#endif /* TTC_RT_REGS_H */
