#ifndef WV_PLANT_H
#define WV_PLANT_H

#ifdef __cplusplus
extern "C" {
#endif

// SETUP
// The load draws its set current while Vout is at or above 0.5 V. Below
// that it is the resistor that draws the set current at 0.5 V, so its
// current is set * Vout / 0.5 V, zero at 0 V and reversed below it.
void wvp_config(int phases, double cap, double esr, double vin, double vout);
void wvp_phase(int phase, double inductance, double dcr);
void wvp_set_vin(double vin);
void wvp_set_load(double amps);
void wvp_ramp_load(double amps, double ticks);
void wvp_set_diode(double volts);
// A shorted high-side switch ties the phase's switch node to Vin whatever
// its drive, until cleared.
void wvp_set_short(int phase, int shorted);

// One clock tick. Phase n is high over [high_from[n], high_to[n]) as fractions
// of the tick and low elsewhere, or tri-stated elsewhere when tri[n] is set.
void wvp_tick(const double *high_from, const double *high_to, const int *tri);

// STATE
double wvp_vout(void);
double wvp_current(int phase);
double wvp_time(void);
double wvp_load(void);  // set current
double wvp_load_current(void);  // current drawn at the present Vout

// STATISTICS since the last clear
void wvp_stats_clear(void);
double wvp_stats_mean(void);
double wvp_stats_min(void);
double wvp_stats_max(void);
double wvp_stats_phase_mean(int phase);
double wvp_stats_current_min(int phase);
double wvp_stats_high_ticks(int phase);
double wvp_stats_total_mean(void);
double wvp_stats_load_mean(void);  // drawn current
double wvp_stats_tri_ticks(int phase);

// OBSERVATION WINDOW since its own clear: means of Vout, the inductor
// current sum and their product, the energy in joules, and the extremes
void wvp_window_clear(void);
double wvp_window_ticks(void);
double wvp_window_vout(void);
double wvp_window_iout(void);
double wvp_window_pout(void);
double wvp_window_energy(void);
double wvp_window_vout_min(void);
double wvp_window_vout_max(void);
double wvp_window_iout_min(void);
double wvp_window_iout_max(void);
double wvp_iout(void);

#ifdef __cplusplus
}
#endif

#endif
