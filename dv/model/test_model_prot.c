#include <stdio.h>

#include "wv_model_prot.h"

static int failures;
static int checks;
static const int no_values[12];

static void expect(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("ERROR %s\n", what);
  }
}

// One clock with the given pins and conditions, no phase high
static int step(int pins_low, int conditions, unsigned stamp) {
  return wvm_prot_clock(pins_low, conditions, 0, 0, no_values, 0, stamp, 0, 0, 0, 0);
}

// A pin low before edge e gives c = e + D + 1, Stop from c + 2, the entry
// from c + 3 and Hold from c + 4 with every phase already low.
static void stage_timing(void) {
  int state[20];
  int count[20];
  wvm_prot_reset();
  for (int e = 0; e < 20; e++) {
    state[e] = step(e >= 3 ? 1 : 0, 0, (unsigned)e);
    count[e] = wvm_prot_log_count();
  }
  // Pin low before edge 3, D = 4, so c = 8. The call at edge e passes the
  // TIMESTAMP of the clock that ends there, e here.
  expect(state[9] == WVM_PROT_RUN && state[10] == WVM_PROT_STOP, "Stop from clock c + 2");
  expect(count[10] == 0 && count[11] == 1, "entry from clock c + 3");
  expect(state[11] == WVM_PROT_STOP && state[12] == WVM_PROT_HOLD, "Hold from clock c + 4");
  int kind, phase, value;
  unsigned stamp;
  expect(wvm_prot_log_entry(0, &kind, &phase, &value, &stamp) == 1, "entry held");
  expect(kind == 6 && phase == 0 && value == 1 && stamp == 10, "entry kind, phase, pins and stamp");
}

// Two kinds on one clock are logged in ascending kind order, and the
// seventeenth entry overflows.
static void log_order(void) {
  int kind, phase, value;
  unsigned stamp;
  wvm_prot_reset();
  wvm_prot_config(0x7ff, 0, 250, 3, 1);
  for (int k = 0; k < 10; k++) step(0, 0, 0);
  step(0, (1 << 4) | (1 << 2), 10);
  for (int k = 0; k < 4; k++) step(0, 0, 0);
  expect(wvm_prot_log_count() == 2, "two entries on one clock");
  wvm_prot_log_entry(0, &kind, &phase, &value, &stamp);
  expect(kind == 2, "lower kind first");
  wvm_prot_log_entry(1, &kind, &phase, &value, &stamp);
  expect(kind == 4, "higher kind second");
  for (int k = 0; k < 15; k++) {
    step(0, 1 << 1, 0);
    step(0, 0, 0);
  }
  step(0, 0, 0);
  expect(wvm_prot_log_count() == 16 && wvm_prot_log_overflow() == 1, "full log overflows");
  expect(wvm_prot_state() == WVM_PROT_RUN, "report-only events never stop");
}

// A persistent hiccup fault restarts RETRY times, then latches.
static void hiccup(void) {
  int restarts_before;
  wvm_prot_reset();
  wvm_prot_config(0x044, 2 << 12, 1, 2, 1);
  for (int k = 0; k < 2000; k++) step(1, 0, 0);
  restarts_before = wvm_prot_restarts();
  expect(restarts_before == 2, "two restarts at RETRY 2");
  expect(wvm_prot_state() == WVM_PROT_HOLD && wvm_prot_limit_hits() == 1, "latched at the limit");
  expect((wvm_prot_reasons() & 4) != 0, "latch reason set");
  for (int k = 0; k < 10; k++) step(0, 0, 0);
  wvm_prot_clock(0, 0, 0, 0, no_values, 0, 0, 0, 1, 0, 0);
  step(0, 0, 0);
  step(0, 0, 0);
  expect(wvm_prot_state() == WVM_PROT_RUN && wvm_prot_retries() == 0, "clear releases the latch");
}

// Four periods in a row with an event of phase 2 raise the condition, a
// period without one clears the count, and a stop clears it too.
static void limit_count(void) {
  wvm_prot_reset();
  for (int p = 0; p < 3; p++) {
    wvm_prot_limit_edge(0, 1, 1, 4);
    wvm_prot_limit_edge(1 << 2, 0, 1, 4);
    wvm_prot_limit_edge(1 << 2, 0, 1, 4);
  }
  expect(wvm_prot_limit_condition() == 0, "three periods stay below a level of four");
  wvm_prot_limit_edge(0, 1, 1, 4);
  wvm_prot_limit_edge(0, 1, 1, 4);
  wvm_prot_limit_edge(1 << 2, 0, 1, 4);
  expect(wvm_prot_limit_condition() == 0, "a period without an event restarts the count");
  for (int p = 0; p < 3; p++) {
    wvm_prot_limit_edge(0, 1, 1, 4);
    wvm_prot_limit_edge(1 << 2, 0, 1, 4);
  }
  expect(wvm_prot_limit_condition() == 1 << 2, "the fourth period in a row reaches the level");
  wvm_prot_limit_edge(0, 0, 0, 4);
  expect(wvm_prot_limit_condition() == 0, "a stop clears the count");
  wvm_prot_limit_edge(1 << 5, 0, 1, 0);
  expect(wvm_prot_limit_condition() == 1 << 5, "a level of 0 acts as 1");
}

int main(void) {
  stage_timing();
  log_order();
  hiccup();
  limit_count();
  printf("INFO %d checks, %d failures\n", checks, failures);
  printf(failures == 0 && checks > 0 ? "RESULT PASS\n" : "RESULT FAIL\n");
  return 0;
}
