/* ============================================================================
 * kt_tc_regs.h : Kamet-TC register map for software
 * ========================================================================== */
#ifndef KT_TC_REGS_H
#define KT_TC_REGS_H

/* ============================================================================
 * Units
 * ========================================================================== */
#define KT_TC_TIME_FRAC_BITS         16u   /* times in 2^-16 ns */
#define KT_TC_RATE_RATIO_FRAC_BITS   41u   /* rate-ratio offset in 2^-41 */
#define KT_TC_APB_ADDR_BITS          12u

/* ============================================================================
 * ID (read-only)
 * ========================================================================== */
#define KT_TC_ID_OFFSET              0x000u
#define KT_TC_ID_RESET               0x4B540100u
#define KT_TC_ID_BLOCK_SHIFT         16u
#define KT_TC_ID_BLOCK_MASK          0xFFFF0000u
#define KT_TC_ID_MAJOR_SHIFT         8u
#define KT_TC_ID_MAJOR_MASK          0x0000FF00u
#define KT_TC_ID_MINOR_SHIFT         0u
#define KT_TC_ID_MINOR_MASK          0x000000FFu
#define KT_TC_ID_BLOCK_VALUE         0x4B54u   /* "KT" */
#define KT_TC_VERSION_MAJOR          1u
#define KT_TC_VERSION_MINOR          0u

/* ============================================================================
 * CTRL
 * ========================================================================== */
#define KT_TC_CTRL_OFFSET            0x004u
#define KT_TC_CTRL_RESET             0x00000000u
#define KT_TC_CTRL_MODE_SHIFT        0u
#define KT_TC_CTRL_MODE_MASK         0x00000003u

/* Mode 3 is reserved and acts as bypass */
typedef enum {
  KT_TC_MODE_BYPASS = 0,
  KT_TC_MODE_E2E    = 1,
  KT_TC_MODE_P2P    = 2,
  KT_TC_MODE_RSVD   = 3
} kt_tc_mode_t;

/* ============================================================================
 * LATENCY, egress latency in 2^-16 ns
 * ========================================================================== */
#define KT_TC_LATENCY_OFFSET         0x008u
#define KT_TC_LATENCY_RESET          0x00000000u
#define KT_TC_LATENCY_VALUE_SHIFT    0u
#define KT_TC_LATENCY_VALUE_MASK     0xFFFFFFFFu

/* ============================================================================
 * LINK_DELAY_LO and LINK_DELAY_HI, 40-bit link delay in 2^-16 ns
 * ========================================================================== */

/* The low word is only staged. Writing LINK_DELAY_HI loads the live value
 * from its own byte and the staged low word together. */
#define KT_TC_LINK_DELAY_LO_OFFSET       0x00Cu
#define KT_TC_LINK_DELAY_LO_RESET        0x00000000u
#define KT_TC_LINK_DELAY_LO_VALUE_SHIFT  0u
#define KT_TC_LINK_DELAY_LO_VALUE_MASK   0xFFFFFFFFu

#define KT_TC_LINK_DELAY_HI_OFFSET       0x010u
#define KT_TC_LINK_DELAY_HI_RESET        0x00000000u
#define KT_TC_LINK_DELAY_HI_VALUE_SHIFT  0u
#define KT_TC_LINK_DELAY_HI_VALUE_MASK   0x000000FFu

#define KT_TC_LINK_DELAY_BITS            40u

/* ============================================================================
 * ASYMMETRY, signed, in 2^-16 ns
 * ========================================================================== */
#define KT_TC_ASYMMETRY_OFFSET       0x014u
#define KT_TC_ASYMMETRY_RESET        0x00000000u
#define KT_TC_ASYMMETRY_VALUE_SHIFT  0u
#define KT_TC_ASYMMETRY_VALUE_MASK   0xFFFFFFFFu

/* ============================================================================
 * RATE_RATIO, signed offset in 2^-41
 * ========================================================================== */
#define KT_TC_RATE_RATIO_OFFSET      0x018u
#define KT_TC_RATE_RATIO_RESET       0x00000000u
#define KT_TC_RATE_RATIO_VALUE_SHIFT 0u
#define KT_TC_RATE_RATIO_VALUE_MASK  0xFFFFFFFFu

/* ============================================================================
 * PACE_OVERHEAD, bytes per frame
 * ========================================================================== */
#define KT_TC_PACE_OVERHEAD_OFFSET       0x01Cu
#define KT_TC_PACE_OVERHEAD_RESET        0x00000018u
#define KT_TC_PACE_OVERHEAD_VALUE_SHIFT  0u
#define KT_TC_PACE_OVERHEAD_VALUE_MASK   0x000000FFu

/* ============================================================================
 * COUNTER_CTRL (write-only command, reads 0)
 * ========================================================================== */
#define KT_TC_COUNTER_CTRL_OFFSET        0x020u
#define KT_TC_COUNTER_CTRL_RESET         0x00000000u
#define KT_TC_COUNTER_CTRL_CLEAR_SHIFT   0u
#define KT_TC_COUNTER_CTRL_CLEAR_MASK    0x00000001u

/* ============================================================================
 * Event counters (read-only, 32-bit, saturating)
 * ========================================================================== */
#define KT_TC_COUNTER_BASE               0x040u
#define KT_TC_COUNTER_STRIDE             0x004u
#define KT_TC_COUNTER_NUM                17u
#define KT_TC_COUNTER_RESET              0x00000000u
#define KT_TC_COUNTER_MAX                0xFFFFFFFFu
#define KT_TC_COUNTER_OFFSET(index)      (KT_TC_COUNTER_BASE + KT_TC_COUNTER_STRIDE * (index))

#define KT_TC_ING_FRAMES_IN_OFFSET       0x040u
#define KT_TC_ING_FRAMES_OUT_OFFSET      0x044u
#define KT_TC_ING_FCS_ERR_OFFSET         0x048u
#define KT_TC_ING_DROP_BEATS_OFFSET      0x04Cu
#define KT_TC_EGR_FRAMES_IN_OFFSET       0x050u
#define KT_TC_EGR_FRAMES_OUT_OFFSET      0x054u
#define KT_TC_EGR_DROP_BEATS_OFFSET      0x058u
#define KT_TC_CORRECTED_OFFSET           0x05Cu
#define KT_TC_SATURATED_OFFSET           0x060u
#define KT_TC_RES_ERR_RESIDENCE_OFFSET   0x064u
#define KT_TC_RES_ERR_PRODUCT_OFFSET     0x068u
#define KT_TC_RES_ERR_DELTA_OFFSET       0x06Cu
#define KT_TC_RES_ERR_CORRECTION_OFFSET  0x070u
#define KT_TC_RANGE_ERR_OFFSET           0x074u
#define KT_TC_RUNT_OFFSET                0x078u
#define KT_TC_FAB_GAP_OFFSET             0x07Cu
#define KT_TC_FAB_ERR_OFFSET             0x080u

#endif /* KT_TC_REGS_H */
