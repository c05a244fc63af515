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
#define WV_IRQ_CAL_REJECT_SHIFT        8u
#define WV_IRQ_CAL_RING_STOP_SHIFT     9u
#define WV_IRQ_NLT_UNDER_SHIFT         10u
#define WV_IRQ_NLT_OVER_SHIFT          11u
#define WV_IRQ_PH_COUNT_SHIFT          12u
#define WV_IRQ_PH_DIODE_SHIFT          13u
#define WV_IRQ_BAL_LIMIT_SHIFT         14u
#define WV_IRQ_BAL_CLIP_SHIFT          15u
#define WV_IRQ_PROT_FAULT_SHIFT               16u
#define WV_IRQ_PROT_WARNING_SHIFT             17u
#define WV_IRQ_PROT_HOLD_SHIFT                18u
#define WV_IRQ_PROT_HICCUP_SHIFT              19u
#define WV_IRQ_PROT_UVLO_SHIFT                20u
#define WV_IRQ_PROT_UVLO_CLEAR_SHIFT          21u
#define WV_IRQ_PROT_LOG_OVERFLOW_SHIFT        22u
#define WV_IRQ_PROT_RETRY_LIMIT_SHIFT         23u
#define WV_IRQ_TM_AVG_READY_SHIFT      24u
#define WV_IRQ_TM_VOUT_HIGH_SHIFT      25u
#define WV_IRQ_TM_VOUT_LOW_SHIFT       26u
#define WV_IRQ_TM_IOUT_HIGH_SHIFT      27u
#define WV_IRQ_TM_POUT_HIGH_SHIFT      28u
#define WV_IRQ_TM_ENERGY_WRAP_SHIFT    29u
#define WV_IRQ_TM_PG_RISE_SHIFT        30u
#define WV_IRQ_TM_PG_FALL_SHIFT        31u
#define WV_IRQ_ALL_MASK                0xFFFFFF1Fu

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
#define WV_V_TIMING_RESET              0x06086114u
#define WV_V_TIMING_V_LEAD_SHIFT       0u
#define WV_V_TIMING_V_LEAD_MASK        0x7Fu
#define WV_V_TIMING_V_BLANK_SHIFT      8u
#define WV_V_TIMING_V_BLANK_MASK       0x7u
#define WV_V_TIMING_V_TIMEOUT_SHIFT    12u
#define WV_V_TIMING_V_TIMEOUT_MASK     0x7u
#define WV_V_TIMING_V_MISS_LIMIT_SHIFT 16u
#define WV_V_TIMING_V_MISS_LIMIT_MASK  0xFFu
#define WV_V_TIMING_V_LATENCY_SHIFT    24u
#define WV_V_TIMING_V_LATENCY_MASK     0x7u

#define WV_V_OFFSET                    0x084u
#define WV_V_OFFSET_RESET              0x00000000u
#define WV_V_OFFSET_VALUE_SHIFT        0u
#define WV_V_OFFSET_VALUE_MASK         0xFFFFu

#define WV_V_GAIN                      0x088u
#define WV_V_GAIN_RESET                0x00004000u
#define WV_V_GAIN_VALUE_SHIFT          0u
#define WV_V_GAIN_VALUE_MASK           0xFFFFu

#define WV_RIPPLE                      0x08Cu
#define WV_RIPPLE_RESET                0x00000123u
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

#define WV_I_SLOPE                     0x0C8u
#define WV_I_SLOPE_RESET               0x00000000u
#define WV_I_SLOPE_VALUE_SHIFT         0u
#define WV_I_SLOPE_VALUE_MASK          0xFFFFu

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

/* HIGH_TIME is whole fine LSB, CAL_HIGH_TIME carries 4 more fraction bits */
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
#define WV_LATE_PLANS                  0x318u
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

