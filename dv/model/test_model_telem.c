#include <stdio.h>

#include "wv_model_telem.h"

static int checks;
static int failures;

static void check(long long seen, long long expected, const char *what) {
  checks++;
  if (seen != expected) {
    failures++;
    printf("ERROR %s: %lld, expected %lld\n", what, seen, expected);
  }
}

// Values worked by hand from the telemetry notes
int main(void) {
  // p = floor(floor(v * floor(i / 2)) / 128)
  check(wvm_telem_power(25600, 1280), 25600 * 640 / 128, "power of a positive sample");
  check(wvm_telem_power(25601, -3), -401, "power floors toward minus infinity");
  check(wvm_telem_power(-5, 100), 0, "v clamps at zero");
  check(wvm_telem_power(70000, 2), 511, "v clamps at 65535");

  // averages over K = 2, negative currents floor
  wvm_telem_reset();
  wvm_telem_avg_log2(1);
  check(wvm_telem_sample(100, -3, 0), 0, "first sample of a block");
  check(wvm_telem_sample(101, 0, 0), 1, "second sample publishes");
  check(wvm_telem_read(WVM_TELEM_VOUT_AVG), 100, "VOUT_AVG floor");
  check(wvm_telem_read(WVM_TELEM_IOUT_AVG), -2, "IOUT_AVG floor of -1.5");
  // prod = 100 * -2 + 101 * 0 = -200, >> 8 is -0.78, floor -1
  check(wvm_telem_read(WVM_TELEM_POUT_AVG), -1, "POUT_AVG from the full products");
  check(wvm_telem_read(WVM_TELEM_AVG_BLOCKS), 1, "AVG_BLOCKS");

  // a write that changes AVG_LOG2 drops the block, an equal one does not
  wvm_telem_sample(7, 0, 0);
  wvm_telem_avg_log2(1);
  check(wvm_telem_read(WVM_TELEM_BLOCK_SAMPLES), 1, "equal AVG_LOG2 keeps the block");
  wvm_telem_avg_log2(20);
  check(wvm_telem_read(WVM_TELEM_BLOCK_SAMPLES), 0, "changed AVG_LOG2 drops the block");

  // a sample that meets an AVG_LOG2 change goes with the discarded block
  wvm_telem_reset();
  wvm_telem_avg_log2(1);
  wvm_telem_sample(10, 0, 0);
  wvm_telem_avg_log2(0);
  check(wvm_telem_sample_sums(30, 0, 0, 0), 0, "discarded sample publishes nothing");
  check(wvm_telem_read(WVM_TELEM_VOUT_PEAK), 30, "discarded sample still reaches the extremes");
  check(wvm_telem_sample(20, 0, 0), 1, "next sample starts the new block");
  check(wvm_telem_read(WVM_TELEM_VOUT_AVG), 20, "new block holds the next sample only");

  // extremes, levels and the clear that meets a sample
  wvm_telem_reset();
  wvm_telem_levels(150, 50, 10, 1000000);
  check(wvm_telem_sample(120, 5, 0), 0, "inside every level");
  check(wvm_telem_sample(160, 12, 0), 2 | 8, "new V and I peaks past their levels");
  check(wvm_telem_sample(155, 11, 0), 0, "not a new peak");
  check(wvm_telem_sample(40, 0, 0), 4, "new minimum below the level");
  check(wvm_telem_sample(45, 1, 1), 4, "clear meets a sample, compared with the cleared values");
  check(wvm_telem_read(WVM_TELEM_VOUT_PEAK), 45, "peak restarts with the sample");
  check(wvm_telem_read(WVM_TELEM_VOUT_MIN), 45, "minimum restarts with the sample");
  check(wvm_telem_read(WVM_TELEM_IOUT_PEAK), 1, "I peak restarts");
  check(wvm_telem_read(WVM_TELEM_IOUT_MIN), 1, "I minimum restarts");
  wvm_telem_clear_peaks();
  check(wvm_telem_read(WVM_TELEM_POUT_PEAK), -(1 << 26), "cleared POUT_PEAK");
  check(wvm_telem_read(WVM_TELEM_POUT_MIN), (1 << 26) - 1, "cleared POUT_MIN");

  // energy: zero before the first sample, negative p not counted, wrap
  wvm_telem_reset();
  check(wvm_telem_energy_clock(1, 0, 0), 0, "no addition before a sample");
  check(wvm_telem_energy(), 0, "energy before a sample");
  wvm_telem_latest_power(-20);
  wvm_telem_energy_clock(1, 0, 0);
  check(wvm_telem_energy(), 0, "negative power adds nothing");
  wvm_telem_latest_power(1000);
  wvm_telem_energy_clock(1, 0, 0);
  wvm_telem_energy_clock(0, 0, 0);
  wvm_telem_energy_clock(1, 0, 1);
  check(wvm_telem_read(WVM_TELEM_ENERGY_LO), 1000, "snapshot before its clock's addition");
  check(wvm_telem_energy(), 2000, "addition only while switching");
  wvm_telem_energy_clock(1, 1, 1);
  check(wvm_telem_read(WVM_TELEM_ENERGY_LO), 2000, "snapshot before the clear of one write");
  check(wvm_telem_energy(), 0, "clear drops the addition of its clock");
  wvm_telem_energy_preset(-500LL);
  check(wvm_telem_energy_clock(1, 0, 0), 1, "carry out of bit 63");
  check(wvm_telem_energy(), 500, "low 64 bits kept");
  check(wvm_telem_read(WVM_TELEM_ENERGY_WRAP), 1, "ENERGY_WRAP set");
  wvm_telem_energy_preset(-500LL);
  check(wvm_telem_energy_clock(1, 1, 0), 0, "a clear on the wrapping clock does not wrap");
  check(wvm_telem_read(WVM_TELEM_ENERGY_WRAP), 0, "ENERGY_WRAP cleared");

  printf("INFO %d checks\n", checks);
  if (checks == 0)
    printf("RESULT FAIL no checks ran\n");
  else if (failures)
    printf("RESULT FAIL %d of %d checks\n", failures, checks);
  else
    printf("RESULT PASS\n");
  return 0;
}
