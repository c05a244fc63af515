// PIN INVARIANTS
int inv_errors_mark = 0;

// Turn the pin monitors on for the case just started
task automatic invariants_on();
  inv_errors_mark = inv.errors;
  inv.period = int'(staged.period);
  inv.tap_fine = sb.tap_fine;
  inv.window_length = 16 * int'(staged.count);
  inv.enable = 1;
  inv.clear_measurements();
endtask

task automatic invariants_report(input string where);
  $display("INFO invariants %s: checks %0d, N changes %0d, strict rises %0d, relaxed %0d, sheds %0d, adds %0d, windows %0d (%0d across an N change), unplanned subcycles %0d, worst %0.3f LSB per Mod edge",
           where, inv.checks, inv.count_changes, inv.strict_rises, inv.relaxed_rises, inv.sheds,
           inv.adds, inv.windows_checked, inv.windows_across_change, inv.unplanned_subcycles,
           inv.window_error_max);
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
    reg_write(AddrPhase, {20'h0, staged.count, 4'h0, staged.populated});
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
