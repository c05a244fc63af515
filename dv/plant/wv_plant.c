#include "wv_plant.h"

#include <float.h>

#define PHASES_MAX 8
#define TICK 15.625e-9
#define SUBSTEPS 4
#define LOAD_KNEE 0.5  // volts, below it the load is a resistor

// PLANT STATE
static int phases = 1;
static double inductance[PHASES_MAX];
static double dcr[PHASES_MAX];
static double cap = 2e-3;
static double esr = 0.2e-3;
static double vin = 12.0;
static double load;
static double load_target;
static double load_slope;  // amperes per tick while a ramp runs
static double diode = 0.7;
static int shorted[PHASES_MAX];

static double current[PHASES_MAX];
static double vcap;
static double now_ticks;

// STATISTICS
static double stats_time;
static double stats_vout_area;
static double stats_vout_min;
static double stats_vout_max;
static double stats_current_area[PHASES_MAX];
static double stats_current_min[PHASES_MAX];
static double stats_high[PHASES_MAX];
static double stats_load_area;
static double stats_tri[PHASES_MAX];

// OBSERVATION WINDOW
// Kept apart from the statistics above, so a telemetry window can span the
// clears of another measurement.
static double window_time;
static double window_vout_area;
static double window_iout_area;
static double window_pout_area;
static double window_vout_min;
static double window_vout_max;
static double window_iout_min;
static double window_iout_max;

enum { DRIVE_LOW, DRIVE_HIGH, DRIVE_TRI, DRIVE_DIODE_LOW, DRIVE_DIODE_HIGH, DRIVE_IDLE };

// LOAD LAW
// Vout and the load current are solved together, because the load current
// depends on Vout through the ESR drop. Both branches meet at the knee, so
// the branch follows from the constant-current solution alone.
static double output_voltage(const double *i, double vc) {
  double sum = 0.0;
  for (int n = 0; n < phases; n++) sum += i[n];
  double drive = vc + esr * sum;
  double constant = drive - esr * load;
  if (constant >= LOAD_KNEE) return constant;
  return drive / (1.0 + esr * load / LOAD_KNEE);
}

static double load_current(double vout) {
  return vout >= LOAD_KNEE ? load : load * vout / LOAD_KNEE;
}

// Switch-node voltage. A tri-stated phase conducts through the body diode
// that its current direction selects, fixed for the whole substep.
static double switch_voltage(int drive) {
  if (drive == DRIVE_HIGH) return vin;
  if (drive == DRIVE_DIODE_LOW) return -diode;
  if (drive == DRIVE_DIODE_HIGH) return vin + diode;
  return 0.0;
}

static void derivative(const int *drive, const double *i, double vc, double *di, double *dvc) {
  double vout = output_voltage(i, vc);
  double drawn = load_current(vout);
  double sum = 0.0;
  for (int n = 0; n < phases; n++) {
    if (drive[n] == DRIVE_IDLE)
      di[n] = 0.0;
    else
      di[n] = (switch_voltage(drive[n]) - dcr[n] * i[n] - vout) / inductance[n];
    sum += i[n];
  }
  *dvc = (sum - drawn) / cap;
}

