#ifndef WV_REGS_H
#define WV_REGS_H

/* GENERAL */
#define WV_ID                          0x000u
#define WV_ID_RESET                    0x57560100u

#define WV_CTRL                        0x004u
#define WV_CTRL_RESET                  0x00000000u
#define WV_CTRL_ENABLE_SHIFT           0u
#define WV_CTRL_ENABLE_MASK            0x1u
#define WV_CTRL_APPLY_SHIFT            1u
#define WV_CTRL_APPLY_MASK             0x1u

#define WV_STATUS                      0x008u
#define WV_STATUS_RESET                0x00000000u
#define WV_STATUS_APPLY_PENDING_SHIFT  0u
#define WV_STATUS_APPLY_PENDING_MASK   0x1u
#define WV_STATUS_APPLY_REFUSED_SHIFT  1u
#define WV_STATUS_APPLY_REFUSED_MASK   0x1u
#define WV_STATUS_SWITCHING_SHIFT      2u
#define WV_STATUS_SWITCHING_MASK       0x1u
#define WV_STATUS_SENSE_FAULT_SHIFT    3u
#define WV_STATUS_SENSE_FAULT_MASK     0x1u
#define WV_STATUS_TARGET_CLAMPED_SHIFT 4u
#define WV_STATUS_TARGET_CLAMPED_MASK  0x1u
#define WV_STATUS_RESIDUE_ERROR_SHIFT  5u
#define WV_STATUS_RESIDUE_ERROR_MASK   0x1u
#define WV_STATUS_TARGET_WRITTEN_SHIFT 6u
#define WV_STATUS_TARGET_WRITTEN_MASK  0x1u

/* IRQ_STATUS is write 1 to clear, IRQ_ENABLE uses the same bits */
#define WV_IRQ_STATUS                  0x00Cu
#define WV_IRQ_STATUS_RESET            0x00000000u
#define WV_IRQ_ENABLE                  0x010u
#define WV_IRQ_ENABLE_RESET            0x00000000u
#define WV_IRQ_APPLY_DONE_SHIFT        0u
#define WV_IRQ_APPLY_REFUSED_SHIFT     1u
#define WV_IRQ_SENSE_FAULT_SHIFT       2u
#define WV_IRQ_RESIDUE_ERROR_SHIFT     3u
#define WV_IRQ_TARGET_CLAMPED_SHIFT    4u
#define WV_IRQ_NLT_UNDER_SHIFT         10u
#define WV_IRQ_NLT_OVER_SHIFT          11u
#define WV_IRQ_ALL_MASK                0xC1Fu

/* SWITCHING, staged */
#define WV_PHASE                       0x040u
#define WV_PHASE_RESET                 0x00000108u
#define WV_PHASE_POPULATED_SHIFT       0u
#define WV_PHASE_POPULATED_MASK        0xFu
#define WV_PHASE_COUNT_SHIFT           8u
#define WV_PHASE_COUNT_MASK            0xFu

#define WV_PERIOD                      0x044u
#define WV_PERIOD_RESET                0x00000040u
#define WV_PERIOD_PERIOD_SHIFT         0u
#define WV_PERIOD_PERIOD_MASK          0x1FFu

#define WV_MIN_TIME                    0x048u
#define WV_MIN_TIME_RESET              0x00000303u
#define WV_MIN_TIME_MIN_ON_SHIFT       0u
#define WV_MIN_TIME_MIN_ON_MASK        0x1Fu
#define WV_MIN_TIME_MIN_OFF_SHIFT      8u
#define WV_MIN_TIME_MIN_OFF_MASK       0x1Fu

#define WV_ONTIME_MAX                  0x04Cu
#define WV_ONTIME_MAX_RESET            0x0003FFFFu
#define WV_ONTIME_MAX_VALUE_SHIFT      0u
#define WV_ONTIME_MAX_VALUE_MASK       0x3FFFFu

/* V SENSING, staged */
#define WV_V_TIMING                    0x080u
#define WV_V_TIMING_RESET              0x00086114u
#define WV_V_TIMING_V_LEAD_SHIFT       0u
#define WV_V_TIMING_V_LEAD_MASK        0x7Fu
#define WV_V_TIMING_V_BLANK_SHIFT      8u
#define WV_V_TIMING_V_BLANK_MASK       0x7u
#define WV_V_TIMING_V_TIMEOUT_SHIFT    12u
#define WV_V_TIMING_V_TIMEOUT_MASK     0x7u
#define WV_V_TIMING_V_MISS_LIMIT_SHIFT 16u
#define WV_V_TIMING_V_MISS_LIMIT_MASK  0xFFu

