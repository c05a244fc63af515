#include <stdint.h>

#include "wv_model.h"

// HELPERS
static int64_t asr(int64_t value, int shift) {
  return value >= 0 ? value >> shift : ~(~value >> shift);
}

static int64_t sat(int64_t value, int width) {
  int64_t high = ((int64_t)1 << (width - 1)) - 1;
  int64_t low = -((int64_t)1 << (width - 1));
  return value > high ? high : value < low ? low : value;
}

static int64_t sext(int64_t value, int width) {
  int64_t mask = ((int64_t)1 << width) - 1;
  value &= mask;
  return value & ((int64_t)1 << (width - 1)) ? value - mask - 1 : value;
}

static int64_t zext(int64_t value, int width) {
  return value & (((int64_t)1 << width) - 1);
}

// V TRIM STATE
static int64_t v_offset;
static int64_t v_gain;
static int ripple_steps;
static int ripple_shift;
static int ripple_enable;
static int64_t ripple[8];
static int64_t raw[8];  // last raw value per offset
static int known[8];     // raw value written since the restart

void wvm_vtrim_restart(void) {
  for (int o = 0; o < 8; o++) {
    ripple[o] = 0;
    raw[o] = 0;
    known[o] = 0;
  }
}

void wvm_vtrim_reset(void) {
  v_offset = 0;
  v_gain = 0;
  ripple_steps = 0;
  ripple_shift = 0;
  ripple_enable = 0;
  wvm_vtrim_restart();
}

void wvm_vtrim_config(int offset, int gain, int steps, int shift, int enable) {
  v_offset = sext(offset, 16);
  v_gain = zext(gain, 16);
  ripple_steps = steps & 3;
  ripple_shift = shift & 15;
  ripple_enable = enable & 1;
}

int wvm_vtrim_ripple(int offset_index) {
  return (int)ripple[offset_index & 7];
}

// V TRIM
int wvm_vtrim_step(int adc, int offset_index, int learn) {
  // Open point: an index at or above M (the marked token after M shrinks).
  // We use the entry as given and leave its raw value out of the average.
  int o = offset_index & 7;
  int64_t d0 = (zext(adc, 12) << 4) - v_offset;
  int64_t d = d0 - ripple[o];
  int64_t v = sat(asr(d * v_gain + (1 << 13), 14), 18);

  // Open point: whether avg sees this sample's own h[o]. We take the listed
  // order (write first), which also keeps a one-entry table at zero.
  // The table moves only once every offset below M has its raw value.
  if (ripple_enable && learn) {
    int64_t sum = 0;
    int full = 1;
    raw[o] = d0;
    if (o < (1 << ripple_steps)) known[o] = 1;
    for (int n = 0; n < (1 << ripple_steps); n++) {
      sum += raw[n];
      full = full && known[n];
    }
    int64_t avg = asr(sum, ripple_steps);
    int64_t half = ripple_shift ? (int64_t)1 << (ripple_shift - 1) : 0;
    if (full) ripple[o] = sat(ripple[o] + asr(d0 - avg - ripple[o] + half, ripple_shift), 12);
  }
  return (int)v;
}

// I TRIM
int wvm_itrim(int adc, int i_offset, int i_gain) {
  int64_t d = (zext(adc, 10) << 4) - sext(i_offset, 14);
  return (int)sat(asr(d * zext(i_gain, 16) + (1 << 13), 14), 16);
}

// MIDPOINT CORRECTION
int wvm_isense_tap(int scale) {
  int64_t d = zext(scale, 16);
  if (d <= 4096) return 4095;
  return (int)(((int64_t)1 << 24) / d);
}

int wvm_isense_slope(int vin, int volt, int i_slope, int which) {
  int64_t across_vin = zext(vin, 12) << 7;
  int64_t v = volt < 0 ? 0 : volt;
  int64_t across = which ? across_vin : (across_vin > v ? across_vin - v : 0);
  int64_t slope = (across * zext(i_slope, 16)) >> 16;
  return (int)(slope > 262143 ? 262143 : slope);
}

int wvm_icorrect(int mod, int off_tick, int late, int code, int tap, int elapsed, int slope_on,
                 int slope_vin) {
  int64_t correction = 1 << 13;
  if (mod) {
    int64_t fraction = (zext(code, 5) * zext(tap, 12) + 2) >> 2;
    int64_t on_delay = late ? (31 * zext(tap, 12) + 2) >> 2 : 0;
    int64_t early = ((int64_t)off_tick - 2 * (int64_t)elapsed) * 4096 + fraction + on_delay;
    int64_t late_part = ((int64_t)elapsed - off_tick) * 4096 - fraction;
    early = early > 65535 ? 65535 : early < -65536 ? -65536 : early;
    late_part = late_part < 0 ? 0 : late_part > 65535 ? 65535 : late_part;
    correction += asr(slope_on * early, 7) + ((slope_vin * late_part) >> 6);
  }
  return (int)correction;
}

int wvm_itrim_corrected(int adc, int i_offset, int i_gain, int correction) {
  int64_t d = (zext(adc, 10) << 4) - sext(i_offset, 14);
  return (int)sat(asr(d * zext(i_gain, 16) + correction, 14), 16);
}
