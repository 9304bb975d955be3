/* ============================================================================
 * kt_tod_regs.h : time-of-day counter register map for software
 * ========================================================================== */
#ifndef KT_TOD_REGS_H
#define KT_TOD_REGS_H

/* ============================================================================
 * Units
 * ========================================================================== */
#define KT_TOD_TIME_FRAC_BITS              16u   /* port times, samples in 2^-16 ns */
#define KT_TOD_INNER_FRAC_BITS             48u   /* period, adjustments in 2^-48 ns */
#define KT_TOD_NS_PER_SEC                  1000000000u
#define KT_TOD_APB_ADDR_BITS               12u

/* ============================================================================
 * ID (read-only)
 * ========================================================================== */
#define KT_TOD_ID_OFFSET                   0x000u
#define KT_TOD_ID_RESET                    0x544F0100u
#define KT_TOD_ID_BLOCK_SHIFT              16u
#define KT_TOD_ID_BLOCK_MASK               0xFFFF0000u
#define KT_TOD_ID_MAJOR_SHIFT              8u
#define KT_TOD_ID_MAJOR_MASK               0x0000FF00u
#define KT_TOD_ID_MINOR_SHIFT              0u
#define KT_TOD_ID_MINOR_MASK               0x000000FFu
#define KT_TOD_ID_BLOCK_VALUE              0x544Fu   /* "TO" */
#define KT_TOD_VERSION_MAJOR               1u
#define KT_TOD_VERSION_MINOR               0u

/* ============================================================================
 * CTRL
 * ========================================================================== */
/* The time domain takes the configuration registers when a write leaves APPLY
 * set. A configuration write while STATUS.CFG_BUSY is set is refused with
 * PSLVERR. A register reset clears APPLY and reloads the configuration
 * registers from the configuration in use. */
#define KT_TOD_CTRL_OFFSET                 0x004u
#define KT_TOD_CTRL_RESET                  0x00000000u
#define KT_TOD_CTRL_APPLY_SHIFT            0u
#define KT_TOD_CTRL_APPLY_MASK             0x00000001u
#define KT_TOD_CTRL_SERVO_MODE_SHIFT       4u
#define KT_TOD_CTRL_SERVO_MODE_MASK        0x00000030u
#define KT_TOD_CTRL_STEP_MODE_SHIFT        8u
#define KT_TOD_CTRL_STEP_MODE_MASK         0x00000300u
#define KT_TOD_CTRL_PPS_OUT_EN_SHIFT       12u
#define KT_TOD_CTRL_PPS_OUT_EN_MASK        0x00001000u

/* SERVO_MODE values, 3 also off */
#define KT_TOD_SERVO_MODE_OFF              0u
#define KT_TOD_SERVO_MODE_PPS              1u
#define KT_TOD_SERVO_MODE_SOFTWARE         2u

/* STEP_MODE values, 3 also never */
#define KT_TOD_STEP_MODE_ALWAYS            0u
#define KT_TOD_STEP_MODE_UNLOCKED          1u
#define KT_TOD_STEP_MODE_NEVER             2u

/* ============================================================================
 * Period, 20 bits of ns and 48 bits of fraction
 * ========================================================================== */
/* Reset value 2.56 ns rounded to the nearest 2^-48 ns */
#define KT_TOD_PERIOD_FRAC_LO_OFFSET       0x008u
#define KT_TOD_PERIOD_FRAC_LO_RESET        0x28F5C28Fu
#define KT_TOD_PERIOD_FRAC_LO_MASK         0xFFFFFFFFu

#define KT_TOD_PERIOD_FRAC_HI_OFFSET       0x00Cu
#define KT_TOD_PERIOD_FRAC_HI_RESET        0x00008F5Cu
#define KT_TOD_PERIOD_FRAC_HI_MASK         0x0000FFFFu

#define KT_TOD_PERIOD_NS_OFFSET            0x010u
#define KT_TOD_PERIOD_NS_RESET             0x00000002u
#define KT_TOD_PERIOD_NS_MASK              0x000FFFFFu

/* ============================================================================
 * Frequency adjustment and limit, 2^-48 ns per cycle
 * ========================================================================== */
