// CURRENT REQUESTS AROUND FORCE-ON
// u is pinned at W0 whole ticks, more than one subcycle, so every pulse
// outside an event starts with an On plan. A pulse that rises at its slot
// after a pulse of W0 ticks is sampled (W0 + 1) >> 1 ticks after its on
// edge. Any other pulse is sampled within P/2 ticks. Later only while the
// port carries another phase's request.
bit forced_watch = 1'b0;
bit forced_strict = 1'b0;  // place every pulse at half of the latest unshaped one
int forced_after_shaped;  // pulses placed to the tick after a shaped one
// Force levels as seen at the pins, two clocks after the stage reads them
realtime level_start[$];
realtime level_end[$];
bit level_high = 1'b0;
int level_tail_ticks = 128;  // forced plans can still be taken this long after
int shaped_ontime[NumPhases];  // on-time of the latest pulse known unshaped
bit shaped_valid[NumPhases];  // no pulse of unknown kind since that one
bit shaped_previous[NumPhases];  // the latest pulse is known shaped
int forced_period = 64;
int forced_width = 20;  // W0, whole ticks
int forced_pulses;
int forced_exact;
int forced_bounded;
int forced_after_long;  // pulses after one longer than 2P
int forced_after_between;  // pulses after one of more than P and at most 2P
int forced_waits;
int forced_errors;
bit forced_known[NumPhases];  // a pulse has risen since the monitor was armed
bit forced_high[NumPhases];
bit forced_waiting[NumPhases];
bit forced_counted[NumPhases];
bit forced_late[NumPhases];  // already failed for a missing request
bit forced_exact_due[NumPhases];
bit forced_measured[NumPhases];  // a whole pulse has been seen since arming
bit forced_grid_set[NumPhases];
int forced_latest[NumPhases];  // ticks from the on edge to the latest sample
realtime forced_rise[NumPhases];
realtime forced_grid[NumPhases];  // one on edge at a slot start
real forced_previous[NumPhases];  // ticks of the latest completed pulse
real forced_before[NumPhases];  // the same, when the present pulse rose

function automatic void forced_fail(input string what);
  forced_errors++;
  fail(what);
endfunction

function automatic int forced_elapsed(input int n);
  return int'(($realtime - forced_rise[n]) / TickPs);
endfunction

function automatic bit forced_on_grid(input int n, input realtime at);
  longint offset;
  offset = longint'((at - forced_grid[n]) / TickPs);
  if (offset < 0) offset = -offset;
  return (offset % longint'(forced_period)) == 0;
endfunction

task automatic forced_arm();
  forced_pulses = 0;
  forced_exact = 0;
  forced_bounded = 0;
  forced_after_long = 0;
  forced_after_between = 0;
  forced_after_shaped = 0;
  forced_waits = 0;
  level_start.delete();
  level_end.delete();
  level_high = 0;
  forced_errors = 0;
  for (int n = 0; n < NumPhases; n++) begin
    forced_known[n] = 0;
    forced_waiting[n] = 0;
    forced_counted[n] = 0;
    forced_late[n] = 0;
    forced_measured[n] = 0;
    forced_grid_set[n] = 0;
    shaped_valid[n] = 0;
    shaped_previous[n] = 0;
  end
  forced_watch = 1;
endtask

always @(posedge clk) begin
  bit level;
  level = dut.nlt_force_on === 1'b1 || dut.nlt_force_off === 1'b1;
  // Seen here one edge after it changed, so it reaches the pins one clock on
  if (forced_watch && level && !level_high) begin
    level_start.push_back($realtime + TickPs);
    level_end.push_back($realtime + 2.0 * TickPs);
  end else if (forced_watch && level) begin
    level_end[level_end.size()-1] = $realtime + 2.0 * TickPs;
  end
  level_high = forced_watch && level;
end

// A pulse is shaped when a force level is up between its on and off
// decisions, and its kind is unknown when a level comes within two clocks
// of either edge or a forced plan can still be taken.
function automatic bit level_within(input realtime from, input realtime to, input real tail);
  foreach (level_start[k])
    if (level_start[k] <= to && level_end[k] + tail >= from) return 1;
  return 0;
endfunction

// A level that rises while the pulse is high ends it in the clock that
// reads it, so the pin falls where the level starts at the pins
function automatic bit level_cuts(input realtime rise, input realtime fall);
  foreach (level_start[k])
    if (level_start[k] > rise + TickPs && level_start[k] <= fall + 0.5 * TickPs) return 1;
  return 0;
endfunction

function automatic void classify(input int n, input realtime rise, input realtime fall);
  real width;
  width = (fall - rise) / TickPs;
  if (level_within(rise + TickPs, fall - 2.0 * TickPs, 0.0) || level_cuts(rise, fall)) begin
    shaped_previous[n] = 1;
  end else if (level_within(rise - 2.0 * TickPs, fall + 2.0 * TickPs,
                            real'(level_tail_ticks) * TickPs)
               || width - real'(int'(width)) > 0.01 || real'(int'(width)) - width > 0.01) begin
    shaped_valid[n] = 0;
    shaped_previous[n] = 0;
  end else begin
    shaped_ontime[n] = int'(width);
    shaped_valid[n] = 1;
    shaped_previous[n] = 0;
  end
