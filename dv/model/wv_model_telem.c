#include "wv_model_telem.h"

#include <stdint.h>

#define V_MAX 65535
#define I_MIN (-(1 << 18))
#define I_MAX ((1 << 18) - 1)
#define P_MIN (-(1 << 26))
#define P_MAX ((1 << 26) - 1)
#define LOG2_MAX 16

// BLOCK AVERAGES
static int avg_log2_field;  // as written, 0 to 31
static int avg_log2;  // in force, at most 16
static int64_t sum_v;
static int64_t sum_i;
static int64_t sum_prod;
static int block_samples;
static int vout_avg;
static int iout_avg;
static int pout_avg;
static int avg_blocks;
static int avg_valid;

// EXTREMES AND LEVELS
static int vout_peak;
static int vout_min;
static int iout_peak;
static int iout_min;
static int pout_peak;
static int pout_min;
static int vout_level_high;
static int vout_level_low;
static int iout_level;
static int pout_level;

// ENERGY
static uint64_t energy;
static uint64_t energy_snapshot;
static int energy_wrap;
static int latest_p;

static int64_t floor_shift(int64_t value, int shift) {
  // arithmetic shift right, floor for negative values
  if (value >= 0) return value >> shift;
  return -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static void clear_extremes(void) {
  vout_peak = 0;
  vout_min = V_MAX;
  iout_peak = I_MIN;
  iout_min = I_MAX;
  pout_peak = P_MIN;
  pout_min = P_MAX;
}

static void restart_block(void) {
  sum_v = 0;
  sum_i = 0;
  sum_prod = 0;
  block_samples = 0;
}

void wvm_telem_reset(void) {
  avg_log2_field = 8;
  avg_log2 = 8;
  restart_block();
  vout_avg = 0;
  iout_avg = 0;
  pout_avg = 0;
  avg_blocks = 0;
  avg_valid = 0;
  clear_extremes();
  vout_level_high = V_MAX;
  vout_level_low = 0;
  iout_level = I_MAX;
  pout_level = P_MAX;
  energy = 0;
  energy_snapshot = 0;
  energy_wrap = 0;
  latest_p = 0;
}

void wvm_telem_avg_log2(int value) {
  if (value != avg_log2_field) restart_block();
  avg_log2_field = value;
  avg_log2 = value > LOG2_MAX ? LOG2_MAX : value;
}

void wvm_telem_levels(int vout_high, int vout_low, int iout, int pout) {
  vout_level_high = vout_high;
  vout_level_low = vout_low;
  iout_level = iout;
  pout_level = pout;
}

int wvm_telem_power(int volt, int current) {
  int64_t v = volt < 0 ? 0 : (volt > V_MAX ? V_MAX : volt);
  int64_t prod = v * floor_shift(current, 1);
  return (int)floor_shift(prod, 7);
}

int wvm_telem_sample(int volt, int current, int clear_peaks) {
  int v = volt < 0 ? 0 : (volt > V_MAX ? V_MAX : volt);
  int64_t prod = (int64_t)v * floor_shift(current, 1);
  int p = (int)floor_shift(prod, 7);
  int events = 0;

  // Levels compare with the extremes in force before the sample, the
  // cleared values when a clear meets it.
  if (clear_peaks) clear_extremes();
  if (v > vout_peak && v > vout_level_high) events |= WVM_TELEM_VOUT_HIGH;
  if (v < vout_min && v < vout_level_low) events |= WVM_TELEM_VOUT_LOW;
  if (current > iout_peak && current > iout_level) events |= WVM_TELEM_IOUT_HIGH;
  if (p > pout_peak && p > pout_level) events |= WVM_TELEM_POUT_HIGH;
  if (v > vout_peak) vout_peak = v;
  if (v < vout_min) vout_min = v;
  if (current > iout_peak) iout_peak = current;
  if (current < iout_min) iout_min = current;
  if (p > pout_peak) pout_peak = p;
  if (p < pout_min) pout_min = p;

  sum_v += v;
  sum_i += current;
  sum_prod += prod;
  block_samples++;
  if (block_samples == (1 << avg_log2)) {
    vout_avg = (int)(sum_v >> avg_log2);
    iout_avg = (int)floor_shift(sum_i, avg_log2);
    pout_avg = (int)floor_shift(sum_prod, avg_log2 + 7);
    if (avg_blocks < 65535) avg_blocks++;
    avg_valid = 1;
    events |= WVM_TELEM_AVG_READY;
    restart_block();
  }
  latest_p = p;
  return events;
}

void wvm_telem_clear_peaks(void) { clear_extremes(); }

// One clock of the accumulator. The snapshot takes the value before this
// clock's addition, and a clear drops the addition.
int wvm_telem_energy_clock(int switching, int clear, int snapshot) {
  int wrapped = 0;
  if (snapshot) energy_snapshot = energy;
  if (clear) {
    energy = 0;
    energy_wrap = 0;
  } else if (switching) {
    uint64_t add = latest_p > 0 ? (uint64_t)latest_p : 0;
    uint64_t next = energy + add;
    if (next < energy) {
      energy_wrap = 1;
      wrapped = 1;
    }
    energy = next;
  }
  return wrapped;
}

void wvm_telem_energy_preset(long long value) { energy = (uint64_t)value; }
void wvm_telem_latest_power(int p) { latest_p = p; }
int wvm_telem_latest(void) { return latest_p; }

int wvm_telem_read(int which) {
  switch (which) {
    case WVM_TELEM_VOUT_AVG: return vout_avg;
    case WVM_TELEM_IOUT_AVG: return iout_avg;
    case WVM_TELEM_POUT_AVG: return pout_avg;
    case WVM_TELEM_AVG_BLOCKS: return avg_blocks;
    case WVM_TELEM_VOUT_PEAK: return vout_peak;
    case WVM_TELEM_VOUT_MIN: return vout_min;
    case WVM_TELEM_IOUT_PEAK: return iout_peak;
    case WVM_TELEM_IOUT_MIN: return iout_min;
    case WVM_TELEM_POUT_PEAK: return pout_peak;
    case WVM_TELEM_POUT_MIN: return pout_min;
    case WVM_TELEM_ENERGY_LO: return (int)(uint32_t)(energy_snapshot & 0xffffffffu);
    case WVM_TELEM_ENERGY_HI: return (int)(uint32_t)(energy_snapshot >> 32);
    case WVM_TELEM_ENERGY_WRAP: return energy_wrap;
    case WVM_TELEM_AVG_VALID: return avg_valid;
    case WVM_TELEM_BLOCK_SAMPLES: return block_samples;
    default: return 0;
  }
}

long long wvm_telem_energy(void) { return (long long)energy; }
