// PIN INVARIANTS
int inv_errors_mark = 0;

always_comb inv.restart = dut.phase_restart;

// Turn the pin monitors on for the case just started
task automatic invariants_on();
  inv_errors_mark = inv.errors;
  inv.period = int'(staged.period);
  inv.min_off = int'(staged.min_off);
  inv.tap_fine = sb.tap_fine;
  inv.window_length = 16 * int'(staged.count);
  inv.enable = 1;
  inv.clear_measurements();
endtask

task automatic invariants_report(input string where);
  $display("INFO invariants %s: checks %0d, N changes %0d, rises %0d, sheds %0d, adds %0d, windows %0d (%0d across an N change, %0d with a late pulse across an end), unplanned subcycles %0d, worst %0.3f LSB per Mod edge",
           where, inv.checks, inv.count_changes, inv.strict_rises, inv.sheds,
           inv.adds, inv.windows_checked, inv.windows_across_change, inv.windows_shifted,
           inv.unplanned_subcycles, inv.window_error_max);
  expect_true(inv.errors == inv_errors_mark, $sformatf("%0d pin invariant errors %s",
                                                       inv.errors - inv_errors_mark, where));
  expect_true(inv.checks > 0, $sformatf("no pin invariant checked %s", where));
endtask

// PHASE-COUNT WALK
// N from 8 down to 1 and back by software apply, with the load following N
// and the monitors at every change.
task automatic phase_walk(input int period);
  int settle;
  settle = 24 * period;
  start_case(8, period, 12.0, 25600, 0);
  power.wvp_set_load(16.0);
  ticks(40000);
  invariants_on();
  sb.pins_enable = 1;
  sb.window_length = 16 * 8;
  power.monitor_period = 0;
  for (int step = 0; step < 14; step++) begin
    int count;
    count = step < 7 ? 7 - step : step - 5;
    staged.count = 4'(count);
    reg_write(AddrPhase, phase_word(.count(staged.count), .populated(staged.populated)));
    apply_and_wait();
    power.wvp_set_load(2.0 * count);
    inv.window_length = 16 * count;
    sb.window_length = 16 * count;
    ticks(settle);
    expect_true(inv.count_changes == step + 1, $sformatf(
                "p=%0d step to n=%0d: %0d N changes seen", period, count, inv.count_changes));
    for (int n = count; n < NumPhases; n++)
      expect_true(pwm_oe[n] === 1'b0, $sformatf("p=%0d n=%0d phase %0d not tri-stated", period,
                                                count, n));
    for (int n = 0; n < count; n++)
      expect_true(power.pulse_rises[n] > 0, $sformatf("p=%0d n=%0d phase %0d never fired", period,
                                                      count, n));
    power.clear_measurements();
  end
  power.monitor_period = 1;
  expect_true(inv.windows_across_change >= 7, $sformatf(
              "p=%0d only %0d conservation windows across an N change", period,
              inv.windows_across_change));
  expect_true(inv.sheds >= 7 && inv.adds >= 7, $sformatf(
              "p=%0d %0d sheds and %0d adds seen, 7 each expected", period, inv.sheds, inv.adds));
  invariants_report($sformatf("walk p=%0d", period));
  expect_true(sb.windows_checked > 0, "no scoreboard pin window checked");
  sb.pins_enable = 0;
  inv.enable = 0;
endtask

// PHASE MANAGER WINDOW

import "DPI-C" function void wvm_phase_reset();
import "DPI-C" function void wvm_phase_config(
  input int automatic_on,
  input int minimum,
  input int dwell_periods,
  input int shift,
  input int stages
);
import "DPI-C" function void wvm_phase_thresholds(
  input int index,
  input int add,
  input int shed
);
import "DPI-C" function void wvm_phase_stopped(input int count);
import "DPI-C" function void wvm_phase_restart();
import "DPI-C" function int wvm_phase_period(
  input int current,
  input int count,
  input int decide
);
import "DPI-C" function int wvm_phase_level();
import "DPI-C" function int wvm_phase_target();
import "DPI-C" function void wvm_comp_light_bank(
  input int kp,
  input int ki,
  input int kd,
  input int shift,
  input int int_min,
  input int int_max
);
import "DPI-C" function int wvm_light_entry(
  input int level,
  input int gain,
  input int period
);
import "DPI-C" function int wvm_light_resume(
  input int ref_value,
  input int vin,
  input int period
);

always_comb inv.diode_allowed = dut.phase_diode | ph_diode_late;

// The output stage tri-states one tick after the off edge, so a phase that
// was high when diode emulation ended may still go tri-state once.
logic ph_diode_late;
always @(posedge clk) ph_diode_late <= dut.phase_diode;

// MANAGER AGAINST THE MODEL
// The filter and the decision of every period start, with the N in force
// and the total current of that clock. The level and the target are
// compared at the next period start, before its update.
bit ph_model_on = 0;
bit ph_model_primed = 0;
int ph_counts_seen[$];
int ph_bank_changes;
int ph_current_before;  // the filter takes the total current of the clock before a period start
int ph_bank_steps;  // u steps across a bank change
int ph_u_prev;
int ph_bank_prev;