/* FREQ_ADJ is signed 64 bits, FREQ_LIMIT unsigned 63 bits */
#define KT_TOD_FREQ_ADJ_LO_OFFSET          0x014u
#define KT_TOD_FREQ_ADJ_HI_OFFSET          0x018u
#define KT_TOD_FREQ_ADJ_RESET              0x00000000u
#define KT_TOD_FREQ_ADJ_LO_MASK            0xFFFFFFFFu
#define KT_TOD_FREQ_ADJ_HI_MASK            0xFFFFFFFFu

#define KT_TOD_FREQ_LIMIT_LO_OFFSET        0x01Cu
#define KT_TOD_FREQ_LIMIT_HI_OFFSET        0x020u
#define KT_TOD_FREQ_LIMIT_RESET            0x00000000u
#define KT_TOD_FREQ_LIMIT_LO_MASK          0xFFFFFFFFu
#define KT_TOD_FREQ_LIMIT_HI_MASK          0x7FFFFFFFu

/* ============================================================================
 * Servo gains
 * ========================================================================== */
/* Each gain is an unsigned mantissa and a signed shift from -32 to +31 */
#define KT_TOD_KP_OFFSET                   0x024u
#define KT_TOD_KI_OFFSET                   0x028u
#define KT_TOD_GAIN_RESET                  0x00000000u
#define KT_TOD_GAIN_MANTISSA_SHIFT         0u
#define KT_TOD_GAIN_MANTISSA_MASK          0x0000FFFFu
#define KT_TOD_GAIN_SHIFT_SHIFT            16u
#define KT_TOD_GAIN_SHIFT_MASK             0x003F0000u

/* ============================================================================
 * Servo thresholds, 2^-16 ns
 * ========================================================================== */
#define KT_TOD_STEP_THRESHOLD_LO_OFFSET    0x02Cu
#define KT_TOD_STEP_THRESHOLD_HI_OFFSET    0x030u
#define KT_TOD_STEP_THRESHOLD_RESET        0x00000000u
#define KT_TOD_STEP_THRESHOLD_LO_MASK      0xFFFFFFFFu
#define KT_TOD_STEP_THRESHOLD_HI_MASK      0x00007FFFu

/* Lock and unlock thresholds are unsigned 47 bits, bits 46:32 in the _HI
 * registers */
#define KT_TOD_LOCK_THRESHOLD_OFFSET       0x034u
#define KT_TOD_LOCK_THRESHOLD_HI_OFFSET    0x0B0u
#define KT_TOD_LOCK_THRESHOLD_RESET        0x00000000u
#define KT_TOD_LOCK_THRESHOLD_MASK         0xFFFFFFFFu
#define KT_TOD_LOCK_THRESHOLD_HI_MASK      0x00007FFFu

#define KT_TOD_UNLOCK_THRESHOLD_OFFSET     0x038u
#define KT_TOD_UNLOCK_THRESHOLD_HI_OFFSET  0x0B4u
#define KT_TOD_UNLOCK_THRESHOLD_RESET      0x00000000u
#define KT_TOD_UNLOCK_THRESHOLD_MASK       0xFFFFFFFFu
#define KT_TOD_UNLOCK_THRESHOLD_HI_MASK    0x00007FFFu

/* Samples below the lock threshold needed to lock, 0 acts as 1 */
#define KT_TOD_LOCK_COUNT_OFFSET           0x03Cu
#define KT_TOD_LOCK_COUNT_RESET            0x00000000u
#define KT_TOD_LOCK_COUNT_MASK             0x000000FFu

/* ============================================================================
 * 1PPS input
 * ========================================================================== */
/* Filter width in clk_i cycles, 0 acts as 1 */
#define KT_TOD_PPS_FILTER_OFFSET           0x040u
#define KT_TOD_PPS_FILTER_RESET            0x00000004u
#define KT_TOD_PPS_FILTER_MASK             0x000000FFu

/* Capture compensation, signed 46 bits in 2^-16 ns, bits 45:32 in
 * PPS_COMP_HI with bit 13 the sign */
#define KT_TOD_PPS_COMP_OFFSET             0x044u
#define KT_TOD_PPS_COMP_HI_OFFSET          0x0B8u
#define KT_TOD_PPS_COMP_RESET              0x00000000u
#define KT_TOD_PPS_COMP_MASK               0xFFFFFFFFu
#define KT_TOD_PPS_COMP_HI_MASK            0x00003FFFu