#define WV_V_OFFSET                    0x084u
#define WV_V_OFFSET_RESET              0x00000000u
#define WV_V_OFFSET_VALUE_SHIFT        0u
#define WV_V_OFFSET_VALUE_MASK         0xFFFFu

#define WV_V_GAIN                      0x088u
#define WV_V_GAIN_RESET                0x00004000u
#define WV_V_GAIN_VALUE_SHIFT          0u
#define WV_V_GAIN_VALUE_MASK           0xFFFFu

#define WV_RIPPLE                      0x08Cu
#define WV_RIPPLE_RESET                0x00000040u
#define WV_RIPPLE_STEPS_SHIFT          0u
#define WV_RIPPLE_STEPS_MASK           0x3u
#define WV_RIPPLE_SHIFT_SHIFT          4u
#define WV_RIPPLE_SHIFT_MASK           0xFu
#define WV_RIPPLE_ENABLE_SHIFT         8u
#define WV_RIPPLE_ENABLE_MASK          0x1u

/* I SENSING AND SLOW CHANNEL, staged */
#define WV_I_BLANK                     0x0C0u
#define WV_I_BLANK_RESET               0x00000001u
#define WV_I_BLANK_VALUE_SHIFT         0u
#define WV_I_BLANK_VALUE_MASK          0x7u

#define WV_SLOW_AVG                    0x0C4u
#define WV_SLOW_AVG_RESET              0x00000004u
#define WV_SLOW_AVG_LOG2_SHIFT         0u
#define WV_SLOW_AVG_LOG2_MASK          0xFu

#define WV_I_TRIM(n)                   (0x100u + 4u * (unsigned)(n))
#define WV_I_TRIM_COUNT                8u
#define WV_I_TRIM_RESET                0x40000000u
#define WV_I_TRIM_OFFSET_SHIFT         0u
#define WV_I_TRIM_OFFSET_MASK          0x3FFFu
#define WV_I_TRIM_GAIN_SHIFT           16u
#define WV_I_TRIM_GAIN_MASK            0xFFFFu

/* REFERENCE, staged */
#define WV_TARGET                      0x140u
#define WV_TARGET_RESET                0x00006400u
#define WV_TARGET_VALUE_SHIFT          0u
#define WV_TARGET_VALUE_MASK           0xFFFFu

#define WV_TARGET_LIMIT                0x144u
#define WV_TARGET_LIMIT_RESET          0x96004B00u
#define WV_TARGET_LIMIT_MIN_SHIFT      0u
#define WV_TARGET_LIMIT_MIN_MASK       0xFFFFu
#define WV_TARGET_LIMIT_MAX_SHIFT      16u
#define WV_TARGET_LIMIT_MAX_MASK       0xFFFFu

#define WV_LOAD_LINE                   0x148u
#define WV_LOAD_LINE_RESET             0x00000000u
#define WV_LOAD_LINE_VALUE_SHIFT       0u
#define WV_LOAD_LINE_VALUE_MASK        0xFFFFu

#define WV_SOFT_START                  0x14Cu
#define WV_SOFT_START_RESET            0x00000002u
#define WV_SOFT_START_SLEW_SHIFT       0u
#define WV_SOFT_START_SLEW_MASK        0x7u

#define WV_SLEW_RATE(n)                (0x160u + 4u * (unsigned)(n))
#define WV_SLEW_RATE_COUNT             8u
#define WV_SLEW_RATE_RESET(n)          (0x20u << (unsigned)(n))
#define WV_SLEW_RATE_VALUE_SHIFT       0u
#define WV_SLEW_RATE_VALUE_MASK        0xFFFFu

/* DPWM, staged */
#define WV_SCALE                       0x1C0u
#define WV_SCALE_RESET                 0x0000A800u
#define WV_SCALE_VALUE_SHIFT           0u
#define WV_SCALE_VALUE_MASK            0xFFFFu

#define WV_HIGH_TIME                   0x1C4u
#define WV_HIGH_TIME_RESET             0x00000100u
#define WV_HIGH_TIME_VALUE_SHIFT       0u
#define WV_HIGH_TIME_VALUE_MASK        0x1FFu

