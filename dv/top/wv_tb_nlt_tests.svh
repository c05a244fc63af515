// PIN EDGES AND STEP RESPONSE
// Shared with the phase-manager tests.
logic [NumPhases-1:0] nlt_pwm_seen;
always @(posedge clk) nlt_pwm_seen <= pwm;

// Vout after a load step, every tick. Recovery is the last tick at which
// Vout lies outside 2 mV of its mean over the final 32 periods.
real nlt_trace[$];
bit nlt_trace_on = 0;
always @(posedge clk) if (nlt_trace_on) nlt_trace.push_back(power.vout);

task automatic step_response(input real from_amps, input real to_amps, input int record_ticks,
                             output real peak_mv, output real recovery_ticks);
  real final_mean;
  real deviation;
  int last_out;
  power.wvp_set_load(from_amps);
  ticks(30000);
  nlt_trace.delete();
  nlt_trace_on = 1;
  power.wvp_ramp_load(to_amps, 1.0);
  ticks(record_ticks);
  nlt_trace_on = 0;
  final_mean = 0.0;
  for (int k = nlt_trace.size() - 32 * int'(staged.period); k < nlt_trace.size(); k++)
    final_mean += nlt_trace[k];
  final_mean /= real'(32 * int'(staged.period));
  peak_mv = 0.0;
  last_out = 0;
  foreach (nlt_trace[k]) begin
    deviation = (nlt_trace[k] - final_mean) * 1.0e3;
    deviation = deviation < 0.0 ? -deviation : deviation;
    if (deviation > peak_mv) peak_mv = deviation;
    if (deviation > 2.0) last_out = k;
  end
  recovery_ticks = real'(last_out);
endtask

// The window addresses of the transient path are declared in tb_top.

// The pin monitors skip alignment and conservation while a force level is
// up, and the scoreboard plans forced tokens and freezes ripple learning.
always_comb begin
  inv.event_active = dut.nlt_force_on | dut.nlt_force_off;
  sb.force_on_now = dut.nlt_force_on;
  sb.force_off_now = dut.nlt_force_off;
  sb.high_now = dut.dpwm_dist_high;
  sb.freeze_now = dut.nlt_active;
end

// EVENT RECORDER
// Compensator outputs around each release, rises under force-off, and the
// first on edge after an event start. Whether u follows the held
// integrator exactly at release is the scoreboard's bit-exact check, and the
// largest change of u across a release is reported beside it.
bit nlt_watch = 0;
int nlt_u_last;  // latest u
int nlt_u_last_held;  // latest u of a held token
int nlt_u_motion;  // largest step between held tokens of the latest event
int nlt_watch_step_max;  // largest step of u from the last held token to the first free one
int nlt_watch_releases;
bit nlt_in_event;
int nlt_rises_under_force_off;
longint nlt_event_start;
longint nlt_first_rise;  // first on edge at the pins after the latest event start
bit nlt_force_seen;
int nlt_events_shown = 0;
int nlt_short_shown = 0;
longint nlt_last_rise[NumPhases];
bit nlt_force_off_seen;
bit nlt_force_off_seen2;

