// BALANCE WINDOW
localparam real AmpsPerCurrentLsb = 1.0 / 128.0;  // trimmed current, 1/16 I-ADC LSB

int bal_cut_total[3] = '{0, 0, 0};
int bal_cuts[NumPhases];  // limit events seen on bal_dpwm_cut
bit bal_cut_armed[NumPhases];
int bal_cut_class[3];  // cut pulses by chain position: newest Mod, chained Mod, full subcycle
longint bal_rise_edge[NumPhases];
longint bal_sub_start_edge;

// The scoreboard plans with the trims and holds the integrator as the
// distributor and the compensator see them.
always_comb begin
  for (int n = 0; n < NumPhases; n++) sb.trim_now[n] = int'(dut.bal_dist_trim[n]);
  sb.hold_now = dut.bal_comp_hold;
end

// Cuts are exempt from the conservation check, and each cut is classed by
// the plan of the pulse it ends.
always @(posedge clk) begin
  inv.cut_seen = |dut.bal_dpwm_cut;
  if (tb_sub_start_seen()) bal_sub_start_edge = cycles;
  for (int n = 0; n < NumPhases; n++) begin
    if (dut.bal_dpwm_cut[n]) begin
      bal_cuts[n]++;
      bal_cut_armed[n] = 1;
    end
    if (pwm[n] === 1'b1 && pwm_oe[n] === 1'b1 && bal_rise_edge[n] < 0) bal_rise_edge[n] = cycles;
    if (pwm[n] !== 1'b1) begin
      if (bal_rise_edge[n] >= 0 && bal_cut_armed[n]) begin
        bal_cut_armed[n] = 0;
        if (dut.dpwm_sense_active[n].state == PhOn) bal_cut_class[2]++;
        else if (dut.dpwm_sense_active[n].state == PhMod && bal_rise_edge[n] >= bal_sub_start_edge)
          bal_cut_class[0]++;
        else if (dut.dpwm_sense_active[n].state == PhMod) bal_cut_class[1]++;
      end
      bal_rise_edge[n] = -1;
    end
  end
end

function automatic bit tb_sub_start_seen();
  return dut.tb_sub_start === 1'b1;
endfunction

function automatic void bal_clear_cuts();
  for (int n = 0; n < NumPhases; n++) begin
    bal_cuts[n] = 0;
    bal_cut_armed[n] = 0;
  end
  for (int k = 0; k < 3; k++) bal_cut_class[k] = 0;
endfunction

initial begin
  for (int n = 0; n < NumPhases; n++) bal_rise_edge[n] = -1;
  bal_sub_start_edge = 0;
  bal_clear_cuts();
end

// PLANT MISMATCH
// Alternate phases at +10% and -10% DCR, L the other way, the largest
// pairwise spread the plant model allows.
function automatic void worst_mismatch();
  for (int n = 0; n < NumPhases; n++) begin
    real sign;
    sign = (n % 2 == 0) ? 1.0 : -1.0;
    power.wvp_phase(n, 150e-9 * (1.0 - 0.1 * sign), 0.5e-3 * (1.0 + 0.1 * sign));
  end
endfunction

function automatic void nominal_plant();
  for (int n = 0; n < NumPhases; n++) power.wvp_phase(n, 150e-9, 0.5e-3);
endfunction

// Gains for the nominal plant as the balance notes give them, with the
// proportional zero on the inductor pole and a loop gain of 1/16 per period
localparam real BalanceLoopGain = 1.0 / 16.0;

function automatic int balance_gain(input int period, input real vin);
  real gain;
  gain = 1048576.0 * BalanceLoopGain * AmpsPerCurrentLsb * 512.0 * real'(period) * 0.5e-3 / vin;
  return int'(gain + 0.5);
endfunction

function automatic int balance_prop(input real vin);
  real prop;
  prop = 65536.0 * BalanceLoopGain * AmpsPerCurrentLsb * 512.0 * 150e-9 / (vin * 15.625e-9);
  return int'(prop + 0.5);
endfunction

// mismatch: 0 random on the seed, 1 worst, 2 nominal
task automatic bal_start(input int count, input int period, input real vin, input int target,
                         input int mismatch);
  setup_plant(vin, real'(target) / 16.0 * VoltsPerLsb);
  if (mismatch == 1) worst_mismatch();
  if (mismatch == 2) nominal_plant();
  reset_block();
  stage_case(count, period, target, 0);
  bring_up(20000);
endtask

task automatic bal_config(input bit enable, input bit limit_enable, input int gain, input int clip,
                          input int limit, input int slope, input int prop);
  reg_write(AddrBalGain, 32'(gain));
  reg_write(AddrBalProp, 32'(prop));
  reg_write(AddrBalClip, 32'(clip));
  reg_write(AddrBalLimit, bal_limit_word(.slope(slope), .limit(limit)));
  reg_write(AddrBalCtrl, bal_ctrl_word(.limit_enable(limit_enable), .enable(enable)));
  apply_and_wait();
endtask

// Worst deviation of a phase's mean current from the mean of the active
// phases, from the plant, in percent
task automatic phase_share(input int count, input int periods, output real worst_pct);
  real total;
  real mean;
  real deviation;
  power.clear_measurements();
  ticks(periods * int'(staged.period));
  total = 0.0;
  for (int n = 0; n < count; n++) total += power.wvp_stats_phase_mean(n);
  mean = total / real'(count);
  worst_pct = 0.0;
  for (int n = 0; n < count; n++) begin
    deviation = (power.wvp_stats_phase_mean(n) - mean) / mean * 100.0;
    deviation = deviation < 0.0 ? -deviation : deviation;
    if (deviation > worst_pct) worst_pct = deviation;
  end
  for (int n = count; n < NumPhases; n++)
    expect_true(power.wvp_stats_phase_mean(n) < 0.01, $sformatf(
                "shed phase %0d carries %0.3f A", n, power.wvp_stats_phase_mean(n)));
  phase_currents_text = "";
  for (int n = 0; n < count; n++)
    phase_currents_text = {phase_currents_text, $sformatf(" %0.2f", power.wvp_stats_phase_mean(n))};
endtask

string phase_currents_text;

// SHARE AT EVERY N AND PERIOD
// Three plants per point: the worst alternating mismatch and two random
// ones. 15 A per phase keeps 2% above one I-ADC LSB. The balance loop
// settles with a time constant of about 2L/R (600 us), so the share is
// measured after 120000 ticks, a little over three time constants.
task automatic bal_share(input int period);
  real worst;
  real share;
  for (int count = 2; count <= 8; count++) begin
    worst = 0.0;
    for (int plant = 0; plant < 3; plant++) begin
      bal_start(count, period, 12.0, 25600, plant == 0 ? 1 : 0);
      bal_config(1'b1, 1'b0, balance_gain(period, 12.0), 1024, 32767, 0, balance_prop(12.0));
      power.wvp_set_load(15.0 * count);
      ticks(120000);
      phase_share(count, 32, share);
      balance_state($sformatf("n=%0d p=%0d plant %0d", count, period, plant), count, share);
      if (share > worst) worst = share;
    end
    measure("balance_error_pct", $sformatf("n=%0d p=%0d worst of 3 plants", count, period), worst,
            2.0, worst <= 2.0);
  end
endtask

// Integrators, trims and phase currents, for the log
task automatic balance_state(input string where, input int count, input real share);
  logic [31:0] value;
  string text;
  text = "";
  for (int n = 0; n < count; n++) begin
    reg_read(addr_bal_corr(n), value);
    text = {text, $sformatf(" %0d", int'(value))};
  end
  text = {text, ", trims"};
  for (int n = 0; n < count; n++) begin
    reg_read(addr_bal_trim(n), value);
    text = {text, $sformatf(" %0d", int'(value))};
  end
  $display("INFO balance %s: %0.2f%%, currents%s A, integrators%s", where, share,
           phase_currents_text, text);
endtask

// CONVERGENCE
// From the worst mismatch with balance off, the deviation is measured over
// consecutive 32-period windows until it stays within 2% to the end.
task automatic bal_converge();
  real share;
  real share_off;
  int settled_at;
  for (int count = 2; count <= 8; count++) begin
    bal_start(count, 64, 12.0, 25600, 1);
    power.wvp_set_load(15.0 * count);
    ticks(30000);
    phase_share(count, 16, share_off);
    expect_true(share_off > 4.0, $sformatf("n=%0d mismatch gives only %0.2f%%", count, share_off));
    bal_config(1'b1, 1'b0, balance_gain(64, 12.0), 1024, 32767, 0, balance_prop(12.0));
    settled_at = -1;
    for (int window = 0; window < 100; window++) begin
      phase_share(count, 32, share);
      if (share > 2.0) settled_at = -1;
      else if (settled_at < 0) settled_at = window * 32;
      if (window % 25 == 24) balance_state($sformatf("n=%0d after %0d periods", count,
                                                     (window + 1) * 32), count, share);
    end
    measure("balance_converge_periods", $sformatf("n=%0d p=64 from %0.1f%%", count, share_off),
            real'(settled_at), 3200.0, settled_at >= 0);
  end
endtask

// PHASE-COUNT CHANGE AND LOAD STEP
task automatic bal_change_and_step(input int period);
  real share;
  bal_start(4, period, 12.0, 25600, 1);
  power.wvp_set_load(60.0);
  ticks(30000);
  bal_config(1'b1, 1'b0, balance_gain(period, 12.0), 1024, 32767, 0, balance_prop(12.0));
  invariants_on();
  power.monitor_period = 0;
  ticks(120000);
  phase_share(4, 32, share);
  measure("balance_error_pct", $sformatf("n=4 p=%0d before the change", period), share, 2.0,
          share <= 2.0);

  staged.count = 4'd6;
  reg_write(AddrPhase, phase_word(.count(staged.count), .populated(staged.populated)));
  apply_and_wait();
  inv.window_length = 16 * 6;
  ticks(120000);
  phase_share(6, 32, share);
  measure("balance_error_pct", $sformatf("n=4 to 6 p=%0d", period), share, 2.0, share <= 2.0);

  power.wvp_ramp_load(120.0, 64.0);
  ticks(120000);
  phase_share(6, 32, share);
  measure("balance_error_pct", $sformatf("n=6 p=%0d after 60 to 120 A", period), share, 2.0,
          share <= 2.0);

  staged.count = 4'd3;
  reg_write(AddrPhase, phase_word(.count(staged.count), .populated(staged.populated)));
  apply_and_wait();
  inv.window_length = 16 * 3;
  power.wvp_ramp_load(45.0, 64.0);
  ticks(120000);
  phase_share(3, 32, share);
  measure("balance_error_pct", $sformatf("n=6 to 3 p=%0d with 120 to 45 A", period), share, 2.0,
          share <= 2.0);
  power.monitor_period = 1;
  invariants_report($sformatf("balance through changes p=%0d", period));
  inv.enable = 0;
endtask

// LIMIT CUTS AT EACH CHAIN POSITION
// Open loop at a fixed command, with the limit below the phase current so
// every sample is an event. N = 2 with 24 ticks gives newest Mod pulses,
// N = 8 with 10 to 22 ticks chained Mod and whole-subcycle On pulses.
task automatic bal_limit_positions();
  int commands[8];
  int count;
  logic [31:0] value;
  int counted;
  int events_seen;
  commands = '{24, 10, 12, 14, 16, 18, 20, 22};
  for (int k = 0; k < 8; k++) begin
    count = k == 0 ? 2 : 8;
    bal_start(count, 64, 12.0, 25600, 1);
    power.wvp_set_load(5.0 * count);
    force_command(commands[k] * 512);
    write_banks_and_apply();
    ticks(20 * 64);
    invariants_on();
    bal_clear_cuts();
    bal_config(1'b0, 1'b1, 0, 1024, 3 * 128, 0, 0);
    ticks(100 * 64);
    // the limit goes off before the counters are read, so no event races them
    bal_config(1'b0, 1'b0, 0, 1024, 32767, 0, 0);
    ticks(4 * 64);
    counted = 0;
    events_seen = 0;
    for (int n = 0; n < count; n++) begin
      reg_read(addr_bal_limit_events(n), value);
      counted += int'(value[15:0]);
      events_seen += bal_cuts[n];
      expect_true(bal_cuts[n] > 0, $sformatf("u=%0d n=%0d phase %0d never cut", commands[k], count,
                                             n));
      expect_true(power.min_pulse_ticks[n] >= real'(staged.min_on) - 0.05, $sformatf(
                  "u=%0d phase %0d pulse of %0.2f ticks", commands[k], n, power.min_pulse_ticks[n]));
    end
    for (int n = count; n < NumPhases; n++)
      expect_true(bal_cuts[n] == 0, $sformatf("shed phase %0d cut", n));
    expect_true(counted == events_seen, $sformatf("limit event counters read %0d, %0d events seen",
                                                  counted, events_seen));
    $display("INFO cuts u=%0d ticks n=%0d: newest Mod %0d, chained Mod %0d, whole subcycle %0d",
             commands[k], count, bal_cut_class[0], bal_cut_class[1], bal_cut_class[2]);
    invariants_report($sformatf("limit u=%0d n=%0d", commands[k], count));
    inv.enable = 0;
    bal_cut_total[0] += bal_cut_class[0];
    bal_cut_total[1] += bal_cut_class[1];
    bal_cut_total[2] += bal_cut_class[2];
  end
  expect_true(bal_cut_total[0] > 0, "no newest Mod pulse was cut");
  expect_true(bal_cut_total[1] > 0, "no chained Mod pulse was cut");
  expect_true(bal_cut_total[2] > 0, "no whole-subcycle pulse was cut");
endtask

// LIMIT EVENT DURING A LOAD STEP
// The limit sits halfway between the peak phase current before the step
// and the peak during it, both taken from the plant with the limit off.
real bal_peak_current;
bit bal_peak_on = 0;
always @(posedge clk) begin
  if (bal_peak_on) begin
    for (int n = 0; n < NumPhases; n++)
      if (power.phase_current[n] > bal_peak_current) bal_peak_current = power.phase_current[n];
  end
end

task automatic bal_limit_step();
  real steady_peak;
  real step_peak;
  real limit_amps;
  int events;
  logic [31:0] value;
  bal_start(4, 64, 12.0, 25600, 1);
  power.wvp_set_load(40.0);
  ticks(30000);
  bal_config(1'b1, 1'b0, balance_gain(64, 12.0), 1024, 32767, 0, balance_prop(12.0));
  ticks(120000);
  bal_peak_current = 0.0;
  bal_peak_on = 1;
  ticks(32 * 64);
  steady_peak = bal_peak_current;
  power.wvp_ramp_load(80.0, 16.0);
  ticks(64 * 64);
  step_peak = bal_peak_current;
  power.wvp_ramp_load(40.0, 16.0);
  ticks(200 * 64);
  bal_peak_on = 0;
  $display("INFO peak phase current %0.2f A steady, %0.2f A during 40 to 80 A", steady_peak,
           step_peak);

  // 80 A over four phases needs 20 A each, so the limit stays above it
  limit_amps = 0.5 * (steady_peak + step_peak);
  if (limit_amps < 22.0) limit_amps = 22.0;
  invariants_on();
  bal_clear_cuts();
  bal_config(1'b1, 1'b1, balance_gain(64, 12.0), 1024, int'(limit_amps * 128.0), 0,
             balance_prop(12.0));
  ticks(32 * 64);
  power.wvp_ramp_load(80.0, 16.0);
  power.clear_measurements();
  ticks(400 * 64);
  events = 0;
  for (int n = 0; n < 4; n++) events += bal_cuts[n];
  for (int n = 0; n < 4; n++) begin
    reg_read(addr_bal_limit_events(n), value);
    compare_events(n, int'(value[15:0]));
  end
  expect_true(events > 0, $sformatf("no limit event at %0.1f A during the step", limit_amps));
  $display("INFO limit %0.1f A: %0d events during the step", limit_amps, events);
  $display("INFO after the limited step: vout %0.2f..%0.2f mV, mean %0.2f mV",
           power.wvp_stats_min() * 1.0e3, power.wvp_stats_max() * 1.0e3,
           power.wvp_stats_mean() * 1.0e3);
  invariants_report("limit during a load step");
  inv.enable = 0;
endtask

function automatic void compare_events(input int n, input int counted);
  checks++;
  if (counted != bal_cuts[n])
    fail($sformatf("BAL_LIMIT_EVENTS%0d reads %0d, %0d events seen", n, counted, bal_cuts[n]));
endfunction

// CHAIN BIAS AT N = 5 AND 7
// Nominal plant, 1.2 V from 5.5 V so the duty exceeds one subcycle at
// P = 64. Only the unequal subcycle lengths unbalance the phases.
task automatic bal_chain_bias();
  real share_off;
  real share;
  for (int count = 5; count <= 7; count += 2) begin
    bal_start(count, 64, 5.5, 38400, 2);
    power.wvp_set_load(15.0 * count);
    ticks(40000);
    phase_share(count, 32, share_off);
    bal_config(1'b1, 1'b0, balance_gain(64, 5.5), 1024, 32767, 0, balance_prop(5.5));
    ticks(120000);
    phase_share(count, 64, share);
    $display("INFO chain bias n=%0d p=64 vin=5.5: %0.2f%% with balance off", count, share_off);
    balance_state($sformatf("chain bias n=%0d", count), count, share);
    measure("balance_error_pct", $sformatf("n=%0d p=64 vin=5.5 chain bias", count), share, 2.0,
            share <= 2.0);
  end
endtask
