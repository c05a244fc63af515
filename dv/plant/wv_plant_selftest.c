#include <math.h>
#include <stdio.h>

#include "wv_plant.h"

#define TICK 15.625e-9
#define TICK_LIMIT 20000000L

static int checks;
static int failures;
static long ticks_run;

static void check(int ok, const char *what, double seen, double expected, double limit) {
  checks++;
  printf("MEASURE %s seen=%.6g expected=%.6g limit=%.3g %s\n", what, seen, expected, limit,
         ok ? "ok" : "FAIL");
  if (!ok) failures++;
}

// Ideal interleaved PWM: phase n turns on at n*P/N ticks and stays on for
// on_ticks, which may carry a fraction.
static void run_periods(int phases, int period, double on_ticks, int periods, int tri) {
  double from[8], to[8];
  int tri_flags[8];
  for (int p = 0; p < periods; p++) {
    for (int t = 0; t < period; t++) {
      for (int n = 0; n < 8; n++) {
        double start = (n < phases) ? (double)(n * period / phases) : 0.0;
        double end = start + on_ticks;
        double lo = t > start ? t : start;
        double hi = (t + 1) < end ? (t + 1) : end;
        from[n] = 0.0;
        to[n] = 0.0;
        if (n < phases && hi > lo) {
          from[n] = lo - t;
          to[n] = hi - t;
        }
        tri_flags[n] = tri;
      }
      wvp_tick(from, to, tri_flags);
      ticks_run++;
      if (ticks_run > TICK_LIMIT) {
        printf("RESULT FAIL watchdog\n");
        return;
      }
    }
  }
}

// DC POINT
static void dc_case(int phases, int period, double vin, double on_ticks, double amps,
                    int mismatch) {
  double conductance = 0.0;
  double dcr[8];
  wvp_config(phases, 2e-3, 0.2e-3, vin, vin * on_ticks / period);
  for (int n = 0; n < phases; n++) {
    double skew = mismatch ? 0.1 * (2.0 * n / (phases > 1 ? phases - 1 : 1) - 1.0) : 0.0;
    dcr[n] = 0.5e-3 * (1.0 + skew);
    wvp_phase(n, 150e-9 * (1.0 - skew), dcr[n]);
    conductance += 1.0 / dcr[n];
  }
  wvp_set_load(amps);
  run_periods(phases, period, on_ticks, 256000 / period * 4, 0);
  wvp_stats_clear();
  run_periods(phases, period, on_ticks, 16, 0);

  double duty = on_ticks / period;
  double expected = duty * vin - amps / conductance;
  char what[96];
  snprintf(what, sizeof what, "dc_vout_mV n=%d p=%d vin=%.1f", phases, period, vin);
  check(fabs(wvp_stats_mean() - expected) < 20e-6, what, 1e3 * wvp_stats_mean(), 1e3 * expected,
        0.02);
  for (int n = 0; n < phases; n++) {
    double share = (duty * vin - expected) / dcr[n];
    snprintf(what, sizeof what, "dc_phase_current_A n=%d phase=%d", phases, n);
    check(fabs(wvp_stats_phase_mean(n) - share) < 0.005 * fabs(share) + 0.01, what,
          wvp_stats_phase_mean(n), share, 0.005 * fabs(share) + 0.01);
  }
}

