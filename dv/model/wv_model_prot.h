// Protection decisions, fault sequence and fault log of the reference model.
#ifndef WV_MODEL_PROT_H
#define WV_MODEL_PROT_H

#ifdef __cplusplus
extern "C" {
#endif

enum {
  WVM_PROT_KINDS = 11,
  WVM_PROT_LOG_DEPTH = 16,
  WVM_PROT_RUN = 0,
  WVM_PROT_STOP = 1,
  WVM_PROT_WAIT = 2,
  WVM_PROT_HOLD = 3
};

// Level decisions, every value in the units of the protection registers
int wvm_prot_ovp(int volt, int reference, int level);
int wvm_prot_uvp(int volt, int reference, int level);
int wvm_prot_over(int value, int level);
// OTP and UVLO hysteresis: the next condition from the present one
int wvm_prot_otp(int present, int temp, int fault_level, int release_level);
int wvm_prot_uvlo(int present, int vin, int fall_level, int rise_level);
// Log values of the kinds that carry a measurement
int wvm_prot_value_total(int total);
int wvm_prot_value_volt(int volt);

// Sequence
void wvm_prot_reset(void);
void wvm_prot_config(int enable, int action, int hiccup_wait, int retry, int deglitch);

// One rising clock edge. Inputs describe the clock this edge ends: the raw
// stage-fault pins (bit n high is pin n low), the conditions of every other
// kind (bit k), the per-phase conditions of phase overcurrent and current
// limit, the measurements for the log (values[0] to values[7] the phase
// currents, then the total current, the trimmed V sample, the temperature
// code and the Vin code), whether any phase was
// high, the TIMESTAMP of the clock, whether power good was high, and the
// software requests that take effect on this edge (enable_low is
// CTRL.ENABLE as the register held it in the clock that ends). Returns the
// state in the clock that the edge starts.
int wvm_prot_clock(int pins_low, int conditions, int phase_oc, int limit, const int *values,
                   int any_high, unsigned stamp, int good, int clear, int enable_low,
                   int log_clear);

// Current-limit count of each phase. wvm_prot_limit_edge takes the limit
// events and the period start of one clock, whether the regulator was
// switching, and PROT_OC_COUNT. wvm_prot_limit_condition then gives the
// condition of that same clock (bit n for phase n), so the event that
// completes the count is the clock in which the condition is present.
int wvm_prot_limit_condition(void);
void wvm_prot_limit_edge(int events, int period_start, int switching, int level);

// Warning conditions (bit 0 phase overcurrent to bit 4 OTP) of the clock
// that the next wvm_prot_clock call ends, and the software requests on that
// edge: PROT_CLEAR.ALERT, PROT_CLEAR.WARNING and the W1C mask of IRQ_STATUS
// bits 23 to 16 (bit 0 is bit 16). Call before wvm_prot_clock.
void wvm_prot_side(int warnings, int alert_clear, int warning_clear, int irq_clear);
int wvm_prot_alert(void);
int wvm_prot_warning_bits(void);
int wvm_prot_irq(void);  // IRQ_STATUS bits 23 to 16

int wvm_prot_state(void);
int wvm_prot_reasons(void);  // bit 0 Hiccup, 1 Shutdown, 2 Latch
int wvm_prot_retries(void);
int wvm_prot_uvlo_held(void);
int wvm_prot_ovp_low(void);
int wvm_prot_first(void);  // kind in bits 3:0, phase in bits 6:4
int wvm_prot_stage_pins(void);  // deglitched pins in force
int wvm_prot_events(void);  // fault events since reset
int wvm_prot_limit_hits(void);  // hiccup faults turned into Latch
int wvm_prot_restarts(void);  // hiccup waits ended

// Fault log
int wvm_prot_log_count(void);
int wvm_prot_log_overflow(void);
// Returns 0 for an index at or above the count, else fills the entry.
int wvm_prot_log_entry(int index, int *kind, int *phase, int *value, unsigned *stamp);

#ifdef __cplusplus
}
#endif

#endif
