  // DELAY-LINE CALIBRATION
  localparam real ScaleBudget = 1.5e-3;  // relative scale error while in use
  localparam int CalValidTicks = 400_000;  // first block at the slow extreme, with margin

  // The scoreboard places off edges with the scale the distributor copies
  // with the token of subcycle 0, so it follows the engine's output here.
  always @(negedge clk) sb.cal_scale = int'(dut.cal_dist_scale);

  // Macro at drift times its nominal tap, clock high for high_ps
  function automatic void set_macro(input real drift, input int high_ps);
    power.tap_ps = power.nominal_tap_ps * drift;
    clock_high_ps = high_ps;
    sb.tap_fine = 512.0 * power.tap_ps / TickPs;
  endfunction

  task automatic wait_cal_valid(input string where);
    logic [31:0] status;
    int waited;
    waited = 0;
    while (dut.cal_valid !== 1'b1 && waited < CalValidTicks) begin
      ticks(256);
      waited += 256;
    end
    reg_read(AddrCalStatus, status);
    expect_true(status[CalStatusValidShift] === 1'b1, $sformatf(
                "%s: CAL_STATUS.VALID low after %0d ticks", where, waited));
    $display("INFO %s: calibration valid after %0d ticks", where, waited);
  endtask

  // Accepted values against the macro and the clock as they are now. The
  // high time is held to the bound of the ring's own comb, because no edge
  // depends on it.
  task automatic check_cal_values(input string where);
    logic [31:0] scale;
    logic [31:0] high_time;
    real ideal_scale;
    real ideal_high;
    real high_error;
    real scale_error;
    real bound;
    int  shown;
    reg_read(AddrCalScale, scale);
    shown = int'(dut.cal_status.high_time);
    reg_read(AddrCalHighTime, high_time);
    expect_true(int'(high_time) == shown || int'(high_time) == int'(dut.cal_status.high_time),
                $sformatf("%s: CAL_HIGH_TIME %0d, cal_status %0d", where, high_time, shown));
    ideal_scale = TickPs / power.tap_ps * 1024.0;
    ideal_high  = real'(clock_high_ps) / TickPs * 512.0;
    scale_error = (real'(scale) - ideal_scale) / ideal_scale;
    measure("cal_scale_rel_error", where, scale_error, ScaleBudget,
            scale_error <= ScaleBudget && scale_error >= -ScaleBudget);
    high_error = real'(high_time) / real'(1 << HighFracW) - ideal_high;
    bound = high_time_bound();
    measure("cal_high_time_error_lsb", where, high_error, bound,
            high_error <= bound && high_error >= -bound);
  endtask

  // Calibrated start at one phase: reset, calibrate, then bring up
  task automatic cal_start(input int period, input real drift, input int high_ps,
                           input string where);
    setup_plant(12.0, 0.8);
    set_macro(drift, high_ps);
    reset_block();
    stage_case(1, period, 25600, 0);
    set_macro(drift, high_ps);
    cal_override = 0;
    sb.follow_cal = 1;
    wait_cal_valid(where);
    check_cal_values(where);
    bring_up(20000);
  endtask

  // Mean on-time over 16 periods against the command at count commands
  // spread over the full range; returns the worst error in fine LSB
  task automatic linearity_sweep(input int count, input string where, output real worst);
    real mean_fine;
    int command;
    int low;
    int high;
    int period;
    period = int'(staged.period);
    low    = int'(staged.min_on) * 512;
    high   = (period - int'(staged.min_off)) * 512;
    worst  = 0.0;
    for (int k = 0; k < count; k++) begin
      command = low + (high - low) * k / (count - 1) + int'($urandom % 512);
      if (command > high) command = high;
      force_command(command);
      write_banks_and_apply();
      ticks(3 * period);
      mean_pulse(0, mean_fine);
      if (mean_fine - command > worst) worst = mean_fine - command;
      if (command - mean_fine > worst) worst = command - mean_fine;
      checks++;
      if (mean_fine - command > 1.0 || command - mean_fine > 1.0)
        fail($sformatf("%s command %0d: mean on-time %0.2f fine LSB", where, command, mean_fine));
    end
  endtask

  // LINEARITY AFTER CALIBRATION
  task automatic test_cal_linearity(input int period);
    real drift[2];
    int high_ps[2];
    real worst;
    string where;
    drift   = '{0.75, 1.25};
    high_ps = '{7031, 8594};  // 45% and 55%
    for (int d = 0; d < 2; d++) begin
      for (int h = 0; h < 2; h++) begin
        where = $sformatf("p=%0d drift=%0.2f duty=%0.0f%%", period, drift[d],
                          100.0 * high_ps[h] / TickPs);
        cal_start(period, drift[d], high_ps[h], where);
        linearity_sweep(24, where, worst);
        measure("dpwm_linearity_lsb", where, worst, 1.0, worst <= 1.0);
      end
    end
  endtask

  // The same with a nominal tap of exactly 1/42 tick, so the extremes are
  // exactly T/56 and T/33.6 and the ring keeps to its lattice
  initial begin
    wait (started);
    if (test_name == "top_cal_linearity_exact_p64" || test_name == "top_cal_linearity_exact_p256")
    begin
      power.nominal_tap_ps = TickPs / 42.0;
      power.ring_exact = 1'b1;
      test_cal_linearity(test_name == "top_cal_linearity_exact_p64" ? 64 : 256);
      finish_test();
    end
  end


  // EXACT TAP WITH PINNED COMMANDS
  // Every edge of these runs is checked at the stage input against a command
  // held by the banks, on a tap of exactly drift / 42 of a tick.
  localparam int CalWindowTransitions = 1024;  // 2^(CAL_WINDOW + 1) at reset
  localparam int CalCodeHigh = 31;  // CAL_CODE at reset
  localparam int CalCodeLow = 0;

  function automatic int gcd(input int a, input int b);
    int t;
    while (b != 0) begin
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // Comb error E_c of the high-time count at one ring code, fine LSB
  function automatic real comb_error(input int code);
    real alpha;
    real best;
    real term;
    real miss;
    int  p;
    alpha = 16.0 * (real'(code) + 8.0) * power.tap_ps * power.ring_stretch / TickPs;
    best  = 1.0e9;
    for (int q = 1; q <= CalWindowTransitions; q++) begin
      p = int'($floor(real'(q) * alpha + 0.5));
      if (p < 1 || gcd(p, q) != 1) continue;
      miss = real'(q) * alpha - real'(p);
      if (miss < 0.0) miss = -miss;
      term = 512.0 * (1.0 / real'(q) + miss +
                      real'(CalWindowTransitions % q) / real'(CalWindowTransitions));
      if (term < best) best = term;
    end
    return best;
  endfunction

  function automatic real high_time_bound();
    return (comb_error(CalCodeHigh) + comb_error(CalCodeLow)) / 2.0 + 1.0 / 32.0;
  endfunction

  // Command held at exactly u: no gain, both integrator limits at u
  function automatic void pin_command(input int ontime);
    for (int b = 0; b < NumPhases; b++) begin
      staged.bank[b].kp = '0;
      staged.bank[b].kd = '0;
      staged.bank[b].ki = '0;
      staged.bank[b].int_min = 20'(ontime);
      staged.bank[b].int_max = 20'(ontime);
    end
  endfunction

  task automatic stop_switching(input string where);
    logic [31:0] status;
    int polls;
    write_ctrl(1'b0, 1'b0);
    polls = 0;
    do begin
      ticks(64);
      reg_read(AddrStatus, status);
      polls++;
    end while (status[StatusSwitchingShift] && polls < 200);
    expect_true(!status[StatusSwitchingShift], $sformatf("%s: switching did not stop", where));
    ticks(256);
  endtask

  // Calibrated start at count phases on an exact tap. With recalibrate
  // clear the block keeps its calibration and only restarts switching.
  task automatic exact_start(input int count, input int period, input real drift,
                             input int high_ps, input bit recalibrate, input string where);
    logic [31:0] scale;
    logic [31:0] high_time;
    real ideal_scale;
    real scale_error;
    real high_error;
    real bound;
    power.nominal_tap_ps = TickPs / 42.0;
    power.ring_exact = 1'b1;
    if (!recalibrate) stop_switching(where);
    setup_plant(12.0, 0.8);
    set_macro(drift, high_ps);
    if (recalibrate) reset_block();
    stage_case(count, period, 25600, 0);
    staged.populated = 4'(count);
    staged.v_latency = 3'd3;
    adc.v_latency = 3;
    set_macro(drift, high_ps);
    cal_override = 0;
    sb.follow_cal = 1;
    wait_cal_valid(where);

    reg_read(AddrCalScale, scale);
    reg_read(AddrCalHighTime, high_time);
    ideal_scale = TickPs / power.tap_ps * 1024.0;
    scale_error = (real'(scale) - ideal_scale) / ideal_scale;
    measure("cal_scale_rel_error", where, scale_error, ScaleBudget,
            scale_error <= ScaleBudget && scale_error >= -ScaleBudget);
    high_error = real'(high_time) / real'(1 << HighFracW) - real'(high_ps) / TickPs * 512.0;
    bound = high_time_bound();
    measure("cal_high_time_error_lsb", where, high_error, bound,
            high_error <= bound && high_error >= -bound);
    bring_up(20000);
  endtask

  // Mean on-time of every phase below count over its next 16 whole pulses at
  // the stage input, on edge to off edge with both codes, in fine LSB
  task automatic pinned_pulses(input int command, input int count, output real mean_fine[NumPhases]);
    int waited;
    int period;
    bit complete;
    period = int'(staged.period);
    pin_command(command);
    write_banks_and_apply();
    ticks(4 * period);
    power.pulse_window = 16;
    power.clear_measurements();
    waited = 0;
    complete = 0;
    while (!complete && waited < 40 * period) begin
      ticks(8);
      waited += 8;
      complete = 1;
      for (int n = 0; n < count; n++) if (power.pulses[n] < 16) complete = 0;
    end
    for (int n = 0; n < NumPhases; n++) begin
      mean_fine[n] = 0.0;
      if (n < count) begin
        expect_true(power.pulses[n] >= 16, $sformatf(
                    "command %0d: phase %0d gave %0d pulses", command, n, power.pulses[n]));
        mean_fine[n] = power.pulse_sum_ticks[n] / 16.0 * 512.0;
      end
    end
    power.pulse_window = 1 << 30;
  endtask

  // PHASE 0 ALONE ON AN EXACT TAP
  // At 0.75 of an exact 1/42-tick tap and a 55% clock the count cannot place
  // the high time. The fractions run across the range and through the
  // stretch between the true and the measured high time.
  task automatic test_cal_linearity_issue();
    int commands[$];
    real mean_fine[NumPhases];
    real error;
    real worst;
    string where;
    commands = '{13532, 37597, 122178, 6143};
    for (int f = 200; f <= 300; f += 5) commands.push_back((20 + f % 200) * 512 + f);
    commands.push_back(40 * 512 + 262);
    commands.push_back(90 * 512 + 281);
    commands.push_back(150 * 512 + 282);
    commands.push_back(200 * 512 + 276);
    commands.push_back(3 * 512);
    commands.push_back(3 * 512 + 1);
    commands.push_back(64 * 512 + 2);
    commands.push_back(128 * 512);
    commands.push_back(180 * 512 + 509);
    commands.push_back(100 * 512 + 510);
    commands.push_back(252 * 512 + 511);
    commands.push_back(253 * 512);
    for (int k = 0; k < 8; k++) commands.push_back(1536 + int'($urandom % (253 * 512 - 1536 + 1)));

    where = "p=256 n=1 drift=0.75 exact duty=55%";
    exact_start(1, 256, 0.75, 8594, 1'b1, where);
    worst = 0.0;
    foreach (commands[k]) begin
      pinned_pulses(commands[k], 1, mean_fine);
      error = mean_fine[0] - real'(commands[k]);
      if (error > worst) worst = error;
      if (-error > worst) worst = -error;
      $display("INFO %s command %0d (fraction %0d): %0.2f off", where, commands[k],
               commands[k] % 512, error);
      checks++;
      if (error > 1.0 || error < -1.0)
        fail($sformatf("%s command %0d (fraction %0d): mean on-time %0.2f fine LSB, %0.2f off",
                       where, commands[k], commands[k] % 512, mean_fine[0], error));
    end
    measure("dpwm_linearity_lsb", where, worst, 1.0, worst <= 1.0);
  endtask

  // CHAINS ON AN EXACT TAP
  // The mean over all phases is held to u. A Mod amount that the delay line
  // cannot reach is rounded to a whole tick and its remainder goes with the
  // residue to the next token, which at N > 1 belongs to another phase, so
  // only the sum over the phases is tied to the command. Each phase's own
  // mean is reported.
  task automatic chain_case(input int count, input int period, input string where,
                            inout real worst);
    int commands[$];
    int span;
    int low;
    int high;
    real mean_fine[NumPhases];
    real sum;
    real error;
    real spread;
    span = period / count * 512;
    low  = int'(staged.min_on) * 512;
    high = (period - int'(staged.min_off)) * 512;
    for (int q = 0; q < count; q++) begin
      commands.push_back(q * span + 100 + (q % 2) * 155);
      commands.push_back(q * span + 262 + (q % 2) * 149);
    end
    commands.push_back(high);
    commands.push_back(high - 250);
    commands.push_back(low + 300);
    foreach (commands[k]) begin
      if (commands[k] < low) commands[k] = low + commands[k] % 512;
      if (commands[k] > high) commands[k] = high;
      pinned_pulses(commands[k], count, mean_fine);
      sum = 0.0;
      spread = 0.0;
      for (int n = 0; n < count; n++) begin
        sum += mean_fine[n];
        error = mean_fine[n] - real'(commands[k]);
        if (error > spread) spread = error;
        if (-error > spread) spread = -error;
      end
      error = sum / real'(count) - real'(commands[k]);
      if (error > worst) worst = error;
      if (-error > worst) worst = -error;
      $display("INFO %s command %0d (fraction %0d): mean of the phases %0.2f off, largest phase %0.2f off",
               where, commands[k], commands[k] % 512, error, spread);
      checks++;
      if (error > 1.0 || error < -1.0)
        fail($sformatf("%s command %0d (fraction %0d): mean of the phases %0.2f fine LSB, %0.2f off",
                       where, commands[k], commands[k] % 512, sum / real'(count), error));
    end
  endtask

  task automatic test_cal_linearity_chain();
    real drift[2];
    int high_ps[2];
    int periods[2];
    int counts[3];
    real worst;
    string where;
    drift   = '{0.75, 1.25};
    high_ps = '{7031, 8594};  // 45% and 55%
    periods = '{64, 256};
    counts  = '{2, 4, 8};
    for (int d = 0; d < 2; d++) begin
      for (int h = 0; h < 2; h++) begin
        for (int p = 0; p < 2; p++) begin
          for (int c = 0; c < 3; c++) begin
            where = $sformatf("p=%0d n=%0d drift=%0.2f exact duty=%0.0f%%", periods[p], counts[c],
                              drift[d], 100.0 * high_ps[h] / TickPs);
            exact_start(counts[c], periods[p], drift[d], high_ps[h], p == 0 && c == 0, where);
            worst = 0.0;
            chain_case(counts[c], periods[p], where, worst);
            measure("dpwm_linearity_lsb", where, worst, 1.0, worst <= 1.0);
          end
        end
      end
    end
  endtask

  initial begin
    wait (started);
    if (test_name == "top_cal_linearity_issue") begin
      test_cal_linearity_issue();
      finish_test();
    end
  end

  initial begin
    wait (started);
    if (test_name == "top_cal_linearity_chain") begin
      test_cal_linearity_chain();
      finish_test();
    end
  end

  // DRIFT WHILE SWITCHING
  // A slow drift at the largest rate of the budget, then a step. After the
  // step the budget holds again within two cycles, one period and the lead.
  task automatic drift_ramp(input real rate_per_ms, input int duration_ticks);
    real start_ps;
    start_ps = power.tap_ps;
    for (int t = 0; t < duration_ticks; t += 64) begin
      power.tap_ps = start_ps * (1.0 + rate_per_ms * real'(t) * TickPs * 1.0e-9);
      ticks(64);
    end
  endtask

  task automatic test_cal_drift();
    logic [31:0] accepted_before;
    logic [31:0] accepted_after;
    real worst;
    real worst_all;
    cal_start(64, 1.0, 7324, "drift start");
    reg_read(AddrCalAccepted, accepted_before);
    worst_all = 0.0;
    fork
      drift_ramp(1.5e-3, 256_000);  // 4 ms
      begin
        for (int k = 0; k < 6; k++) begin
          linearity_sweep(4, "slow drift", worst);
          if (worst > worst_all) worst_all = worst;
          ticks(8000);
        end
      end
    join
    reg_read(AddrCalAccepted, accepted_after);
    expect_true(accepted_after > accepted_before, "no scale accepted during the drift");
    measure("dpwm_linearity_lsb", "p=64 drift 1.5e-3 per ms", worst_all, 1.0, worst_all <= 1.0);

    // step of 10% and back, each measured once the budget holds again
    for (int k = 0; k < 2; k++) begin
      set_macro(power.tap_ps / power.nominal_tap_ps * (k == 0 ? 1.1 : 1.0 / 1.1), clock_high_ps);
      ticks(47_000);  // 0.73 ms
      check_cal_values($sformatf("0.73 ms after a drift step %s", k == 0 ? "up" : "down"));
      linearity_sweep(12, "after drift step", worst);
      check_cal_values($sformatf("after the sweep that follows a drift step %s",
                                 k == 0 ? "up" : "down"));
      measure("dpwm_linearity_lsb", $sformatf("p=64 after a drift step %s", k == 0 ? "up" : "down"
              ), worst, 1.0, worst <= 1.0);
    end
  endtask

  // START ONLY WITH A VALID MEASUREMENT
  // ENABLE is set right after reset. Until the first valid measurement no
  // pulse may appear and SWITCHING must stay low.
  longint first_rise_edge;
  longint valid_edge;

  always @(posedge clk) begin
    if (dut.core_rst_n !== 1'b1) begin
      first_rise_edge = 0;
      valid_edge = 0;
    end else begin
      if (first_rise_edge == 0 && pwm != '0 && pwm_oe != '0) first_rise_edge = cycles;
      if (valid_edge == 0 && dut.cal_valid === 1'b1) valid_edge = cycles;
    end
  end

  task automatic test_cal_start();
    logic [31:0] status;
    setup_plant(12.0, 0.8);
    set_macro(1.25, 7324);
    reset_block();
    stage_case(2, 64, 25600, 0);
    set_macro(1.25, 7324);
    cal_override = 0;
    sb.follow_cal = 1;
    ticks(20_000);
    fork
      bring_up(CalValidTicks + 20_000);
      begin
        ticks(40_000);
        reg_read(AddrStatus, status);
        expect_true(!status[StatusSwitchingShift] && dut.cal_valid !== 1'b1,
                    "STATUS.SWITCHING high before the calibration is valid");
      end
    join
    ticks(64 * 64);
    expect_true(valid_edge > 0, "calibration never became valid");
    measure("first_pulse_after_valid_ticks", "drift=1.25", real'(first_rise_edge - valid_edge),
            0.0, first_rise_edge > valid_edge && valid_edge > 0 && first_rise_edge > 0);
    check_cal_values("first valid measurement, drift=1.25");
  endtask

  // RING FAULTS
  // A stopped ring and an implausible one: counted, flagged, interrupt set,
  // and the last good values stay in use.
  task automatic ring_fault(input bit stuck, input string where);
    logic [31:0] scale_before;
    logic [31:0] high_before;
    logic [31:0] rejected_before;
    logic [31:0] value;
    logic [31:0] irq;
    real mean_fine;
    int  command;
    reg_write(AddrIrqStatus, irq_word(.cal_ring_stop(1), .cal_reject(1)));

    // A stopped ring loses the cycle in progress. A slow one may still
    // finish it with a plausible mix, so the last good value is read after it.
    if (stuck) begin
      power.ring_stuck = 1;
    end else begin
      power.ring_stretch = 2.5;  // reads below 30 taps per tick at any drift
      ticks(40_000);
    end
    reg_read(AddrCalScale, scale_before);
    reg_read(AddrCalHighTime, high_before);
    reg_read(AddrCalRejected, rejected_before);
    ticks(stuck ? 4_000 : 80_000);

    reg_read(AddrCalRejected, value);
    expect_true(value > rejected_before, $sformatf("%s: CAL_REJECTED stayed at %0d", where, value));
    reg_read(AddrCalStatus, value);
    expect_true(value[CalStatusFaultShift] === 1'b1, $sformatf("%s: CAL_STATUS.FAULT not set",
                                                               where));
    expect_true(value[CalStatusRingStoppedShift] === stuck, $sformatf(
                "%s: CAL_STATUS.RING_STOPPED is %0d", where, value[CalStatusRingStoppedShift]));
    expect_true(dut.cal_prot_fault === 1'b1, $sformatf("%s: cal_prot_fault low", where));
    reg_read(AddrIrqStatus, irq);
    expect_true(irq[stuck ? IrqCalRingStopShift : IrqCalRejectShift] === 1'b1, $sformatf(
                "%s: IRQ_STATUS 0x%08h", where, irq));
    reg_read(AddrCalScale, value);
    expect_true(value == scale_before, $sformatf("%s: CAL_SCALE moved from %0d to %0d", where,
                                                 scale_before, value));
    expect_true(int'(dut.cal_dist_scale) == int'(scale_before), $sformatf(
                "%s: distributor scale %0d, last good %0d", where, dut.cal_dist_scale, scale_before));

    // A stretched ring still gives a plausible high time, which is accepted
    reg_read(AddrCalHighTime, value);
    checks++;
    if (stuck ? value != high_before : (int'(value) - int'(high_before) > (1 << HighFracW) ||
                                        int'(high_before) - int'(value) > (1 << HighFracW)))
      fail($sformatf("%s: CAL_HIGH_TIME moved from %0d to %0d", where, high_before, value));

    // switching goes on with the last good values
    command = 20 * 512 + 300;
    force_command(command);
    write_banks_and_apply();
    ticks(3 * 64);
    mean_pulse(0, mean_fine);
    measure("dpwm_ontime_error_lsb", $sformatf("%s, last good scale", where), mean_fine - command,
            1.0, mean_fine - command <= 1.0 && mean_fine - command >= -1.0);
    power.ring_stuck   = 0;
    power.ring_stretch = 1.0;
  endtask

  task automatic test_cal_faults();
    cal_start(64, 0.75, 7324, "ring faults");
    ring_fault(1, "stopped ring");
    ticks(2_000);
    ring_fault(0, "implausible ring");
  endtask