always @(posedge clk) begin
  if (!dut.core_rst_n || !dut.ref_switching) begin
    wvm_phase_stopped(int'(staged.count));
    ph_model_primed = 0;
  end else if (ph_model_on) begin
    if (dut.phase_restart) wvm_phase_restart();
    if (dut.tb_period_start) begin
      if (ph_model_primed) begin
        compare_level(int'(dut.phase_level), wvm_phase_level());
        compare_target(int'(dut.phase_count), wvm_phase_target());
      end
      void'(wvm_phase_period(ph_current_before, int'(dut.tb_count),
                             int'(!dut.ref_soft_start)));
      ph_model_primed = 1;
    end
  end
  ph_current_before = int'(dut.sense_total_current);
  if (dut.run && (ph_counts_seen.size() == 0 || ph_counts_seen[$] != int'(dut.tb_count)))
    ph_counts_seen.push_back(int'(dut.tb_count));

  // bumpless bank switch: the first u of a new bank equals the last of the old
  if (dut.comp_comb_utok.valid && dut.comp_comb_utok.tag.sample_ok) begin
    if (ph_bank_prev >= 0 && int'(dut.comp_comb_utok.tag.bank) != ph_bank_prev) begin
      ph_bank_changes++;
      if (int'(dut.comp_comb_utok.ontime) != ph_u_prev) ph_bank_steps++;
    end
    ph_bank_prev = int'(dut.comp_comb_utok.tag.bank);
    ph_u_prev = int'(dut.comp_comb_utok.ontime);
  end
  if (!dut.run) ph_bank_prev = -1;
end

function automatic void compare_level(input int seen, input int expected);
  checks++;
  if (seen != expected) fail($sformatf("phase_level %0d, model %0d", seen, expected));
endfunction

function automatic void compare_target(input int seen, input int expected);
  checks++;
  if (seen != expected) fail($sformatf("phase_count %0d, model %0d", seen, expected));
endfunction

// Thresholds in amperes per phase: add above 20 A at N, shed below 14 A
// at N - 1, so ADD[N-1] stays above SHED[N].
task automatic phase_manager(input bit auto_on, input bit undershoot_add, input bit diode,
                             input int dwell, input int min_count);
  int add;
  int shed;
  wvm_phase_config(int'(auto_on), min_count, dwell, 2, int'(staged.populated));
  reg_write(AddrPhTiming, ph_timing_word(.filter_shift(2), .dwell(dwell), .min_count(min_count)));
  for (int n = 1; n <= 8; n++) begin
    add = 20 * n * 128;
    shed = 14 * (n - 1) * 128;
    if (n <= 7) reg_write(addr_ph_add(n - 1), 32'(add));
    if (n >= 2) reg_write(addr_ph_shed(n - 1), 32'(shed));
    wvm_phase_thresholds(n - 1, n <= 7 ? add : 32'h3ffff, n >= 2 ? shed : 0);
  end
  diode_levels(int'(staged.period));
  reg_write(AddrPhCtrl, ph_ctrl_word(.diode(diode), .undershoot_add(undershoot_add),
                                     .auto(auto_on)));
  ph_model_on = auto_on;
endtask

task automatic phase_start(input int count, input int period, input real vin, input real vstart,
                           input bit auto_on, input bit undershoot_add, input bit diode,
                           input int dwell, input int steps = 0);
  setup_plant(vin, vstart);
  reset_block();
  stage_case(count, period, 25600, steps);
  phase_manager(auto_on, undershoot_add, diode, dwell, 1);
  ph_counts_seen.delete();
  ph_bank_changes = 0;
  ph_bank_steps = 0;
  ph_bank_prev = -1;
  // With AUTO on the manager may change N as soon as soft start ends, and
  // the power monitor's check of P between on edges does not allow for the
  // shorter period at a change. The pin invariants check it instead.
  power.monitor_period = !auto_on;
  bring_up(120000);
endtask

function automatic string counts_text();
  string text;
  text = "";
  foreach (ph_counts_seen[k]) text = {text, $sformatf("%0d ", ph_counts_seen[k])};
  return text;
endfunction

// N CHANGE DURING A LOAD STEP
// 10 A to 90 A and back with a short dwell, so the manager adds and sheds
// while Vout is still recovering.
task automatic phase_during_step(input int period);
  real peak;
  real recovery;
  phase_start(1, period, 12.0, 0.8, 1'b1, 1'b0, 1'b0, 2);
  power.wvp_set_load(10.0);
  ticks(30000);
  invariants_on();
  power.monitor_period = 0;
  step_response(10.0, 90.0, 400 * period, peak, recovery);
  $display("INFO p=%0d 10 to 90 A: %0.2f mV, %0.0f ticks, counts %s", period, peak, recovery,
           counts_text());
  expect_true(int'(dut.tb_count) >= 5, $sformatf("p=%0d N %0d at 90 A", period, dut.tb_count));
  step_response(90.0, 10.0, 400 * period, peak, recovery);
  $display("INFO p=%0d 90 to 10 A: %0.2f mV, %0.0f ticks, counts %s", period, peak, recovery,
           counts_text());
  expect_true(int'(dut.tb_count) <= 1, $sformatf("p=%0d N %0d at 10 A", period, dut.tb_count));
  measure("bank_switch_u_steps", $sformatf("p=%0d over %0d bank changes", period,
                                           ph_bank_changes), real'(ph_bank_steps), 0.0,
          ph_bank_steps == 0 && ph_bank_changes > 0);
  power.monitor_period = 1;
  invariants_report($sformatf("N change in a load step p=%0d", period));
  inv.enable = 0;
endtask

// EVERY N DOWN AND UP BY THE MANAGER
// A slow ramp of the load from 150 A to 4 A and back walks N through every
// value, with the model, the pin monitors and the bank check at each change.
task automatic phase_every_count(input int period);
  bit seen_down[9];
  bit seen_up[9];
  int last;
  phase_start(8, period, 12.0, 0.8, 1'b1, 1'b0, 1'b0, 4);
  power.wvp_set_load(150.0);
  ticks(40000);
  ph_counts_seen.delete();
  invariants_on();
  power.monitor_period = 0;
  power.wvp_ramp_load(4.0, 3000.0 * period);
  ticks(3200 * period);
  power.wvp_ramp_load(150.0, 3000.0 * period);
  ticks(3200 * period);
  $display("INFO p=%0d N in force: %s", period, counts_text());
  last = 8;
  foreach (ph_counts_seen[k]) begin
    if (k == 0) continue;
    if (ph_counts_seen[k] < last) seen_down[ph_counts_seen[k]] = 1;
    else seen_up[ph_counts_seen[k]] = 1;
    expect_true(ph_counts_seen[k] - last == 1 || last - ph_counts_seen[k] == 1, $sformatf(
                "p=%0d N moved from %0d to %0d", period, last, ph_counts_seen[k]));
    last = ph_counts_seen[k];
  end
  for (int n = 1; n <= 7; n++)
    expect_true(seen_down[n], $sformatf("p=%0d N never shed to %0d", period, n));
  for (int n = 2; n <= 8; n++)
    expect_true(seen_up[n], $sformatf("p=%0d N never added to %0d", period, n));
  measure("bank_switch_u_steps", $sformatf("p=%0d every N, %0d bank changes", period,
                                           ph_bank_changes), real'(ph_bank_steps), 0.0,
          ph_bank_steps == 0 && ph_bank_changes >= 14);
  power.monitor_period = 1;
  invariants_report($sformatf("every N p=%0d", period));
  inv.enable = 0;
endtask

// DVID ACROSS A SHED THRESHOLD
// 30 A at N = 2. The fastest ramp up charges 2 mF at 10 mV/us, 20 A more,
// which crosses ADD1, and the ramp down takes the same off again.
task automatic phase_dvid();
  int start_count;
  phase_start(2, 64, 12.0, 0.8, 1'b1, 1'b0, 1'b0, 2);
  power.wvp_set_load(30.0);
  ticks(40000);
  invariants_on();
  power.monitor_period = 0;
  ph_counts_seen.delete();
  start_count = int'(dut.tb_count);
  send_command(800, 7);  // 1.0 V
  ticks(40000);
  expect_true(ph_counts_seen.size() > 1, $sformatf(
              "N stayed at %0d through the ramp up", start_count));
  send_command(640, 7);
  ticks(60000);
  $display("INFO DVID 0.8 to 1.0 V and back at 30 A: N in force %s", counts_text());
  expect_true(int'(dut.tb_count) <= start_count, $sformatf(
              "N is %0d after the ramp down, %0d before", dut.tb_count, start_count));
  measure("bank_switch_u_steps", $sformatf("dvid over %0d bank changes", ph_bank_changes),
          real'(ph_bank_steps), 0.0, ph_bank_steps == 0 && ph_bank_changes > 0);
  power.monitor_period = 1;
  invariants_report("dvid across a threshold");
  inv.enable = 0;
endtask

// RESTART AGAINST A RECENT ON EDGE
// N = 2 of 8 at P = 64. The V lead moves the undershoot sample around
// phase 0's on edge, so the restart lands at offsets from 7 to 17 ticks
// after it. A phase must not turn on again within P ticks of its latest on
// edge, which the strict check of the pin monitors holds across a restart.
// The restart brings N = 8, where a plan must not arrive before the
// subcycle two ahead of its own has started, so the lead stays within
// 11 + L + 2 * S = 30 ticks (ADC latency L of 3, S of 8).
longint ph_rise0;
int ph_restart_offsets[$];
always @(posedge clk) begin
  if (pwm[0] === 1'b1 && nlt_pwm_seen[0] !== 1'b1) ph_rise0 = cycles;
  if (dut.phase_restart) ph_restart_offsets.push_back(int'(cycles - ph_rise0));
end

task automatic wait_rise(input int phase);
  int waited;
  waited = 0;
  while (!(pwm[phase] === 1'b1 && nlt_pwm_seen[phase] !== 1'b1) && waited < 1024) begin
    ticks(1);
    waited++;
  end
  expect_true(waited < 1024, $sformatf("phase %0d did not turn on", phase));
endtask

task automatic phase_restart_offsets();
  bit covered[64];
  int first_on;
  for (int lead = 20; lead <= 30; lead++) begin
    v_lead_ticks = lead;
    phase_start(2, 64, 12.0, 0.8, 1'b0, 1'b1, 1'b0, 16);
    nlt_config(40, 0, 10, 16, 64);
    power.wvp_set_load(4.0);
    ticks(20000);
    invariants_on();
    power.monitor_period = 0;
    nlt_clear();
    nlt_watch = 1;
    ph_restart_offsets.delete();
    // The step lands 2 ticks before phase 0's on edge, after the subcycle-0
    // sample and ahead of the subcycle-1 sample, which the 23 mV drop across
    // the ESR alone takes past the threshold.
    wait_rise(1);
    ticks(30);
    power.wvp_ramp_load(120.0, 1.0);
    ticks(200 * 64);
    nlt_watch = 0;
    expect_true(ph_restart_offsets.size() > 0, $sformatf("lead %0d: no restart", lead));
    foreach (ph_restart_offsets[k]) begin
      if (ph_restart_offsets[k] < 64) covered[ph_restart_offsets[k]] = 1;
    end
    first_on = nlt_first_rise < 0 ? -1 : int'(nlt_first_rise - nlt_event_start);
    $display("INFO lead %0d: restarts at %0d ticks after phase 0's on edge, first on edge %0d ticks after the event",
             lead, ph_restart_offsets.size() > 0 ? ph_restart_offsets[0] : -1, first_on);
    expect_true(int'(dut.tb_count) == 8, $sformatf("lead %0d: N %0d after the restart", lead,
                                                   dut.tb_count));
    power.monitor_period = 1;
    invariants_report($sformatf("restart lead %0d", lead));
    inv.enable = 0;
  end
  v_lead_ticks = 20;
  expect_true(covered[7], "no restart landed 7 ticks after phase 0's on edge");
endtask

// UNDERSHOOT AT N = 1 AND P = 256 WITH THE IMMEDIATE ADD
task automatic phase_undershoot_n1();
  int response;
  int detect;
  phase_start(1, 256, 12.0, 0.8, 1'b0, 1'b1, 1'b0, 16);
  power.wvp_set_load(2.0);
  ticks(30000);
  nlt_config(40, 0, 10, 16, 64);
  ticks(40 * 256);
  nlt_clear();
  nlt_watch = 1;
  invariants_on();
  power.monitor_period = 0;
  begin
    int waited;
    longint step_edge;
    waited = 0;
    while (!(pwm[0] === 1'b1) && waited < 1000) begin
      ticks(1);
      waited++;
    end
    while (pwm[0] === 1'b1 && waited < 2000) begin
      ticks(1);
      waited++;
    end
    step_edge = cycles;
    power.wvp_ramp_load(40.0, 1.0);
    waited = 0;
    while ((nlt_event_start < 0 || nlt_first_rise < 0) && waited < 4 * 256) begin
      ticks(1);
      waited++;
    end
    expect_true(nlt_first_rise >= 0, "no on edge after the undershoot");
    detect = int'(nlt_event_start - step_edge);
    response = int'(nlt_first_rise - nlt_event_start);
  end
  ticks(100 * 256);
  nlt_watch = 0;
  $display("INFO undershoot n=1 p=256 with the immediate add: event %0d ticks after the step, first on edge %0d ticks after it, N %0d",
           detect, response, dut.tb_count);
  measure("undershoot_response_ticks", "n=1 p=256 immediate add", real'(response), 4.0,
          response >= 0 && response <= 4);
  power.monitor_period = 1;
  invariants_report("undershoot n=1 p=256 immediate add");
  inv.enable = 0;
endtask

// DIODE EMULATION ENTRY AND EXIT
task automatic phase_diode_cycle();
  logic [31:0] value;
  phase_start(1, 256, 12.0, 0.8, 1'b0, 1'b0, 1'b1, 16);
  power.wvp_set_load(8.0);
  ticks(30000);
  invariants_on();
  power.monitor_period = 0;
  expect_true(dut.phase_diode === 1'b0, "diode emulation on at 8 A");
  power.wvp_ramp_load(1.0, 256.0);
  ticks(100 * 256);
  reg_read(AddrPhStatus, value);
  $display("INFO at 1 A: level %0d, PH_STATUS 0x%08h", dut.phase_level, value);
  expect_true(dut.phase_diode === 1'b1, "no diode emulation at 1 A");
  power.clear_measurements();
  ticks(64 * 256);
  measure("diode_reverse_current_A", "n=1 p=256 at 1 A", -power.wvp_stats_current_min(0), 0.0,
          power.wvp_stats_current_min(0) >= 0.0);
  expect_true(power.wvp_stats_tri_ticks(0) > 0.0, "phase 0 never tri-stated in diode emulation");
  expect_true(inv.diode_offs > 0, "no tri-state after an off edge seen at the pins");
  power.wvp_ramp_load(8.0, 256.0);
  ticks(100 * 256);
  expect_true(dut.phase_diode === 1'b0, "diode emulation still on at 8 A");
  power.clear_measurements();
  ticks(32 * 256);
  expect_true(power.wvp_stats_tri_ticks(0) == 0.0, "phase 0 tri-stated after the exit");
  reg_read(AddrPhDiodeEntries, value);
  expect_true(value[15:0] >= 1, "PH_DIODE_ENTRIES did not count the entry");
  power.monitor_period = 1;
  invariants_report("diode emulation entry and exit");
  inv.enable = 0;
endtask

// PULSE SKIPPING, CLOSED LOOP
// A 6-tick minimum on time against about 4.3 ticks of on-time per period
// at no load: every phase must take its turn and share the on-time.
task automatic phase_skip(input int count);
  real total;
  real share;
  real worst;
  min_on_ticks = 6;
  phase_start(count, 64, 12.0, 0.8, 1'b0, 1'b0, 1'b0, 16);
  power.wvp_set_load(0.5);
  ticks(30000);
  invariants_on();
  power.clear_measurements();
  ticks(512 * 64);
  total = 0.0;
  for (int n = 0; n < count; n++) total += power.high_ticks_total[n] - power.high_ticks_mark[n];
  worst = 0.0;
  for (int n = 0; n < count; n++) begin
    share = (power.high_ticks_total[n] - power.high_ticks_mark[n]) / (total / count) - 1.0;
    share = share < 0.0 ? -share : share;
    if (share > worst) worst = share;
    expect_true(power.pulse_rises[n] > 0, $sformatf("n=%0d phase %0d never fired", count, n));
  end
  measure("skip_ontime_imbalance_pct", $sformatf("n=%0d p=64 closed loop", count), worst * 100.0,
          2.0, total > 0.0 && worst <= 0.02);
  invariants_report($sformatf("pulse skipping n=%0d", count));
  inv.enable = 0;
  min_on_ticks = 3;
endtask

// LIGHT-LOAD CURRENT
// The rebuilt average of phase 0, each value weighted by its T, against the
// plant's mean inductor current over the same 16 pulses, in diode emulation
// at N = 1.
localparam real AmpsPerLightLsb = 1.0 / 128.0;
real ph_light_sum;  // rebuilt averages weighted by their T, A times ticks
real ph_light_ticks;
int ph_light_count;
longint ph_light_rise;
longint ph_light_rise_before;
always @(posedge clk) begin
  if (pwm[0] === 1'b1 && nlt_pwm_seen[0] !== 1'b1) begin
    ph_light_rise_before = ph_light_rise;
    ph_light_rise = cycles;
  end
  if (dut.sense_light_update) begin
    ph_light_sum += real'(dut.sense_light_current) * AmpsPerLightLsb *
        real'(ph_light_rise - ph_light_rise_before);
    ph_light_ticks += real'(ph_light_rise - ph_light_rise_before);
    ph_light_count++;
  end
end

// The window runs from one on edge of phase 0 to the 16th after it. Each
// update describes the pulse before its on edge and lands 20 clocks after it.
task automatic light_current_window(input string where);
  real plant_mean;
  real block_mean;
  real bound;
  int period;
  int waited;
  int rises;
  period = int'(staged.period);
  waited = 0;
  while (!(pwm[0] === 1'b1 && nlt_pwm_seen[0] !== 1'b1) && waited < 20 * period) begin
    ticks(1);
    waited++;
  end
  power.clear_measurements();
  ticks(24);
  ph_light_sum = 0.0;
  ph_light_ticks = 0.0;
  ph_light_count = 0;
  waited = 0;
  rises = 0;
  while (rises < 16 && waited < 400 * period) begin
    ticks(1);
    waited++;
    if (pwm[0] === 1'b1 && nlt_pwm_seen[0] !== 1'b1) rises++;
  end
  plant_mean = power.wvp_stats_phase_mean(0);
  ticks(40);
  block_mean = ph_light_ticks > 0.0 ? ph_light_sum / ph_light_ticks : 0.0;
  bound = 0.1 * plant_mean > 32.0 * AmpsPerLightLsb ? 0.1 * plant_mean : 32.0 * AmpsPerLightLsb;
  $display("INFO light-load current %s: plant %0.3f A, block %0.3f A over %0d updates", where,
           plant_mean, block_mean, ph_light_count);
  measure("light_current_error_A", where, block_mean - plant_mean, bound,
          ph_light_count == 16 && block_mean - plant_mean <= bound &&
          plant_mean - block_mean <= bound);
endtask

task automatic phase_light_current(input int period, input real amps);
  phase_start(1, period, 12.0, 0.8, 1'b0, 1'b0, 1'b1, 16);
  stage_diode_drop();
  power.wvp_set_load(1.0);
  ticks(40000);
  power.wvp_ramp_load(amps, 64.0 * period);
  ticks(40000);
  expect_true(dut.phase_diode === 1'b1, $sformatf("no diode emulation at %0.1f A, level %0d", amps,
                                                  dut.phase_level));
  light_current_window($sformatf("p=%0d load=%0.2f A", period, amps));
endtask

// LIGHT-LOAD LOOP
// The entry on-time against the model at every period start, the resume
// on-time of the reference, Vin and P taken on the clock after each period
// start against the model on the 29th clock after it, and the compensator's
// diode-emulation flag of each N = 1 token against the pins' mode in the
// period that token plans.
localparam int LightGainReset = 6635;
localparam int ResumeTakeClock = 1;
localparam int ResumeReadyClock = 29;
bit ph_loop_watch = 0;
bit ph_token_light;
bit ph_token_seen;
bit ph_start_before;
int ph_entry_checks;
int ph_entry_errors;
int ph_flag_checks;
int ph_flag_errors;
int ph_resume_checks;
int ph_resume_errors;
int ph_resume_clocks;  // clocks since the latest period start, -1 before the first
int ph_resume_expected;

always @(posedge clk) begin
  if (!ph_loop_watch || !dut.ref_switching) begin
    ph_resume_clocks = -1;
  end else begin
    if (dut.tb_period_start) ph_resume_clocks = 0;
    else if (ph_resume_clocks >= 0) ph_resume_clocks++;
    if (ph_resume_clocks == ResumeTakeClock)
      ph_resume_expected = wvm_light_resume(int'(dut.ref_comp_reference), int'(dut.sense_vin),
                                            int'(staged.period));
    if (ph_resume_clocks == ResumeReadyClock) begin
      ph_resume_checks++;
      if (int'(dut.phase_comp_resume) != ph_resume_expected) begin
        ph_resume_errors++;
        if (ph_resume_errors <= 3)
          $display("INFO %0t phase_comp_resume %0d, model %0d", $time, dut.phase_comp_resume,
                   ph_resume_expected);
      end
    end
  end
end

always @(posedge clk) begin
  if (ph_loop_watch && dut.ref_switching) begin
    if (dut.tb_period_start) begin
      ph_entry_checks++;
      if (int'(dut.phase_comp_entry) != wvm_light_entry(int'(dut.phase_level), LightGainReset,
                                                        int'(staged.period)))
        ph_entry_errors++;
    end
    if (ph_start_before && ph_token_seen && dut.tb_count == 4'd1 && !dut.ref_soft_start) begin
      ph_flag_checks++;
      if (dut.phase_diode !== ph_token_light) ph_flag_errors++;
      ph_token_seen = 0;
    end
    if (dut.sense_comp_vtok.valid && dut.sense_comp_vtok.tag.count == 4'd1
        && !dut.ref_soft_start) begin
      ph_token_light = dut.phase_comp_light;
      ph_token_seen = 1;
    end
  end else begin
    ph_token_seen = 0;
  end
  ph_start_before = dut.tb_period_start;
end

task automatic light_watch_start();
  ph_entry_checks = 0;
  ph_entry_errors = 0;
  ph_flag_checks = 0;
  ph_flag_errors = 0;
  ph_resume_checks = 0;
  ph_resume_errors = 0;
  ph_loop_watch = 1;
endtask

task automatic light_watch_report(input string where, input bit diode);
  ph_loop_watch = 0;
  expect_true(ph_entry_errors == 0 && ph_entry_checks > 0, $sformatf(
              "%s: entry on-time differs from the model at %0d of %0d period starts", where,
              ph_entry_errors, ph_entry_checks));
  expect_true(ph_flag_errors == 0, $sformatf(
              "%s: the light flag of %0d of %0d tokens differs from the mode of their period",
              where, ph_flag_errors, ph_flag_checks));
  if (diode)
    expect_true(ph_flag_checks > 0, $sformatf("%s: no token checked against its period", where));
  expect_true(ph_resume_errors == 0 && ph_resume_checks > 0, $sformatf(
              "%s: resume on-time differs from the model at %0d of %0d period starts", where,
              ph_resume_errors, ph_resume_checks));
endtask

// Largest deviation of Vout from the reference over the next periods
task automatic light_step(input real amps, input int periods, output real deviation);
  real expected;
  expected = real'(staged.target) / 16.0 * VoltsPerLsb;
  power.clear_measurements();
  power.wvp_ramp_load(amps, real'(staged.period));
  ticks(periods * int'(staged.period));
  deviation = (power.wvp_stats_max() - expected) * 1.0e3;
  if ((expected - power.wvp_stats_min()) * 1.0e3 > deviation)
    deviation = (expected - power.wvp_stats_min()) * 1.0e3;
  $display("INFO step to %0.1f A: Vout from %0.2f to %0.2f mV against the reference", amps,
           (power.wvp_stats_min() - expected) * 1.0e3, (power.wvp_stats_max() - expected) * 1.0e3);
endtask

localparam int LightKp = 52736;
localparam int LightKi = 5274;
localparam int LightKd = 39552;  // the step tests' bank; PH_LIGHT_KD resets to 0
localparam int LightShift = 8;
localparam int LightIntMin = 0;
localparam int LightIntMax = 131071;

// One light-load bank serves every P. A plusarg such as +light_kd64=
// overrides one value at one period, for sweeps.
task automatic light_bank(input int period);
  int kp;
  int ki;
  int kd;
  int shift;
  int int_min;
  int int_max;
  kp = LightKp;
  ki = LightKi;
  kd = LightKd;
  shift = LightShift;
  int_min = LightIntMin;
  int_max = LightIntMax;
  void'($value$plusargs($sformatf("light_kp%0d=%%d", period), kp));
  void'($value$plusargs($sformatf("light_ki%0d=%%d", period), ki));
  void'($value$plusargs($sformatf("light_kd%0d=%%d", period), kd));
  reg_write(AddrPhLightKp, 32'(kp));
  reg_write(AddrPhLightKi, 32'(ki));
  reg_write(AddrPhLightKd, 32'(kd));
  if ($value$plusargs($sformatf("light_shift%0d=%%d", period), shift))
    reg_write(AddrPhLightShift, 32'(shift));
  if ($value$plusargs($sformatf("light_min%0d=%%d", period), int_min))
    reg_write(AddrPhLightIntMin, 32'(int_min));
  if ($value$plusargs($sformatf("light_max%0d=%%d", period), int_max))
    reg_write(AddrPhLightIntMax, 32'(int_max));
  $display("INFO p=%0d light-load bank kp %0d ki %0d kd %0d shift %0d limits %0d to %0d", period,
           kp, ki, kd, shift, int_min, int_max);
  wvm_comp_light_bank(kp, ki, kd, shift, int_min, int_max);
endtask

// Continuous conduction before the entry step, 4 A or the boundary of
// continuous conduction where that is higher, so the start lies above
// DIODE_EXIT at every P.
function automatic real light_start_amps(input int period);
  return boundary_amps(period) > 4.0 ? boundary_amps(period) : 4.0;
endfunction

// One run at N = 1: settled in continuous conduction, a step to 1 A that
// enters diode emulation, the steady state at 1 A, and a step to 8 A that leaves it.
// Ripple learning stays at its reset value, as in the regulation tests.
// Without it the loop holds the sample instant, which at P = 256 in diode
// emulation lies about 1 mV below the mean. The run in diode emulation keeps
// the plant of the continuous run before it, because the 10% spread of L
// alone moves the deviation of the same step by about 0.2 mV.
task automatic light_run(input int period, input bit diode, output real entry_mv,
                         output real exit_mv);
  logic [31:0] value;
  int entries_before;
  real start_amps;
  string where;
  where = $sformatf("p=%0d %s", period, diode ? "diode emulation" : "continuous");
  plant_repeat = diode;
  phase_start(1, period, 12.0, 0.8, 1'b0, 1'b0, diode, 16, RippleAtReset);
  plant_repeat = 0;
  stage_diode_drop();
  light_bank(period);
  start_amps = light_start_amps(period);
  power.wvp_set_load(start_amps);
  ticks(60000);
  expect_true(dut.phase_diode === 1'b0, $sformatf("%s: diode emulation on at %0.2f A", where,
                                                  start_amps));
  light_watch_start();
  light_step(1.0, 400, entry_mv);
  expect_true(dut.phase_diode === diode, $sformatf("%s: diode emulation %0d at 1 A", where,
                                                   dut.phase_diode));
  if (diode) begin
    reg_read(AddrPhLightOntime, value);
    $display("INFO %s: entry on-time %0d fine LSB at level %0d", where, value[17:0],
             dut.phase_level);
    measure_regulation($sformatf("n=1 %s at 1 A", where), 40000, 64, 1.0);
    expect_true(dut.phase_diode === 1'b1, $sformatf("%s: diode emulation left at 1 A", where));
  end
  reg_read(AddrPhDiodeEntries, value);
  entries_before = value[15:0];
  light_step(8.0, 400, exit_mv);
  reg_read(AddrPhDiodeEntries, value);
  $display("INFO %s: %0d diode-emulation entries after 1 to 8 A", where,
           int'(value[15:0]) - entries_before);
  expect_true(dut.phase_diode === 1'b0, $sformatf("%s: diode emulation kept at 8 A", where));
  $display("INFO %s: deviation %0.2f mV after %0.2f to 1 A, %0.2f mV after 1 to 8 A", where,
           entry_mv, start_amps, exit_mv);
  light_watch_report(where, diode);
endtask

task automatic phase_light_loop(input int period);
  real entry_light;
  real exit_light;
  real entry_continuous;
  real exit_continuous;
  light_run(period, 1'b0, entry_continuous, exit_continuous);
  light_run(period, 1'b1, entry_light, exit_light);
  measure("diode_entry_deviation_mV", $sformatf("p=%0d %0.2f to 1 A", period,
                                                light_start_amps(period)), entry_light,
          entry_continuous, entry_light <= entry_continuous);
  measure("diode_exit_deviation_mV", $sformatf("p=%0d 1 to 8 A", period), exit_light,
          exit_continuous, exit_light <= exit_continuous);
endtask

// SOFT START INTO A LIGHT LOAD
// Soft start from 0 V into 1 A at N = 1. With diode emulation on, soft start
// runs in it, and where the level stays below DIODE_EXIT after the ramp the
// loop never plans a continuous period before the 1 to 8 A step. The step
// must dip no deeper than the same sequence in continuous conduction on the
// same plant. PH_STATUS must show diode emulation just before the step and
// none after it, so the run with diode emulation cannot pass without an
// exit. The mode at the end of the ramp and the exits after it are reported.
bit ph_soft_end_watch = 0;
bit ph_soft_end_seen;
bit ph_soft_end_diode;  // diode emulation in the clock soft start ended
int ph_soft_exits;  // diode-emulation exits from the end of soft start to the step
bit ph_soft_q;
bit ph_diode_q;

always @(posedge clk) begin
  if (ph_soft_end_watch) begin
    if (ph_soft_q && !dut.ref_soft_start && !ph_soft_end_seen) begin
      ph_soft_end_seen = 1;
      ph_soft_end_diode = dut.phase_diode;
    end
    if (ph_soft_end_seen && ph_diode_q && !dut.phase_diode) ph_soft_exits++;
  end
  ph_soft_q = dut.ref_soft_start;
  ph_diode_q = dut.phase_diode;
end

task automatic light_softstart_run(input int period, input bit diode, output real exit_mv);
  logic [31:0] status;
  logic [31:0] entries;
  string where;
  where = $sformatf("p=%0d soft start %s", period, diode ? "diode emulation" : "continuous");
  plant_repeat = diode;
  setup_plant(12.0, 0.0);
  plant_repeat = 0;
  reset_block();
  stage_case(1, period, 25600, RippleAtReset);
  phase_manager(1'b0, 1'b0, diode, 16, 1);
  stage_diode_drop();
  light_bank(period);
  power.wvp_set_load(1.0);
  power.monitor_period = 1;
  ph_soft_end_seen = 0;
  ph_soft_end_diode = 0;
  ph_soft_exits = 0;
  ph_soft_end_watch = 1;
  light_watch_start();
  bring_up(120000);
  ticks(60000);
  ph_soft_end_watch = 0;
  reg_read(AddrPhStatus, status);
  reg_read(AddrPhDiodeEntries, entries);
  $display("INFO %s: at 1 A level %0d, PH_STATUS 0x%08h, %0d entries, diode emulation %0d at the end of soft start, %0d exits after it",
           where, dut.phase_level, status, entries[15:0], ph_soft_end_diode, ph_soft_exits);
  expect_true(ph_soft_end_seen, $sformatf("%s: soft start did not end", where));
  expect_true(status[PhStatusDiodeShift] == diode, $sformatf(
              "%s: PH_STATUS.DIODE %0d at 1 A before the step", where,
              status[PhStatusDiodeShift]));
  light_step(8.0, 400, exit_mv);
  reg_read(AddrPhStatus, status);
  expect_true(status[PhStatusDiodeShift] == 1'b0, $sformatf(
              "%s: PH_STATUS.DIODE still set at 8 A", where));
  $display("INFO %s: deviation %0.2f mV after 1 to 8 A", where, exit_mv);
  light_watch_report(where, diode);
endtask

task automatic phase_light_softstart(input int period);
  real exit_light;
  real exit_continuous;
  light_softstart_run(period, 1'b0, exit_continuous);
  light_softstart_run(period, 1'b1, exit_light);
  measure("diode_softstart_exit_deviation_mV", $sformatf("p=%0d 1 to 8 A", period), exit_light,
          exit_continuous, exit_light <= exit_continuous);
endtask

// LIGHT LOAD ON THE RESET SETTING
// N = 1 at P = 64, 12 V and 0.8 V, the point that the reset values of the
// phase manager's window describe. PH_CTRL is the only register of that
// window the run writes, and a monitor on the APB port holds it to that.
// The steps are held against the same steps in continuous conduction on the
// same plant, as in top_phase_light_loop.
bit ph_window_watch = 0;
int ph_window_writes;  // besides PH_CTRL
int ph_ctrl_writes;

// Taken at the falling edge, where the APB driver also samples pready, so
// each transfer counts once.
always @(negedge clk)
  if (ph_window_watch && psel && penable && pready && pwrite && paddr[11:8] == 4'h6) begin
    if (paddr == AddrPhCtrl) ph_ctrl_writes++;
    else ph_window_writes++;
  end

// The light-load fields after reset against the setting of the tests' stage
task automatic light_reset_values(input string where);
  logic [11:0] address[8];
  logic [31:0] expected[8];
  logic [31:0] value;
  address = '{AddrPhDiodeLevel, AddrPhDiodeDrop, AddrPhLightKp, AddrPhLightKi, AddrPhLightKd,
              AddrPhLightShift, AddrPhLightIntMax, AddrPhLightGain};
  expected = '{ph_diode_level_word(.exit(diode_exit_level(64)), .enter(diode_enter_level(64))),
               32'(BodyDiodeCodes), 32'(LightKp), 32'(LightKi), 32'h0, 32'(LightShift),
               32'(LightIntMax), 32'(LightGainReset)};
  foreach (address[k]) begin
    reg_read(address[k], value);
    expect_true(value == expected[k], $sformatf(
                "%s: 0x%03h reads 0x%08h after reset, the stage needs 0x%08h", where, address[k],
                value, expected[k]));
  end
  reg_read(AddrPhLightIntMin, value);
  expect_true(value == 32'(LightIntMin), $sformatf("%s: PH_LIGHT_INT_MIN reads 0x%08h after reset",
                                                   where, value));
endtask

task automatic light_reset_run(input bit diode, output real entry_mv, output real exit_mv);
  logic [31:0] value;
  real start_amps;
  string where;
  where = $sformatf("p=64 reset setting %s", diode ? "diode emulation" : "continuous");
  plant_repeat = diode;
  setup_plant(12.0, 0.8);
  plant_repeat = 0;
  reset_block();
  stage_case(1, 64, 25600, RippleAtReset);
  ph_window_writes = 0;
  ph_ctrl_writes = 0;
  ph_window_watch = 1;
  bring_up(120000);
  light_reset_values(where);
  wvm_comp_light_bank(LightKp, LightKi, 0, LightShift, LightIntMin, LightIntMax);
  reg_write(AddrPhCtrl, ph_ctrl_word(.diode(diode)));

  // entry from continuous conduction
  start_amps = light_start_amps(64);
  power.wvp_set_load(start_amps);
  ticks(60000);
  expect_true(dut.phase_diode === 1'b0, $sformatf("%s: diode emulation on at %0.2f A", where,
                                                  start_amps));
  light_watch_start();
  light_step(1.0, 400, entry_mv);
  expect_true(dut.phase_diode === diode, $sformatf("%s: diode emulation %0d at 1 A", where,
                                                   dut.phase_diode));

  // steady state at 1 A
  if (diode) begin
    reg_read(AddrPhLightOntime, value);
    $display("INFO %s: entry on-time %0d fine LSB at level %0d", where, value[17:0],
             dut.phase_level);
    measure_regulation($sformatf("n=1 %s at 1 A", where), 40000, 64, 1.0);
    light_current_window($sformatf("%s load=1.00 A", where));
    expect_true(dut.phase_diode === 1'b1, $sformatf("%s: diode emulation left at 1 A", where));
  end

  // exit
  light_step(8.0, 400, exit_mv);
  expect_true(dut.phase_diode === 1'b0, $sformatf("%s: diode emulation kept at 8 A", where));
  $display("INFO %s: deviation %0.2f mV after %0.2f to 1 A, %0.2f mV after 1 to 8 A", where,
           entry_mv, start_amps, exit_mv);
  light_watch_report(where, diode);
  ph_window_watch = 0;
  expect_true(ph_ctrl_writes == 1 && ph_window_writes == 0, $sformatf(
              "%s: %0d PH_CTRL writes and %0d other window writes, 1 and 0 expected",
              where, ph_ctrl_writes, ph_window_writes));
endtask

task automatic phase_light_reset();
  real entry_light;
  real exit_light;
  real entry_continuous;
  real exit_continuous;
  light_reset_run(1'b0, entry_continuous, exit_continuous);
  light_reset_run(1'b1, entry_light, exit_light);
  measure("diode_entry_deviation_mV", $sformatf("p=64 reset setting %0.2f to 1 A",
                                                light_start_amps(64)), entry_light,
          entry_continuous, entry_light <= entry_continuous);
  measure("diode_exit_deviation_mV", "p=64 reset setting 1 to 8 A", exit_light, exit_continuous,
          exit_light <= exit_continuous);
endtask

// SOFT START INTO A PRE-BIAS WITH DIODE EMULATION HELD
int ph_soft_diode_gaps;
bit ph_soft_watch = 0;
always @(posedge clk)
  if (ph_soft_watch && dut.ref_soft_start && dut.ref_switching && !dut.phase_diode)
    ph_soft_diode_gaps++;

task automatic phase_prebias();
  real prebias[2];
  prebias = '{0.4, 0.7};
  for (int k = 0; k < 2; k++) begin
    setup_plant(12.0, prebias[k]);
    reset_block();
    stage_case(2, 100, 25600, 0);
    phase_manager(1'b0, 1'b0, 1'b1, 16, 1);
    power.clear_measurements();
    ph_soft_diode_gaps = 0;
    ph_soft_watch = 1;
    bring_up(120000);
    ph_soft_watch = 0;
    measure("softstart_dip_mV", $sformatf("prebias=%0.2f diode emulation", prebias[k]),
            (prebias[k] - power.wvp_stats_min()) * 1.0e3, 5.0,
            power.wvp_stats_min() >= prebias[k] - 5.0e-3);
    measure("softstart_reverse_current_A", $sformatf("prebias=%0.2f", prebias[k]),
            -power.wvp_stats_current_min(0), 0.0,
            power.wvp_stats_current_min(0) >= 0.0 && power.wvp_stats_current_min(1) >= 0.0);
    expect_true(ph_soft_diode_gaps == 0, $sformatf(
                "prebias=%0.2f diode emulation off for %0d clocks of soft start", prebias[k],
                ph_soft_diode_gaps));
  end
endtask