always @(posedge clk) begin
  if (nlt_watch) begin
    if (dut.comp_comb_utok.valid) begin
      int u;
      int step;
      u = int'(dut.comp_comb_utok.ontime);
      if (dut.comp_comb_utok.tag.hold) begin
        if (nlt_in_event) begin
          step = u - nlt_u_last_held;
          step = step < 0 ? -step : step;
          if (step > nlt_u_motion) nlt_u_motion = step;
        end else begin
          nlt_u_motion = 0;
        end
        nlt_in_event = 1;
        nlt_u_last_held = u;
      end else if (nlt_in_event) begin
        step = u - nlt_u_last_held;
        step = step < 0 ? -step : step;
        nlt_watch_releases++;
        if (step > nlt_watch_step_max) nlt_watch_step_max = step;
        nlt_in_event = 0;
      end
      nlt_u_last = u;
    end
    if (dut.nlt_force_on && nlt_event_start < 0) nlt_event_start = cycles;
    if ((dut.nlt_force_on || dut.nlt_force_off) && !nlt_force_seen && nlt_events_shown++ < 4)
      $display("INFO %0t force level %0d%0d starts", $time, dut.nlt_force_on, dut.nlt_force_off);
    nlt_force_seen = dut.nlt_force_on || dut.nlt_force_off;
    for (int n = 0; n < NumPhases; n++) begin
      if (pwm[n] === 1'b1 && nlt_pwm_seen[n] !== 1'b1) begin
        if (cycles - nlt_last_rise[n] < longint'(staged.period) && nlt_short_shown++ < 4)
          $display("INFO %0t phase %0d on again after %0d ticks: force-on %0d force-off %0d active %0d lockout %0d tick %0d",
                   $time, n, cycles - nlt_last_rise[n], dut.nlt_force_on, dut.nlt_force_off,
                   dut.nlt_active, dut.nlt_lockout, dut.tb_tick);
        nlt_last_rise[n] = cycles;
        // The edge was launched a clock ago. Force-off must have been up for
        // the clock before that too, its first clock, in which the stage
        // decides.
        if (dut.nlt_force_off && nlt_force_off_seen && nlt_force_off_seen2) begin
          nlt_rises_under_force_off++;
          if (nlt_rises_under_force_off <= 3)
            $display("INFO %0t phase %0d turned on with force-off up for three clocks, tick %0d",
                     $time, n, dut.tb_tick);
        end
        if (nlt_event_start >= 0 && nlt_first_rise < 0) nlt_first_rise = cycles;
      end
    end
    nlt_force_off_seen2 = nlt_force_off_seen;
    nlt_force_off_seen = dut.nlt_force_off;
  end
end

function automatic void nlt_clear();
  nlt_watch_releases = 0;
  nlt_watch_step_max = 0;
  nlt_in_event = 0;
  nlt_u_motion = 0;
  nlt_rises_under_force_off = 0;
  nlt_event_start = -1;
  nlt_first_rise = -1;
endfunction

// under_threshold and over_threshold in ADC LSB, 0 turns a direction off
task automatic nlt_config(input int under_threshold, input int over_threshold,
                          input int release_level, input int max_ticks, input int lockout);
  reg_write(AddrNltUnder, nlt_level_word(.release_value(release_level),
                                         .threshold(under_threshold)));
  reg_write(AddrNltOver, nlt_level_word(.release_value(release_level),
                                        .threshold(over_threshold)));
  reg_write(AddrNltTime, nlt_time_word(.over_max(max_ticks), .under_max(max_ticks)));
  reg_write(AddrNltLockout, lockout & NltLockoutMask);
  reg_write(AddrNltCtrl, nlt_ctrl_word(.over_en(over_threshold > 0),
                                       .under_en(under_threshold > 0)));
  apply_and_wait();
endtask


// RECOMMENDED SETTINGS
// Thresholds and release levels in ADC LSB, times in clocks, count in
// samples minus one. doc/transient.rst gives the same table.
typedef struct {
  int under_threshold;
  int under_release;
  int under_max;
  int over_threshold;
  int over_release;
  int over_max;
  int lockout;
  int count;
} nlt_setting_t;

function automatic nlt_setting_t nlt_recommended(input int count, input int period);
  nlt_setting_t setting;
  setting.under_threshold = 40;
  setting.under_release = 10;
  setting.under_max = (period > 64 && count == 8) ? 64 : 40;
  setting.over_threshold = 40;
  setting.over_release = 10;
  setting.over_max = (period == 64 && count == 5) ? 128 : 256;
  setting.lockout = 4095;
  setting.count = 0;
  return setting;
endfunction

// A run can try other settings from the command line
function automatic nlt_setting_t nlt_setting_args(input nlt_setting_t setting);
  void'($value$plusargs("nlt_under_threshold=%d", setting.under_threshold));
  void'($value$plusargs("nlt_under_release=%d", setting.under_release));
  void'($value$plusargs("nlt_under_max=%d", setting.under_max));
  void'($value$plusargs("nlt_over_threshold=%d", setting.over_threshold));
  void'($value$plusargs("nlt_over_release=%d", setting.over_release));
  void'($value$plusargs("nlt_over_max=%d", setting.over_max));
  void'($value$plusargs("nlt_lockout=%d", setting.lockout));
  void'($value$plusargs("nlt_samples=%d", setting.count));
  return setting;
endfunction

task automatic nlt_apply(input nlt_setting_t setting);
  reg_write(AddrNltUnder, nlt_level_word(.release_value(setting.under_release),
                                         .threshold(setting.under_threshold)));
  reg_write(AddrNltOver, nlt_level_word(.release_value(setting.over_release),
                                        .threshold(setting.over_threshold)));
  reg_write(AddrNltTime, nlt_time_word(.over_max(setting.over_max), .under_max(setting.under_max)));
  reg_write(AddrNltLockout, setting.lockout & NltLockoutMask);
  reg_write(AddrNltCtrl, nlt_ctrl_word(.over_en(1), .under_en(1), .over_count(setting.count),
                                       .under_count(setting.count)));
  apply_and_wait();
endtask

// STEP AND RECOVERY
// The deviation is that of Vout itself from its mean over the final 32
// periods. Recovery is the last tick at which the mean of Vout over the
// period ending there lies more than 2 mV from that final mean, so the
// switching ripple does not count.
bit nlt_active_seen;

typedef struct {
  real peak_mv;
  real recovery_ticks;
  int under_events;
  int over_events;
} nlt_edge_t;

task automatic load_edge(input real to_amps, input int record_ticks, output nlt_edge_t result);
  logic [31:0] under_before;
  logic [31:0] over_before;
  logic [31:0] under_after;
  logic [31:0] over_after;
  int period;
  real final_mean;
  real deviation;
  real window;
  int last_out;
  period = int'(staged.period);
  reg_read(AddrNltUnderEvents, under_before);
  reg_read(AddrNltOverEvents, over_before);
  nlt_trace.delete();
  nlt_trace_on = 1;
  power.wvp_ramp_load(to_amps, 1.0);
  ticks(record_ticks);
  nlt_trace_on = 0;
  reg_read(AddrNltUnderEvents, under_after);
  reg_read(AddrNltOverEvents, over_after);
  result.under_events = int'(under_after[15:0]) - int'(under_before[15:0]);
  result.over_events = int'(over_after[15:0]) - int'(over_before[15:0]);

  final_mean = 0.0;
  for (int k = nlt_trace.size() - 32 * period; k < nlt_trace.size(); k++)
    final_mean += nlt_trace[k];
  final_mean /= real'(32 * period);
  result.peak_mv = 0.0;
  foreach (nlt_trace[k]) begin
    deviation = (nlt_trace[k] - final_mean) * 1.0e3;
    deviation = deviation < 0.0 ? -deviation : deviation;
    if (deviation > result.peak_mv) result.peak_mv = deviation;
  end

  window = 0.0;
  last_out = 0;
  foreach (nlt_trace[k]) begin
    window += nlt_trace[k];
    if (k >= period) window -= nlt_trace[k-period];
    if (k >= period - 1) begin
      deviation = (window / real'(period) - final_mean) * 1.0e3;
      if (deviation > 2.0 || deviation < -2.0) last_out = k;
    end
  end
  result.recovery_ticks = real'(last_out);

  // Per-period trace for tuning runs
  if ($test$plusargs("nlt_dump")) begin
    for (int k = 0; k + period <= nlt_trace.size(); k += period) begin
      real low;
      real high;
      window = 0.0;
      low = nlt_trace[k];
      high = nlt_trace[k];
      for (int j = k; j < k + period; j++) begin
        window += nlt_trace[j];
        if (nlt_trace[j] < low) low = nlt_trace[j];
        if (nlt_trace[j] > high) high = nlt_trace[j];
      end
      $display("TRACE %0d mean %0.2f low %0.2f high %0.2f", k,
               (window / real'(period) - final_mean) * 1.0e3, (low - final_mean) * 1.0e3,
               (high - final_mean) * 1.0e3);
    end
  end
endtask

always @(posedge clk) begin
  if (nlt_trace_on && $test$plusargs("nlt_dump") && dut.nlt_active != nlt_active_seen)
    $display("TRACE event %s at %0d", dut.nlt_active ? "start" : "end", nlt_trace.size());
  nlt_active_seen = dut.nlt_active;
end

// LOAD STEPS AT EVERY N, PATH ON AND OFF
// 2 A to 22 A per phase and back, with the recommended settings and both
// directions enabled. With the path on, neither the deepest deviation nor
// the recovery may be worse than with it off, and both must be smaller at
// N = 1, 4 and 8. Every load edge must start exactly one event in its own
// direction and none in the other, so the hand-back starts none.
task automatic nlt_steps(input int period);
  nlt_edge_t edge_result[2][2];  // [path][0 step, 1 release]
  nlt_setting_t setting;
  int first_count;
  int last_count;
  int only_path;
  int record_ticks;
  int release_steps;
  string edge_name[2] = '{"step", "release"};
  bit better_needed;
  first_count = 1;
  last_count = 8;
  only_path = -1;
  if ($value$plusargs("nlt_case_count=%d", first_count)) last_count = first_count;
  void'($value$plusargs("nlt_case_path=%d", only_path));
  record_ticks = period == 64 ? 300 * 64 : 200 * period;
  release_steps = 0;
  for (int count = first_count; count <= last_count; count++) begin
    setting = nlt_setting_args(nlt_recommended(count, period));
    for (int path = 0; path < 2; path++) begin
      if (only_path >= 0 && path != only_path) continue;
      // Both paths run on the same draw of inductor and DCR mismatch
      void'($urandom(32'(1000 * count + period)));
      start_case(count, period, 12.0, 25600, 0);
      invariants_on();
      nlt_clear();
      power.wvp_set_load(2.0 * count);
      ticks(30000);
      if (path == 1) nlt_apply(setting);
      nlt_watch = 1;
      load_edge(22.0 * count, record_ticks, edge_result[path][0]);
      load_edge(2.0 * count, record_ticks, edge_result[path][1]);
      nlt_watch = 0;
      if (nlt_watch_step_max > release_steps) release_steps = nlt_watch_step_max;
      for (int e = 0; e < 2; e++) begin
        $display("INFO load %s n=%0d p=%0d path %s: %0.2f mV, recovery %0.0f ticks, events %0d under %0d over",
                 edge_name[e], count, period, path ? "on" : "off", edge_result[path][e].peak_mv,
                 edge_result[path][e].recovery_ticks, edge_result[path][e].under_events,
                 edge_result[path][e].over_events);
      end
      $display("INFO n=%0d p=%0d path %s: releases %0d, largest u step at release %0d", count,
               period, path ? "on" : "off", nlt_watch_releases, nlt_watch_step_max);
      expect_true(nlt_rises_under_force_off == 0, $sformatf(
                  "n=%0d p=%0d %0d on edges under force-off", count, period,
                  nlt_rises_under_force_off));
      if (path == 1) begin
        expect_true(edge_result[1][0].under_events == 1 && edge_result[1][0].over_events == 0,
                    $sformatf("n=%0d p=%0d load step: %0d undershoot and %0d overshoot events",
                              count, period, edge_result[1][0].under_events,
                              edge_result[1][0].over_events));
        expect_true(edge_result[1][1].over_events == 1 && edge_result[1][1].under_events == 0,
                    $sformatf("n=%0d p=%0d load release: %0d undershoot and %0d overshoot events",
                              count, period, edge_result[1][1].under_events,
                              edge_result[1][1].over_events));
      end else begin
        expect_true(edge_result[0][0].under_events + edge_result[0][0].over_events +
                    edge_result[0][1].under_events + edge_result[0][1].over_events == 0,
                    $sformatf("n=%0d p=%0d events with the path off", count, period));
      end
      invariants_report($sformatf("load steps n=%0d p=%0d path %s", count, period,
                                  path ? "on" : "off"));
      inv.enable = 0;
    end
    if (only_path >= 0) begin
      expect_true(0, "a run of one path compares nothing");
      continue;
    end
    better_needed = count == 1 || count == 4 || count == 8;
    for (int e = 0; e < 2; e++) begin
      real on_mv;
      real off_mv;
      real on_ticks;
      real off_ticks;
      on_mv = edge_result[1][e].peak_mv;
      off_mv = edge_result[0][e].peak_mv;
      on_ticks = edge_result[1][e].recovery_ticks;
      off_ticks = edge_result[0][e].recovery_ticks;
      measure($sformatf("%s_peak_mV", edge_name[e]), $sformatf(
              "n=%0d p=%0d path on, off %0.2f", count, period, off_mv), on_mv, off_mv,
              better_needed ? on_mv < off_mv : on_mv <= off_mv);
      measure($sformatf("%s_recovery_ticks", edge_name[e]), $sformatf(
              "n=%0d p=%0d path on, off %0.0f", count, period, off_ticks), on_ticks, off_ticks,
              better_needed ? on_ticks < off_ticks : on_ticks <= off_ticks);
    end
  end
  $display("INFO p=%0d largest u step at release %0d", period, release_steps);
endtask

// LOAD STEPS AT N = 2, 4 AND 8 WITH THE SETTLED MEAN
// One load step up and back per N at P = 64 with the recommended settings,
// path off and then on over the same draw of phase mismatch. Besides the
// deviation and recovery rule of the load-step test, the mean must settle
// within 0.5 mV with no further event, every forced plan must keep the
// residue and have no Mod phase, and u must not step at a release by more
// than it moves between the tokens of an event.
task automatic transient_case(input int count, input real low_amps, input real high_amps);
  nlt_edge_t edge_result[2][2];  // [path][0 step, 1 release]
  nlt_setting_t setting;
  real dip[2];
  real peak[2];
  real mean_mv;
  real expected;
  logic [31:0] under_events;
  logic [31:0] over_events;
  logic [31:0] under_settled;
  logic [31:0] over_settled;
  string edge_name[2] = '{"step", "release"};
  bit better_needed;
  setting = nlt_setting_args(nlt_recommended(count, 64));
  for (int path = 0; path < 2; path++) begin
    void'($urandom(32'(2000 * count + 64)));
    start_case(count, 64, 12.0, 25600, RippleAtReset);
    invariants_on();
    nlt_clear();
    power.wvp_set_load(low_amps);
    ticks(30000);
    if (path == 1) nlt_apply(setting);
    nlt_watch = 1;
    power.clear_measurements();
    load_edge(high_amps, 300 * 64, edge_result[path][0]);
    dip[path] = power.wvp_stats_min();
    ticks(20000);

    // settled: no event and the mean on target
    reg_read(AddrNltUnderEvents, under_settled);
    reg_read(AddrNltOverEvents, over_settled);
    power.clear_measurements();
    ticks(20000);
    expected = real'(staged.target) / 16.0 * VoltsPerLsb;
    mean_mv = (power.wvp_stats_mean() - expected) * 1.0e3;
    reg_read(AddrNltUnderEvents, under_events);
    reg_read(AddrNltOverEvents, over_events);
    expect_true(under_events == under_settled && over_events == over_settled, $sformatf(
                "n=%0d %0d events in the settled window", count,
                under_events + over_events - under_settled - over_settled));
    power.clear_measurements();
    load_edge(low_amps, 300 * 64, edge_result[path][1]);
    peak[path] = power.wvp_stats_max();
    nlt_watch = 0;
    $display("INFO transient n=%0d path %s: dip %0.2f mV, peak %0.2f mV, mean after step %0.3f mV",
             count, path ? "on" : "off", (dip[path] - expected) * 1.0e3,
             (peak[path] - expected) * 1.0e3, mean_mv);
    for (int e = 0; e < 2; e++) begin
      $display("INFO transient %s n=%0d path %s: %0.2f mV, recovery %0.0f ticks, events %0d under %0d over",
               edge_name[e], count, path ? "on" : "off", edge_result[path][e].peak_mv,
               edge_result[path][e].recovery_ticks, edge_result[path][e].under_events,
               edge_result[path][e].over_events);
    end
    expect_true(nlt_rises_under_force_off == 0, $sformatf(
                "n=%0d %0d on edges under force-off", count, nlt_rises_under_force_off));
    if (path == 1) begin
      expect_true(edge_result[1][0].under_events == 1 && edge_result[1][0].over_events == 0,
                  $sformatf("n=%0d load step: %0d undershoot and %0d overshoot events", count,
                            edge_result[1][0].under_events, edge_result[1][0].over_events));
      expect_true(edge_result[1][1].over_events == 1 && edge_result[1][1].under_events == 0,
                  $sformatf("n=%0d load release: %0d undershoot and %0d overshoot events", count,
                            edge_result[1][1].under_events, edge_result[1][1].over_events));
      measure("dc_error_mV", $sformatf("after transient events n=%0d", count), mean_mv, 0.5,
              mean_mv <= 0.5 && mean_mv >= -0.5);
    end else begin
      expect_true(edge_result[0][0].under_events + edge_result[0][0].over_events +
                  edge_result[0][1].under_events + edge_result[0][1].over_events == 0,
                  $sformatf("n=%0d events with the path off", count));
    end
    invariants_report($sformatf("transient n=%0d path %s", count, path ? "on" : "off"));
    inv.enable = 0;
  end
  measure("undershoot_mV", $sformatf("n=%0d path on, off %0.2f", count, (expected - dip[0]) * 1.0e3),
          (expected - dip[1]) * 1.0e3, (expected - dip[0]) * 1.0e3, dip[1] >= dip[0]);
  measure("overshoot_mV", $sformatf("n=%0d path on, off %0.2f", count, (peak[0] - expected) * 1.0e3),
          (peak[1] - expected) * 1.0e3, (peak[0] - expected) * 1.0e3, peak[1] <= peak[0]);
  better_needed = count == 1 || count == 4 || count == 8;
  for (int e = 0; e < 2; e++) begin
    real on_mv;
    real off_mv;
    real on_ticks;
    real off_ticks;
    on_mv = edge_result[1][e].peak_mv;
    off_mv = edge_result[0][e].peak_mv;
    on_ticks = edge_result[1][e].recovery_ticks;
    off_ticks = edge_result[0][e].recovery_ticks;
    measure($sformatf("%s_peak_mV", edge_name[e]), $sformatf(
            "n=%0d p=64 path on, off %0.2f", count, off_mv), on_mv, off_mv,
            better_needed ? on_mv < off_mv : on_mv <= off_mv);
    measure($sformatf("%s_recovery_ticks", edge_name[e]), $sformatf(
            "n=%0d p=64 path on, off %0.0f", count, off_ticks), on_ticks, off_ticks,
            better_needed ? on_ticks < off_ticks : on_ticks <= off_ticks);
  end