/* DELAY-LINE CALIBRATION, direct */
#define WV_CAL_CTRL                    0x400u
#define WV_CAL_CTRL_RESET              0x00000001u
#define WV_CAL_CTRL_ENABLE_SHIFT       0u
#define WV_CAL_CTRL_ENABLE_MASK        0x1u
#define WV_CAL_CTRL_OVERRIDE_SHIFT     1u
#define WV_CAL_CTRL_OVERRIDE_MASK      0x1u

#define WV_CAL_CODE                    0x404u
#define WV_CAL_CODE_RESET              0x00001F00u
#define WV_CAL_CODE_LO_SHIFT           0u
#define WV_CAL_CODE_LO_MASK            0x1Fu
#define WV_CAL_CODE_HI_SHIFT           8u
#define WV_CAL_CODE_HI_MASK            0x1Fu

#define WV_CAL_WINDOW                  0x408u
#define WV_CAL_WINDOW_RESET            0x00000409u
#define WV_CAL_WINDOW_WINDOW_SHIFT     0u
#define WV_CAL_WINDOW_WINDOW_MASK      0xFu
#define WV_CAL_WINDOW_HIGH_CYCLES_SHIFT 8u
#define WV_CAL_WINDOW_HIGH_CYCLES_MASK 0x7u

#define WV_CAL_SCALE_LIMIT             0x40Cu
#define WV_CAL_SCALE_LIMIT_RESET       0xF8007C00u
#define WV_CAL_SCALE_MIN_SHIFT         0u
#define WV_CAL_SCALE_MIN_MASK          0xFFFFu
#define WV_CAL_SCALE_MAX_SHIFT         16u
#define WV_CAL_SCALE_MAX_MASK          0xFFFFu

#define WV_CAL_HIGH_LIMIT              0x410u
#define WV_CAL_HIGH_LIMIT_RESET        0x013300CDu
#define WV_CAL_HIGH_MIN_SHIFT          0u
#define WV_CAL_HIGH_MIN_MASK           0x1FFu
#define WV_CAL_HIGH_MAX_SHIFT          16u
#define WV_CAL_HIGH_MAX_MASK           0x1FFu

/* read only */
#define WV_CAL_STATUS                  0x414u
#define WV_CAL_STATUS_RESET            0x00000000u
#define WV_CAL_STATUS_VALID_SHIFT      0u
#define WV_CAL_STATUS_VALID_MASK       0x1u
#define WV_CAL_STATUS_FAULT_SHIFT      1u
#define WV_CAL_STATUS_FAULT_MASK       0x1u
#define WV_CAL_STATUS_RING_STOPPED_SHIFT 2u
#define WV_CAL_STATUS_RING_STOPPED_MASK 0x1u
#define WV_CAL_STATUS_BUSY_SHIFT       3u
#define WV_CAL_STATUS_BUSY_MASK        0x1u

#define WV_CAL_SCALE                   0x418u
#define WV_CAL_SCALE_MASK              0xFFFFu
#define WV_CAL_HIGH_TIME               0x41Cu
#define WV_CAL_HIGH_TIME_MASK          0x1FFFu
#define WV_CAL_HIGH_TIME_FRAC_BITS     4u
#define WV_CAL_ACCEPTED                0x420u
#define WV_CAL_REJECTED                0x424u
#define WV_CAL_READ_RESET              0x00000000u

/* ACTIVE BALANCE, window 0x700; BAL_CTRL to BAL_LIMIT and BAL_PROP are staged */
#define WV_BAL_CTRL                    0x700u
#define WV_BAL_CTRL_RESET              0x00000000u
#define WV_BAL_CTRL_ENABLE_SHIFT       0u
#define WV_BAL_CTRL_ENABLE_MASK        0x1u
#define WV_BAL_CTRL_LIMIT_ENABLE_SHIFT 1u
#define WV_BAL_CTRL_LIMIT_ENABLE_MASK  0x1u

