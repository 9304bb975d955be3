/* ============================================================================
 * kt_pts_regs.h : PCS timestamp unit register map for software
 * ========================================================================== */
#ifndef KT_PTS_REGS_H
#define KT_PTS_REGS_H

/* ============================================================================
 * Units
 * ========================================================================== */
#define KT_PTS_TIME_FRAC_BITS          16u   /* times and delays in 2^-16 ns */
#define KT_PTS_APB_ADDR_BITS           12u

/* Transmit fields sit in byte 0 of CTRL, INT_ENABLE, INT_STATUS and STATUS,
 * receive fields in byte 1. */
#define KT_PTS_CH_SHIFT                8u
#define KT_PTS_CH_TX                   0u
#define KT_PTS_CH_RX                   1u

/* ============================================================================
 * ID (read-only)
 * ========================================================================== */
#define KT_PTS_ID_OFFSET               0x000u
#define KT_PTS_ID_RESET                0x50540100u
#define KT_PTS_ID_BLOCK_SHIFT          16u
#define KT_PTS_ID_BLOCK_MASK           0xFFFF0000u
#define KT_PTS_ID_MAJOR_SHIFT          8u
#define KT_PTS_ID_MAJOR_MASK           0x0000FF00u
#define KT_PTS_ID_MINOR_SHIFT          0u
#define KT_PTS_ID_MINOR_MASK           0x000000FFu
#define KT_PTS_ID_BLOCK_VALUE          0x5054u   /* "PT" */
#define KT_PTS_VERSION_MAJOR           1u
#define KT_PTS_VERSION_MINOR           0u

/* ============================================================================
 * CTRL
 * ========================================================================== */
#define KT_PTS_CTRL_OFFSET             0x004u
#define KT_PTS_CTRL_RESET              0x00000000u
#define KT_PTS_CTRL_TX_FEC_SHIFT       0u
#define KT_PTS_CTRL_TX_FEC_MASK        0x00000001u
#define KT_PTS_CTRL_TX_BYPASS_SHIFT    1u
#define KT_PTS_CTRL_TX_BYPASS_MASK     0x00000002u
#define KT_PTS_CTRL_RX_FEC_SHIFT       8u
#define KT_PTS_CTRL_RX_FEC_MASK        0x00000100u
#define KT_PTS_CTRL_RX_BYPASS_SHIFT    9u
#define KT_PTS_CTRL_RX_BYPASS_MASK     0x00000200u

/* ============================================================================
 * TX_DELAY and RX_DELAY, signed, in 2^-16 ns
 * ========================================================================== */
#define KT_PTS_TX_DELAY_OFFSET         0x008u
#define KT_PTS_TX_DELAY_RESET          0x00000000u
#define KT_PTS_TX_DELAY_VALUE_SHIFT    0u
#define KT_PTS_TX_DELAY_VALUE_MASK     0xFFFFFFFFu

#define KT_PTS_RX_DELAY_OFFSET         0x00Cu
#define KT_PTS_RX_DELAY_RESET          0x00000000u
#define KT_PTS_RX_DELAY_VALUE_SHIFT    0u
#define KT_PTS_RX_DELAY_VALUE_MASK     0xFFFFFFFFu

/* ============================================================================
 * STALL_TIMEOUT, in pclk_i cycles
 * ========================================================================== */
#define KT_PTS_STALL_TIMEOUT_OFFSET      0x010u
#define KT_PTS_STALL_TIMEOUT_RESET       0x00000100u
#define KT_PTS_STALL_TIMEOUT_VALUE_SHIFT 0u
#define KT_PTS_STALL_TIMEOUT_VALUE_MASK  0x0000FFFFu

/* ============================================================================
 * COUNTER_CLEAR (write 1, reads 0)
 * ========================================================================== */