/* Window while locked, ns */
#define KT_TOD_PPS_WINDOW_OFFSET           0x048u
#define KT_TOD_PPS_WINDOW_RESET            0x00000000u
#define KT_TOD_PPS_WINDOW_MASK             0x3FFFFFFFu

/* Holdoff and missing-pulse timeout, ns of the time bus */
#define KT_TOD_PPS_HOLDOFF_OFFSET          0x04Cu
#define KT_TOD_PPS_HOLDOFF_RESET           0x1DCD6500u   /* 500,000,000 */
#define KT_TOD_PPS_HOLDOFF_MASK            0xFFFFFFFFu

#define KT_TOD_PPS_TIMEOUT_OFFSET          0x050u
#define KT_TOD_PPS_TIMEOUT_RESET           0x59682F00u   /* 1,500,000,000 */
#define KT_TOD_PPS_TIMEOUT_MASK            0xFFFFFFFFu

/* ============================================================================
 * 1PPS output, ns
 * ========================================================================== */
#define KT_TOD_PPS_OUT_LEAD_OFFSET         0x054u
#define KT_TOD_PPS_OUT_LEAD_RESET          0x00000000u
#define KT_TOD_PPS_OUT_LEAD_MASK           0x3FFFFFFFu

#define KT_TOD_PPS_OUT_WIDTH_OFFSET        0x058u
#define KT_TOD_PPS_OUT_WIDTH_RESET         0x05F5E100u   /* 100,000,000 */
#define KT_TOD_PPS_OUT_WIDTH_MASK          0x3FFFFFFFu

/* ============================================================================
 * STALL_TIMEOUT, in pclk_i cycles
 * ========================================================================== */
#define KT_TOD_STALL_TIMEOUT_OFFSET        0x05Cu
#define KT_TOD_STALL_TIMEOUT_RESET         0x00000100u
#define KT_TOD_STALL_TIMEOUT_MASK          0x0000FFFFu

/* ============================================================================
 * Commands
 * ========================================================================== */
#define KT_TOD_CMD_ARG0_OFFSET             0x060u
#define KT_TOD_CMD_ARG1_OFFSET             0x064u
#define KT_TOD_CMD_ARG2_OFFSET             0x068u
#define KT_TOD_CMD_ARG3_OFFSET             0x06Cu
#define KT_TOD_CMD_ARG_RESET               0x00000000u

/* A write to CMD is refused with PSLVERR while BUSY is high, for a code
 * outside 1 to 6 and for operands out of range. It acts on the whole word
 * whatever the strobes and reads 0. */
#define KT_TOD_CMD_OFFSET                  0x070u
#define KT_TOD_CMD_RESET                   0x00000000u
#define KT_TOD_CMD_CODE_SHIFT              0u
#define KT_TOD_CMD_CODE_MASK               0x00000007u

#define KT_TOD_CMD_STEP                    1u   /* offset {ARG1[15:0], ARG0}, signed */
#define KT_TOD_CMD_LOAD                    2u   /* frac ARG0[15:0], ns ARG1, sec {ARG3[15:0], ARG2} */
#define KT_TOD_CMD_SLEW                    3u   /* delta {ARG1, ARG0}, signed, count ARG2 */
#define KT_TOD_CMD_CANCEL                  4u
#define KT_TOD_CMD_SAMPLE                  5u   /* sample {ARG1[15:0], ARG0}, signed */
#define KT_TOD_CMD_SNAPSHOT                6u   /* no operands */

/* Operand limits: |step offset| up to just below one second in 2^-16 ns,
 * loaded nanoseconds below one second */
#define KT_TOD_STEP_MAX_HI                 0x00003B9Au
#define KT_TOD_STEP_MAX_LO                 0xC9FFFFFFu
#define KT_TOD_STEP_MAX                    0x00003B9AC9FFFFFFull   /* 65,535,999,999,999 */
#define KT_TOD_CMD_STEP_HI_MASK            0x0000FFFFu
#define KT_TOD_CMD_LOAD_FRAC_MASK          0x0000FFFFu
#define KT_TOD_CMD_LOAD_NS_MASK            0x3FFFFFFFu
#define KT_TOD_CMD_LOAD_SEC_HI_MASK        0x0000FFFFu

