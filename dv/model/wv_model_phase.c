#include <stdint.h>

#include "wv_model.h"

// FILTER AND DECISION STATE
static int64_t filter;
static int dwell_count;
static int dwell_up;
static int target;
static int count_seen;

static int auto_on;
static int min_count;
static int dwell;
static int filter_shift;
static int populated;
static int add_level[8];
static int shed_level[8];

// DIODE EMULATION STATE
static int light;
static int light_dwell;
static int light_over;  // the token of this period passed the exit on-time

void wvm_phase_reset(void) {
  filter = 0;
  dwell_count = 0;
  dwell_up = 0;
  target = 1;
  count_seen = 0;
  auto_on = 0;
  min_count = 1;
  dwell = 16;
  filter_shift = 4;
  populated = 8;
  for (int n = 0; n < 8; n++) {
    add_level[n] = 0x3FFFF;
    shed_level[n] = 0;
  }
  wvm_phase_light_stop();
}

void wvm_phase_config(int automatic, int minimum, int dwell_periods, int shift, int stages) {
  auto_on = automatic;
  min_count = minimum;
  dwell = dwell_periods;
  filter_shift = shift;
  populated = stages < 1 ? 1 : stages > 8 ? 8 : stages;
}

void wvm_phase_thresholds(int index, int add, int shed) {
  if (index < 0 || index > 7) return;
  add_level[index] = add;
  shed_level[index] = shed;
}

// While switching is stopped the filter is zero and the target follows the
// staged count.
void wvm_phase_stopped(int count) {
  int lo = min_count < 1 ? 1 : min_count;
  if (lo > populated) lo = populated;
  filter = 0;
  dwell_count = 0;
  target = count < lo ? lo : count > populated ? populated : count;
  count_seen = count;
}

int wvm_phase_level(void) { return (int)(filter >> 12); }
int wvm_phase_target(void) { return target; }

// Restart for an immediate add: the target becomes the populated count and
// the dwell starts again.
void wvm_phase_restart(void) {
  target = populated;
  dwell_count = 0;
}

// One period start. current is the total current in that clock, count the
// N in force, and decide is low during soft start, when the filter runs but
// no comparison is made. Returns the target after this start.
int wvm_phase_period(int current, int count, int decide) {
  int64_t i = current;
  int64_t wide = (i * 4096 - filter);
  // arithmetic shift of a signed value
  filter += wide >> filter_shift;
  filter &= 0x7FFFFFFF;
  if (filter & 0x40000000) filter -= 0x80000000LL;

  int hi = populated;
  int lo = min_count < 1 ? 1 : min_count;
  if (lo > hi) lo = hi;
  int level = (int)(filter >> 12);
  int need = dwell < 1 ? 1 : dwell;

  if (count != count_seen) dwell_count = 0;
  count_seen = count;

  if (!auto_on) {
    target = count;
    dwell_count = 0;
    return target;
  }
  if (!decide) {
    dwell_count = 0;
    return target;
  }
  if (target < lo || target > hi) {
    target = target < lo ? lo : hi;
    dwell_count = 0;
    return target;
  }
  if (target != count) return target;

  int up = level > add_level[count - 1] && count < hi;
  int down = count >= 2 && level < shed_level[count - 1] && count > lo;
  if (!up && !down) {
    dwell_count = 0;
  } else {
    if (dwell_count > 0 && dwell_up != up) dwell_count = 0;
    dwell_up = up;
    dwell_count++;
    if (dwell_count >= need) {
      target = up ? count + 1 : count - 1;
      dwell_count = 0;
    }
  }
  return target;
}

// DIODE EMULATION
// Cleared while diode emulation is off, switching is stopped or N is above 1
void wvm_phase_light_stop(void) {
  light = 0;
  light_dwell = 0;
  light_over = 0;
}

// Whether an on-time delivers more than the exit level in diode emulation,
// u^2 > exit * gain * P / 16 with the product rounded down
int wvm_light_over(int ontime, int exit, int gain, int period) {
  uint64_t u = (uint64_t)(ontime & 0x3FFFF);
  uint64_t radicand = (uint64_t)(exit & 0xFFFF) * (uint64_t)(gain & 0xFFFF);
  radicand = (radicand * (uint64_t)(period & 0x1FF)) >> 4;
  return u * u > radicand;
}