// RIPPLE AT ONE PHASE
// The expected output ripple is computed on a fine grid from the triangular
// inductor current: ESR drop plus the charge into the capacitor.
static void ripple_case(int period, double vin, double vout_target, double amps) {
  double l = 150e-9, r = 0.5e-3, c = 2e-3, esr = 0.2e-3;
  double t_period = period * TICK;
  double on_ticks = round(period * (vout_target + amps * r) / vin);
  wvp_config(1, c, esr, vin, on_ticks * vin / period - amps * r);
  wvp_phase(0, l, r);
  wvp_set_load(amps);
  run_periods(1, period, on_ticks, 512000 / period, 0);

  double i_min = 1e9, i_max = -1e9;
  wvp_stats_clear();
  double vmin = 1e9, vmax = -1e9;
  for (int p = 0; p < 8; p++) {
    for (int t = 0; t < period; t++) {
      double from[8] = {0}, to[8] = {0};
      int tri[8] = {0};
      double lo = t, hi = (t + 1) < on_ticks ? (t + 1) : on_ticks;
      if (hi > lo) {
        from[0] = 0.0;
        to[0] = hi - lo;
      }
      wvp_tick(from, to, tri);
      ticks_run++;
      double i = wvp_current(0), v = wvp_vout();
      if (i < i_min) i_min = i;
      if (i > i_max) i_max = i;
      if (v < vmin) vmin = v;
      if (v > vmax) vmax = v;
    }
  }
  double vout = wvp_stats_mean();
  double t_on = on_ticks * TICK;
  double swing = (vin - vout - amps * r) * t_on / l;
  char what[96];
  snprintf(what, sizeof what, "ripple_current_App p=%d", period);
  check(fabs((i_max - i_min) - swing) < 0.01 * swing, what, i_max - i_min, swing, 0.01 * swing);

  // textbook ripple from the ideal triangle, sampled once per tick
  int steps = period;
  double charge = 0.0, wave_min = 1e9, wave_max = -1e9;
  double q[1024], iac[1024];
  for (int k = 0; k < steps; k++) {
    double t = (k + 1) * TICK;
    double ia = t <= t_on ? -swing / 2 + swing * t / t_on
                          : swing / 2 - swing * (t - t_on) / (t_period - t_on);
    iac[k] = ia;
    charge += ia * TICK;
    q[k] = charge;
  }
  double q_mean = 0.0;
  for (int k = 0; k < steps; k++) q_mean += q[k] / steps;
  for (int k = 0; k < steps; k++) {
    double v = esr * iac[k] + (q[k] - q_mean) / c;
    if (v < wave_min) wave_min = v;
    if (v > wave_max) wave_max = v;
  }
  double expected = wave_max - wave_min;
  snprintf(what, sizeof what, "ripple_vout_mVpp p=%d", period);
  check(fabs((vmax - vmin) - expected) < 0.05 * expected, what, 1e3 * (vmax - vmin),
        1e3 * expected, 50.0 * expected);
  snprintf(what, sizeof what, "ripple_above_2mV p=%d", period);
  check(period != 256 || (vmax - vmin) > 2e-3, what, 1e3 * (vmax - vmin), 2.0, 2.0);
}