#define WV_BAL_GAIN                    0x704u
#define WV_BAL_GAIN_RESET              0x00000000u
#define WV_BAL_GAIN_MASK               0xFFFFu

#define WV_BAL_CLIP                    0x708u
#define WV_BAL_CLIP_RESET              0x00000400u
#define WV_BAL_CLIP_MASK               0x3FFFu

#define WV_BAL_LIMIT                   0x70Cu
#define WV_BAL_LIMIT_RESET             0x00007FFFu
#define WV_BAL_LIMIT_LIMIT_SHIFT       0u
#define WV_BAL_LIMIT_LIMIT_MASK        0x7FFFu
#define WV_BAL_LIMIT_SLOPE_SHIFT       16u
#define WV_BAL_LIMIT_SLOPE_MASK        0xFFFu

#define WV_BAL_STATUS                  0x710u
#define WV_BAL_STATUS_RESET            0x00000000u
#define WV_BAL_STATUS_AT_CLIP_SHIFT    0u
#define WV_BAL_STATUS_AT_CLIP_MASK     0xFFu

#define WV_BAL_PROP                    0x714u
#define WV_BAL_PROP_RESET              0x00000000u
#define WV_BAL_PROP_MASK               0xFFFFu

/* read only, signed fine LSB, sign-extended */
#define WV_BAL_TRIM(n)                 (0x720u + 4u * (unsigned)(n))
#define WV_BAL_CORR(n)                 (0x740u + 4u * (unsigned)(n))
#define WV_BAL_VALUE_RESET             0x00000000u

/* read only, 16 bits, saturating */
#define WV_BAL_LIMIT_EVENTS(n)         (0x760u + 4u * (unsigned)(n))
#define WV_BAL_LIMIT_EVENTS_MASK       0xFFFFu
#define WV_BAL_LIMIT_EVENTS_RESET      0x00000000u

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
#define WV_NLT_TIME_RESET              0x01000010u
#define WV_NLT_TIME_UNDER_MAX_SHIFT    0u
#define WV_NLT_TIME_UNDER_MAX_MASK     0xFFFu
#define WV_NLT_TIME_OVER_MAX_SHIFT     16u
#define WV_NLT_TIME_OVER_MAX_MASK      0xFFFu

#define WV_NLT_LOCKOUT                 0x510u
#define WV_NLT_LOCKOUT_RESET           0x00000100u
#define WV_NLT_LOCKOUT_MASK            0xFFFu

#define WV_NLT_STATUS                  0x540u
#define WV_NLT_STATUS_RESET            0x00000000u
#define WV_NLT_STATUS_UNDER_ACTIVE_SHIFT 0u
#define WV_NLT_STATUS_OVER_ACTIVE_SHIFT  1u
#define WV_NLT_STATUS_LOCKOUT_SHIFT      2u

#define WV_NLT_UNDER_EVENTS            0x544u
#define WV_NLT_OVER_EVENTS             0x548u
#define WV_NLT_TIMEOUTS                0x54Cu

/* PHASE MANAGER WINDOW, direct */
#define WV_PH_CTRL                     0x600u
#define WV_PH_CTRL_RESET               0x00000000u
#define WV_PH_CTRL_AUTO_SHIFT          0u
#define WV_PH_CTRL_AUTO_MASK           0x1u
#define WV_PH_CTRL_UNDERSHOOT_ADD_SHIFT 1u
#define WV_PH_CTRL_UNDERSHOOT_ADD_MASK 0x1u
#define WV_PH_CTRL_DIODE_SHIFT         2u
#define WV_PH_CTRL_DIODE_MASK          0x1u

#define WV_PH_TIMING                   0x604u
#define WV_PH_TIMING_RESET             0x00041001u
#define WV_PH_TIMING_MIN_COUNT_SHIFT   0u
#define WV_PH_TIMING_MIN_COUNT_MASK    0xFu
#define WV_PH_TIMING_DWELL_SHIFT       8u
#define WV_PH_TIMING_DWELL_MASK        0xFFu
#define WV_PH_TIMING_FILTER_SHIFT_SHIFT 16u
#define WV_PH_TIMING_FILTER_SHIFT_MASK 0xFu

