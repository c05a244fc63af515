  // LOAD LINE
  // One current LSB after trim is 1/16 of an I-ADC code at the plant's scale,
  // and one reference LSB is 31.25 uV, so LOAD_LINE = R * 250 * 2^16 at
  // 0.125 A per code (AmpsPerCode).
  localparam real OhmsPerLoadLineLsb = VoltsPerLsb / 16.0 / (AmpsPerCode / 16.0) / 65536.0;

  real loadline_ohms;  // resistance in force, from the programmed code

  // Per-phase gain and offset errors of the current channel, on the seed
  function automatic void spread_current_channel();
    for (int n = 0; n < NumPhases; n++) begin
      adc.i_gain_error[n]   = 1.0 + (real'($urandom % 601) - 300.0) / 10000.0;
      adc.i_offset_error[n] = (real'($urandom % 801) - 400.0) / 100.0;
    end
  endfunction

  // Two-point trim of every phase against the plant's current scale, from
  // conversions at 0 A and 20 A. Software averages many conversions there,
  // so the transfer is taken before the ADC rounds.
  function automatic void calibrate_current_trims();
    real zero_code;
    real span_codes;
    real gain;
    for (int n = 0; n < NumPhases; n++) begin
      zero_code = adc.i_code_exact(n, 0.0);
      span_codes = adc.i_code_exact(n, 20.0) - zero_code;
      gain = (20.0 / AmpsPerCode) / span_codes;
      staged.i_gain[n] = 16'(int'(gain * 16384.0));
      staged.i_offset[n] = 14'(int'(zero_code * 16.0));
    end
  endfunction

  function automatic void set_load_line(input real ohms);
    staged.load_line = 16'(int'(ohms / OhmsPerLoadLineLsb));
    loadline_ohms = real'(staged.load_line) * OhmsPerLoadLineLsb;
  endfunction

  // Mean Vout against the reference minus R times the plant's output current
  task automatic measure_loadline(input string where, input int settle_ticks,
                                  input int window_periods, input real amps);
    logic [31:0] current_code;
    real expected;
    real error_mv;
    real inductor_sum;
    int  spread;
    ticks(settle_ticks);
    power.clear_measurements();
    sb.clear_measurements();
    ticks(window_periods * int'(staged.period));
    expected = real'(staged.target) / 16.0 * VoltsPerLsb - loadline_ohms * amps;
    error_mv = (power.wvp_stats_mean() - expected) * 1.0e3;
    measure("loadline_dc_error_mV", where, error_mv, 0.5, error_mv <= 0.5 && error_mv >= -0.5);
    spread = sb.u_max - sb.u_min;
    measure("u_spread_lsb", where, real'(spread) / 2.0, 2.0, sb.u_max >= 0 && spread <= 4);
    inductor_sum = 0.0;
    for (int n = 0; n < int'(staged.count); n++) inductor_sum += power.wvp_stats_phase_mean(n);
    reg_read(AddrCurrent, current_code);
    $display(
        "INFO %s vout_mean=%0.4f mV expected=%0.4f mV load=%0.2f A inductors=%0.3f A current_reg=%0.3f A u=%0d..%0d",
        where, power.wvp_stats_mean() * 1.0e3, expected * 1.0e3, amps, inductor_sum,
        real'($signed(current_code)) / 16.0 * AmpsPerCode, sb.u_min, sb.u_max);
  endtask

  // I_SLOPE for the nominal 150 nH of the plant, in 2^-24 trimmed current
  // LSB per tick and per 31.25 uV across the inductor
  localparam real NominalHenries = 150e-9;

  function automatic int i_slope_code(input real henries);
    return int'(16777216.0 * TickPs * 1.0e-12 * (VoltsPerLsb / 16.0) / (henries * AmpsPerCode / 16.0)
                + 0.5);
  endfunction

  task automatic program_i_slope(input real henries);
    staged.i_slope = 16'(i_slope_code(henries));
    reg_write(AddrISlope, 32'(staged.i_slope));
  endtask

  // Regulation at a light load, then a step to a heavy one, with the load
  // line on and the current trims calibrated
  task automatic loadline_case(input int count, input int period, input real ohms,
                               input real light_amps, input real heavy_amps);
    string where;
    where = $sformatf("n=%0d p=%0d r=%0.3f mOhm", count, period, ohms * 1.0e3);
    setup_plant(12.0, 0.8);
    spread_current_channel();
    reset_block();
    stage_case(count, period, 25600, RippleAtReset);
    calibrate_current_trims();
    set_load_line(ohms);
    program_i_slope(NominalHenries);
    bring_up(20000);
    power.wvp_set_load(light_amps);
    measure_loadline($sformatf("%s load=%0.0f A", where, light_amps), 60000 + 150 * period, 64,
                     light_amps);
    power.wvp_set_load(heavy_amps);
    measure_loadline($sformatf("%s after step to %0.0f A", where, heavy_amps), 60000 + 150 * period,
                     64, heavy_amps);
  endtask

  task automatic test_loadline();
    loadline_case(1, 64, 1.0e-3, 3.0, 12.0);
    loadline_case(4, 64, 0.5e-3, 8.0, 40.0);
    loadline_case(8, 64, 0.25e-3, 16.0, 80.0);
  endtask

  // MIDPOINT CURRENT
  // Every pulse's inductor current at its midpoint at the stage, from the
  // plant's tick-edge values on either side of it, against the phase's
  // reading 12 ticks after the pulse has ended. The bound is half a current
  // code, half a tick times the slope error of a 10% inductance spread, and
  // 0.01 tick of edge placement at 12 V and 0.8 V (sense notes).
  localparam real MidpointBoundAmps = 0.14;
  localparam int HistoryTicks = 64;

  task automatic midpoint_window(input int count, input int window_ticks, input string where);
    realtime history_time[NumPhases][HistoryTicks];
    real history_amps[NumPhases][HistoryTicks];
    realtime fall_seen[NumPhases];
    real true_amps[NumPhases];
    int compare_at[NumPhases];
    int compared;
    int unmatched;
    real worst;
    real error_sum;
    real reading_sum;
    real inductor_sum;
    for (int n = 0; n < NumPhases; n++) begin
      fall_seen[n]  = power.last_fall[n];
      compare_at[n] = -1;
    end
    compared = 0;
    unmatched = 0;
    worst = 0.0;
    error_sum = 0.0;
    reading_sum = 0.0;
    power.clear_measurements();
    for (int t = 0; t < window_ticks; t++) begin
      @(negedge clk);
      reading_sum += real'(dut.sense_total_current) / 16.0 * AmpsPerCode;
      for (int n = 0; n < count; n++) begin
        history_time[n][t%HistoryTicks] = power.tick_start;
        history_amps[n][t%HistoryTicks] = power.phase_current[n];

        // A new fall: interpolate at (rise + fall) / 2
        if (power.last_fall[n] != fall_seen[n] && power.last_fall[n] > power.last_rise[n]) begin
          realtime middle;
          bit found;
          middle = (power.last_rise[n] + power.last_fall[n]) / 2.0;
          fall_seen[n] = power.last_fall[n];
          found = 1'b0;
          for (int k = 1; k < HistoryTicks && k <= t; k++) begin
            int earlier;
            int later;
            earlier = (t - k) % HistoryTicks;
            later = (t - k + 1) % HistoryTicks;
            if (!found && history_time[n][earlier] <= middle && history_time[n][later] > middle) begin
              true_amps[n] = history_amps[n][earlier] + (history_amps[n][later]
                  - history_amps[n][earlier]) * (middle - history_time[n][earlier])
                  / (history_time[n][later] - history_time[n][earlier]);
              found = 1'b1;
            end
          end
          if (found) compare_at[n] = t + 12;
          else unmatched++;
        end

        if (compare_at[n] == t) begin
          real error;
          error = real'(dut.sense_phase_current[n]) / 16.0 * AmpsPerCode - true_amps[n];
          compared++;
          error_sum += error;
          if ((error < 0.0 ? -error : error) > (worst < 0.0 ? -worst : worst)) worst = error;
          compare_at[n] = -1;
        end
      end
    end
    inductor_sum = 0.0;
    for (int n = 0; n < count; n++) inductor_sum += power.wvp_stats_phase_mean(n);
    expect_true(compared > 16 * count, $sformatf("%s: only %0d pulses compared", where, compared));
    expect_true(unmatched <= count, $sformatf(
                "%s: %0d pulses without a midpoint in the history", where, unmatched));
    measure("midpoint_error_A", where, worst, MidpointBoundAmps,
            worst <= MidpointBoundAmps && worst >= -MidpointBoundAmps);
    measure("total_error_A", where, reading_sum / real'(window_ticks) - inductor_sum,
            real'(count) * MidpointBoundAmps,
            reading_sum / real'(window_ticks) - inductor_sum <= real'(count) * MidpointBoundAmps
            && reading_sum / real'(window_ticks) - inductor_sum >= -real'(count) * MidpointBoundAmps);
    $display("INFO %s %0d pulses, mean error %0.4f A, worst %0.4f A, total %0.3f A against %0.3f A",
             where, compared, error_sum / real'(compared), worst, reading_sum / real'(window_ticks),
             inductor_sum);
  endtask

  task automatic midpoint_case(input int count, input int period, input real amps);
    string where;
    where = $sformatf("n=%0d p=%0d load=%0.0f A", count, period, amps);
    setup_plant(12.0, 0.8);
    spread_current_channel();
    reset_block();
    stage_case(count, period, 25600, RippleAtReset);
    calibrate_current_trims();
    program_i_slope(NominalHenries);
    bring_up(20000);
    power.wvp_set_load(amps);
    ticks(40000 + 100 * period);
    midpoint_window(count, 64 * period, where);
  endtask

  task automatic test_midpoint();
    int counts[3] = '{1, 4, 8};
    int periods[2] = '{64, 256};
    foreach (periods[p]) begin
      foreach (counts[c]) midpoint_case(counts[c], periods[p], 4.0 * counts[c]);
    end
  endtask

  // LATENCY AFTER STROBE FAULTS
  // The faulted token closes at its time-out or at the next request, and
  // every token from then on must still reach the edge register within 12
  // clocks of its strobe or close.
  task automatic strobe_fault_latency(input int count, input int period);
    int kinds[3];
    string names[3];
    int injected;
    int worst;
    int dropped;
    int waited;
    kinds = '{2, 1, 4};  // missed, late, invalid in the ADC model's codes
    names = '{"missed", "late", "invalid"};
    start_case(count, period, 12.0, 25600, 0);
    ticks(4000);
    for (int k = 0; k < 3; k++) begin
      worst   = 0;
      dropped = 0;
      for (int r = 0; r < 6; r++) begin
        sb.clear_measurements();
        injected = adc.faults_injected;
        adc.fault_next = kinds[k];
        waited = 0;
        while (adc.faults_injected == injected && waited < 2 * period) begin
          ticks(1);
          waited++;
        end
        expect_true(adc.faults_injected != injected, "strobe fault not injected");
        ticks(3 * period / count + 40);
        expect_true(sb.latency_max > 0, $sformatf("no token measured after a %s strobe", names[k]));
        if (sb.latency_max > worst) worst = sb.latency_max;
        dropped += sb.starts_without_plan;
        ticks(int'($urandom % 37));
      end
      measure("latency_clocks", $sformatf("n=%0d p=%0d after %s strobe", count, period, names[k]),
              real'(worst), 12.0, worst <= 12 && worst > 0);
      // The faulted subcycle keeps the previous command, so its plan must
      // still be in place at its start.
      measure("subcycles_without_plan", $sformatf(
              "n=%0d p=%0d after 6 %s strobes", count, period, names[k]), real'(dropped), 0.0,
              dropped == 0);
    end
  endtask

  task automatic test_strobe_timeout();
    strobe_fault_latency(8, 64);
    strobe_fault_latency(3, 100);
    strobe_fault_latency(1, 256);
  endtask

  // SHORT RESET PULSES
  // rst_n low across a few rising edges, either in mid-switching or as the
  // only reset at power-up. The request is latched, so every pulse must give
  // the full output hold and core reset, released on the third edge after
  // the core reset is asserted when rst_n has risen by then.
  int powerup_low_edges;

  // Counts edges from the first edge that sees rst_n low and checks the
  // outputs, the release and the first APB transfer and fast command after
  // it. The caller has already driven rst_n low just after a falling edge.
  // The core reset can be asserted from the third edge on, when the request
  // has reached the output stage. At power-up it may start low at random
  // before that, which is no assertion, so it is only looked for from
  // first_edge on.
  task automatic follow_short_reset(input int low_edges, input int first_edge,
                                    input string where);
    int edge_number;
    int assert_edge;
    int release_edge;
    int expected_release;
    int taken_edge;
    bit error;
    logic [31:0] value;
    edge_number  = 0;
    assert_edge  = 0;
    release_edge = 0;
    taken_edge   = 0;
    fork
      begin
        repeat (low_edges) @(negedge clk);
        rst_n   = 1;
        presetn = 1;
      end
      begin
        while (assert_edge == 0 && edge_number < 80) begin
          @(posedge clk);
          edge_number++;
          #1;
          if (dut.core_rst_n === 1'b0 && edge_number >= first_edge) assert_edge = edge_number;
        end
      end
    join
    checks++;
    if (assert_edge == 0 || assert_edge > 66) begin
      fail($sformatf("%s: core reset not asserted by edge 66 of a %0d-edge rst_n pulse", where,
                     low_edges));
      return;
    end
    expected_release = (low_edges < assert_edge) ? assert_edge + 3 : low_edges + 2;

    // In reset until the edge before the release: every output tri-stated
    // and no command taken
    while (edge_number < expected_release - 1) begin
      @(negedge clk);
      expect_true(dut.core_rst_n === 1'b0, $sformatf(
                  "%s: core reset released early, %0d edges after rst_n fell", where, edge_number));
      expect_true(pwm_oe == '0 && stage_en == '0 && cmd_ready === 1'b0, $sformatf(
                  "%s: in core reset pwm_oe %b stage_en %b cmd_ready %b", where, pwm_oe, stage_en,
                  cmd_ready));
      @(posedge clk);
      edge_number++;
    end

    // The APB setup phase starts in the first clock after the release edge,
    // and the command is offered from the clock before it.
    #1;
    expect_true(dut.core_rst_n === 1'b0, $sformatf(
                "%s: core reset released before edge %0d", where, expected_release));
    cmd_valid  = 1;
    cmd_target = 10'(600 + low_edges);
    cmd_slew   = '0;
    fork
      apb.write(AddrTarget, 32'(24000 + low_edges), error);
      begin
        @(posedge clk);
        edge_number++;
        #1;
        if (dut.core_rst_n === 1'b1) release_edge = edge_number;
        while (taken_edge == 0 && edge_number < expected_release + 8) begin
          @(negedge clk);
          if (cmd_ready === 1'b1) taken_edge = edge_number + 1;
          @(posedge clk);
          edge_number++;
        end
        #1;
        cmd_valid = 0;
      end
    join
    measure("short_reset_release_edges", $sformatf(
            "%s after assertion at edge %0d", where, assert_edge), real'(release_edge - assert_edge),
            real'(expected_release - assert_edge), release_edge == expected_release);
    expect_true(!error, $sformatf("%s: APB write in the first clock after the release failed",
                                  where));
    checks++;
    if (taken_edge != expected_release + 2)
      fail($sformatf("%s: fast command offered from the release taken at edge %0d, expected %0d",
                     where, taken_edge, expected_release + 2));
    apb.read(AddrTarget, value, error);
    expect_true(!error && value == 32'(24000 + low_edges), $sformatf(
                "%s: TARGET reads %0d after the write at the release", where, value));
  endtask

  // Pulse of low_edges clocks at a random point of switching, or one tick
  // after an on edge of a random phase
  task automatic short_reset_in_switching(input int count, input int period, input int low_edges,
                                          input int after_on_edge);
    int phase;
    string where;
    where = $sformatf("n=%0d p=%0d %0d-clock rst_n pulse", count, period, low_edges);
    start_case(count, period, 12.0, 25600, 0);
    ticks(2000 + int'($urandom % 500));
    if (after_on_edge >= 0) begin
      phase = int'($urandom % count);
      wait_pwm_rise(phase);
      ticks(after_on_edge);
    end
    @(negedge clk);
    rst_n = 0;
    follow_short_reset(low_edges, 1, where);
    ctrl_enable = 0;

    // clean restart, followed by the scoreboard
    stage_case(count, period, 25600, 0);
    bring_up(80000);
    ticks(64 * period);
  endtask

  // Power-up reset of low_edges clocks from random flop state, in place of
  // the long power-up reset
  task automatic powerup_short_reset(input int low_edges);
    #1;
    follow_short_reset(low_edges, 3, $sformatf("power-up %0d-clock rst_n pulse", low_edges));
    ctrl_enable = 0;
    power.monitor_on = 1;
  endtask

  task automatic test_short_reset();
    min_on_ticks = 8;
    short_reset_in_switching(1, 256, 1, 1);
    short_reset_in_switching(4, 100, 3, 1);
    min_on_ticks = 3;
    short_reset_in_switching(8, 64, 1, -1);
    short_reset_in_switching(8, 64, 3, -1);
  endtask

  // After the short power-up reset the regulator must start and regulate
  task automatic test_short_reset_powerup();
    expect_true(powerup_low_edges > 0, "no short power-up reset was given");
    start_case(2, 64, 12.0, 25600, 0);
    ticks(64 * 64);
  endtask