#define KT_TOD_CMD_STATUS_OFFSET           0x074u
#define KT_TOD_CMD_STATUS_RESET            0x00010000u   /* BUSY set */
#define KT_TOD_CMD_STATUS_SEQ_SHIFT        0u
#define KT_TOD_CMD_STATUS_SEQ_MASK         0x000000FFu
#define KT_TOD_CMD_STATUS_EXECUTED_SHIFT   8u
#define KT_TOD_CMD_STATUS_EXECUTED_MASK    0x0000FF00u
#define KT_TOD_CMD_STATUS_BUSY_SHIFT       16u
#define KT_TOD_CMD_STATUS_BUSY_MASK        0x00010000u
#define KT_TOD_CMD_STATUS_DROPPED_SHIFT    17u
#define KT_TOD_CMD_STATUS_DROPPED_MASK     0x00020000u

/* ============================================================================
 * STATUS (read-only levels)
 * ========================================================================== */
/* STATUS has no fixed reset value, because it shows levels. Those taken from
 * the status copy read 0 while MIRROR_VALID is low. */
#define KT_TOD_STATUS_OFFSET               0x080u
#define KT_TOD_STATUS_IN_RESET_BIT         0u
#define KT_TOD_STATUS_MIRROR_VALID_BIT     1u
#define KT_TOD_STATUS_STALLED_BIT          2u
#define KT_TOD_STATUS_CONFIGURED_BIT       3u
#define KT_TOD_STATUS_TIME_SET_BIT         4u
#define KT_TOD_STATUS_BUSY_BIT             5u
#define KT_TOD_STATUS_DROPPED_BIT          6u
#define KT_TOD_STATUS_CFG_BUSY_BIT         7u
#define KT_TOD_STATUS_SERVO_STATE_SHIFT    8u

#define KT_TOD_STATUS_IN_RESET             0x00000001u
#define KT_TOD_STATUS_MIRROR_VALID         0x00000002u
#define KT_TOD_STATUS_STALLED              0x00000004u
#define KT_TOD_STATUS_CONFIGURED           0x00000008u
#define KT_TOD_STATUS_TIME_SET             0x00000010u
#define KT_TOD_STATUS_BUSY                 0x00000020u
#define KT_TOD_STATUS_DROPPED              0x00000040u
#define KT_TOD_STATUS_CFG_BUSY             0x00000080u
#define KT_TOD_STATUS_SERVO_STATE_MASK     0x00000700u
#define KT_TOD_STATUS_SNAPSHOT_VALID_BIT   11u
#define KT_TOD_STATUS_SNAPSHOT_VALID       0x00000800u

/* SERVO_STATE values */
#define KT_TOD_SERVO_STATE_OFF             0u
#define KT_TOD_SERVO_STATE_ACQUIRING       1u
#define KT_TOD_SERVO_STATE_TRACKING        2u
#define KT_TOD_SERVO_STATE_LOCKED          3u
#define KT_TOD_SERVO_STATE_HOLDOVER        4u

/* ============================================================================
 * INT_ENABLE and INT_STATUS (sticky, write 1 to clear)
 * ========================================================================== */
/* A write to INT_STATUS acts on the whole word whatever the strobes */
#define KT_TOD_INT_ENABLE_OFFSET           0x084u
#define KT_TOD_INT_ENABLE_RESET            0x00000000u
#define KT_TOD_INT_STATUS_OFFSET           0x088u
#define KT_TOD_INT_STATUS_RESET            0x00000000u
#define KT_TOD_INT_MASK                    0x000003FFu

#define KT_TOD_INT_PPS_ACCEPTED_BIT        0u
#define KT_TOD_INT_PPS_REJECTED_BIT        1u
#define KT_TOD_INT_PPS_GLITCHED_BIT        2u
#define KT_TOD_INT_PPS_MISSING_BIT         3u
#define KT_TOD_INT_SERVO_STEPS_BIT         4u
#define KT_TOD_INT_FREQ_CLAMPS_BIT         5u
#define KT_TOD_INT_STATE_BIT               6u
#define KT_TOD_INT_DROPPED_BIT             7u
#define KT_TOD_INT_CMD_ERROR_BIT           8u
#define KT_TOD_INT_STALL_BIT               9u