#define KT_PTS_COUNTER_CLEAR_OFFSET      0x014u
#define KT_PTS_COUNTER_CLEAR_RESET       0x00000000u
#define KT_PTS_COUNTER_CLEAR_TX_SHIFT    0u
#define KT_PTS_COUNTER_CLEAR_TX_MASK     0x00000001u
#define KT_PTS_COUNTER_CLEAR_RX_SHIFT    1u
#define KT_PTS_COUNTER_CLEAR_RX_MASK     0x00000002u

/* ============================================================================
 * INT_ENABLE and INT_STATUS (sticky, write 1 to clear)
 * ========================================================================== */
#define KT_PTS_INT_ENABLE_OFFSET       0x018u
#define KT_PTS_INT_ENABLE_RESET        0x00000000u
#define KT_PTS_INT_STATUS_OFFSET       0x01Cu
#define KT_PTS_INT_STATUS_RESET        0x00000000u

/* Event bits of one channel, shifted by KT_PTS_CH_SHIFT for receive */
#define KT_PTS_INT_STARTS_BIT          0u
#define KT_PTS_INT_UNLOCKED_BIT        1u
#define KT_PTS_INT_POINT_ERR_BIT       2u
#define KT_PTS_INT_MISPLACED_BIT       3u
#define KT_PTS_INT_MISSING_BIT         4u
#define KT_PTS_INT_BAD_HEADER_BIT      5u
#define KT_PTS_INT_STALLED_BIT         6u
#define KT_PTS_INT_CH_MASK             0x0000007Fu

#define KT_PTS_INT_TX_SHIFT            0u
#define KT_PTS_INT_TX_MASK             0x0000007Fu
#define KT_PTS_INT_RX_SHIFT            8u
#define KT_PTS_INT_RX_MASK             0x00007F00u

#define KT_PTS_INT_TX_STARTS           0x00000001u
#define KT_PTS_INT_TX_UNLOCKED         0x00000002u
#define KT_PTS_INT_TX_POINT_ERR        0x00000004u
#define KT_PTS_INT_TX_MISPLACED        0x00000008u
#define KT_PTS_INT_TX_MISSING          0x00000010u
#define KT_PTS_INT_TX_BAD_HEADER       0x00000020u
#define KT_PTS_INT_TX_STALLED          0x00000040u
#define KT_PTS_INT_RX_STARTS           0x00000100u
#define KT_PTS_INT_RX_UNLOCKED         0x00000200u
#define KT_PTS_INT_RX_POINT_ERR        0x00000400u
#define KT_PTS_INT_RX_MISPLACED        0x00000800u
#define KT_PTS_INT_RX_MISSING          0x00001000u
#define KT_PTS_INT_RX_BAD_HEADER       0x00002000u
#define KT_PTS_INT_RX_STALLED          0x00004000u

/* ============================================================================
 * STATUS (read-only levels)
 * ========================================================================== */
/* STATUS has no fixed reset value, because it shows levels. */
#define KT_PTS_STATUS_OFFSET           0x020u

/* Level bits of one channel, shifted by KT_PTS_CH_SHIFT for receive */
#define KT_PTS_STATUS_IN_RESET_BIT     0u
#define KT_PTS_STATUS_MIRROR_VALID_BIT 1u
#define KT_PTS_STATUS_STALLED_BIT      2u
#define KT_PTS_STATUS_LOCK_BIT         3u
#define KT_PTS_STATUS_ALIGN_BIT        4u
#define KT_PTS_STATUS_CONFIGURED_BIT   5u
#define KT_PTS_STATUS_CH_MASK          0x0000003Fu

#define KT_PTS_STATUS_TX_SHIFT         0u
#define KT_PTS_STATUS_TX_MASK          0x0000003Fu
#define KT_PTS_STATUS_RX_SHIFT         8u
#define KT_PTS_STATUS_RX_MASK          0x00003F00u

