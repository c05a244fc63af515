#include <stdint.h>

#include "wv_model.h"

enum { PH_OFF = 0, PH_ON = 1, PH_MOD = 2, PH_TRI = 3 };
enum { AGE_LIMIT = 511 };

// HELPERS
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

// ACTIVE CONFIGURATION
static int64_t min_on;
static int64_t min_off;
static int64_t period;
static int64_t scale;

// PLAN STATE
static int phase_state[8];
static int last_position[8];  // held position N-1 in the plan before
static int64_t age[8];         // ticks since the start of the latest on edge's subcycle
static int64_t amount[8];      // on-time of the latest plan, fine LSB
static int late_record[8];     // the latest planned on edge carried LateCode
static int next_late[8];       // the next on edge must be late
static int hint[8];            // bit 8 of the latest chain end's amount
static int hint_valid[8];      // a chain has ended since the latest restart
static int row_used[8];        // fine fraction row of the latest plan
static int64_t residue;
static int firing;
static int error_count;
static int saturated_last;
static int force_on_next;
static int force_off_next;
static int high_next[8];

// AGES
// A newest phase that turns on restarts its age at S. Every other phase,
// shed ones included, ages by S up to the limit.
static void update_ages(int n_count, const int *before, const int *state, int64_t ticks) {
  for (int n = 0; n < 8; n++) {
    int newest = n < n_count && n == firing;
    int on = newest && (state[n] == PH_ON || state[n] == PH_MOD) && before[n] != PH_ON;
    int64_t older = age[n] + ticks;
    age[n] = on ? ticks : older > AGE_LIMIT ? AGE_LIMIT : older;
  }
}

static void clear_plan_state(void) {
  for (int n = 0; n < 8; n++) {
    phase_state[n] = PH_OFF;
    last_position[n] = 0;
    age[n] = AGE_LIMIT;
  }
  residue = 0;
  firing = 0;
  saturated_last = 0;
  for (int n = 0; n < 8; n++) {
    next_late[n] = 0;
    hint_valid[n] = 0;
  }
}

void wvm_dist_reset(void) {
  clear_plan_state();
  for (int n = 0; n < 8; n++) {
    amount[n] = 0;
    late_record[n] = 0;
    row_used[n] = 0;
  }
  error_count = 0;
  min_on = 0;
  min_off = 0;
  period = 0;
  scale = 0;
}

void wvm_dist_config(int min_on_ticks, int min_off_ticks, int period_ticks, int taps_scale) {
  min_on = zext(min_on_ticks, 5);
  min_off = zext(min_off_ticks, 5);
  period = zext(period_ticks, 9);
  scale = zext(taps_scale, 16);
}

int wvm_dist_residue(void) { return (int)residue; }

void wvm_dist_force(int force_on, int force_off, const int *high) {
  force_on_next = force_on;
  force_off_next = force_off;
  for (int n = 0; n < 8; n++) high_next[n] = high[n];
}

int wvm_dist_firing_pointer(void) { return firing; }

int wvm_dist_error_count(void) { return error_count; }

int wvm_dist_ontime(int phase) { return (int)amount[phase & 7]; }

// Row of the fine fraction table (1 to 4, 0 for no Mod) that placed one
// phase's off edge in the latest plan, plus 8 for a newest phase started
// late after a late end at S - min_off and 16 for a chain end placed from the
// late record. Testbenches
// import it over DPI to count the rows they reach.
#ifdef __cplusplus
extern "C"
#endif
int wvm_dist_row(int phase) { return row_used[phase & 7]; }

// FINE FRACTION
// Tap counts in 1/16 tap. The shift floors, also for the negative products of w.
static int64_t taps_early(int64_t fraction) { return (fraction * scale + (1 << 14)) >> 15; }

static int64_t taps_late(int64_t fraction) {
  return (((fraction - 512) * scale + (1 << 14)) >> 15) + 496;
}