// Classical RK4 over one interval with fixed switch states. A tri-stated
// current that crosses zero within the substep is clamped to zero and stays
// there, because the diodes block the reverse direction.
static void advance(const int *mode, double dt) {
  double k1[PHASES_MAX], k2[PHASES_MAX], k3[PHASES_MAX], k4[PHASES_MAX];
  double tmp[PHASES_MAX];
  double v1, v2, v3, v4;
  int drive[PHASES_MAX];

  for (int n = 0; n < phases; n++) {
    drive[n] = shorted[n] ? DRIVE_HIGH : mode[n];
    if (drive[n] == DRIVE_TRI)
      drive[n] = current[n] > 0.0 ? DRIVE_DIODE_LOW
                                  : (current[n] < 0.0 ? DRIVE_DIODE_HIGH : DRIVE_IDLE);
  }

  derivative(drive, current, vcap, k1, &v1);
  for (int n = 0; n < phases; n++) tmp[n] = current[n] + 0.5 * dt * k1[n];
  derivative(drive, tmp, vcap + 0.5 * dt * v1, k2, &v2);
  for (int n = 0; n < phases; n++) tmp[n] = current[n] + 0.5 * dt * k2[n];
  derivative(drive, tmp, vcap + 0.5 * dt * v2, k3, &v3);
  for (int n = 0; n < phases; n++) tmp[n] = current[n] + dt * k3[n];
  derivative(drive, tmp, vcap + dt * v3, k4, &v4);

  double vout_before = output_voltage(current, vcap);
  double current_before[PHASES_MAX];
  for (int n = 0; n < phases; n++) current_before[n] = current[n];
  for (int n = 0; n < phases; n++) {
    current[n] += dt / 6.0 * (k1[n] + 2.0 * k2[n] + 2.0 * k3[n] + k4[n]);
    if (drive[n] == DRIVE_DIODE_LOW && current[n] < 0.0) current[n] = 0.0;
    if (drive[n] == DRIVE_DIODE_HIGH && current[n] > 0.0) current[n] = 0.0;
  }
  vcap += dt / 6.0 * (v1 + 2.0 * v2 + 2.0 * v3 + v4);
  double vout_after = output_voltage(current, vcap);

  // statistics
  double ticks = dt / TICK;
  stats_time += ticks;
  stats_vout_area += 0.5 * (vout_before + vout_after) * ticks;
  if (vout_after < stats_vout_min) stats_vout_min = vout_after;
  if (vout_after > stats_vout_max) stats_vout_max = vout_after;
  for (int n = 0; n < phases; n++) {
    stats_current_area[n] += current[n] * ticks;
    if (current[n] < stats_current_min[n]) stats_current_min[n] = current[n];
    if (drive[n] == DRIVE_HIGH) stats_high[n] += ticks;
    if (mode[n] == DRIVE_TRI) stats_tri[n] += ticks;
  }
  stats_load_area += 0.5 * (load_current(vout_before) + load_current(vout_after)) * ticks;

  // Trapezoids of Vout, the inductor current sum and their product
  double iout_before = 0.0;
  double iout_after = 0.0;
  for (int n = 0; n < phases; n++) {
    iout_before += current_before[n];
    iout_after += current[n];
  }
  window_time += ticks;
  window_vout_area += 0.5 * (vout_before + vout_after) * ticks;
  window_iout_area += 0.5 * (iout_before + iout_after) * ticks;
  window_pout_area += 0.5 * (vout_before * iout_before + vout_after * iout_after) * ticks;
  if (vout_after < window_vout_min) window_vout_min = vout_after;
  if (vout_after > window_vout_max) window_vout_max = vout_after;
  if (iout_after < window_iout_min) window_iout_min = iout_after;
  if (iout_after > window_iout_max) window_iout_max = iout_after;
}

void wvp_config(int count, double capacitance, double resistance, double input, double vout) {
  phases = count < 1 ? 1 : (count > PHASES_MAX ? PHASES_MAX : count);
  cap = capacitance;
  esr = resistance;
  vin = input;
  load = 0.0;
  load_target = 0.0;
  load_slope = 0.0;
  vcap = vout;
  now_ticks = 0.0;
  for (int n = 0; n < PHASES_MAX; n++) {
    inductance[n] = 150e-9;
    dcr[n] = 0.5e-3;
    current[n] = 0.0;
    shorted[n] = 0;
  }
  wvp_stats_clear();
  wvp_window_clear();
}

void wvp_phase(int phase, double l, double r) {
  if (phase < 0 || phase >= PHASES_MAX) return;
  inductance[phase] = l;
  dcr[phase] = r;
}

void wvp_set_vin(double volts) { vin = volts; }

// The capacitor voltage is kept, so a load step shows its ESR jump at once.
void wvp_set_load(double amps) {
  load = amps;
  load_target = amps;
  load_slope = 0.0;
}

// The load moves by a fixed amount each tick until it reaches the target.
void wvp_ramp_load(double amps, double ticks) {
  load_target = amps;
  if (ticks < 1.0) {
    load = amps;
    load_slope = 0.0;
  } else {
    load_slope = (amps - load) / ticks;
  }
}

double wvp_load(void) { return load; }

double wvp_load_current(void) { return load_current(wvp_vout()); }

void wvp_set_diode(double volts) { diode = volts; }

void wvp_set_short(int phase, int on) {
  if (phase >= 0 && phase < PHASES_MAX) shorted[phase] = on != 0;
}