// The on-time test taken at a period start, after wvm_phase_light of that
// start, and read by the next one
void wvm_phase_light_ontime(int over) { light_over = over != 0; }

int wvm_phase_light_state(void) { return light; }

// One period start at N = 1 with the level of the previous update. Entry
// needs the level below enter at dwell consecutive starts, and exit is taken
// at the first start above exit or after an on-time test that passed.
// Returns the state after this start, which commit 0 only reads.
int wvm_phase_light(int level, int enter, int exit, int dwell_periods, int commit) {
  int need = dwell_periods < 1 ? 1 : dwell_periods;
  int want = light ? level <= exit && !light_over : level < enter;
  int next = light;
  int count = 0;
  if (want != light) {
    if (light || light_dwell + 1 >= need)
      next = want;
    else
      count = light_dwell + 1;
  }
  if (commit) {
    light = next;
    light_dwell = count;
  }
  return next;
}

// Light-load average of one pulse, 1/16 I-ADC LSB. The on-time is counted in
// 1/8 tick with the tap code at 3/16 of 1/8 tick, less 6/8 tick for a late on
// edge. The sample lies m ticks after the coarse on edge, with m rounded like
// the current request (tap in 2^-14 tick), and the ramp starts 6/8 tick after
// that edge when it is late. The freewheel drop, in Vin LSB, adds to Vin and
// to Vout (128 V LSB of 1/16 each).
int wvm_light_average(int i_sample, int off_tick, int late, int code, int tap, int plan_on,
                      int between, int vin, int drop, int volt) {
  int64_t sample = i_sample > 0 ? i_sample : 0;
  if (sample > 32767) sample = 32767;
  if (plan_on) return (int)sample;
  int64_t ontime = ((int64_t)off_tick << 3) + ((code * 3) >> 4) - (late ? 6 : 0);
  if (ontime < 0) ontime = 0;
  int64_t num = ontime * (vin + drop) * 16;
  int64_t v = volt < 16 ? 16 : volt > 65535 ? 65535 : volt;
  int64_t den = (v + ((int64_t)drop << 7)) * between;
  if (num >= den) return (int)sample;
  int64_t ratio = (num << 14) / den;

  // sample tick
  int64_t fraction = ((int64_t)(code & 31) * (tap & 0xFFF) + 2) >> 2;
  int64_t on_delay = late ? (31 * (int64_t)(tap & 0xFFF) + 2) >> 2 : 0;
  int64_t round_up = fraction + on_delay >= 4096;
  int64_t offset = ((int64_t)off_tick + 1 + round_up) >> 1;
  if (offset < 2) offset = 2;

  int64_t scale = (ontime << 14) / (32 * offset - (late ? 24 : 0));
  int64_t conducted = (sample * ratio + 8192) >> 14;
  int64_t rebuilt = (conducted * scale + 4096) >> 13;
  return (int)(rebuilt > 32767 ? 32767 : rebuilt);
}

// Entry on-time of diode emulation, sqrt(level * gain * P / 16) rounded
// down, for a level of zero or more, saturated to the 18 bits of u
int wvm_light_entry(int level, int gain, int period) {
  uint64_t radicand = level > 0 ? (uint64_t)level : 0;
  radicand = (radicand * (uint64_t)(gain & 0xFFFF) * (uint64_t)(period & 0x1FF)) >> 4;
  uint64_t root = 0;
  for (int bit = 20; bit >= 0; bit--) {
    uint64_t trial = root | ((uint64_t)1 << bit);
    if (trial * trial <= radicand) root = trial;
  }
  return (int)(root > 0x3FFFF ? 0x3FFFF : root);
}

// Resume on-time of the exit from diode emulation, floor(R * P * 4 / vin)
// with R in 1/16 ADC LSB and vin in 4 mV codes, saturated to the 18 bits
// of u, and zero for a Vin code of zero
int wvm_light_resume(int reference, int vin, int period) {
  uint64_t divisor = (uint64_t)(vin & 0xFFF);
  if (divisor == 0) return 0;
  uint64_t dividend = (uint64_t)(reference & 0xFFFF) * (uint64_t)(period & 0x1FF) * 4;
  uint64_t quotient = dividend / divisor;
  return (int)(quotient > 0x3FFFF ? 0x3FFFF : quotient);
}
