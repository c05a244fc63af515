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

static int64_t clamp(int64_t value, int64_t low, int64_t high) {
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

// BANKS AND LIMITS
typedef struct {
  int64_t kp;
  int64_t ki;
  int64_t kd;
  int shift;
  int64_t int_min;
  int64_t int_max;
} bank_t;

// Banks 0 to 7 serve N = 1 to 8, and bank 8 is the light-load bank
#define LIGHT_BANK 8
static bank_t banks[9];
static int64_t ontime_max;
static int64_t period;
static int64_t min_off;

// LOOP STATE
static int64_t integ;
static int64_t u_prev;
static int64_t e_prev;
static int bank_prev;
static int sat_hi;
static int sat_lo;
static int light;
static int64_t entry_ontime;
static int64_t resume_ontime;

// SETTLED BAND
static int settled;
static int run;
static int64_t rsum;
static int64_t efilt;  // filtered fine error, 1/128 LSB

// Open point: the bank before the first token. We take 0, the reset value,
// so a first token on another bank is a bank switch.
void wvm_comp_reset(void) {
  static const bank_t cleared = {0, 0, 0, 0, 0, 0};
  for (int b = 0; b < 8; b++) banks[b] = cleared;
  wvm_comp_light_bank(52736, 5274, 0, 8, 0, 131071);  // register reset values
  ontime_max = 0;
  period = 0;
  min_off = 0;
  integ = 0;
  u_prev = 0;
  e_prev = 0;
  bank_prev = 0;
  sat_hi = 0;
  sat_lo = 0;
  light = 0;
  entry_ontime = 0;
  resume_ontime = 0;
  settled = 0;
  run = 0;
  rsum = 0;
  efilt = 0;
}

static void set_bank(bank_t *entry, int kp, int ki, int kd, int shift, int int_min, int int_max) {
  entry->kp = sext(kp, 18);
  entry->ki = sext(ki, 18);
  entry->kd = sext(kd, 18);
  entry->shift = (int)zext(shift, 5);
  entry->int_min = sext(int_min, 20);
  entry->int_max = sext(int_max, 20);
}

void wvm_comp_light_bank(int kp, int ki, int kd, int shift, int int_min, int int_max) {
  set_bank(&banks[LIGHT_BANK], kp, ki, kd, shift, int_min, int_max);
}

// Diode-emulation state of the next token and the entry on-time it would
// hand over to
void wvm_comp_light(int diode, int ontime) {
  light = diode != 0;
  entry_ontime = zext(ontime, 18);
}

// Continuous-conduction on-time given with the next token, taken only by
// the first token after diode emulation
void wvm_comp_resume(int ontime) { resume_ontime = zext(ontime, 18); }

void wvm_comp_bank(int bank, int kp, int ki, int kd, int shift, int int_min, int int_max) {
  set_bank(&banks[bank & 7], kp, ki, kd, shift, int_min, int_max);
}

void wvm_comp_limits(int ontime, int period_ticks, int min_off_ticks) {
  ontime_max = zext(ontime, 18);
  period = zext(period_ticks, 9);
  min_off = zext(min_off_ticks, 5);
}

void wvm_comp_preset(int ontime) {
  integ = (int64_t)zext(ontime, 18) * 65536;
  u_prev = zext(ontime, 18);
  e_prev = 0;
  sat_hi = 0;
  sat_lo = 0;
  settled = 0;
  run = 0;
  rsum = 0;
  efilt = 0;
  // a preset leaves diode emulation, and the tag's bank stays the previous one
  if (bank_prev == LIGHT_BANK) bank_prev = 0;
}

long long wvm_comp_integrator(void) { return integ; }

// PID STEP
// Open point: which I the anti-windup test reads. We take this token's own
// product next to the previous token's flags.
int wvm_comp_step(int reference, int volt, int sample_ok, int bank, int hold, int dist_saturated) {
  if (!sample_ok) return (int)u_prev;

  int b = bank & 7;
  if (light && b == 0) b = LIGHT_BANK;
  const bank_t *k = &banks[b];
  int sh = 16 - (k->shift < 16 ? k->shift : 16);
  int64_t low = k->int_min * 65536;
  int64_t high = k->int_max * 65536;

  // error and settled band
  int64_t e = sat(asr(zext(reference, 16) - sext(volt, 18) + 8, 4), 14);
  int64_t magnitude = e < 0 ? -e : e;
  int quiet;
  if (b != bank_prev) {
    settled = 0;
    run = 0;
    rsum = 0;
    quiet = 0;
  } else if (settled) {
    quiet = magnitude <= 2;
    settled = quiet;
  } else if (magnitude <= 1 && run + 1 < 32) {
    run++;
    rsum += e;
    quiet = 0;
  } else {
    int64_t total = rsum + e;
    quiet = magnitude <= 1 && (total < 0 ? -total : total) <= 4;
    settled = quiet;
    run = 0;
    rsum = 0;
  }

  // fine error and its filter
  // Both are used only on quiet tokens, where they fit their 14 bits.
  int64_t ef = sext(zext(reference, 16) - sext(volt, 18), 14);
  efilt = quiet ? sext(efilt + ef - asr(efilt, 3), 14) : sext(ef * 8, 14);

  // products
  int light_bank = b == LIGHT_BANK;
  int64_t ep = quiet ? 0 : e;
  int64_t pe = quiet ? (light_bank ? efilt : 0) : e;
  int64_t ie = quiet ? ef : e;
  int64_t de = sat(ep - e_prev, 14);
  int64_t p = k->kp * pe;
  int64_t i = k->ki * ie;
  int64_t d = k->kd * de;
  int64_t p16 = p * ((int64_t)1 << sh);
  int64_t i16 = i * ((int64_t)1 << sh);
  int64_t d16 = d * ((int64_t)1 << sh);
  if (quiet) {
    p16 = asr(p16, 12);
    i16 = asr(i16, light_bank ? 13 : 9);
  }

  // integrator
  if (b != bank_prev) {
    int64_t target = u_prev;
    int64_t handover = p16 + d16;
    if (b == LIGHT_BANK) {
      target = entry_ontime;
    } else if (bank_prev == LIGHT_BANK) {
      // leaving diode emulation resumes the integrator, so P and D act at once
      target = resume_ontime;
      handover = 0;
    }
    integ = clamp(target * 65536 - handover, low, high);
  } else {
    int held = hold || dist_saturated || (sat_hi && i16 > 0) || (sat_lo && i16 < 0);
    if (!held) integ = clamp(integ + i16, low, high);
  }

  // output clamp
  // A quiet token keeps u until integrator and P leave the cell around u_prev
  int64_t drift = integ + (quiet ? p16 : 0) - u_prev * 65536;
  int keep = quiet && drift >= -((int64_t)1 << 15) && drift < 3 * ((int64_t)1 << 15);
  int64_t u_raw = keep ? u_prev : asr(integ + p16 + d16, 16);
  int64_t umax = (period - min_off) * 512;
  if (ontime_max < umax) umax = ontime_max;
  int64_t u = clamp(u_raw, 0, umax);
  sat_hi = u_raw > umax;
  sat_lo = u_raw < 0;

  e_prev = ep;
  u_prev = u;
  bank_prev = b;
  return (int)u;
}