#define KT_TOD_INT_PPS_ACCEPTED            0x00000001u
#define KT_TOD_INT_PPS_REJECTED            0x00000002u
#define KT_TOD_INT_PPS_GLITCHED            0x00000004u
#define KT_TOD_INT_PPS_MISSING             0x00000008u
#define KT_TOD_INT_SERVO_STEPS             0x00000010u
#define KT_TOD_INT_FREQ_CLAMPS             0x00000020u
#define KT_TOD_INT_STATE                   0x00000040u
#define KT_TOD_INT_DROPPED                 0x00000080u
#define KT_TOD_INT_CMD_ERROR               0x00000100u
#define KT_TOD_INT_STALL                   0x00000200u

/* ============================================================================
 * COUNTER_CLEAR (write 1, reads 0)
 * ========================================================================== */
/* Acts on the whole word whatever the strobes */
#define KT_TOD_COUNTER_CLEAR_OFFSET        0x08Cu
#define KT_TOD_COUNTER_CLEAR_RESET         0x00000000u
#define KT_TOD_COUNTER_CLEAR_TIME_SHIFT    0u
#define KT_TOD_COUNTER_CLEAR_TIME_MASK     0x00000001u
#define KT_TOD_COUNTER_CLEAR_CMD_SHIFT     1u
#define KT_TOD_COUNTER_CLEAR_CMD_MASK      0x00000002u

/* ============================================================================
 * Counters (read-only)
 * ========================================================================== */
/* Counters are 32 bits wide and saturate. The time-domain counters come in
 * the order of the INT_STATUS counter bits. */
#define KT_TOD_COUNTER_NUM                 6u
#define KT_TOD_COUNTER_BASE                0x090u
#define KT_TOD_COUNTER_STRIDE              0x004u
#define KT_TOD_COUNTER_RESET               0x00000000u
#define KT_TOD_COUNTER_MAX                 0xFFFFFFFFu
#define KT_TOD_COUNTER_OFFSET(index)       (KT_TOD_COUNTER_BASE + KT_TOD_COUNTER_STRIDE * (index))

#define KT_TOD_PPS_ACCEPTED_OFFSET         0x090u
#define KT_TOD_PPS_REJECTED_OFFSET         0x094u
#define KT_TOD_PPS_GLITCHED_OFFSET         0x098u
#define KT_TOD_PPS_MISSING_OFFSET          0x09Cu
#define KT_TOD_SERVO_STEPS_OFFSET          0x0A0u
#define KT_TOD_FREQ_CLAMPS_OFFSET          0x0A4u
#define KT_TOD_CMD_DROPPED_OFFSET          0x0A8u
#define KT_TOD_CMD_ERRORS_OFFSET           0x0ACu

/* ============================================================================
 * Coherent groups (read-only)
 * ========================================================================== */
/* The snapshot of the last snapshot command, every word from one cycle. A
 * read while STATUS.SNAPSHOT_VALID is clear gets PSLVERR and reads 0. */
#define KT_TOD_TOD_FRAC_OFFSET             0x0C0u
#define KT_TOD_TOD_NS_OFFSET               0x0C4u
#define KT_TOD_TOD_SEC_LO_OFFSET           0x0C8u
#define KT_TOD_TOD_SEC_HI_OFFSET           0x0CCu
#define KT_TOD_TIME_LO_OFFSET              0x0D0u
#define KT_TOD_TIME_HI_OFFSET              0x0D4u

#define KT_TOD_CAPTURE_FRAC_OFFSET         0x0E0u
#define KT_TOD_CAPTURE_NS_OFFSET           0x0E4u
#define KT_TOD_CAPTURE_SEC_LO_OFFSET       0x0E8u
#define KT_TOD_CAPTURE_SEC_HI_OFFSET       0x0ECu

/* Signed 48 bits, the high word sign-extended */
#define KT_TOD_SAMPLE_LO_OFFSET            0x0F0u
#define KT_TOD_SAMPLE_HI_OFFSET            0x0F4u

/* Signed 64 bits */
#define KT_TOD_ADJ_LO_OFFSET               0x0F8u
#define KT_TOD_ADJ_HI_OFFSET               0x0FCu
#define KT_TOD_INTEG_LO_OFFSET             0x100u
#define KT_TOD_INTEG_HI_OFFSET             0x104u

#define KT_TOD_TIME_GROUP_RESET            0x00000000u

/* Fields of the time formats */
#define KT_TOD_FRAC_MASK                   0x0000FFFFu
#define KT_TOD_NS_MASK                     0x3FFFFFFFu
#define KT_TOD_SEC_HI_MASK                 0x0000FFFFu

#endif /* KT_TOD_REGS_H */
