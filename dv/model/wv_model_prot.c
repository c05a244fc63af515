#include "wv_model_prot.h"

#define PHASES 8
#define KIND_PHASE_OC 0
#define KIND_TOTAL_OC 1
#define KIND_OVP 2
#define KIND_UVP 3
#define KIND_OTP 4
#define KIND_UVLO 5
#define KIND_STAGE 6
#define KIND_LIMIT 10
#define ACT_NONE 0
#define ACT_SHUTDOWN 1
#define ACT_HICCUP 2
#define ACT_LATCH 3
#define REASON_HICCUP 1
#define REASON_SHUTDOWN 2
#define REASON_LATCH 4

typedef struct {
  int kind;
  int phase;
  int value;
  unsigned stamp;
} entry_t;

// CONFIGURATION
static int enable_bits;
static int actions;
static int wait_units;
static int retry_limit;
static int deglitch;

// SEQUENCE STATE
static int state;
static int reasons;
static int retries;
static int uvlo_level;  // registered UVLO condition, enabled
static int ovp_low;
static int first;
static long wait_count;
static long good_count;
static int safe_q;
static int state_two;  // state two clocks back
static int cond_q;  // registered conditions of the kinds without phases
static int phase_oc_q;
static int limit_q;
static int stage_q;
static int armed;
static int rearm_all;  // the sequence returned to Run on the previous edge
static int armed_phase_oc;
static int armed_limit;
static int armed_stage;
static int events;
static int limit_hits;
static int restarts;

// STAGE PINS
static int sync1;
static int sync2;
static int stage_count[PHASES];
static int stage_now;

// WARNINGS, ALERT AND INTERRUPTS
static int warn_in;
static int warn_q;
static int warn_q_prev;
static int warn_bits;
static int alert;
static int irq;
static int irq_pending;  // event bits, set one edge after the decision
static int alert_clear_in;
static int warning_clear_in;
static int irq_clear_in;

// CURRENT-LIMIT COUNT
static int limit_count[PHASES];
static int limit_seen;  // an event of the phase since the latest period start
static int limit_level = 4;

// LOG
static entry_t log_entries[WVM_PROT_LOG_DEPTH];
static int log_count;
static int log_overflow;
static entry_t pending[WVM_PROT_KINDS];
static int pending_count;
static int values_q[12];

int wvm_prot_ovp(int volt, int reference, int level) { return volt > reference + (level << 4); }
int wvm_prot_uvp(int volt, int reference, int level) { return volt < reference - (level << 4); }
int wvm_prot_over(int value, int level) { return value > level; }

int wvm_prot_otp(int present, int temp, int fault_level, int release_level) {
  if (temp > fault_level) return 1;
  if (temp < release_level) return 0;
  return present;
}

int wvm_prot_uvlo(int present, int vin, int fall_level, int rise_level) {
  if (vin < fall_level) return 1;
  if (vin > rise_level) return 0;
  return present;
}

static int sign16(int value) { return (int)(short)(value & 0xffff); }
static int sat16(int value) { return value > 32767 ? 32767 : (value < -32768 ? -32768 : value); }

int wvm_prot_value_total(int total) { return sat16(total >> 3); }
int wvm_prot_value_volt(int volt) { return sat16(volt >> 2); }

void wvm_prot_reset(void) {
  enable_bits = 0x044;
  actions = 0x3000;
  wait_units = 250;
  retry_limit = 3;
  deglitch = 4;
  state = WVM_PROT_RUN;
  reasons = 0;
  retries = 0;
  uvlo_level = 0;
  ovp_low = 0;
  first = 0;
  wait_count = 0;
  good_count = 0;
  safe_q = 0;
  state_two = WVM_PROT_RUN;
  cond_q = 0;
  phase_oc_q = 0;
  limit_q = 0;
  stage_q = 0;
  armed = (1 << WVM_PROT_KINDS) - 1;
  rearm_all = 0;
  armed_phase_oc = 0xff;
  armed_limit = 0xff;
  armed_stage = 0xff;
  events = 0;
  limit_hits = 0;
  restarts = 0;
  sync1 = 0;
  sync2 = 0;
  stage_now = 0;
  for (int n = 0; n < PHASES; n++) stage_count[n] = 0;
  log_count = 0;
  log_overflow = 0;
  pending_count = 0;
  warn_in = 0;
  warn_q = 0;
  warn_q_prev = 0;
  warn_bits = 0;
  alert = 0;
  irq = 0;
  irq_pending = 0;
  alert_clear_in = 0;
  warning_clear_in = 0;
  irq_clear_in = 0;
  for (int k = 0; k < 12; k++) values_q[k] = 0;
  for (int n = 0; n < PHASES; n++) limit_count[n] = 0;
  limit_seen = 0;
  limit_level = 4;
}