/* COMPENSATOR BANKS, staged, bank b serves N = b + 1 */
#define WV_BANK_COUNT                  8u
#define WV_KP(b)                       (0x200u + 32u * (unsigned)(b))
#define WV_KI(b)                       (0x204u + 32u * (unsigned)(b))
#define WV_KD(b)                       (0x208u + 32u * (unsigned)(b))
#define WV_SHIFT(b)                    (0x20Cu + 32u * (unsigned)(b))
#define WV_INT_MIN(b)                  (0x210u + 32u * (unsigned)(b))
#define WV_INT_MAX(b)                  (0x214u + 32u * (unsigned)(b))
#define WV_BANK_RESET                  0x00000000u
#define WV_COEF_MASK                   0x3FFFFu
#define WV_SHIFT_MASK                  0x1Fu
#define WV_INT_LIMIT_MASK              0xFFFFFu

/* COUNTERS, read only, 16 bits, saturating */
#define WV_V_UNBLANKED                 0x300u
#define WV_V_UNEXPECTED                0x304u
#define WV_V_MISSED                    0x308u
#define WV_I_UNBLANKED                 0x30Cu
#define WV_RESIDUE_ERRORS              0x310u
#define WV_GUARD_CORRECTIONS           0x314u
#define WV_COUNTER_MASK                0xFFFFu
#define WV_COUNTER_RESET               0x00000000u

/* OBSERVED VALUES, read only; VOLT, RESIDUE and CURRENT are sign-extended */
#define WV_VOLT                        0x340u
#define WV_REFERENCE                   0x344u
#define WV_REFERENCE_MASK              0xFFFFu
#define WV_ONTIME                      0x348u
#define WV_ONTIME_MASK                 0x3FFFFu
#define WV_RESIDUE                     0x34Cu
#define WV_CURRENT                     0x350u
#define WV_VIN                         0x354u
#define WV_VIN_MASK                    0xFFFu
#define WV_TEMP                        0x358u
#define WV_TEMP_MASK                   0xFFFu
#define WV_OBSERVE_RESET               0x00000000u

/* TRANSIENT PATH, staged except the status and counters */
#define WV_NLT_CTRL                    0x500u
#define WV_NLT_CTRL_RESET              0x00000000u
#define WV_NLT_CTRL_UNDER_EN_SHIFT     0u
#define WV_NLT_CTRL_UNDER_EN_MASK      0x1u
#define WV_NLT_CTRL_OVER_EN_SHIFT      1u
#define WV_NLT_CTRL_OVER_EN_MASK       0x1u
#define WV_NLT_CTRL_UNDER_COUNT_SHIFT  4u
#define WV_NLT_CTRL_UNDER_COUNT_MASK   0x3u
#define WV_NLT_CTRL_OVER_COUNT_SHIFT   8u
#define WV_NLT_CTRL_OVER_COUNT_MASK    0x3u

#define WV_NLT_UNDER                   0x504u
#define WV_NLT_OVER                    0x508u
#define WV_NLT_LEVEL_RESET             0x000A0028u
#define WV_NLT_THRESHOLD_SHIFT         0u
#define WV_NLT_THRESHOLD_MASK          0x3FFu
#define WV_NLT_RELEASE_SHIFT           16u
#define WV_NLT_RELEASE_MASK            0x3FFu

#define WV_NLT_TIME                    0x50Cu
#define WV_NLT_TIME_RESET              0x01000100u
#define WV_NLT_TIME_MAX_TICKS_SHIFT    0u
#define WV_NLT_TIME_MAX_TICKS_MASK     0xFFFu
#define WV_NLT_TIME_LOCKOUT_SHIFT      16u
#define WV_NLT_TIME_LOCKOUT_MASK       0xFFFu

#define WV_NLT_STATUS                  0x540u
#define WV_NLT_STATUS_RESET            0x00000000u
#define WV_NLT_STATUS_UNDER_ACTIVE_SHIFT 0u
#define WV_NLT_STATUS_OVER_ACTIVE_SHIFT  1u
#define WV_NLT_STATUS_LOCKOUT_SHIFT      2u

#define WV_NLT_UNDER_EVENTS            0x544u
#define WV_NLT_OVER_EVENTS             0x548u
#define WV_NLT_TIMEOUTS                0x54Cu

#endif