endfunction

// Sampling edges. The request seen here was high in the clock that this
// edge ends, which is the edge on which the ADC samples.
always @(posedge clk) begin
  if (iadc_req === 1'b1) begin
    int p;
    int seen;
    p = int'(iadc_req_phase);
    if (forced_known[p] && !forced_waiting[p]) begin
      if (forced_watch)
        forced_fail($sformatf(
                    "phase %0d: current request at %0t with no pulse waiting (latest on edge %0t)",
                    p, $realtime, forced_rise[p]));
    end else if (forced_known[p]) begin
      forced_waiting[p] = 0;
      seen = forced_elapsed(p);
      if (forced_counted[p]) begin
        checks++;
        if (seen < 2)
          forced_fail($sformatf("phase %0d: current sample %0d ticks after the on edge at %0t", p,
                                seen, forced_rise[p]));
        else if (forced_exact_due[p] && seen < forced_latest[p])
          forced_fail($sformatf(
                      "phase %0d: current sample %0d ticks after the on edge at %0t, placement %0d",
                      p, seen, forced_rise[p], forced_latest[p]));
        if (seen > forced_latest[p] && !forced_late[p]) forced_waits++;
      end
    end
  end

  // A request past its placement may wait only behind another phase's
  for (int n = 0; n < NumPhases; n++) begin
    if (forced_waiting[n] && forced_counted[n] && !forced_late[n] && iadc_req !== 1'b1 &&
        forced_elapsed(n) >= forced_latest[n]) begin
      forced_late[n] = 1;
      forced_fail($sformatf(
                  "phase %0d: no current request %0d ticks after the on edge at %0t, %s %0d (previous pulse %0.2f ticks, P %0d)",
                  n, forced_elapsed(n), forced_rise[n],
                  forced_exact_due[n] ? "placement" : "half period", forced_latest[n],
                  forced_before[n], forced_period));
    end
  end
end

always @(pwm or pwm_oe) begin
  for (int n = 0; n < NumPhases; n++) begin
    bit high;
    high = pwm[n] === 1'b1 && pwm_oe[n] === 1'b1;
    if (high && !forced_high[n]) begin
      int whole;
      bit regular;
      if (forced_waiting[n] && forced_counted[n] && !forced_late[n])
        forced_fail($sformatf("phase %0d: no current request for the pulse at %0t before the next at %0t",
                              n, forced_rise[n], $realtime));
      if (forced_watch && !forced_grid_set[n]) begin
        forced_grid[n] = $realtime;
        forced_grid_set[n] = 1;
      end
      whole = int'(forced_previous[n]);
      regular = forced_measured[n] && whole == forced_width &&
          forced_previous[n] - real'(whole) < 0.01 && real'(whole) - forced_previous[n] < 0.01;
      forced_rise[n] = $realtime;
      forced_before[n] = forced_measured[n] ? forced_previous[n] : -1.0;
      forced_known[n] = 1;
      forced_waiting[n] = 1;
      forced_late[n] = 0;
      forced_counted[n] = forced_watch;
      if (forced_strict) begin
        forced_exact_due[n] = shaped_valid[n];
        forced_latest[n] = !shaped_valid[n] ? forced_period / 2
                         : (shaped_ontime[n] + 1) / 2 < 2 ? 2 : (shaped_ontime[n] + 1) / 2;
      end else begin
        forced_exact_due[n] = regular && forced_grid_set[n] && forced_on_grid(n, $realtime);
        forced_latest[n] = forced_exact_due[n] ? (forced_width + 1) >> 1 : forced_period / 2;
      end
      if (forced_counted[n]) begin
        forced_pulses++;
        if (forced_exact_due[n]) forced_exact++;
        else forced_bounded++;
        if (forced_strict && forced_exact_due[n] && shaped_previous[n]) forced_after_shaped++;
        if (forced_measured[n] && forced_previous[n] > real'(2 * forced_period) + 0.01)
          forced_after_long++;
        else if (forced_measured[n] && forced_previous[n] > real'(forced_period) + 0.01)
          forced_after_between++;
      end
    end else if (!high && forced_high[n] && forced_known[n]) begin
      realtime fall;
      fall = $realtime;
      if (pwm[n] !== 1'b1) fall += real'(fine_code[n]) * power.tap_ps;
      forced_previous[n] = (fall - forced_rise[n]) / TickPs;
      forced_measured[n] = 1;
      if (forced_watch) classify(n, forced_rise[n], fall);
    end
    forced_high[n] = high;
  end
end

// Pulses of the last period are left unchecked, as their request may
// still be due.
task automatic forced_stop();
  forced_watch = 0;
  for (int n = 0; n < NumPhases; n++) begin
    if (forced_waiting[n] && forced_counted[n] && !forced_late[n] &&
        $realtime - forced_rise[n] > real'(forced_period) * TickPs)
      forced_fail($sformatf("phase %0d: no current request for the pulse at %0t", n,
                            forced_rise[n]));
    forced_counted[n] = 0;
  end
endtask

// The staging of the forced cases. Every bank holds u at the given on-time,
// and the V ADC reads the target code unless a window shifts it.
task automatic forced_stage(input int count, input int period, input int ontime);
  fixed_stage(count, count, period, 24, ontime);
  for (int b = 0; b < NumPhases; b++) staged.bank[b].ki = '0;
  adc.v_latency = 3;
  staged.v_latency = 3'd3;
  staged.v_timeout = 3'd6;
  staged.v_blank = 3'd1;
  staged.scale = 16'd43008;
  staged.high_time = 9'd256;
  power.tap_ps = TickPs / 42.0;
endtask

// One V window of the given length in clocks, 40 codes below the target,
// then a rest until the event and its lockout are over and the pulses have
// settled.
task automatic forced_window(input int window, input int rest);
  adc.v_code_shift = -40;
  ticks(window);
  adc.v_code_shift = 0;
  ticks(rest);
endtask

// windows[k] is the length of the k-th window, 0 for a random length from
// low to high clocks
task automatic forced_case(input int count, input int period, input int ontime, input int under_max,
                           input int windows[$], input int low, input int high,
                           input bit need_between, input bit need_long);
  string where;
  logic [31:0] events;
  where = $sformatf("n=%0d p=%0d u=%0d under_max=%0d", count, period, ontime, under_max);
  setup_plant(12.0, 0.8);
  reset_block();
  forced_stage(count, period, ontime);
  bring_up(20000);
  reg_write(AddrNltUnder, nlt_level_word(.release_value(2), .threshold(20)));
  reg_write(AddrNltTime, nlt_time_word(.over_max(256), .under_max(under_max)));
  reg_write(AddrNltLockout, 32'd300);
  reg_write(AddrNltCtrl, nlt_ctrl_word(.over_en(1'b0), .under_en(1'b1)));
  apply_and_wait();
  ticks(8 * period);
  forced_period = period;
  forced_width = ontime / 512;
  forced_arm();
  ticks(4 * period + ($urandom % period));
  foreach (windows[k]) begin
    int window;
    window = windows[k] > 0 ? windows[k] : low + int'($urandom % (high - low + 1));
    forced_window(window, 300 + 10 * period + int'($urandom % period));
  end
  ticks(4 * period);
  forced_stop();
  reg_read(AddrNltUnderEvents, events);
  $display("INFO %s: %0d undershoot events, %0d pulses (%0d placed to the tick, %0d within P/2), %0d after a pulse of P to 2P, %0d after a longer one, %0d waited, %0d errors",
           where, events, forced_pulses, forced_exact, forced_bounded, forced_after_between,
           forced_after_long, forced_waits, forced_errors);
  expect_true(events >= 32'(windows.size()), $sformatf(
              "%s: %0d undershoot events for %0d windows", where, events, windows.size()));
  expect_true(forced_exact >= 8 * count, $sformatf("%s: only %0d pulses placed to the tick",
                                                   where, forced_exact));
  if (need_between)
    expect_true(forced_after_between > 0, $sformatf(
                "%s: no pulse after a forced pulse of P to 2P ticks", where));
  if (need_long)
    expect_true(forced_after_long > 0, $sformatf(
                "%s: no pulse after a forced pulse longer than 2P ticks", where));
  measure("current_request_errors", where, real'(forced_errors), 0.0, forced_errors == 0);
  fixed_release();
endtask

task automatic test_isample_forced();
  // Events ended by UNDER_MAX or by the release, some of P to 2P ticks
  forced_case(4, 64, 10240, 200, '{260, 260, 260, 260}, 0, 0, 1'b0, 1'b1);
  forced_case(4, 64, 10240, 4095, '{4300, 0, 0}, 300, 1500, 1'b0, 1'b1);
  forced_case(4, 64, 10240, 200, '{0, 0, 0, 0, 0, 0}, 60, 110, 1'b1, 1'b0);
  forced_case(4, 64, 10240, 100, '{260, 260, 260, 260}, 0, 0, 1'b1, 1'b0);
  forced_case(8, 64, 10240, 200, '{260, 260, 0, 0, 0}, 60, 110, 1'b1, 1'b1);
  forced_case(8, 64, 10240, 4095, '{4300}, 0, 0, 1'b0, 1'b1);
  // P = 256 with pulses past one subcycle, so that they start with On plans
  forced_case(4, 256, 40960, 400, '{600, 600, 600}, 0, 0, 1'b1, 1'b0);
  forced_case(4, 256, 40960, 4095, '{4300, 0}, 700, 1500, 1'b0, 1'b1);
  forced_case(8, 256, 20480, 400, '{600, 600, 0}, 300, 500, 1'b1, 1'b0);
  forced_case(8, 256, 20480, 4095, '{4300}, 0, 0, 1'b0, 1'b1);
endtask

// CURRENT REQUESTS AFTER SHAPED PULSES
// With u pinned above one subcycle every loop pulse starts with an On plan,
// so every pulse is sampled at half the on-time of the phase's latest pulse
// that no force level shaped, whatever force-on or force-off did to the
// pulse before it. The monitor knows a pulse as shaped when a force level
// was up between its edges and as unshaped when no level came near it, and
// checks to the tick only pulses whose reference is known. One V window of
// the given length in clocks shifts the samples by shift codes. The
// undershoot path stretches pulses below P - MIN_OFF with a short
// UNDER_MAX, and the overshoot path cuts them short.
task automatic shaped_case(input int count, input int period, input int ontime,
                           input int under_max, input int over_max, input int shift,
                           input int windows[$]);
  string where;
  logic [31:0] under_events;
  logic [31:0] over_events;
  where = $sformatf("n=%0d p=%0d u=%0d under_max=%0d over_max=%0d shift=%0d", count, period,
                    ontime, under_max, over_max, shift);
  setup_plant(12.0, 0.8);
  reset_block();
  forced_stage(count, period, ontime);
  bring_up(20000);
  reg_write(AddrNltUnder, nlt_level_word(.release_value(2), .threshold(20)));
  reg_write(AddrNltOver, nlt_level_word(.release_value(2), .threshold(20)));
  reg_write(AddrNltTime, nlt_time_word(.over_max(over_max), .under_max(under_max)));
  reg_write(AddrNltLockout, 32'd300);
  reg_write(AddrNltCtrl, nlt_ctrl_word(.over_en(1'b1), .under_en(1'b1)));
  apply_and_wait();
  ticks(8 * period);
  forced_period = period;
  forced_width = ontime / 512;
  forced_strict = 1;
  level_tail_ticks = 2 * period + 40;
  forced_arm();
  ticks(4 * period + ($urandom % period));
  foreach (windows[k]) begin
    adc.v_code_shift = shift;
    ticks(windows[k]);
    adc.v_code_shift = 0;
    ticks(300 + 10 * period + int'($urandom % period));
  end
  ticks(4 * period);
  forced_stop();
  forced_strict = 0;
  reg_read(AddrNltUnderEvents, under_events);
  reg_read(AddrNltOverEvents, over_events);
  $display("INFO %s: %0d undershoot and %0d overshoot events, %0d pulses (%0d placed to the tick), %0d of them after a shaped one, %0d waited, %0d errors",
           where, under_events, over_events, forced_pulses, forced_exact, forced_after_shaped,
           forced_waits, forced_errors);
  expect_true((shift < 0 ? under_events : over_events) >= 32'(windows.size()), $sformatf(
              "%s: %0d undershoot and %0d overshoot events for %0d windows", where, under_events,
              over_events, windows.size()));
  expect_true(forced_after_shaped >= windows.size(), $sformatf(
              "%s: only %0d pulses after a shaped one", where, forced_after_shaped));
  expect_true(forced_pulses >= 16 * count, $sformatf("%s: only %0d pulses checked", where,
                                                     forced_pulses));
  measure("current_request_errors", where, real'(forced_errors), 0.0, forced_errors == 0);
  fixed_release();
endtask

task automatic test_isample_shaped();
  // Force-on holding a phase for 44 to 54 ticks, below P - MIN_OFF = 61
  shaped_case(4, 64, 10240, 30, 256, -40, '{90, 90});
  shaped_case(4, 64, 10240, 40, 256, -40, '{90, 90});
  shaped_case(4, 64, 10240, 50, 256, -40, '{90});
  // Force-off cutting a pulse short
  shaped_case(4, 64, 10240, 30, 8, 40, '{90, 90});
  // N = 8 and P = 256 with pulses of one and a half subcycles
  shaped_case(8, 64, 6144, 30, 8, -40, '{90, 90});
  shaped_case(8, 64, 6144, 30, 8, 40, '{90});
  shaped_case(4, 256, 40960, 120, 256, -40, '{200, 200});
  shaped_case(4, 256, 40960, 30, 16, 40, '{200});
endtask

// V REQUESTS ACROSS A LEAD RAISE
// With M = 1 and u pinned, every subcycle start shows as one on edge at the
// pins, two clocks after the start, and every V request belongs to the
// subcycle after that of the request before it. A request goes its lead
// before its subcycle start, or up to A ticks sooner where blanking moves
// it, before the raise and once the requests have caught up with the new
// lead. In between it goes no later than 13 plus the ADC latency before
// its start. The ADC model answers every request after its latency, and
// the sense unit must pair each strobe with its own request.
typedef struct {
  int phase;
  longint clock;  // first clock with the pin high
  real width;  // ticks at the stage
} raise_pulse_t;

bit raise_watch = 1'b0;
longint raise_clock = 0;
longint raise_requests[$];
longint raise_strobes[$];
raise_pulse_t raise_pulses[$];
bit raise_high[NumPhases];
bit raise_level[NumPhases];
realtime raise_rise[NumPhases];
longint raise_rise_clock[NumPhases];
int raise_pin_faults;
int raise_errors;
int raise_lead_low[3];  // leads seen before, in and after the raise
int raise_lead_high[3];

// Pins as they were in the clock that this edge ends
always @(posedge clk) begin
  raise_clock++;
  for (int n = 0; n < NumPhases; n++) begin
    bit high;
    high = pwm[n] === 1'b1 && pwm_oe[n] === 1'b1;
    if (high && !raise_level[n]) raise_rise_clock[n] = raise_clock;
    raise_level[n] = high;
  end
  if (raise_watch) begin
    if (vadc_req === 1'b1) raise_requests.push_back(raise_clock);
    if (vadc_strobe === 1'b1) raise_strobes.push_back(raise_clock);
    if (fault !== 1'b0 || power_good !== 1'b1) raise_pin_faults++;
  end
end

always @(pwm or pwm_oe) begin
  for (int n = 0; n < NumPhases; n++) begin
    bit high;
    high = pwm[n] === 1'b1 && pwm_oe[n] === 1'b1;
    if (high && !raise_high[n]) raise_rise[n] = $realtime + real'(fine_code[n]) * power.tap_ps;
    if (!high && raise_high[n] && raise_watch) begin
      realtime fall;
      raise_pulse_t pulse;
      fall = $realtime;
      if (pwm[n] !== 1'b1) fall += real'(fine_code[n]) * power.tap_ps;
      pulse.phase = n;
      pulse.clock = raise_rise_clock[n];
      pulse.width = (fall - raise_rise[n]) / TickPs;
      raise_pulses.push_back(pulse);
    end
    raise_high[n] = high;
  end
end

function automatic void raise_error(input string what);
  raise_errors++;
  fail(what);
endfunction

function automatic longint raise_floor_div(input longint value, input longint divisor);
  longint quotient;
  quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
endfunction

// Clock of the start of subcycle k, counted from the period that starts at
// the origin
function automatic longint raise_start(input longint origin, input longint k, input int count,
                                       input int period);
  longint q;
  longint j;
  q = raise_floor_div(k, count);
  j = k - q * count;
  return origin + q * period + (j * period) / count;
endfunction

function automatic void raise_judge(input string where, input int count, input int period,
                                    input int latency, input int lead_old, input int lead_new,
                                    input longint write_clock, input longint done_clock,
                                    input longint end_clock, input real width);
  longint origin;
  longint first;
  int advance;
  int pulses[NumPhases];
  longint last[NumPhases];
  bit found;
  advance = period / count - 5 < 15 ? period / count - 5 : 15;

  // Regulation at the pins. Skipped pulses at the start may have rotated
  // the slots, so the grid is found from the rises of all phases.
  if (raise_pulses.size() == 0) begin
    raise_error($sformatf("%s: no pulse at the pins", where));
    return;
  end
  found = 0;
  for (int j = 0; j < count && !found; j++) begin
    bit fits;
    origin = raise_pulses[0].clock - 2 - longint'((j * period) / count);
    fits = 1;
    foreach (raise_pulses[k]) begin
      longint base;
      bit on_grid;
      base = raise_floor_div(raise_pulses[k].clock - 2 - origin, period) * longint'(count);
      on_grid = 0;
      for (int i = 0; i < count; i++)
        if (raise_start(origin, base + i, count, period) == raise_pulses[k].clock - 2) on_grid = 1;
      if (!on_grid) fits = 0;
    end
    found = fits;
  end
  if (!found) begin
    raise_error($sformatf("%s: on edges at the pins off the grid of N = %0d, P = %0d", where,
                          count, period));
    return;
  end
  for (int n = 0; n < NumPhases; n++) begin
    pulses[n] = 0;
    last[n]   = -1;
  end
  foreach (raise_pulses[k]) begin
    raise_pulse_t pulse;
    pulse = raise_pulses[k];
    pulses[pulse.phase]++;
    checks++;
    if (last[pulse.phase] >= 0 && pulse.clock - last[pulse.phase] != period)
      raise_error($sformatf("%s: phase %0d rose in clocks %0d and %0d", where, pulse.phase,
                            last[pulse.phase], pulse.clock));
    else if (pulse.width < width - 0.1 || pulse.width > width + 0.1)
      raise_error($sformatf("%s: phase %0d on for %0.3f ticks from clock %0d, u gives %0.3f",
                            where, pulse.phase, pulse.width, pulse.clock, width));
    last[pulse.phase] = pulse.clock;
  end
  for (int n = 0; n < NumPhases; n++)
    expect_true(n < count ? pulses[n] >= int'((end_clock - write_clock) / period) - 1 :
                    pulses[n] == 0, $sformatf("%s: phase %0d gave %0d pulses", where, n, pulses[n]));

  // One request per subcycle
  if (raise_requests.size() == 0) begin
    raise_error($sformatf("%s: no V request", where));
    return;
  end
  found = 0;
  for (longint k = -4 * count; k < 8 * count && !found; k++) begin
    longint lead;
    lead = raise_start(origin, k, count, period) - raise_requests[0];
    if (lead >= lead_old && lead <= lead_old + advance) begin
      first = k;
      found = 1;
    end
  end
  if (!found) begin
    raise_error($sformatf("%s: first V request in clock %0d is %0d to %0d ticks before no subcycle start",
                          where, raise_requests[0], lead_old, lead_old + advance));
    return;
  end
  foreach (raise_requests[i]) begin
    longint start;
    longint lead;
    int low;
    int high;
    string zone;
    int z;
    start = raise_start(origin, first + i, count, period);
    lead  = start - raise_requests[i];
    if (raise_requests[i] < write_clock) begin
      low  = lead_old;
      high = lead_old + advance;
      zone = "before the raise";
      z = 0;
    end else if (raise_requests[i] >= done_clock + 4 * period) begin
      low  = lead_new;
      high = lead_new + advance;
      zone = "after the raise";
      z = 2;
    end else begin
      low  = 13 + latency;
      high = lead_new + advance;
      zone = "in the raise";
      z = 1;
    end
    if (lead < raise_lead_low[z]) raise_lead_low[z] = int'(lead);
    if (lead > raise_lead_high[z]) raise_lead_high[z] = int'(lead);
    checks++;
    if (lead < low || lead > high) begin
      raise_error($sformatf("%s: V request %0d %s in clock %0d, %0d ticks before the start of its subcycle (clock %0d), expected %0d to %0d",
                            where, i, zone, raise_requests[i], lead, start, low, high));
      break;
    end
  end
  if (raise_start(origin, first + raise_requests.size(), count, period) - lead_new <= end_clock)
    raise_error($sformatf("%s: no V request for the subcycle starting in clock %0d", where,
                          raise_start(origin, first + raise_requests.size(), count, period)));

  // Every request answered after the ADC latency, in order
  while (raise_strobes.size() > 0 && raise_strobes[0] < raise_requests[0] + latency)
    void'(raise_strobes.pop_front());
  foreach (raise_strobes[j]) begin
    checks++;
    if (j >= raise_requests.size() || raise_strobes[j] != raise_requests[j] + latency) begin
      raise_error($sformatf("%s: V strobe %0d in clock %0d does not answer request %0d", where, j,
                            raise_strobes[j], j));
      break;
    end
  end
  expect_true(raise_strobes.size() >= raise_requests.size() - 1, $sformatf(
              "%s: %0d V requests and %0d strobes", where, raise_requests.size(),
              raise_strobes.size()));
endfunction

task automatic raise_case(input int count, input int period, input int latency,
                          input int lead_old, input int lead_new);
  string where;
  logic [31:0] missed[2];
  logic [31:0] unexpected[2];
  logic [31:0] status;
  logic [31:0] irq_status;
  longint write_clock;
  longint done_clock;
  longint end_clock;
  int errors_before;
  where = $sformatf("n=%0d p=%0d latency %0d lead %0d to %0d", count, period, latency, lead_old,
                    lead_new);
  setup_plant(12.0, 0.8);
  reset_block();
  fixed_stage(8, count, period, lead_old, 7000);
  for (int b = 0; b < NumPhases; b++) staged.bank[b].ki = '0;
  adc.v_latency = latency;
  staged.v_latency = 3'(latency);
  staged.v_timeout = 3'd6;
  staged.v_blank = 3'd0;
  staged.v_miss_limit = 8'd8;
  bring_up(20000);
  ticks(8 * period);
  sb.clear_measurements();
  reg_write(AddrIrqStatus, 32'(1) << IrqSenseFaultShift);
  reg_read(AddrVMissed, missed[0]);
  reg_read(AddrVUnexpected, unexpected[0]);
  errors_before = raise_errors;
  raise_requests.delete();
  raise_strobes.delete();
  raise_pulses.delete();
  raise_pin_faults = 0;
  raise_watch = 1;
  ticks(4 * period + int'($urandom % period));

  write_clock = raise_clock;
  staged.v_lead = 7'(lead_new);
  staged.v_miss_limit = 8'd2;
  reg_write(AddrVTiming, v_timing_word(
            .v_latency(staged.v_latency), .v_miss_limit(staged.v_miss_limit),
            .v_timeout(staged.v_timeout), .v_blank(staged.v_blank), .v_lead(staged.v_lead)));
  apply_and_wait();
  done_clock = raise_clock;
  ticks(12 * period);
  end_clock = raise_clock;
  raise_watch = 0;

  reg_read(AddrVMissed, missed[1]);
  reg_read(AddrVUnexpected, unexpected[1]);
  reg_read(AddrStatus, status);
  reg_read(AddrIrqStatus, irq_status);
  raise_lead_low = '{1000, 1000, 1000};
  raise_lead_high = '{0, 0, 0};
  raise_judge(where, count, period, latency, lead_old, lead_new, write_clock, done_clock,
              end_clock, 7000.0 / 512.0);
  checks++;
  if (missed[1] != missed[0] || unexpected[1] != unexpected[0])
    raise_error($sformatf("%s: V_MISSED %0d to %0d and V_UNEXPECTED %0d to %0d across the raise",
                          where, missed[0], missed[1], unexpected[0], unexpected[1]));
  checks++;
  if (status[StatusSenseFaultShift] !== 1'b0 || irq_status[IrqSenseFaultShift] !== 1'b0)
    raise_error($sformatf("%s: sense fault after the raise (STATUS 0x%08h, IRQ_STATUS 0x%08h)",
                          where, status, irq_status));
  checks++;
  if (status[StatusSwitchingShift] !== 1'b1 || raise_pin_faults != 0)
    raise_error($sformatf("%s: switching %0d, %0d clocks with fault high or power_good low",
                          where, status[StatusSwitchingShift], raise_pin_faults));
  $display("INFO %s: %0d V requests, %0d strobes, %0d pulses, leads %0d to %0d before, %0d to %0d in and %0d to %0d after the raise, latency %0d clocks, %0d errors",
           where, raise_requests.size(), raise_strobes.size(), raise_pulses.size(),
           raise_lead_low[0], raise_lead_high[0], raise_lead_low[1], raise_lead_high[1],
           raise_lead_low[2], raise_lead_high[2], sb.latency_max, raise_errors - errors_before);
  measure("latency_clocks", where, real'(sb.latency_max), 12.0,
          sb.latency_max <= 12 && sb.latency_max > 0);
  fixed_release();
endtask

// The largest lead of the sense notes at M = 1: the lead plus the largest
// blanking advance must stay within 11 + L + 2 S_min.
function automatic int raise_lead_limit(input int count, input int period, input int latency);
  int shortest;
  int advance;
  shortest = period / count;
  advance  = shortest - 5 < 15 ? shortest - 5 : 15;
  return 11 + latency + 2 * shortest - advance;
endfunction

task automatic test_vlead_raise();
  raise_errors = 0;
  raise_case(8, 64, 6, 19, 30);
  for (int latency = 1; latency <= 5; latency++)
    raise_case(8, 64, latency, 19, raise_lead_limit(8, 64, latency));
  raise_case(6, 256, 6, 33, 84);
  raise_case(6, 256, 6, 23, 82);
  measure("v_raise_errors", "lead raises", real'(raise_errors), 0.0, raise_errors == 0);
endtask