#define WV_PH_STATUS                   0x608u
#define WV_PH_STATUS_RESET             0x00000101u
#define WV_PH_STATUS_COUNT_SHIFT       0u
#define WV_PH_STATUS_COUNT_MASK        0xFu
#define WV_PH_STATUS_TARGET_SHIFT      8u
#define WV_PH_STATUS_TARGET_MASK       0xFu
#define WV_PH_STATUS_DIODE_SHIFT       16u
#define WV_PH_STATUS_DIODE_MASK        0x1u

/* filtered total current, sign-extended */
#define WV_PH_LEVEL                    0x60Cu

#define WV_PH_DIODE_LEVEL              0x610u
#define WV_PH_DIODE_LEVEL_RESET        0x00EE009Fu
#define WV_PH_DIODE_LEVEL_ENTER_SHIFT  0u
#define WV_PH_DIODE_LEVEL_ENTER_MASK   0xFFFFu
#define WV_PH_DIODE_LEVEL_EXIT_SHIFT   16u
#define WV_PH_DIODE_LEVEL_EXIT_MASK    0xFFFFu

#define WV_PH_LIGHT_CURRENT            0x614u
#define WV_PH_LIGHT_CURRENT_MASK       0xFFFFu

#define WV_PH_DIODE_DROP               0x618u
#define WV_PH_DIODE_DROP_RESET         0x000000AFu
#define WV_PH_DIODE_DROP_MASK          0xFFu

/* PH_ADDn for n = 0 to 6, PH_SHEDn for n = 1 to 7 */
#define WV_PH_ADD(n)                   (0x620u + 4u * (n))
#define WV_PH_ADD_RESET                0x0003FFFFu
#define WV_PH_SHED(n)                  (0x640u + 4u * (n))
#define WV_PH_SHED_RESET               0x00000000u
#define WV_PH_THRESHOLD_MASK           0x3FFFFu

/* light-load bank in diode emulation, laid out as a compensator bank */
#define WV_PH_LIGHT_KP                 0x660u
#define WV_PH_LIGHT_KP_RESET           0x0000CE00u
#define WV_PH_LIGHT_KI                 0x664u
#define WV_PH_LIGHT_KI_RESET           0x0000149Au
#define WV_PH_LIGHT_KD                 0x668u
#define WV_PH_LIGHT_KD_RESET           0x00000000u
#define WV_PH_LIGHT_SHIFT              0x66Cu
#define WV_PH_LIGHT_SHIFT_RESET        0x00000008u
#define WV_PH_LIGHT_INT_MIN            0x670u
#define WV_PH_LIGHT_INT_MIN_RESET      0x00000000u
#define WV_PH_LIGHT_INT_MAX            0x674u
#define WV_PH_LIGHT_INT_MAX_RESET      0x0001FFFFu
#define WV_PH_LIGHT_GAIN               0x678u
#define WV_PH_LIGHT_GAIN_RESET         0x000019EBu
#define WV_PH_LIGHT_GAIN_MASK          0xFFFFu
#define WV_PH_LIGHT_ONTIME             0x67Cu
#define WV_PH_LIGHT_ONTIME_MASK        0x3FFFFu

/* counters, read only, 16 bits, saturating */
#define WV_PH_ADDS                     0x680u
#define WV_PH_SHEDS                    0x684u
#define WV_PH_RESTARTS                 0x688u
#define WV_PH_DIODE_ENTRIES            0x68Cu