int wvm_prot_limit_condition(void) {
  int level = limit_level == 0 ? 1 : limit_level;
  int mask = 0;
  for (int n = 0; n < PHASES; n++)
    if (limit_count[n] >= level) mask |= 1 << n;
  return mask;
}

// A period start without an event of the phase since the previous one
// clears its count, and the first event of a period adds one. The count
// stops at 15, above every level.
void wvm_prot_limit_edge(int events, int period_start, int switching, int level) {
  limit_level = level & 0xf;
  if (!switching) {
    for (int n = 0; n < PHASES; n++) limit_count[n] = 0;
    limit_seen = 0;
    return;
  }
  if (period_start) {
    for (int n = 0; n < PHASES; n++)
      if (!(limit_seen & (1 << n))) limit_count[n] = 0;
    limit_seen = 0;
  }
  for (int n = 0; n < PHASES; n++) {
    if ((events & (1 << n)) && !(limit_seen & (1 << n))) {
      if (limit_count[n] < 15) limit_count[n]++;
      limit_seen |= 1 << n;
    }
  }
}

void wvm_prot_config(int enable, int action, int hiccup_wait, int retry, int glitch) {
  enable_bits = enable & 0x7ff;
  actions = action;
  wait_units = hiccup_wait & 0xffff;
  retry_limit = retry & 0xf;
  deglitch = glitch & 0xff;
}

static int action_of(int kind) { return (actions >> (2 * kind)) & 3; }
static int enabled(int kind) { return (enable_bits >> kind) & 1; }

static int lowest(int mask) {
  for (int n = 0; n < PHASES; n++)
    if (mask & (1 << n)) return n;
  return 0;
}

static int entry_value(int kind, int phase, int stage_pins) {
  switch (kind) {
    case KIND_PHASE_OC:
    case KIND_LIMIT: return sign16(values_q[phase]);
    case KIND_TOTAL_OC: return sign16(wvm_prot_value_total(values_q[8]));
    case KIND_OVP:
    case KIND_UVP: return sign16(wvm_prot_value_volt(values_q[9]));
    case KIND_OTP: return values_q[10];
    case KIND_UVLO: return values_q[11];
    case KIND_STAGE: return stage_pins;
    default: return 0;
  }
}

static void add_reason(int action) {
  if (action == ACT_HICCUP) reasons |= REASON_HICCUP;
  if (action == ACT_SHUTDOWN) reasons |= REASON_SHUTDOWN;
  if (action == ACT_LATCH) reasons |= REASON_LATCH;
}

void wvm_prot_side(int warnings, int alert_clear, int warning_clear, int irq_clear) {
  warn_in = warnings & 0x1f;
  alert_clear_in = alert_clear;
  warning_clear_in = warning_clear;
  irq_clear_in = irq_clear & 0xff;
}

