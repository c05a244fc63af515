#include "wv_model_telem.h"

#include <stdint.h>

#define V_MAX 65535
#define I_MIN (-(1 << 18))
#define I_MAX ((1 << 18) - 1)
#define P_MIN (-(1 << 26))
#define P_MAX ((1 << 26) - 1)
#define LOG2_MAX 16

// One instance per timing of the current strobe, selected before each call
#define INSTANCES 8

typedef struct {
  int avg_log2_field;  // as written, 0 to 31
  int avg_log2;  // in force, at most 16
  int64_t sum_v;
  int64_t sum_i;
  int64_t sum_prod;
  int block_samples;
  int vout_avg;
  int iout_avg;
  int pout_avg;
  int avg_blocks;
  int avg_valid;
  int vout_peak;
  int vout_min;
  int iout_peak;
  int iout_min;
  int pout_peak;
  int pout_min;
  int vout_level_high;
  int vout_level_low;
  int iout_level;
  int pout_level;
  uint64_t energy;
  uint64_t energy_snapshot;
  int energy_wrap;
  int latest_p;
} telem_state_t;

static telem_state_t states[INSTANCES];
static telem_state_t *st = &states[0];

static int64_t floor_shift(int64_t value, int shift) {
  // arithmetic shift right, floor for negative values
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static void clear_extremes(void) {
  st->vout_peak = 0;
  st->vout_min = V_MAX;
  st->iout_peak = I_MIN;
  st->iout_min = I_MAX;
  st->pout_peak = P_MIN;
  st->pout_min = P_MAX;
}

static void restart_block(void) {
  st->sum_v = 0;
  st->sum_i = 0;
  st->sum_prod = 0;
  st->block_samples = 0;
}

void wvm_telem_reset(void) {
  st->avg_log2_field = 8;
  st->avg_log2 = 8;
  restart_block();
  st->vout_avg = 0;
  st->iout_avg = 0;
  st->pout_avg = 0;
  st->avg_blocks = 0;
  st->avg_valid = 0;
  clear_extremes();
  st->vout_level_high = V_MAX;
  st->vout_level_low = 0;
  st->iout_level = I_MAX;
  st->pout_level = P_MAX;
  st->energy = 0;
  st->energy_snapshot = 0;
  st->energy_wrap = 0;
  st->latest_p = 0;
}

void wvm_telem_avg_log2(int value) {
  if (value != st->avg_log2_field) restart_block();
  st->avg_log2_field = value;
  st->avg_log2 = value > LOG2_MAX ? LOG2_MAX : value;
}

void wvm_telem_levels(int vout_high, int vout_low, int iout, int pout) {
  st->vout_level_high = vout_high;
  st->vout_level_low = vout_low;
  st->iout_level = iout;
  st->pout_level = pout;
}

int wvm_telem_power(int volt, int current) {
  int64_t v = volt < 0 ? 0 : (volt > V_MAX ? V_MAX : volt);
  int64_t prod = v * floor_shift(current, 1);
  return (int)floor_shift(prod, 7);
}

int wvm_telem_sample(int volt, int current, int clear_peaks) {
  return wvm_telem_sample_sums(volt, current, clear_peaks, 1);
}

int wvm_telem_sample_sums(int volt, int current, int clear_peaks, int add_to_sums) {
  int v = volt < 0 ? 0 : (volt > V_MAX ? V_MAX : volt);
  int64_t prod = (int64_t)v * floor_shift(current, 1);
  int p = (int)floor_shift(prod, 7);
  int events = 0;

  // Levels compare with the extremes in force before the sample, the
  // cleared values when a clear meets it.
  if (clear_peaks) clear_extremes();
  if (v > st->vout_peak && v > st->vout_level_high) events |= WVM_TELEM_VOUT_HIGH;
  if (v < st->vout_min && v < st->vout_level_low) events |= WVM_TELEM_VOUT_LOW;
  if (current > st->iout_peak && current > st->iout_level) events |= WVM_TELEM_IOUT_HIGH;
  if (p > st->pout_peak && p > st->pout_level) events |= WVM_TELEM_POUT_HIGH;
  if (v > st->vout_peak) st->vout_peak = v;
  if (v < st->vout_min) st->vout_min = v;
  if (current > st->iout_peak) st->iout_peak = current;
  if (current < st->iout_min) st->iout_min = current;
  if (p > st->pout_peak) st->pout_peak = p;
  if (p < st->pout_min) st->pout_min = p;

  if (!add_to_sums) {
    st->latest_p = p;
    return events;
  }
  st->sum_v += v;
  st->sum_i += current;
  st->sum_prod += prod;
  st->block_samples++;
  if (st->block_samples == (1 << st->avg_log2)) {
    st->vout_avg = (int)(st->sum_v >> st->avg_log2);
    st->iout_avg = (int)floor_shift(st->sum_i, st->avg_log2);
    st->pout_avg = (int)floor_shift(st->sum_prod, st->avg_log2 + 7);
    if (st->avg_blocks < 65535) st->avg_blocks++;
    st->avg_valid = 1;
    events |= WVM_TELEM_AVG_READY;
    restart_block();
  }
  st->latest_p = p;
  return events;
}

void wvm_telem_clear_peaks(void) { clear_extremes(); }

// One clock of the accumulator. The snapshot takes the value before this
// clock's addition, and a clear drops the addition.
int wvm_telem_energy_clock(int switching, int clear, int snapshot) {
  int wrapped = 0;
  if (snapshot) st->energy_snapshot = st->energy;
  if (clear) {
    st->energy = 0;
    st->energy_wrap = 0;
  } else if (switching) {
    uint64_t add = st->latest_p > 0 ? (uint64_t)st->latest_p : 0;
    uint64_t next = st->energy + add;
    if (next < st->energy) {
      st->energy_wrap = 1;
      wrapped = 1;
    }
    st->energy = next;
  }
  return wrapped;
}

void wvm_telem_energy_preset(long long value) { st->energy = (uint64_t)value; }
void wvm_telem_latest_power(int p) { st->latest_p = p; }
int wvm_telem_latest(void) { return st->latest_p; }

int wvm_telem_read(int which) {
  switch (which) {
    case WVM_TELEM_VOUT_AVG: return st->vout_avg;
    case WVM_TELEM_IOUT_AVG: return st->iout_avg;
    case WVM_TELEM_POUT_AVG: return st->pout_avg;
    case WVM_TELEM_AVG_BLOCKS: return st->avg_blocks;
    case WVM_TELEM_VOUT_PEAK: return st->vout_peak;
    case WVM_TELEM_VOUT_MIN: return st->vout_min;
    case WVM_TELEM_IOUT_PEAK: return st->iout_peak;
    case WVM_TELEM_IOUT_MIN: return st->iout_min;
    case WVM_TELEM_POUT_PEAK: return st->pout_peak;
    case WVM_TELEM_POUT_MIN: return st->pout_min;
    case WVM_TELEM_ENERGY_LO: return (int)(uint32_t)(st->energy_snapshot & 0xffffffffu);
    case WVM_TELEM_ENERGY_HI: return (int)(uint32_t)(st->energy_snapshot >> 32);
    case WVM_TELEM_ENERGY_WRAP: return st->energy_wrap;
    case WVM_TELEM_AVG_VALID: return st->avg_valid;
    case WVM_TELEM_BLOCK_SAMPLES: return st->block_samples;
    default: return 0;
  }
}

long long wvm_telem_energy(void) { return (long long)st->energy; }

void wvm_telem_select(int instance) {
  st = &states[instance < 0 ? 0 : (instance >= INSTANCES ? INSTANCES - 1 : instance)];
}