/* PROTECTION, direct */
#define WV_PROT_KIND_PHASE_OC                  0u
#define WV_PROT_KIND_TOTAL_OC                  1u
#define WV_PROT_KIND_OVP                       2u
#define WV_PROT_KIND_UVP                       3u
#define WV_PROT_KIND_OTP                       4u
#define WV_PROT_KIND_UVLO                      5u
#define WV_PROT_KIND_STAGE                     6u
#define WV_PROT_KIND_SENSE                     7u
#define WV_PROT_KIND_RESIDUE                   8u
#define WV_PROT_KIND_CAL                       9u
#define WV_PROT_KIND_LIMIT                     10u
#define WV_PROT_ACT_NONE                       0u
#define WV_PROT_ACT_SHUTDOWN                   1u
#define WV_PROT_ACT_HICCUP                     2u
#define WV_PROT_ACT_LATCH                      3u

#define WV_PROT_ENABLE                         0x800u
#define WV_PROT_ENABLE_RESET                   0x00000044u
#define WV_PROT_ENABLE_KINDS_SHIFT             0u
#define WV_PROT_ENABLE_KINDS_MASK              0x7FFu

#define WV_PROT_ACTION                         0x804u
#define WV_PROT_ACTION_RESET                   0x00003000u
#define WV_PROT_ACTION_KINDS_SHIFT             0u
#define WV_PROT_ACTION_KINDS_MASK              0x3FFFFFu

#define WV_PROT_HICCUP                         0x808u
#define WV_PROT_HICCUP_RESET                   0x000300FAu
#define WV_PROT_HICCUP_WAIT_SHIFT              0u
#define WV_PROT_HICCUP_WAIT_MASK               0xFFFFu
#define WV_PROT_HICCUP_RETRY_SHIFT             16u
#define WV_PROT_HICCUP_RETRY_MASK              0xFu

#define WV_PROT_VOLT                           0x80Cu
#define WV_PROT_VOLT_RESET                     0x01900280u
#define WV_PROT_VOLT_OVP_SHIFT                 0u
#define WV_PROT_VOLT_OVP_MASK                  0xFFFu
#define WV_PROT_VOLT_UVP_SHIFT                 16u
#define WV_PROT_VOLT_UVP_MASK                  0xFFFu

#define WV_PROT_VOLT_WARN                      0x810u
#define WV_PROT_VOLT_WARN_RESET                0x012C01E0u
#define WV_PROT_VOLT_WARN_OVP_SHIFT            0u
#define WV_PROT_VOLT_WARN_OVP_MASK             0xFFFu
#define WV_PROT_VOLT_WARN_UVP_SHIFT            16u
#define WV_PROT_VOLT_WARN_UVP_MASK             0xFFFu

#define WV_PROT_OC_PHASE                       0x814u
#define WV_PROT_OC_PHASE_RESET                 0x7FFF7FFFu
#define WV_PROT_OC_PHASE_FAULT_SHIFT           0u
#define WV_PROT_OC_PHASE_FAULT_MASK            0x7FFFu
#define WV_PROT_OC_PHASE_WARN_SHIFT            16u
#define WV_PROT_OC_PHASE_WARN_MASK             0x7FFFu

#define WV_PROT_OC_TOTAL                       0x818u
#define WV_PROT_OC_TOTAL_RESET                 0x0003FFFFu
#define WV_PROT_OC_TOTAL_VALUE_SHIFT           0u
#define WV_PROT_OC_TOTAL_VALUE_MASK            0x3FFFFu

#define WV_PROT_OC_TOTAL_WARN                  0x81Cu
#define WV_PROT_OC_TOTAL_WARN_RESET            0x0003FFFFu
#define WV_PROT_OC_TOTAL_WARN_VALUE_SHIFT      0u
#define WV_PROT_OC_TOTAL_WARN_VALUE_MASK       0x3FFFFu