// DIODE EMULATION
// One pulse from zero current, then tri-state. The current must fall to
// zero in L*Ipk/(Vout+Vd) and never reverse.
static void diode_case(void) {
  double l = 150e-9, vin = 12.0, vout = 0.8, vd = 0.7;

  int on = 20;
  wvp_config(1, 2e-3, 0.2e-3, vin, vout);
  wvp_phase(0, l, 0.5e-3);
  wvp_set_diode(vd);
  wvp_set_load(0.0);
  double from[8] = {0}, to[8] = {0};
  int tri[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  double peak = 0.0;
  int fall_ticks = 0;
  wvp_stats_clear();
  for (int t = 0; t < 400; t++) {
    to[0] = t < on ? 1.0 : 0.0;
    wvp_tick(from, to, tri);
    ticks_run++;
    if (t == on - 1) peak = wvp_current(0);
    if (t >= on && wvp_current(0) > 0.0) fall_ticks = t - on + 1;
  }
  double expected_peak = (vin - vout) * on * TICK / l;
  check(fabs(peak - expected_peak) < 0.01 * expected_peak, "diode_peak_A", peak, expected_peak,
        0.01 * expected_peak);
  double expected_fall = l * peak / (wvp_vout() + vd) / TICK;
  check(fabs(fall_ticks - expected_fall) <= 2.0, "diode_fall_ticks", fall_ticks, expected_fall,
        2.0);
  check(wvp_stats_current_min(0) >= 0.0, "diode_no_reverse_A", wvp_stats_current_min(0), 0.0,
        0.0);
  check(fabs(wvp_stats_high_ticks(0) - on) < 1e-9, "diode_high_ticks", wvp_stats_high_ticks(0),
        on, 1e-9);
}

// DISCONTINUOUS CONDUCTION IN STEADY STATE
// Fixed pulses at one phase with the stage tri-stated between them. Vout
// settles where the charge balances, so the true average inductor current
// must equal the mean current the load draws. These pulses hold Vout below
// the load's knee, so that is less than the set current.
static void dcm_average_case(int period, double on_ticks, double amps) {
  wvp_config(1, 2e-3, 0.2e-3, 12.0, 0.8);
  wvp_phase(0, 150e-9, 0.5e-3);
  wvp_set_diode(0.7);
  wvp_set_load(amps);
  run_periods(1, period, on_ticks, 8000, 1);
  wvp_stats_clear();
  run_periods(1, period, on_ticks, 400, 1);
  char what[96];
  snprintf(what, sizeof what, "dcm_total_mean_A p=%d", period);
  double drawn = wvp_stats_load_mean();
  check(fabs(wvp_stats_total_mean() - drawn) < 0.01 * drawn, what, wvp_stats_total_mean(), drawn,
        0.01 * drawn);
  snprintf(what, sizeof what, "dcm_below_knee_V p=%d", period);
  check(wvp_stats_mean() < 0.5 && drawn < amps, what, wvp_stats_mean(), 0.5, 0.0);
  snprintf(what, sizeof what, "dcm_tri_share p=%d", period);
  double share = wvp_stats_tri_ticks(0) / (400.0 * period);
  check(share > 1.0 - on_ticks / period - 1e-9 && share < 1.0, what, share,
        1.0 - on_ticks / period, 0.0);
  snprintf(what, sizeof what, "dcm_no_reverse_A p=%d", period);
  check(wvp_stats_current_min(0) >= 0.0, what, wvp_stats_current_min(0), 0.0, 0.0);
}

// LOAD RAMP
static void load_ramp_case(void) {
  double from[8] = {0}, to[8] = {0};
  int tri[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  wvp_config(1, 2e-3, 0.2e-3, 12.0, 0.8);
  wvp_set_load(2.0);
  // the load of a tick is the one in force when it starts
  wvp_ramp_load(12.0, 100.0);
  wvp_stats_clear();
  for (int t = 0; t < 100; t++) {
    wvp_tick(from, to, tri);
    ticks_run++;
  }
  check(fabs(wvp_load() - 12.0) < 1e-9, "ramp_end_A", wvp_load(), 12.0, 1e-9);
  check(fabs(wvp_stats_load_mean() - 6.95) < 1e-6, "ramp_mean_A", wvp_stats_load_mean(), 6.95,
        1e-6);
  for (int t = 0; t < 10; t++) {
    wvp_tick(from, to, tri);
    ticks_run++;
  }
  check(fabs(wvp_load() - 12.0) < 1e-9, "ramp_hold_A", wvp_load(), 12.0, 1e-9);
  wvp_ramp_load(4.0, 0.0);
  check(fabs(wvp_load() - 4.0) < 1e-9, "ramp_step_A", wvp_load(), 4.0, 1e-9);
}

// OBSERVATION WINDOW
// At a DC point the window means must equal the DC solution, the energy
// must equal Vout times the load times the time, and a clear of the
// statistics must leave the window running.
static void window_case(int phases, int period, double vin, double on_ticks, double amps) {
  double conductance = 0.0;
  wvp_config(phases, 2e-3, 0.2e-3, vin, vin * on_ticks / period);
  for (int n = 0; n < phases; n++) {
    wvp_phase(n, 150e-9, 0.5e-3);
    conductance += 1.0 / 0.5e-3;
  }
  wvp_set_load(amps);
  run_periods(phases, period, on_ticks, 256000 / period * 4, 0);
  wvp_window_clear();
  run_periods(phases, period, on_ticks, 8, 0);
  wvp_stats_clear();
  run_periods(phases, period, on_ticks, 8, 0);

  double vout = on_ticks / period * vin - amps / conductance;
  double seconds = 16.0 * period * TICK;
  char what[96];
  snprintf(what, sizeof what, "window_ticks n=%d p=%d", phases, period);
  check(fabs(wvp_window_ticks() - 16.0 * period) < 1e-6, what, wvp_window_ticks(), 16.0 * period,
        1e-6);
  snprintf(what, sizeof what, "window_vout_mV n=%d p=%d", phases, period);
  check(fabs(wvp_window_vout() - vout) < 20e-6, what, 1e3 * wvp_window_vout(), 1e3 * vout, 0.02);
  snprintf(what, sizeof what, "window_iout_A n=%d p=%d", phases, period);
  check(fabs(wvp_window_iout() - amps) < 0.002 * amps, what, wvp_window_iout(), amps,
        0.002 * amps);
  snprintf(what, sizeof what, "window_pout_W n=%d p=%d", phases, period);
  check(fabs(wvp_window_pout() - vout * amps) < 0.003 * vout * amps, what, wvp_window_pout(),
        vout * amps, 0.003 * vout * amps);
  snprintf(what, sizeof what, "window_energy_uJ n=%d p=%d", phases, period);
  check(fabs(wvp_window_energy() - vout * amps * seconds) < 0.003 * vout * amps * seconds, what,
        1e6 * wvp_window_energy(), 1e6 * vout * amps * seconds, 3e3 * vout * amps * seconds);
  snprintf(what, sizeof what, "window_extremes n=%d p=%d", phases, period);
  int ordered = wvp_window_vout_min() <= wvp_window_vout() &&
                wvp_window_vout() <= wvp_window_vout_max() &&
                wvp_window_iout_min() <= wvp_window_iout() &&
                wvp_window_iout() <= wvp_window_iout_max() &&
                wvp_window_vout_min() <= wvp_stats_min() && wvp_window_vout_max() >= wvp_stats_max();
  check(ordered, what, wvp_window_vout_max() - wvp_window_vout_min(), 0.0, 0.0);
}

// LOAD LAW
// With every phase tri-stated and no inductor current the capacitor feeds
// the load alone. From 0.9 V at 100 A, Vout falls linearly to the 0.5 V knee
// and then decays as the capacitor discharges into 5 mOhm plus the ESR.
static void load_law_case(void) {
  double c = 2e-3, esr = 0.2e-3, amps = 100.0, knee = 0.5;
  double resistance = knee / amps;
  double tau = (resistance + esr) * c / TICK;
  double knee_ticks = c * (0.9 - knee - esr * amps) / amps / TICK;
  double from[8] = {0}, to[8] = {0};
  int tri[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  wvp_config(1, c, esr, 12.0, 0.9);
  wvp_set_load(amps);
  double seen_linear = 0.0;
  for (int t = 1; t <= 2000; t++) {
    wvp_tick(from, to, tri);
    ticks_run++;
    if (t == 320) seen_linear = wvp_vout();
  }
  double linear = 0.9 - esr * amps - amps * 320.0 * TICK / c;
  check(fabs(seen_linear - linear) < 1e-6, "load_constant_mV", 1e3 * seen_linear, 1e3 * linear,
        1e-3);
  double decayed = knee * exp(-(2000.0 - knee_ticks) / tau);
  check(fabs(wvp_vout() - decayed) < 1e-3 * decayed, "load_resistive_mV", 1e3 * wvp_vout(),
        1e3 * decayed, 1e-3 * 1e3 * decayed);
  double drawn = amps * wvp_vout() / knee;
  check(fabs(wvp_load_current() - drawn) < 1e-9, "load_resistive_A", wvp_load_current(), drawn,
        1e-9);
  check(fabs(wvp_load() - amps) < 1e-12, "load_set_A", wvp_load(), amps, 1e-12);

  wvp_config(1, c, esr, 12.0, 0.0);
  wvp_set_load(300.0);
  for (int t = 0; t < 100; t++) {
    wvp_tick(from, to, tri);
    ticks_run++;
  }
  check(wvp_vout() == 0.0 && wvp_load_current() == 0.0, "load_zero_volts_A", wvp_load_current(),
        0.0, 0.0);
}

// COLLAPSE WITH EVERY PHASE LOW
// Eight phases held low under 300 A from 0.8 V. The load takes energy out
// at every voltage, so the inductors can hold no more than the capacitor's
// initial energy: the current sum stays within sqrt(N * C / L) * 0.8 V, and
// the capacitor within plus or minus 0.8 V, so Vout no lower than -0.8 V
// less the ESR drop of that current.
static void collapse_case(void) {
  double c = 2e-3, l = 150e-9, v0 = 0.8;
  double from[8] = {0}, to[8] = {0};
  int tri[8] = {0};
  wvp_config(8, c, 0.2e-3, 12.0, v0);
  for (int n = 0; n < 8; n++) wvp_phase(n, l, 0.5e-3);
  wvp_set_load(300.0);
  double peak = 0.0;
  wvp_stats_clear();
  for (int t = 0; t < 8000; t++) {
    wvp_tick(from, to, tri);
    ticks_run++;
    if (fabs(wvp_iout()) > peak) peak = fabs(wvp_iout());
  }
  double bound = sqrt(8.0 * c / l) * v0;
  check(peak <= bound, "collapse_current_A", peak, bound, bound);
  double floor = -v0 - 0.2e-3 * bound;
  check(wvp_stats_min() >= floor && wvp_stats_max() <= v0, "collapse_vout_V", wvp_stats_min(),
        floor, 0.0);
  check(fabs(wvp_vout()) < 5e-3, "collapse_end_V", wvp_vout(), 0.0, 5e-3);
}

int main(void) {
  dc_case(1, 64, 12.0, 4.37, 20.0, 0);
  dc_case(1, 256, 10.8, 19.21, 15.0, 0);
  dc_case(3, 100, 13.2, 6.05, 60.0, 1);
  dc_case(8, 64, 12.0, 4.5, 160.0, 1);
  dc_case(5, 256, 12.0, 25.9, 100.0, 1);
  ripple_case(256, 12.0, 0.8, 10.0);
  ripple_case(64, 12.0, 0.8, 10.0);
  diode_case();
  dcm_average_case(256, 6.0, 1.0);
  dcm_average_case(64, 3.0, 1.2);
  load_ramp_case();
  window_case(1, 256, 12.0, 19.5, 15.0);
  window_case(4, 64, 12.0, 4.5, 80.0);
  load_law_case();
  collapse_case();

  if (ticks_run > TICK_LIMIT)
    printf("RESULT FAIL watchdog after %ld ticks\n", ticks_run);
  else if (checks == 0)
    printf("RESULT FAIL no checks ran\n");
  else if (failures)
    printf("RESULT FAIL %d of %d checks\n", failures, checks);
  else
    printf("RESULT PASS\n");
  return 0;
}