void wvp_tick(const double *high_from, const double *high_to, const int *tri) {
  double points[2 * PHASES_MAX + 2];
  int count = 0;

  // breakpoints inside the tick
  points[count++] = 0.0;
  points[count++] = 1.0;
  for (int n = 0; n < phases; n++) {
    if (high_from[n] < high_to[n]) {
      if (high_from[n] > 0.0 && high_from[n] < 1.0) points[count++] = high_from[n];
      if (high_to[n] > 0.0 && high_to[n] < 1.0) points[count++] = high_to[n];
    }
  }
  for (int a = 1; a < count; a++) {
    double key = points[a];
    int b = a - 1;
    while (b >= 0 && points[b] > key) {
      points[b + 1] = points[b];
      b--;
    }
    points[b + 1] = key;
  }

  // integrate each interval with the switch states fixed
  for (int s = 0; s + 1 < count; s++) {
    double from = points[s];
    double to = points[s + 1];
    if (to - from <= 0.0) continue;
    double middle = 0.5 * (from + to);
    int drive[PHASES_MAX];
    for (int n = 0; n < phases; n++) {
      if (high_from[n] < high_to[n] && middle >= high_from[n] && middle < high_to[n])
        drive[n] = DRIVE_HIGH;
      else
        drive[n] = tri[n] ? DRIVE_TRI : DRIVE_LOW;
    }
    double dt = (to - from) * TICK / SUBSTEPS;
    for (int step = 0; step < SUBSTEPS; step++) advance(drive, dt);
  }
  now_ticks += 1.0;
  if (load_slope != 0.0) {
    load += load_slope;
    if ((load_slope > 0.0 && load >= load_target) || (load_slope < 0.0 && load <= load_target)) {
      load = load_target;
      load_slope = 0.0;
    }
  }
}

double wvp_vout(void) { return output_voltage(current, vcap); }

double wvp_current(int phase) {
  return (phase >= 0 && phase < PHASES_MAX) ? current[phase] : 0.0;
}

double wvp_time(void) { return now_ticks; }

void wvp_stats_clear(void) {
  stats_time = 0.0;
  stats_vout_area = 0.0;
  stats_vout_min = DBL_MAX;
  stats_vout_max = -DBL_MAX;
  stats_load_area = 0.0;
  for (int n = 0; n < PHASES_MAX; n++) {
    stats_tri[n] = 0.0;
    stats_current_area[n] = 0.0;
    stats_current_min[n] = DBL_MAX;
    stats_high[n] = 0.0;
  }
}

double wvp_stats_mean(void) { return stats_time > 0.0 ? stats_vout_area / stats_time : 0.0; }
double wvp_stats_min(void) { return stats_vout_min; }
double wvp_stats_max(void) { return stats_vout_max; }

double wvp_stats_phase_mean(int phase) {
  if (phase < 0 || phase >= PHASES_MAX || stats_time <= 0.0) return 0.0;
  return stats_current_area[phase] / stats_time;
}

double wvp_stats_current_min(int phase) {
  return (phase >= 0 && phase < PHASES_MAX) ? stats_current_min[phase] : 0.0;
}

double wvp_stats_high_ticks(int phase) {
  return (phase >= 0 && phase < PHASES_MAX) ? stats_high[phase] : 0.0;
}

double wvp_stats_total_mean(void) {
  double sum = 0.0;
  for (int n = 0; n < phases; n++) sum += wvp_stats_phase_mean(n);
  return sum;
}

double wvp_stats_load_mean(void) { return stats_time > 0.0 ? stats_load_area / stats_time : 0.0; }

double wvp_stats_tri_ticks(int phase) {
  return (phase >= 0 && phase < PHASES_MAX) ? stats_tri[phase] : 0.0;
}

void wvp_window_clear(void) {
  window_time = 0.0;
  window_vout_area = 0.0;
  window_iout_area = 0.0;
  window_pout_area = 0.0;
  window_vout_min = DBL_MAX;
  window_vout_max = -DBL_MAX;
  window_iout_min = DBL_MAX;
  window_iout_max = -DBL_MAX;
}

double wvp_window_ticks(void) { return window_time; }
double wvp_window_vout(void) { return window_time > 0.0 ? window_vout_area / window_time : 0.0; }
double wvp_window_iout(void) { return window_time > 0.0 ? window_iout_area / window_time : 0.0; }
double wvp_window_pout(void) { return window_time > 0.0 ? window_pout_area / window_time : 0.0; }
double wvp_window_energy(void) { return window_pout_area * TICK; }
double wvp_window_vout_min(void) { return window_vout_min; }
double wvp_window_vout_max(void) { return window_vout_max; }
double wvp_window_iout_min(void) { return window_iout_min; }
double wvp_window_iout_max(void) { return window_iout_max; }

double wvp_iout(void) {
  double sum = 0.0;
  for (int n = 0; n < phases; n++) sum += current[n];
  return sum;
}