#define WV_PROT_OC_COUNT                       0x820u
#define WV_PROT_OC_COUNT_RESET                 0x00000004u
#define WV_PROT_OC_COUNT_LIMIT_SHIFT           0u
#define WV_PROT_OC_COUNT_LIMIT_MASK            0xFu
#define WV_PROT_OC_COUNT_SAMPLES_SHIFT         4u
#define WV_PROT_OC_COUNT_SAMPLES_MASK          0xFu

#define WV_PROT_TEMP                           0x824u
#define WV_PROT_TEMP_RESET                     0x0F000FFFu
#define WV_PROT_TEMP_FAULT_SHIFT               0u
#define WV_PROT_TEMP_FAULT_MASK                0xFFFu
#define WV_PROT_TEMP_RELEASE_SHIFT             16u
#define WV_PROT_TEMP_RELEASE_MASK              0xFFFu

#define WV_PROT_TEMP_WARN                      0x828u
#define WV_PROT_TEMP_WARN_RESET                0x00000FFFu
#define WV_PROT_TEMP_WARN_VALUE_SHIFT          0u
#define WV_PROT_TEMP_WARN_VALUE_MASK           0xFFFu

#define WV_PROT_UVLO                           0x82Cu
#define WV_PROT_UVLO_RESET                     0x084D08CAu
#define WV_PROT_UVLO_RISE_SHIFT                0u
#define WV_PROT_UVLO_RISE_MASK                 0xFFFu
#define WV_PROT_UVLO_FALL_SHIFT                16u
#define WV_PROT_UVLO_FALL_MASK                 0xFFFu

#define WV_PROT_STAGE                          0x830u
#define WV_PROT_STAGE_RESET                    0x00000004u
#define WV_PROT_STAGE_DEGLITCH_SHIFT           0u
#define WV_PROT_STAGE_DEGLITCH_MASK            0xFFu

#define WV_PROT_CLEAR                          0x834u
#define WV_PROT_CLEAR_RESET                    0x00000000u
#define WV_PROT_CLEAR_CLEAR_SHIFT              0u
#define WV_PROT_CLEAR_CLEAR_MASK               0x1u
#define WV_PROT_CLEAR_ALERT_SHIFT              1u
#define WV_PROT_CLEAR_ALERT_MASK               0x1u
#define WV_PROT_CLEAR_WARNING_SHIFT            2u
#define WV_PROT_CLEAR_WARNING_MASK             0x1u

#define WV_PROT_STATUS                         0x840u
#define WV_PROT_STATUS_RESET                   0x00000000u
#define WV_PROT_STATUS_STATE_SHIFT             0u
#define WV_PROT_STATUS_STATE_MASK              0x3u
#define WV_PROT_STATUS_OVP_LOW_SHIFT           2u
#define WV_PROT_STATUS_OVP_LOW_MASK            0x1u
#define WV_PROT_STATUS_BLOCK_SHIFT             3u
#define WV_PROT_STATUS_BLOCK_MASK              0x1u
#define WV_PROT_STATUS_UVLO_SHIFT              4u
#define WV_PROT_STATUS_UVLO_MASK               0x1u
#define WV_PROT_STATUS_HICCUP_SHIFT            5u
#define WV_PROT_STATUS_HICCUP_MASK             0x1u
#define WV_PROT_STATUS_SHUTDOWN_SHIFT          6u
#define WV_PROT_STATUS_SHUTDOWN_MASK           0x1u
#define WV_PROT_STATUS_LATCH_SHIFT             7u
#define WV_PROT_STATUS_LATCH_MASK              0x1u
#define WV_PROT_STATUS_RETRIES_SHIFT           8u
#define WV_PROT_STATUS_RETRIES_MASK            0xFu
#define WV_PROT_STATUS_FIRST_KIND_SHIFT        16u
#define WV_PROT_STATUS_FIRST_KIND_MASK         0xFu
#define WV_PROT_STATUS_FIRST_PHASE_SHIFT       20u
#define WV_PROT_STATUS_FIRST_PHASE_MASK        0x7u