#define KT_PTS_STATUS_TX_IN_RESET      0x00000001u
#define KT_PTS_STATUS_TX_MIRROR_VALID  0x00000002u
#define KT_PTS_STATUS_TX_STALLED       0x00000004u
#define KT_PTS_STATUS_TX_LOCK          0x00000008u
#define KT_PTS_STATUS_TX_ALIGN         0x00000010u
#define KT_PTS_STATUS_TX_CONFIGURED    0x00000020u
#define KT_PTS_STATUS_RX_IN_RESET      0x00000100u
#define KT_PTS_STATUS_RX_MIRROR_VALID  0x00000200u
#define KT_PTS_STATUS_RX_STALLED       0x00000400u
#define KT_PTS_STATUS_RX_LOCK          0x00000800u
#define KT_PTS_STATUS_RX_ALIGN         0x00001000u
#define KT_PTS_STATUS_RX_CONFIGURED    0x00002000u

/* ============================================================================
 * Channel blocks: counters and last stamp (read-only)
 * ========================================================================== */
#define KT_PTS_TX_BASE                 0x040u
#define KT_PTS_RX_BASE                 0x080u

/* Offsets within a channel block */
#define KT_PTS_STARTS_OFS              0x000u
#define KT_PTS_UNLOCKED_OFS            0x004u
#define KT_PTS_POINT_ERR_OFS           0x008u
#define KT_PTS_MISPLACED_OFS           0x00Cu
#define KT_PTS_MISSING_OFS             0x010u
#define KT_PTS_BAD_HEADER_OFS          0x014u
#define KT_PTS_STAMP_LO_OFS            0x020u
#define KT_PTS_STAMP_HI_OFS            0x024u
#define KT_PTS_STAMP_FLAGS_OFS         0x028u

/* Counters are 32 bits wide and saturate */
#define KT_PTS_COUNTER_NUM             6u
#define KT_PTS_COUNTER_STRIDE          0x004u
#define KT_PTS_COUNTER_RESET           0x00000000u
#define KT_PTS_COUNTER_MAX             0xFFFFFFFFu
#define KT_PTS_COUNTER_OFFSET(base, index) ((base) + KT_PTS_COUNTER_STRIDE * (index))

#define KT_PTS_TX_STARTS_OFFSET        0x040u
#define KT_PTS_TX_UNLOCKED_OFFSET      0x044u
#define KT_PTS_TX_POINT_ERR_OFFSET     0x048u
#define KT_PTS_TX_MISPLACED_OFFSET     0x04Cu
#define KT_PTS_TX_MISSING_OFFSET       0x050u
#define KT_PTS_TX_BAD_HEADER_OFFSET    0x054u
#define KT_PTS_TX_STAMP_LO_OFFSET      0x060u
#define KT_PTS_TX_STAMP_HI_OFFSET      0x064u
#define KT_PTS_TX_STAMP_FLAGS_OFFSET   0x068u

#define KT_PTS_RX_STARTS_OFFSET        0x080u
#define KT_PTS_RX_UNLOCKED_OFFSET      0x084u
#define KT_PTS_RX_POINT_ERR_OFFSET     0x088u
#define KT_PTS_RX_MISPLACED_OFFSET     0x08Cu
#define KT_PTS_RX_MISSING_OFFSET       0x090u
#define KT_PTS_RX_BAD_HEADER_OFFSET    0x094u
#define KT_PTS_RX_STAMP_LO_OFFSET      0x0A0u
#define KT_PTS_RX_STAMP_HI_OFFSET      0x0A4u
#define KT_PTS_RX_STAMP_FLAGS_OFFSET   0x0A8u

/* STAMP_LO must be read first. Its read loads STAMP_HI and STAMP_FLAGS from
 * the same stamp. */
#define KT_PTS_STAMP_RESET             0x00000000u
#define KT_PTS_STAMP_FLAGS_MASK        0x0000000Fu
#define KT_PTS_FLAG_LANE4              0x00000001u
#define KT_PTS_FLAG_UNLOCKED           0x00000002u
#define KT_PTS_FLAG_UNCONFIGURED       0x00000004u
#define KT_PTS_FLAG_POINT_ERR          0x00000008u

#endif /* KT_PTS_REGS_H */
