// Transaction-level reference model, called from the testbenches over DPI.
#ifndef WV_MODEL_H
#define WV_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// V trim and ripple table
void wvm_vtrim_reset(void);
void wvm_vtrim_config(int v_offset, int v_gain, int ripple_steps, int ripple_shift, int ripple_enable);
// Returns the trimmed sample. learn is 0 while learning is frozen.
int wvm_vtrim_step(int adc, int offset_index, int learn);
// Restart the ripple table and raw history, as at an N change.
void wvm_vtrim_restart(void);
int wvm_vtrim_ripple(int offset_index);

// I trim
int wvm_itrim(int adc, int i_offset, int i_gain);
// Midpoint correction. The tap delay is in 2^-14 tick, the slopes in 2^-8
// current LSB per tick (which 0: (Vin - Vout) / L, 1: Vin / L), the
// correction in 2^-14 current LSB with the trim's rounding included.
int wvm_isense_tap(int scale);
int wvm_isense_slope(int vin, int volt, int i_slope, int which);
int wvm_icorrect(int mod, int off_tick, int late, int code, int tap, int elapsed, int slope_on,
                 int slope_vin);
int wvm_itrim_corrected(int adc, int i_offset, int i_gain, int correction);

// Compensator
void wvm_comp_reset(void);
void wvm_comp_bank(int bank, int kp, int ki, int kd, int shift, int int_min, int int_max);
void wvm_comp_limits(int ontime_max, int period, int min_off);
void wvm_comp_preset(int ontime);
// Returns u. sample_ok 0 returns the previous u and changes nothing.
int wvm_comp_step(int reference, int volt, int sample_ok, int bank, int hold, int dist_saturated);
long long wvm_comp_integrator(void);
void wvm_comp_light_bank(int kp, int ki, int kd, int shift, int int_min, int int_max);
void wvm_comp_light(int diode, int ontime);
void wvm_comp_resume(int ontime);

// Comb
void wvm_comb_reset(void);
// Returns c = y + residue.
int wvm_comb_step(int ontime, int count, int residue);
int wvm_comb_last_output(void);
void wvm_comb_start(int value);

// Distributor
void wvm_dist_reset(void);
void wvm_dist_config(int min_on, int min_off, int period, int scale);
// One plan. state: 0 Off, 1 On, 2 Mod, 3 Tri. Returns the new residue.
// error is high when this plan reached the residue bound.
int wvm_dist_step(int command, int count, int sublen, int switching, int restart,
                  const int *trim, int *state, int *off_tick, int *late, int *taps,
                  int *saturated, int *error);
int wvm_dist_residue(void);
// Force levels and the stage's high phases for the next plan only
void wvm_dist_force(int force_on, int force_off, const int *high);
int wvm_dist_firing_pointer(void);
// Residue errors counted since reset, and one phase's on-time in the latest
// plan in fine LSB after trim.
int wvm_dist_error_count(void);
int wvm_dist_ontime(int phase);

// Dither
void wvm_dither_reset(void);
// Steps phase's accumulator with a Mod plan's taps and returns the tap code.
int wvm_dither_step(int phase, int taps);
// Accumulator of phase, in 1/16 tap
int wvm_dither_state(int phase);

// Phase manager: current filter, N decision and light-load average
void wvm_phase_reset(void);
void wvm_phase_config(int automatic, int minimum, int dwell_periods, int shift, int stages);
// Thresholds of N = index + 1
void wvm_phase_thresholds(int index, int add, int shed);
void wvm_phase_stopped(int count);
void wvm_phase_restart(void);
// One period start with the total current and the N in force, decide low
// in soft start; returns the target.
int wvm_phase_period(int current, int count, int decide);
int wvm_phase_level(void);
int wvm_phase_target(void);
// Diode-emulation decision at N = 1
void wvm_phase_light_stop(void);
int wvm_phase_light_state(void);
int wvm_phase_light(int level, int enter, int exit, int dwell_periods, int commit);
int wvm_light_over(int ontime, int exit, int gain, int period);
void wvm_phase_light_ontime(int over);
int wvm_light_entry(int level, int gain, int period);
// Continuous-conduction on-time R * P * 4 / vin for the exit from diode emulation
int wvm_light_resume(int reference, int vin, int period);
// Light-load average from the current sampled at max(2, (off_tick + 1 + h) >> 1)
// ticks, h from the edge codes and the tap delay (2^-14 tick)
int wvm_light_average(int i_sample, int off_tick, int late, int code, int tap, int plan_on,
                      int between, int vin, int drop, int volt);

#ifdef __cplusplus
}
#endif

#endif