#define WV_PROT_ACTIVE                         0x844u
#define WV_PROT_ACTIVE_RESET                   0x00000020u
#define WV_PROT_ACTIVE_KINDS_SHIFT             0u
#define WV_PROT_ACTIVE_KINDS_MASK              0x7FFu

#define WV_PROT_WARNING                        0x848u
#define WV_PROT_WARNING_RESET                  0x00000000u
#define WV_PROT_WARNING_PHASE_OC_SHIFT         0u
#define WV_PROT_WARNING_PHASE_OC_MASK          0x1u
#define WV_PROT_WARNING_TOTAL_OC_SHIFT         1u
#define WV_PROT_WARNING_TOTAL_OC_MASK          0x1u
#define WV_PROT_WARNING_OVP_SHIFT              2u
#define WV_PROT_WARNING_OVP_MASK               0x1u
#define WV_PROT_WARNING_UVP_SHIFT              3u
#define WV_PROT_WARNING_UVP_MASK               0x1u
#define WV_PROT_WARNING_OTP_SHIFT              4u
#define WV_PROT_WARNING_OTP_MASK               0x1u

#define WV_PROT_ALERT                          0x84Cu
#define WV_PROT_ALERT_RESET                    0x00000000u
#define WV_PROT_ALERT_ALERT_SHIFT              0u
#define WV_PROT_ALERT_ALERT_MASK               0x1u

#define WV_PROT_STAGE_PINS                     0x850u
#define WV_PROT_STAGE_PINS_RESET               0x00000000u
#define WV_PROT_STAGE_PINS_VALUE_SHIFT         0u
#define WV_PROT_STAGE_PINS_VALUE_MASK          0xFFu

/* action of kind k in PROT_ACTION */
#define WV_PROT_ACTION_SHIFT(k)                (2u * (unsigned)(k))

/* FAULT LOG, read only apart from LOG_CLEAR */
#define WV_LOG_ENTRIES                         16u
#define WV_LOG_ENTRY(i)                        (0x900u + 8u * (unsigned)(i))
#define WV_LOG_STAMP(i)                        (0x904u + 8u * (unsigned)(i))
#define WV_LOG_ENTRY_RESET                     0x00000000u
#define WV_LOG_ENTRY_KIND_SHIFT                0u
#define WV_LOG_ENTRY_KIND_MASK                 0xFu
#define WV_LOG_ENTRY_PHASE_SHIFT               4u
#define WV_LOG_ENTRY_PHASE_MASK                0x7u
#define WV_LOG_ENTRY_VALID_SHIFT               7u
#define WV_LOG_ENTRY_VALID_MASK                0x1u
#define WV_LOG_ENTRY_VALUE_SHIFT               16u
#define WV_LOG_ENTRY_VALUE_MASK                0xFFFFu

#define WV_LOG_STATUS                          0x980u
#define WV_LOG_STATUS_RESET                    0x00000000u
#define WV_LOG_STATUS_COUNT_SHIFT              0u
#define WV_LOG_STATUS_COUNT_MASK               0x1Fu
#define WV_LOG_STATUS_OVERFLOW_SHIFT           8u
#define WV_LOG_STATUS_OVERFLOW_MASK            0x1u

#define WV_LOG_CLEAR                           0x984u
#define WV_LOG_CLEAR_RESET                     0x00000000u
#define WV_LOG_CLEAR_CLEAR_SHIFT               0u
#define WV_LOG_CLEAR_CLEAR_MASK                0x1u

#define WV_TIMESTAMP                           0x988u
#define WV_TIMESTAMP_RESET                     0x00000000u

/* TELEMETRY, window 0xA00, direct */
#define WV_TELEM_CTRL                  0xA00u
#define WV_TELEM_CTRL_RESET            0x00000008u
#define WV_TELEM_CTRL_AVG_LOG2_SHIFT   0u
#define WV_TELEM_CTRL_AVG_LOG2_MASK    0x1Fu