// Places the off edge of a Mod amount from an on edge with the late bit,
// and returns the amount the plan delivers.
static int64_t place(int n, int64_t a, int late, int *off_tick, int *taps) {
  int64_t t = a >> 9;
  int64_t f = a & 511;
  int64_t x = taps_early(f);
  int64_t w = taps_late(f);
  int row;
  int64_t delivered = a;

  if (!late && x <= 496) {
    row = 1;
    *off_tick = (int)t;
    *taps = (int)x;
  } else if (!late) {
    row = 2;
    *off_tick = (int)(t + 1);
    *taps = 0;
    delivered = (t + 1) << 9;
  } else if (w >= 0) {
    row = 3;
    *off_tick = (int)(t + 1);
    *taps = (int)w;
  } else {
    row = 4;
    *off_tick = (int)t;
    *taps = 496;
    delivered = t << 9;
  }
  row_used[n] = row;
  return delivered;
}

// PLAN
int wvm_dist_step(int command, int count, int sublen, int switching, int restart,
                  const int *trim, int *state, int *off_tick, int *late, int *taps,
                  int *saturated, int *error) {
  int n_count = count < 1 ? 1 : count > 8 ? 8 : count;
  int64_t c = sext(command, 22);
  int64_t sf = zext(sublen, 9) * 512;
  int64_t on_f = min_on * 512;
  int64_t off_f = min_off * 512;

  for (int n = 0; n < 8; n++) {
    amount[n] = 0;
    off_tick[n] = 0;
    late[n] = 0;
    taps[n] = 0;
    row_used[n] = 0;
  }
  *saturated = 0;
  *error = 0;
  int force_on = force_on_next;
  int force_off = force_off_next;
  force_on_next = 0;
  force_off_next = 0;

  // Switching stopped. Clearing last[] too is our choice, because the notes
  // name only r, fp and st, and the pending restart hides the difference.
  if (!switching) {
    clear_plan_state();
    for (int n = 0; n < 8; n++) state[n] = n < n_count ? PH_OFF : PH_TRI;
    return 0;
  }
  if (restart) clear_plan_state();
  if (firing >= n_count) firing = 0;

  // division
  int64_t cp = c > 0 ? c : 0;
  int64_t q = sublen > 0 ? (cp >> 9) / zext(sublen, 9) : 15;
  q = q > 15 ? 15 : q;
  q = q < n_count ? q : n_count;
  int64_t m = cp - q * sf;

  // newest phase
  int newest_state = phase_state[firing];
  int64_t newest_cap = n_count == 1 ? sf - off_f : sf;
  int64_t newest_base = q > 0 ? newest_cap : (m < newest_cap ? m : newest_cap);
  int skip = newest_state != PH_ON &&
             (newest_base < on_f || (newest_state == PH_MOD && !last_position[firing]) ||
              (!force_on && !force_off && age[firing] < period));
  int before[8];
  for (int n = 0; n < 8; n++) before[n] = phase_state[n];

  // machines, trim and the fine fraction of the loop plan
  int next_state[8];
  int next_last[8];
  int loop_tick[8];
  int loop_late[8];
  int loop_taps[8];
  int64_t loop_amount[8];
  // A phase whose late end of the last position lay at S - min_off with taps
  // starts late as the newest phase of this plan.
  int start_late[8];
  int ends_late[8];
  int hint_next[8];
  int hint_set[8];
  for (int n = 0; n < 8; n++) {
    start_late[n] = !restart && next_late[n];
    ends_late[n] = 0;
    hint_next[n] = 0;
    hint_set[n] = 0;
    next_late[n] = 0;
  }
  for (int n = 0; n < 8; n++) {
    next_state[n] = PH_TRI;
    next_last[n] = 0;
    loop_tick[n] = 0;
    loop_late[n] = 0;
    loop_taps[n] = 0;
    loop_amount[n] = 0;
  }
  for (int n = 0; n < n_count; n++) {
    int position = (firing - n + n_count) % n_count;
    int ready = position == 0 || before[n] == PH_ON;
    int64_t cap = position == n_count - 1 ? sf - off_f : sf;
    int64_t a = !ready ? 0 : position < q ? cap : position == q ? (m < cap ? m : cap) : 0;
    int64_t trim_value = sext(trim[n], 19);

    if (position == 0 && skip) a = 0;
    next_state[n] = a == sf ? PH_ON : a == 0 ? PH_OFF : PH_MOD;
    next_last[n] = position == n_count - 1;
    loop_amount[n] = a;
    if (next_state[n] == PH_ON) {
      // A newest On that turns on guesses the late bit its chain end will
      // want. One that was On already continues its chain, as a chained On.
      loop_late[n] = position == 0 && before[n] != PH_ON
                         ? (start_late[n] || (hint_valid[n] ? hint[n]
                                              : (int)((((c & 511) + (trim_value & 511)) >> 8) & 1)))
                         : late_record[n];
    } else if (next_state[n] == PH_MOD) {
      int64_t low = position == 0 && before[n] != PH_ON ? on_f : 1;
      int64_t high = cap == sf ? sf - 1 : cap;
      a = clamp(a + trim_value, low, high);
      int chain_end = before[n] == PH_ON;
      loop_late[n] = chain_end ? late_record[n] : start_late[n] ? 1 : (int)((a >> 8) & 1);
      loop_amount[n] = place(n, a, loop_late[n], &loop_tick[n], &loop_taps[n]);
      row_used[n] |= chain_end ? 16 : (start_late[n] && position == 0) ? 8 : 0;
      ends_late[n] = position == n_count - 1 && loop_taps[n] != 0 && loop_tick[n] == (cap >> 9);
      if (chain_end) {
        hint_next[n] = (int)((a >> 8) & 1);
        hint_set[n] = 1;
      }
      // A forced On takes the loop's end before rounding.
      loop_tick[n] = force_on || force_off ? (int)(a >> 9) : loop_tick[n];
    }
  }


  // Forced plan of a transient event: no chain and the residue kept. A
  // forced On carries the loop's end, the whole tick of a Mod amount, tick 0
  // for Off and the late bit for On, which the output stage uses once
  // force-on has fallen. Its on edge is launched with code 0.
  if (force_on || force_off) {
    for (int n = 0; n < 8; n++) {
      state[n] = PH_TRI;
      last_position[n] = 0;
      row_used[n] = 0;
    }
    for (int n = 0; n < n_count; n++) {
      int position = (firing - n + n_count) % n_count;
      state[n] = force_off ? PH_OFF : (position == 0 || high_next[n]) ? PH_ON : PH_OFF;
      last_position[n] = position == n_count - 1;
      if (state[n] == PH_ON) {
        off_tick[n] = next_state[n] == PH_MOD ? loop_tick[n] : 0;
        late[n] = next_state[n] == PH_ON;
      }
      if (state[n] == PH_ON && ((position == 0 && before[n] != PH_ON) || before[n] == PH_OFF ||
                                before[n] == PH_TRI))
        late_record[n] = 0;
    }
    for (int n = 0; n < 8; n++) phase_state[n] = state[n];
    update_ages(n_count, before, state, zext(sublen, 9));
    firing = (firing + 1) % n_count;
    *saturated = saturated_last;
    return (int)residue;
  }

  // residue, pointer and flags
  int64_t delivered = 0;
  for (int n = 0; n < n_count; n++) delivered += loop_amount[n];
  int64_t bound = period * 2048;
  int64_t d = c - delivered;
  residue = clamp(d, -bound, bound);
  *error = d >= bound || d <= -bound;
  if (*error && error_count < 65535) error_count++;
  *saturated = residue > sf;
  saturated_last = *saturated;
  for (int n = 0; n < n_count; n++) {
    int on = n == firing && (next_state[n] == PH_ON || next_state[n] == PH_MOD) && before[n] != PH_ON;
    if (on) late_record[n] = loop_late[n];
    next_late[n] = ends_late[n];
    if (hint_set[n]) {
      hint[n] = hint_next[n];
      hint_valid[n] = 1;
    }
  }
  update_ages(n_count, before, next_state, zext(sublen, 9));
  if (!skip) firing = (firing + 1) % n_count;

  for (int n = 0; n < 8; n++) {
    phase_state[n] = next_state[n];
    last_position[n] = next_last[n];
    state[n] = next_state[n];
    amount[n] = loop_amount[n];
    if (next_state[n] == PH_ON || next_state[n] == PH_MOD) late[n] = loop_late[n];
    if (next_state[n] != PH_MOD) continue;
    off_tick[n] = loop_tick[n];
    taps[n] = loop_taps[n];
  }
  return (int)residue;
}