int wvm_prot_clock(int pins_low, int conditions, int phase_oc, int limit, const int *values,
                   int any_high, unsigned stamp, int good, int clear, int enable_low,
                   int log_clear) {
  int state_before = state;
  int reasons_before = reasons;

  // The pins of the clock that ends here show the output stage of the clock
  // before, so safe in that clock comes from these pins and the state then.
  safe_q = !any_high && state_two != WVM_PROT_RUN;
  state_two = state;
  long wait_total = (long)(wait_units == 0 ? 1 : wait_units) * 256;

  // software clears, which a set on the same edge overrides
  irq &= ~irq_clear_in;
  if (alert_clear_in) alert = 0;
  if (warning_clear_in) warn_bits = 0;

  // log writes and interrupt bits of the events decided a clock ago, after
  // a clear on this edge
  if (log_clear) {
    log_count = 0;
    log_overflow = 0;
  }
  for (int e = 0; e < pending_count; e++) {
    if (log_count < WVM_PROT_LOG_DEPTH) {
      log_entries[log_count++] = pending[e];
    } else {
      log_overflow = 1;
      irq |= 1 << 6;
    }
  }
  pending_count = 0;
  irq |= irq_pending;
  irq_pending = 0;

  // warnings that rose in the clock that ends here
  {
    int rose = warn_q & ~warn_q_prev & enable_bits & 0x1f;
    if (rose) {
      warn_bits |= rose;
      alert = 1;
      irq |= 1 << 1;
    }
  }

  // events decided in the clock that ends here
  int event_mask = 0;
  int event_phase[WVM_PROT_KINDS] = {0};
  int stage_pins = 0;  // pins that raise the stage event
  for (int k = 0; k < WVM_PROT_KINDS; k++) {
    if (!enabled(k)) continue;
    if (k == KIND_PHASE_OC || k == KIND_LIMIT || k == KIND_STAGE) {
      int present = k == KIND_PHASE_OC ? phase_oc_q : (k == KIND_LIMIT ? limit_q : stage_q);
      int *arm = k == KIND_PHASE_OC ? &armed_phase_oc
                                    : (k == KIND_LIMIT ? &armed_limit : &armed_stage);
      int qualify = present & *arm & 0xff;
      if (qualify) {
        event_mask |= 1 << k;
        event_phase[k] = lowest(qualify);
        *arm &= ~qualify;
        if (k == KIND_STAGE) stage_pins = qualify;
      }
    } else if (((cond_q >> k) & 1) && ((armed >> k) & 1)) {
      event_mask |= 1 << k;
      armed &= ~(1 << k);
    }
  }

  // rearm where the condition is absent
  for (int k = 0; k < WVM_PROT_KINDS; k++)
    if (!((cond_q >> k) & 1)) armed |= 1 << k;
  armed_phase_oc |= ~phase_oc_q & 0xff;
  armed_limit |= ~limit_q & 0xff;
  armed_stage |= ~stage_q & 0xff;

  // entries in ascending kind order, written on the next edge
  for (int k = 0; k < WVM_PROT_KINDS; k++) {
    if (!(event_mask & (1 << k))) continue;
    pending[pending_count].kind = k;
    pending[pending_count].phase = event_phase[k];
    pending[pending_count].value = entry_value(k, event_phase[k], stage_pins);
    pending[pending_count].stamp = stamp;
    pending_count++;
    events++;
    alert = 1;
    irq_pending |= 1 << 0;
  }

  // software requests
  if (clear && (state == WVM_PROT_WAIT || state == WVM_PROT_HOLD)) {
    reasons = 0;
    retries = 0;
  }
  if (enable_low && (state == WVM_PROT_WAIT || state == WVM_PROT_HOLD)) {
    reasons &= ~REASON_SHUTDOWN;
    retries = 0;
  }

  // reasons from the events with an action
  int start_kind = -1;
  for (int k = 0; k < WVM_PROT_KINDS; k++) {
    int action;
    if (!(event_mask & (1 << k)) || k == KIND_UVLO) continue;
    action = action_of(k);
    if (action == ACT_NONE) continue;
    if (start_kind < 0) start_kind = k;
    if (action == ACT_HICCUP && (state == WVM_PROT_WAIT || state == WVM_PROT_HOLD)) continue;
    add_reason(action);
    if (k == KIND_OVP) ovp_low = 1;
  }
  if ((event_mask & (1 << KIND_UVLO)) && start_kind < 0) start_kind = KIND_UVLO;

  // sequence
  switch (state) {
    case WVM_PROT_RUN:
      if (reasons || uvlo_level) {
        state = WVM_PROT_STOP;
        if (start_kind >= 0)
          first = start_kind | (event_phase[start_kind] << 4);
        else
          first = KIND_UVLO;
      }
      break;
    case WVM_PROT_STOP:
      if (safe_q) {
        if ((reasons & REASON_HICCUP) && retries >= retry_limit) {
          reasons = (reasons & ~REASON_HICCUP) | REASON_LATCH;
          limit_hits++;
          irq |= 1 << 7;
        }
        if (reasons & (REASON_LATCH | REASON_SHUTDOWN))
          state = WVM_PROT_HOLD;
        else if (reasons & REASON_HICCUP) {
          state = WVM_PROT_WAIT;
          wait_count = 0;
        } else
          state = WVM_PROT_HOLD;
      }
      break;
    case WVM_PROT_WAIT:
      wait_count++;
      if (reasons & (REASON_LATCH | REASON_SHUTDOWN)) {
        state = WVM_PROT_HOLD;
      } else if (wait_count >= wait_total) {
        reasons &= ~REASON_HICCUP;
        retries++;
        restarts++;
        irq |= 1 << 3;
        state = uvlo_level ? WVM_PROT_HOLD : WVM_PROT_RUN;
      }
      break;
    default:
      // decided on the reasons held at the start of the clock that ends
      // here, and kept by a Latch or Shutdown event of that clock
      if (!reasons_before && !uvlo_level && !(reasons & (REASON_LATCH | REASON_SHUTDOWN)))
        state = WVM_PROT_RUN;
      break;
  }
  if (!reasons) ovp_low = 0;
  if (state == WVM_PROT_HOLD && state_before != WVM_PROT_HOLD) irq |= 1 << 2;
  // A condition still present at the return to Run raises its new event in
  // the clock after the return, so the flags are set one edge later.
  if (rearm_all) {
    armed = (1 << WVM_PROT_KINDS) - 1;
    armed_phase_oc = 0xff;
    armed_limit = 0xff;
    armed_stage = 0xff;
  }
  rearm_all = state == WVM_PROT_RUN && state_before != WVM_PROT_RUN;

  // retry count clears after power good has held for the wait in Run
  if (state_before == WVM_PROT_RUN && good) {
    good_count++;
    if (good_count >= wait_total) retries = 0;
  } else {
    good_count = 0;
  }

  // register the inputs of the clock that ends here
  stage_q = stage_now;
  cond_q = conditions & ~((1 << KIND_PHASE_OC) | (1 << KIND_LIMIT) | (1 << KIND_STAGE));
  if (stage_q) cond_q |= 1 << KIND_STAGE;
  if (phase_oc) cond_q |= 1 << KIND_PHASE_OC;
  if (limit) cond_q |= 1 << KIND_LIMIT;
  phase_oc_q = phase_oc & 0xff;
  limit_q = limit & 0xff;
  {
    int uvlo_next = enabled(KIND_UVLO) && ((conditions >> KIND_UVLO) & 1);
    if (uvlo_next && !uvlo_level) irq |= 1 << 4;
    if (!uvlo_next && uvlo_level) irq |= 1 << 5;
    uvlo_level = uvlo_next;
  }
  warn_q_prev = warn_q;
  warn_q = warn_in;
  for (int k = 0; k < 12; k++) values_q[k] = values[k];

  // deglitched stage pins in the clock that starts here
  for (int n = 0; n < PHASES; n++) {
    if (sync2 & (1 << n)) {
      if (stage_count[n] < 255) stage_count[n]++;
    } else {
      stage_count[n] = 0;
    }
    if (stage_count[n] >= (deglitch == 0 ? 1 : deglitch))
      stage_now |= 1 << n;
    else
      stage_now &= ~(1 << n);
  }
  sync2 = sync1;
  sync1 = pins_low & 0xff;
  return state;
}

int wvm_prot_state(void) { return state; }
int wvm_prot_reasons(void) { return reasons; }
int wvm_prot_retries(void) { return retries; }
int wvm_prot_uvlo_held(void) { return uvlo_level; }
int wvm_prot_ovp_low(void) { return ovp_low; }
int wvm_prot_first(void) { return first; }
int wvm_prot_stage_pins(void) { return stage_now; }
int wvm_prot_events(void) { return events; }
int wvm_prot_limit_hits(void) { return limit_hits; }
int wvm_prot_restarts(void) { return restarts; }
int wvm_prot_alert(void) { return alert; }
int wvm_prot_warning_bits(void) { return warn_bits; }
int wvm_prot_irq(void) { return irq; }
int wvm_prot_log_count(void) { return log_count; }
int wvm_prot_log_overflow(void) { return log_overflow; }

int wvm_prot_log_entry(int index, int *kind, int *phase, int *value, unsigned *stamp) {
  if (index < 0 || index >= log_count) return 0;
  *kind = log_entries[index].kind;
  *phase = log_entries[index].phase;
  *value = log_entries[index].value;
  *stamp = log_entries[index].stamp;
  return 1;
}