/* commands, write 1 to act, read 0 */
#define WV_TELEM_CMD                   0xA04u
#define WV_TELEM_CMD_RESET             0x00000000u
#define WV_TELEM_CMD_CLEAR_PEAKS_SHIFT 0u
#define WV_TELEM_CMD_CLEAR_ENERGY_SHIFT 1u
#define WV_TELEM_CMD_SNAPSHOT_SHIFT    2u

#define WV_TELEM_STATUS                0xA08u
#define WV_TELEM_STATUS_RESET          0x00000000u
#define WV_TELEM_STATUS_POWER_GOOD_SHIFT 0u
#define WV_TELEM_STATUS_IN_WINDOW_SHIFT 1u
#define WV_TELEM_STATUS_ENERGY_WRAP_SHIFT 2u
#define WV_TELEM_STATUS_AVG_VALID_SHIFT 3u

#define WV_VOUT_LEVEL                  0xA10u
#define WV_VOUT_LEVEL_RESET            0x0000FFFFu
#define WV_VOUT_LEVEL_HIGH_SHIFT       0u
#define WV_VOUT_LEVEL_HIGH_MASK        0xFFFFu
#define WV_VOUT_LEVEL_LOW_SHIFT        16u
#define WV_VOUT_LEVEL_LOW_MASK         0xFFFFu

/* signed levels, read back without sign extension */
#define WV_IOUT_LEVEL                  0xA14u
#define WV_IOUT_LEVEL_RESET            0x0003FFFFu
#define WV_IOUT_LEVEL_MASK             0x7FFFFu

#define WV_POUT_LEVEL                  0xA18u
#define WV_POUT_LEVEL_RESET            0x03FFFFFFu
#define WV_POUT_LEVEL_MASK             0x7FFFFFFu

#define WV_PG_WINDOW                   0xA20u
#define WV_PG_WINDOW_RESET             0x00640064u
#define WV_PG_WINDOW_LOW_SHIFT         0u
#define WV_PG_WINDOW_LOW_MASK          0x3FFu
#define WV_PG_WINDOW_HIGH_SHIFT        16u
#define WV_PG_WINDOW_HIGH_MASK         0x3FFu

#define WV_PG_DELAY                    0xA24u
#define WV_PG_DELAY_RESET              0x00000000u
#define WV_PG_DELAY_MASK               0xFFFFu

/* readings, read only; IOUT and POUT are sign-extended */
#define WV_VOUT_AVG                    0xA40u
#define WV_VOUT_AVG_MASK               0xFFFFu
#define WV_IOUT_AVG                    0xA44u
#define WV_POUT_AVG                    0xA48u
#define WV_AVG_BLOCKS                  0xA4Cu
#define WV_AVG_BLOCKS_MASK             0xFFFFu
#define WV_AVG_RESET                   0x00000000u

#define WV_VOUT_PEAK                   0xA50u
#define WV_VOUT_PEAK_RESET             0x00000000u
#define WV_VOUT_MIN                    0xA54u
#define WV_VOUT_MIN_RESET              0x0000FFFFu
#define WV_IOUT_PEAK                   0xA58u
#define WV_IOUT_PEAK_RESET             0xFFFC0000u
#define WV_IOUT_MIN                    0xA5Cu
#define WV_IOUT_MIN_RESET              0x0003FFFFu
#define WV_POUT_PEAK                   0xA60u
#define WV_POUT_PEAK_RESET             0xFC000000u
#define WV_POUT_MIN                    0xA64u
#define WV_POUT_MIN_RESET              0x03FFFFFFu

/* energy snapshot, taken by TELEM_CMD.SNAPSHOT */
#define WV_ENERGY_LO                   0xA68u
#define WV_ENERGY_HI                   0xA6Cu
#define WV_ENERGY_RESET                0x00000000u

#endif