endtask

task automatic test_transient();
  int count;
  real low_amps;
  real high_amps;
  low_amps = 2.0;
  high_amps = 40.0;
  nlt_forced_tokens = 0;
  nlt_residue_moves = 0;
  nlt_bad_plans = 0;
  nlt_releases = 0;
  nlt_release_step_max = 0;
  nlt_event_step_max = 0;
  // single case from the command line
  if ($value$plusargs("nlt_count=%d", count)) begin
    void'($value$plusargs("nlt_low_amps=%f", low_amps));
    void'($value$plusargs("nlt_high_amps=%f", high_amps));
    transient_case(count, low_amps, high_amps);
  end else begin
    transient_case(4, 4.0, 60.0);
    transient_case(8, 8.0, 120.0);
    transient_case(2, 2.0, 40.0);
  end
  $display("INFO transient forced tokens %0d, releases %0d, u step at release max %0d, in events max %0d",
           nlt_forced_tokens, nlt_releases, nlt_release_step_max, nlt_event_step_max);
  expect_true(nlt_forced_tokens > 0 && nlt_releases > 0, "no forced token or no release seen");
  // Only the integrator is held, so u at release moves by no more than
  // the proportional and derivative terms move it inside an event.
  measure("u_step_at_release_lsb", "n=2, 4, 8", real'(nlt_release_step_max),
          real'(nlt_event_step_max), nlt_release_step_max <= nlt_event_step_max);
  expect_true(nlt_residue_moves == 0, $sformatf(
              "residue moved on %0d forced tokens", nlt_residue_moves));
  expect_true(nlt_bad_plans == 0, $sformatf("%0d forced plan entries out of pattern",
                                            nlt_bad_plans));
  $display("INFO transient guard corrections in the last case %0d",
           dut.status.guard_corrections);
endtask

// UNDERSHOOT AT N = 1 AND P = 256 JUST AFTER THE PULSE
// The step lands on the tick after phase 0 turns off. Returns the ticks from
// the event start to the first on edge at the pins.
task automatic undershoot_after_pulse(output int response_ticks, output int event_ticks);
  longint step_edge;
  int waited;
  start_case(1, 256, 12.0, 25600, 0);
  power.wvp_set_load(2.0);
  ticks(30000);
  nlt_config(40, 0, 10, 16, 64);
  ticks(40 * 256);
  invariants_on();
  nlt_clear();
  nlt_watch = 1;
  waited = 0;
  while (!(pwm[0] === 1'b1) && waited < 1000) begin
    ticks(1);
    waited++;
  end
  while (pwm[0] === 1'b1 && waited < 2000) begin
    ticks(1);
    waited++;
  end
  expect_true(waited < 2000, "phase 0 gave no pulse");
  step_edge = cycles;
  power.wvp_ramp_load(40.0, 1.0);
  waited = 0;
  while ((nlt_event_start < 0 || nlt_first_rise < 0) && waited < 4 * 256) begin
    ticks(1);
    waited++;
  end
  expect_true(nlt_event_start >= 0, "no undershoot event within four periods");
  expect_true(nlt_first_rise >= 0, "no on edge after the undershoot event");
  event_ticks = int'(nlt_event_start - step_edge);
  response_ticks = int'(nlt_first_rise - nlt_event_start);
  ticks(200 * 256);
  nlt_watch = 0;
  invariants_report("undershoot at n=1 p=256");
  inv.enable = 0;
endtask

task automatic nlt_undershoot_n1();
  int response;
  int detect;
  undershoot_after_pulse(response, detect);
  $display("INFO undershoot n=1 p=256: event %0d ticks after the step, first on edge %0d ticks after the event",
           detect, response);
  // Without the immediate add, force-on waits for phase 0's next slot
  measure("undershoot_response_ticks", "n=1 p=256 path only", real'(response), 256.0,
          response <= 256);
endtask

// RELEASED FORCED ON AT N = 1
// At N = 1 every On is forced, and one whose loop end is a Mod acts as that
// Mod once force-on has fallen. After the pin falls there with force-on low
// over the decision delay, phase 0 must turn on at the next period start
// whenever the new plan asks for an on edge.
localparam int NltPinDelay = 2;  // clocks from decision to pin

bit nlt_release_watch = 0;
int nlt_release_ends;  // forced On pulses ended by the loop's Mod
int nlt_release_asked;  // followed by a plan that asks for an on edge
int nlt_release_rises;  // and phase 0 on right after that start
bit nlt_release_high_q;
logic [NltPinDelay:0] nlt_release_force;
bit nlt_release_ended;
bit nlt_release_waiting;
bit nlt_release_rose;
int nlt_release_clocks;

function automatic bit nlt_asks_on(input edge_t plan, input logic force_on);
  case (plan.state)
    PhMod: return plan.off_tick != '0;
    PhOn: return force_on || plan.late || plan.off_tick != '0;
    default: return 1'b0;
  endcase
endfunction

always @(posedge clk) begin
  edge_t plan;
  bit high_now;
  plan = dut.dpwm_sense_active[0];
  high_now = pwm[0] === 1'b1 && pwm_oe[0] === 1'b1;
  if (!nlt_release_watch || dut.tb_count != 4'd1) begin
    nlt_release_ended = 0;
    nlt_release_waiting = 0;
  end else if (dut.tb_sub_start) begin
    nlt_release_waiting = nlt_release_ended;
    nlt_release_ended = 0;
    nlt_release_rose = 0;
    nlt_release_clocks = 0;
  end else begin
    nlt_release_clocks++;
    if (nlt_release_high_q && !high_now && nlt_release_clocks >= NltPinDelay
        && plan.state == PhOn && !plan.late && plan.off_tick != '0
        && nlt_release_force == '0 && !dut.nlt_force_on)
      nlt_release_ended = 1;
    if (nlt_release_waiting && !nlt_release_high_q && high_now) nlt_release_rose = 1;
    if (nlt_release_waiting && nlt_release_clocks == NltPinDelay + 3) begin
      nlt_release_ends++;
      if (nlt_asks_on(plan, dut.nlt_force_on)) begin
        nlt_release_asked++;
        if (nlt_release_rose) nlt_release_rises++;
        else
          fail($sformatf("phase 0 held back at the period start after a released forced On, plan %s off_tick %0d",
                         plan.state.name(), plan.off_tick));
      end
      nlt_release_waiting = 0;
    end
  end
  nlt_release_high_q = high_now;
  nlt_release_force = {nlt_release_force[NltPinDelay-1:0], dut.nlt_force_on};
end

// Load steps of 2 A to 22 A and back at N = 1, P = 64 with the recommended
// settings, once with an event shorter than the sample lead, so that its
// forced plan is taken after it, and once with the recommended length.
task automatic nlt_release_n1();
  nlt_setting_t setting;
  nlt_edge_t result;
  int under_max[2] = '{8, 40};
  int ends_before;
  int asked_before;
  start_case(1, 64, 12.0, 25600, 0);
  invariants_on();
  nlt_clear();
  power.wvp_set_load(2.0);
  ticks(30000);
  nlt_release_ends = 0;
  nlt_release_asked = 0;
  nlt_release_rises = 0;
  nlt_release_watch = 1;
  nlt_watch = 1;
  foreach (under_max[k]) begin
    setting = nlt_recommended(1, 64);
    setting.under_max = under_max[k];
    nlt_apply(setting);
    ends_before = nlt_release_ends;
    asked_before = nlt_release_asked;
    for (int step = 0; step < 2; step++) begin
      load_edge(22.0, 300 * 64, result);
      expect_true(result.under_events >= 1, $sformatf(
                  "under_max %0d step %0d: no undershoot event", under_max[k], step));
      load_edge(2.0, 300 * 64, result);
    end
    $display("INFO n=1 p=64 under_max %0d: %0d released forced On pulses ended by the loop's Mod, %0d followed by a plan asking for an on edge",
             under_max[k], nlt_release_ends - ends_before, nlt_release_asked - asked_before);
  end
  nlt_watch = 0;
  nlt_release_watch = 0;
  expect_true(nlt_rises_under_force_off == 0, $sformatf(
              "%0d on edges under force-off", nlt_rises_under_force_off));
  measure("n1_release_next_on", "n=1 p=64 released forced On, on edge at the next period start",
          real'(nlt_release_rises), real'(nlt_release_asked),
          nlt_release_asked > 0 && nlt_release_rises == nlt_release_asked);
  invariants_report("released forced On n=1 p=64");
  inv.enable = 0;
endtask

// OVERSHOOT WITH FORCE-OFF
// 22 A per phase released to 2 A at N = 4 and 8. No on edge while
// force-off is up, and every pulse keeps its minimum on time.
task automatic nlt_overshoot();
  real peak;
  real recovery;
  logic [31:0] over_events;
  for (int count = 4; count <= 8; count += 4) begin
    start_case(count, 64, 12.0, 25600, 0);
    nlt_config(0, 40, 10, 16, 64);
    invariants_on();
    nlt_clear();
    nlt_watch = 1;
    power.wvp_set_load(22.0 * count);
    ticks(30000);
    step_response(22.0 * count, 2.0 * count, 300 * 64, peak, recovery);
    nlt_watch = 0;
    reg_read(AddrNltOverEvents, over_events);
    expect_true(over_events[15:0] > 0, $sformatf("n=%0d no overshoot event", count));
    expect_true(nlt_rises_under_force_off == 0, $sformatf(
                "n=%0d %0d on edges under force-off", count, nlt_rises_under_force_off));
    measure("overshoot_min_pulse_ticks", $sformatf("n=%0d p=64", count), power.min_pulse_ticks[0],
            real'(staged.min_on), power.min_pulse_ticks[0] >= real'(staged.min_on) - 0.05);
    $display("INFO overshoot n=%0d p=64: %0.2f mV, recovery %0.0f ticks, largest u step at release %0d",
             count, peak, recovery, nlt_watch_step_max);
    invariants_report($sformatf("overshoot n=%0d", count));
    inv.enable = 0;
  end
endtask
