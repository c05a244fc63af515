// FIXED-CODE STARTS
// The ADCs read fixed codes and the compensator output is pinned, so the
// plan of every token is known and the plant does not feed back.
localparam int CurrentCodeFixed = 100;

task automatic fixed_stage(input int populated, input int count, input int period, input int lead,
                           input int ontime);
  stage_case(count, period, 25600, 0);
  staged.populated = 4'(populated);
  staged.v_lead = 7'(lead);
  force_command(ontime);
  adc.v_code_fixed = int'(staged.target) / 16;
  adc.v_code_shift = 0;
  for (int n = 0; n < NumPhases; n++) adc.i_code_fixed[n] = CurrentCodeFixed;
endtask

task automatic fixed_release();
  adc.v_code_fixed = -1;
  adc.v_code_shift = 0;
  for (int n = 0; n < NumPhases; n++) adc.i_code_fixed[n] = -1;
endtask

task automatic wait_switching(input bit level, input int limit, input string what);
  int waited;
  waited = 0;
  while (dut.ref_switching !== level && waited < limit) begin
    ticks(1);
    waited++;
  end
  expect_true(dut.ref_switching === level, what);
endtask

// CURRENT REQUESTS AGAINST THE PINS
// Every pulse at the pins must get exactly one current request. A pulse
// whose end is planned at its on edge (a Mod plan at a subcycle start) is
// sampled within half a tick of its midpoint at the stage. Any other pulse
// is sampled half the phase's previous on-time after its coarse on edge,
// where whole ticks may be rounded either way, and never sooner than 2
// ticks. A request may come later only while the ADC port carries another
// phase's request in every clock between. Times are kept from the coarse
// on edge, and the stage rises the on code's taps later.
localparam int RequestHistory = 1024;
localparam real EdgeSlackTicks = 0.05;  // dither of one tap at the off edge

typedef enum int {
  PulsePlanned = 0,
  PulseUnplanned = 1,
  PulseEither = 2
} pulse_kind_e;

bit ireq_watch = 1'b0;
int ireq_period = 64;  // a request belongs to a pulse that rose at most P + 16 ticks before
int ireq_pulses;
int ireq_checked;
int ireq_waited;
int ireq_exempt;
int ireq_errors;
int ireq_kinds[3];
realtime ireq_origin = -1.0;
realtime ireq_sub_start_edge = -1.0;
bit ireq_busy[RequestHistory];
bit ireq_high[NumPhases];
bit ireq_known[NumPhases];  // a pulse has been seen
bit ireq_counted[NumPhases];  // the latest pulse rose while watched
bit ireq_open[NumPhases];  // still waiting for its request
bit ireq_ended[NumPhases];
bit ireq_requested[NumPhases];
bit ireq_exempted[NumPhases];
bit ireq_forced[NumPhases];
bit ireq_planned_start[NumPhases];
realtime ireq_rise[NumPhases];
real ireq_rise_delay[NumPhases];  // ticks from the coarse on edge to the stage
realtime ireq_fall[NumPhases];
realtime ireq_request[NumPhases];
real ireq_previous_ticks[NumPhases];  // on-time of the pulse before, stage level
real ireq_latest_ticks[NumPhases];

initial begin
  for (int n = 0; n < NumPhases; n++) begin
    ireq_high[n] = 0;
    ireq_known[n] = 0;
    ireq_counted[n] = 0;
    ireq_open[n] = 0;
    ireq_previous_ticks[n] = 0.0;
    ireq_latest_ticks[n] = 0.0;
  end
  for (int k = 0; k < RequestHistory; k++) ireq_busy[k] = 0;
end

function automatic longint ireq_index(input realtime at);
  return longint'((at - ireq_origin) / TickPs + 0.5);
endfunction

function automatic void ireq_fail(input string what);
  ireq_errors++;
  fail(what);
endfunction

function automatic void ireq_clear_counts();
  ireq_pulses = 0;
  ireq_checked = 0;
  ireq_waited = 0;
  ireq_exempt = 0;
  ireq_errors = 0;
  for (int k = 0; k < 3; k++) ireq_kinds[k] = 0;
endfunction

// Range of the sampling instant in ticks after the on edge
function automatic void ireq_range(input int n, output real low, output real high);
  real width;
  real planned_low, planned_high;
  real unplanned_low, unplanned_high;
  int whole_low, whole_high;
  width = (ireq_fall[n] - ireq_rise[n]) / TickPs - ireq_rise_delay[n];
  planned_low = ireq_rise_delay[n] + width / 2.0 - 0.5 - EdgeSlackTicks;
  planned_high = ireq_rise_delay[n] + width / 2.0 + 0.5 + EdgeSlackTicks;
  whole_low = (int'($floor(ireq_previous_ticks[n] + EdgeSlackTicks)) + 1) >> 1;
  whole_high = (int'($ceil(ireq_previous_ticks[n] - EdgeSlackTicks)) + 1) >> 1;
  if (whole_low < 2) whole_low = 2;
  if (whole_high < 2) whole_high = 2;
  unplanned_low = real'(whole_low);
  unplanned_high = real'(whole_high);
  if (ireq_forced[n]) begin
    low  = planned_low < unplanned_low ? planned_low : unplanned_low;
    high = planned_high > unplanned_high ? planned_high : unplanned_high;
  end else if (ireq_planned_start[n]) begin
    low  = planned_low;
    high = planned_high;
  end else begin
    low  = unplanned_low;
    high = unplanned_high;
  end
endfunction

function automatic void ireq_evaluate(input int n);
  real low, high, seen;
  longint rise_index, request_index, latest_index;
  ireq_range(n, low, high);
  seen = (ireq_request[n] - ireq_rise[n]) / TickPs;
  ireq_checked++;
  if (seen < low - 1.0e-3) begin
    ireq_fail($sformatf(
              "phase %0d: current sample %0.2f ticks after the on edge at %0t, range %0.2f to %0.2f",
              n, seen, ireq_rise[n], low, high));
    return;
  end
  if (seen <= high + 1.0e-3) return;
  rise_index = ireq_index(ireq_rise[n]);
  request_index = ireq_index(ireq_request[n]);
  latest_index = rise_index + longint'($floor(high + 1.0e-3));
  if (request_index - latest_index > 7) begin
    ireq_fail($sformatf(
              "phase %0d: current sample %0.2f ticks after the on edge at %0t, range %0.2f to %0.2f, %0d clocks late",
              n, seen, ireq_rise[n], low, high, request_index - latest_index));
    return;
  end
  ireq_waited++;
  for (longint k = latest_index; k < request_index; k++) begin
    if (!ireq_busy[k%RequestHistory]) begin
      ireq_fail($sformatf(
                "phase %0d: current sample %0.2f ticks after the on edge at %0t, range %0.2f to %0.2f, port idle before it",
                n, seen, ireq_rise[n], low, high));
      return;
    end
  end
endfunction

// A pulse that the output stop ends, or that rises while the regulator is
// not running, is not checked, because no timer runs while run is low.
// The core reset clears the previous on-times that the sense unit keeps.
always @(posedge clk) begin
  if (ireq_origin < 0.0) ireq_origin = $realtime;
  if (dut.core_rst_n === 1'b0) begin
    for (int n = 0; n < NumPhases; n++) begin
      ireq_known[n] = 0;
      ireq_counted[n] = 0;
      ireq_open[n] = 0;
      ireq_latest_ticks[n] = 0.0;
    end
  end
  if (dut.tb_sub_start === 1'b1) ireq_sub_start_edge = $realtime;
  ireq_busy[ireq_index($realtime)%RequestHistory] = iadc_req === 1'b1;
  for (int n = 0; n < NumPhases; n++) begin
    if (ireq_open[n] && (dut.run !== 1'b1 || dut.ref_switching !== 1'b1)) begin
      ireq_open[n] = 0;
      ireq_exempted[n] = 1;
      ireq_exempt++;
    end
    if (ireq_high[n] && !ireq_forced[n] && dut.nlt_force_on === 1'b1) begin
      ireq_forced[n] = 1;
      if (ireq_counted[n]) ireq_kinds[2]++;
    end
  end
  if (iadc_req === 1'b1) begin
    int p;
    p = int'(iadc_req_phase);
    if (ireq_known[p] && !ireq_requested[p] &&
        $realtime - ireq_rise[p] < real'(ireq_period + 16) * TickPs) begin
      ireq_requested[p] = 1;
      ireq_request[p] = $realtime;
      ireq_open[p] = 0;
      if (ireq_counted[p] && !ireq_exempted[p] && ireq_ended[p]) ireq_evaluate(p);
    end else if (ireq_watch) begin
      ireq_fail($sformatf("phase %0d: current request at %0t with no pulse waiting for one (latest on edge %0t)",
                          p, $realtime, ireq_known[p] ? ireq_rise[p] : -1.0));
    end
  end
end

always @(pwm or pwm_oe) begin
  for (int n = 0; n < NumPhases; n++) begin
    bit high;
    high = pwm[n] === 1'b1 && pwm_oe[n] === 1'b1;
    if (high && !ireq_high[n]) begin
      if (ireq_counted[n] && !ireq_exempted[n] && !ireq_requested[n])
        ireq_fail($sformatf("phase %0d: no current request for the pulse at %0t", n, ireq_rise[n]));
      ireq_previous_ticks[n] = ireq_latest_ticks[n];
      ireq_rise[n] = $realtime;
      ireq_rise_delay[n] = real'(fine_code[n]) * power.tap_ps / TickPs;
      ireq_known[n] = 1;
      ireq_counted[n] = ireq_watch && dut.run === 1'b1 && dut.ref_switching === 1'b1;
      ireq_open[n] = ireq_counted[n];
      ireq_ended[n] = 0;
      ireq_requested[n] = 0;
      ireq_exempted[n] = 0;
      ireq_forced[n] = dut.nlt_force_on === 1'b1;
      ireq_planned_start[n] = $realtime - ireq_sub_start_edge > TickPs - 1.0 &&
          $realtime - ireq_sub_start_edge < TickPs + 1.0 &&
          dut.dpwm_sense_active[n].state == PhMod;
      if (ireq_counted[n]) begin
        ireq_pulses++;
        ireq_kinds[ireq_planned_start[n]?0 : 1]++;
        if (ireq_forced[n]) ireq_kinds[2]++;
      end
    end else if (!high && ireq_high[n]) begin
      ireq_fall[n] = $realtime;
      if (pwm[n] !== 1'b1) ireq_fall[n] += real'(fine_code[n]) * power.tap_ps;
      ireq_latest_ticks[n] = (ireq_fall[n] - ireq_rise[n]) / TickPs - ireq_rise_delay[n];
      ireq_ended[n] = 1;
      if (ireq_counted[n] && !ireq_exempted[n] && ireq_requested[n]) ireq_evaluate(n);
    end
    ireq_high[n] = high;
  end
end

// Pulses that rose in the last period of the watch are left unchecked
task automatic ireq_stop(input int period);
  realtime last;
  ireq_watch = 0;
  last = $realtime - real'(period + 16) * TickPs;
  for (int n = 0; n < NumPhases; n++) begin
    if (ireq_counted[n] && !ireq_exempted[n] && !ireq_requested[n] && ireq_rise[n] < last)
      ireq_fail($sformatf("phase %0d: no current request for the pulse at %0t", n, ireq_rise[n]));
    ireq_counted[n] = 0;
    ireq_open[n] = 0;
  end
endtask

task automatic ireq_report(input string where, input int least_pulses);
  $display("INFO %s: %0d pulses (%0d planned, %0d unplanned, %0d under force-on), %0d checked, %0d waited, %0d exempt, %0d errors",
           where, ireq_pulses, ireq_kinds[0], ireq_kinds[1], ireq_kinds[2], ireq_checked,
           ireq_waited, ireq_exempt, ireq_errors);
  expect_true(ireq_pulses >= least_pulses, $sformatf("%s: only %0d pulses", where, ireq_pulses));
  expect_true(ireq_checked >= ireq_pulses - 8 * 8, $sformatf(
              "%s: %0d of %0d pulses checked", where, ireq_checked, ireq_pulses));
  measure("current_request_errors", where, real'(ireq_errors), 0.0, ireq_errors == 0);
endtask

// Starts of switching with a lead past one subcycle plus the pipeline, as
// in the starts where plans are written while switching is still low
task automatic current_requests_starts(input int count, input int lead, input int starts);
  string where;
  where = $sformatf("starts n=%0d p=64 lead=%0d", count, lead);
  setup_plant(12.0, 0.8);
  reset_block();
  fixed_stage(8, count, 64, lead, 9000);
  adc.v_latency = 3;
  staged.v_latency = 3'd3;
  staged.v_timeout = 3'd6;
  staged.v_blank = 3'd1;
  staged.scale = 16'd43008;
  staged.high_time = 9'd256;
  power.tap_ps = TickPs / 42.0;
  ireq_period = 64;
  ireq_clear_counts();
  ireq_watch = 1;
  bring_up(20000);
  for (int s = 0; s < starts; s++) begin
    ticks(20 * 64);
    write_ctrl(1'b0, 1'b0);
    wait_switching(0, 400, "switching did not stop");
    ticks(200 + ($urandom % 64));
    write_ctrl(1'b1, 1'b0);
    wait_switching(1, 4000, "switching did not start");
  end
  ticks(20 * 64);
  ireq_stop(64);
  ireq_report(where, 15 * count * (starts + 1));
  fixed_release();
endtask

// Force-on between subcycle starts at a pinned command below the minimum on
// time, so slots rotate and a phase can rest for a period
task automatic current_requests_force(input int ontime, input int undershoots);
  string where;
  int events;
  where = $sformatf("force-on n=4 p=128 u=%0d", ontime);
  setup_plant(12.0, 0.8);
  reset_block();
  fixed_stage(4, 4, 128, 20, ontime);
  bring_up(20000);
  nlt_config(20, 0, 2, 200, 300);
  power.monitor_period = 0;
  ticks(20 * 128);
  ireq_period = 128;
  ireq_clear_counts();
  ireq_watch = 1;
  events = 0;
  for (int k = 0; k < undershoots; k++) begin
    ticks(6 * 128 + ($urandom % 256));
    adc.v_code_shift = -40;
    ticks(64);
    adc.v_code_shift = 0;
  end
  ticks(8 * 128);
  ireq_stop(128);
  power.monitor_period = 1;
  expect_true(ireq_kinds[2] > 0, $sformatf("%s: no pulse under force-on", where));
  ireq_report(where, 40);
  fixed_release();
endtask

task automatic test_current_requests();
  current_requests_starts(8, 27, 6);
  current_requests_starts(8, 22, 3);
  current_requests_starts(4, 29, 3);
  current_requests_force(600, 6);
  current_requests_force(2600, 4);
endtask

// DIODE-EMULATION RELEASE
// Each off edge of phase 0 in diode emulation is launched on a rising clock
// edge, with a code of zero or not, and pwm_oe must fall on the rising edge
// that starts the second clock after the launching clock.
bit dio_watch = 1'b0;
bit dio_high = 1'b0;
bit dio_pending;
realtime dio_launch;
bit dio_coded;  // the pending off edge carries a nonzero code
int dio_released[2];  // off edges with code zero and with a code checked
int dio_errors;

always @(pwm[0] or pwm_oe[0]) begin
  if (dio_watch) begin
    if (pwm[0] === 1'b1) dio_pending = 0;
    if (dio_high && pwm[0] !== 1'b1) begin
      dio_pending = 1;
      dio_launch  = $realtime;
      dio_coded   = fine_code[0] != '0;
    end
    if (pwm_oe[0] !== 1'b1 && dio_pending) begin
      realtime offset;
      realtime expected;
      longint launch_clock;
      dio_pending = 0;
      launch_clock = longint'($floor((dio_launch - ireq_origin) / TickPs + 0.5));
      offset = dio_launch - ireq_origin - real'(launch_clock) * TickPs;
      expected = ireq_origin + real'(launch_clock + 2) * TickPs;
      checks++;
      if (offset > 1.0 || offset < -1.0) begin
        dio_errors++;
        fail($sformatf("phase 0 off edge at %0t launched %0.0f ps from a rising clock edge",
                       dio_launch, offset));
      end else if ($realtime < expected - 1.0 || $realtime > expected + 1.0) begin
        dio_errors++;
        fail($sformatf("off edge with code %0s at %0t: pwm_oe fell at %0t, %0.2f clocks after the launching clock started, expected 2",
                       dio_coded ? "nonzero" : "zero", dio_launch, $realtime,
                       ($realtime - ireq_origin - real'(launch_clock) * TickPs) / TickPs));
      end
      dio_released[dio_coded]++;
    end
  end
  dio_high = pwm[0] === 1'b1 && pwm_oe[0] === 1'b1;
end

// The light-load bank takes over in diode emulation and holds its entry
// on-time while the V samples sit on the target, so the current code
// chooses the pulse and with it the off code. A nonzero pinned on-time
// holds the light-load bank there instead, through zero gains and equal
// integrator limits, written before the entry rewrites the integrator.
task automatic diode_release_case(input int code, input int pinned);
  int waited;
  string where;
  where = $sformatf("diode n=1 p=64 current %0d codes", code);
  if (pinned > 0) where = $sformatf("%s on-time pinned at %0d", where, pinned);
  setup_plant(12.0, 0.8);
  reset_block();
  fixed_stage(1, 1, 64, 20, 4000);
  for (int n = 0; n < NumPhases; n++) begin
    staged.i_offset[n] = '0;
    adc.i_code_fixed[n] = code;
  end
  bring_up(20000);
  if (pinned > 0) begin
    reg_write(AddrPhLightKp, 32'd0);
    reg_write(AddrPhLightKi, 32'd0);
    reg_write(AddrPhLightKd, 32'd0);
    reg_write(AddrPhLightIntMin, 32'(pinned));
    reg_write(AddrPhLightIntMax, 32'(pinned));
    wvm_comp_light_bank(0, 0, 0, int'(PhLightShiftReset), pinned, pinned);
  end
  reg_write(AddrPhCtrl, ph_ctrl_word(.diode(1'b1), .undershoot_add(1'b0), .auto(1'b0)));
  waited = 0;
  while (dut.phase_diode !== 1'b1 && waited < 400 * 64) begin
    ticks(64);
    waited += 64;
  end
  expect_true(dut.phase_diode === 1'b1, $sformatf("%s: no diode emulation", where));
  dio_released = '{0, 0};
  dio_errors = 0;
  dio_pending = 0;
  dio_watch = 1;
  ticks(48 * 64);
  dio_watch = 0;
  $display("INFO %s: %0d off edges with code zero and %0d with a code released, %0d errors, latest pulse %0.3f ticks",
           where, dio_released[0], dio_released[1], dio_errors, power.last_pulse_ticks[0]);
  expect_true(dio_released[0] + dio_released[1] >= 16, $sformatf(
              "%s: only %0d releases", where, dio_released[0] + dio_released[1]));

  // A whole-tick on-time has x(0) = 0 taps, so no carry of the dither either
  if (pinned > 0 && pinned % 512 == 0)
    expect_true(dio_released[1] == 0, $sformatf(
                "%s: %0d off edges with a code", where, dio_released[1]));
  fixed_release();
endtask

task automatic test_diode_release();
  int zero;
  int coded;
  int codes[8] = '{5, 2, 3, 4, 6, 7, 8, 9};
  zero  = 0;
  coded = 0;
  foreach (codes[k]) begin
    diode_release_case(codes[k], 0);
    zero  += dio_released[0];
    coded += dio_released[1];
  end

  // whole-tick on-times, at the minimum on time and one tick above
  for (int ticks_on = 3; ticks_on <= 4; ticks_on++) begin
    diode_release_case(5, ticks_on * 512);
    zero  += dio_released[0];
    coded += dio_released[1];
  end
  expect_true(zero > 0 && coded > 0, $sformatf(
              "off edges seen: %0d with code zero, %0d with a code", zero, coded));
endtask

// BALANCE AT A GRID RESTART
// A model of the balance update, fed from the pins and the observation
// points, runs at every period boundary while switching. The trims it gives
// are compared with bal_dist_trim at every boundary that comes long enough
// after the previous one for every earlier update to have finished.
localparam int BalanceSettle = 62;  // clocks from a boundary to the end of its update

bit bmod_on = 1'b0;
int bmod_gain;
int bmod_prop;
int bmod_clip;
int bmod_offset;  // trimmed current offset of every phase, 1/16 code
longint bmod_x[NumPhases];
longint bmod_ep[NumPhases];
longint bmod_d[NumPhases];
longint bmod_t[NumPhases];
int bmod_count_previous;
bit bmod_sampled[NumPhases];
bit bmod_held;
longint bmod_boundary;
longint bmod_clock;
longint bmod_arrival[NumPhases];  // clock at which the latest result arrives
int bmod_updates;
int bmod_compared;
int bmod_mismatches;
int bmod_short_periods;

function automatic longint bmod_round_div(input longint a, input longint b);
  // floor(a / b + 1/2) for b > 0
  longint twice;
  twice = 2 * a + b;
  if (twice >= 0) return twice / (2 * b);
  return -((-twice + 2 * b - 1) / (2 * b));
endfunction

function automatic longint bmod_floor_shift(input longint a, input int shift);
  return a >>> shift;
endfunction

function automatic void bmod_update(input int count);
  longint current[NumPhases];
  longint sum;
  longint mean;
  longint error;
  longint x;
  longint sums[NumPhases];
  longint recip;
  int fresh;
  bit clipped;
  for (int n = 0; n < count; n++) begin
    if (n >= bmod_count_previous) begin
      bmod_x[n]  = 0;
      bmod_ep[n] = 0;
      bmod_d[n]  = 0;
    end
  end
  fresh = 0;
  sum   = 0;
  for (int n = 0; n < count; n++) begin
    current[n] = longint'((adc.i_code_fixed[n] << 4) - bmod_offset);
    if (bmod_sampled[n] && !bmod_held) begin
      fresh++;
      sum += current[n];
    end
  end
  if (fresh > 0) begin
    recip = bmod_round_div(1 << 20, fresh);
    mean  = (sum * recip + (1 << 19)) >>> 20;
    for (int n = 0; n < count; n++) begin
      if (bmod_sampled[n] && !bmod_held) begin
        error = current[n] - mean;
        x = bmod_x[n] - error * longint'(bmod_gain) - (error - bmod_ep[n]) * longint'(bmod_prop) * 16;
        if (x > (longint'(bmod_clip) << 20)) x = longint'(bmod_clip) << 20;
        if (x < -(longint'(bmod_clip) << 20)) x = -(longint'(bmod_clip) << 20);
        bmod_x[n]  = x;
        bmod_ep[n] = error;
      end
    end
  end
  for (int n = 0; n < count; n++) begin
    longint whole;
    longint s;
    whole = bmod_x[n] >>> 20;
    s = bmod_d[n] + ((bmod_x[n] >>> 12) & 255);
    sums[n] = (n > 0 ? sums[n-1] : 0) + whole + (s >> 8);
    bmod_d[n] = s & 255;
  end
  for (int n = 0; n < count; n++) bmod_t[n] = sums[n] - bmod_round_div((n + 1) * sums[count-1], count);
  bmod_count_previous = count;
  bmod_updates++;
endfunction

function automatic void bmod_compare(input string when);
  for (int n = 0; n < bmod_count_previous; n++) begin
    bmod_compared++;
    if (longint'(dut.bal_dist_trim[n]) != bmod_t[n]) begin
      bmod_mismatches++;
      if (bmod_mismatches <= 10)
        fail($sformatf("%s, clock %0d: trim of phase %0d is %0d, balance notes give %0d", when,
                       bmod_clock, n, int'(dut.bal_dist_trim[n]), bmod_t[n]));
    end
  end
endfunction

// Results arrive two clocks after their strobe. The boundary clock belongs
// to the period it ends, so an arrival in it counts for that update.
always @(posedge clk) begin
  bmod_clock++;
  if (iadc_strobe === 1'b1 && iadc_valid === 1'b1) bmod_arrival[int'(iadc_phase)] = bmod_clock + 2;
  if (bmod_on) begin
    for (int n = 0; n < NumPhases; n++)
      if (bmod_arrival[n] == bmod_clock) bmod_sampled[n] = 1;
    if (dut.nlt_active === 1'b1) bmod_held = 1;
    if (dut.ref_switching !== 1'b1) begin
      for (int n = 0; n < NumPhases; n++) begin
        bmod_x[n] = 0;
        bmod_t[n] = 0;
      end
      bmod_count_previous = 0;
    end else if (dut.tb_period_start === 1'b1) begin
      if (bmod_clock - bmod_boundary >= BalanceSettle) bmod_compare("at a boundary");
      if (bmod_clock - bmod_boundary < 64) bmod_short_periods++;
      bmod_boundary = bmod_clock;
      bmod_update(int'(dut.tb_count));
      for (int n = 0; n < NumPhases; n++) bmod_sampled[n] = 0;
      bmod_held = 0;
    end
  end
end

task automatic balance_restart_case(input int undershoots);
  setup_plant(12.0, 0.8);
  reset_block();
  fixed_stage(3, 2, 64, 24, 6000);
  adc.v_latency = 3;
  for (int n = 0; n < NumPhases; n++) adc.i_code_fixed[n] = 100 + 20 * (n % 3);
  bmod_gain = 20000;
  bmod_prop = 1000;
  bmod_clip = 16383;
  bmod_offset = adc.i_offset_codes * 16;
  reg_write(AddrBalGain, 32'(bmod_gain));
  reg_write(AddrBalProp, 32'(bmod_prop));
  reg_write(AddrBalClip, 32'(bmod_clip));
  reg_write(AddrBalCtrl, bal_ctrl_word(.limit_enable(1'b0), .enable(1'b1)));
  reg_write(AddrPhCtrl, ph_ctrl_word(.diode(1'b0), .undershoot_add(1'b1), .auto(1'b0)));
  reg_write(AddrNltUnder, nlt_level_word(.release_value(10), .threshold(30)));
  reg_write(AddrNltTime, nlt_time_word(.over_max(256), .under_max(40)));
  reg_write(AddrNltLockout, 32'd50);
  reg_write(AddrNltCtrl, nlt_ctrl_word(.over_en(1'b0), .under_en(1'b1)));
  power.monitor_period = 0;
  bmod_count_previous = 0;
  bmod_updates = 0;
  bmod_compared = 0;
  bmod_mismatches = 0;
  bmod_short_periods = 0;
  for (int n = 0; n < NumPhases; n++) begin
    bmod_x[n] = 0;
    bmod_t[n] = 0;
    bmod_sampled[n] = 0;
  end
  bmod_held = 0;
  bmod_boundary = 0;
  bmod_on = 1;
  bring_up(20000);
  ticks(40 * 64);
  for (int k = 0; k < undershoots; k++) begin
    ticks(200 + ($urandom % 200));
    adc.v_code_shift_next = -50;
    ticks(20 * 64);
    reg_write(AddrPhase, phase_word(.count(2), .populated(3)));
    apply_and_wait();
    ticks(10 * 64);
  end
  bmod_on = 0;
  $display("INFO balance: %0d updates, %0d short periods, %0d trims compared, %0d mismatches",
           bmod_updates, bmod_short_periods, bmod_compared, bmod_mismatches);
  expect_true(bmod_short_periods >= undershoots / 2, $sformatf(
              "only %0d periods cut by a restart", bmod_short_periods));
  expect_true(bmod_compared > 100, "too few trims compared");
  measure("balance_trim_mismatches", $sformatf("restarts n=2 p=64, %0d undershoots", undershoots),
          real'(bmod_mismatches), 0.0, bmod_mismatches == 0);
  power.monitor_period = 1;
  fixed_release();
endtask

task automatic test_balance_restart();
  balance_restart_case(30);
endtask

// REQUEST SPACING AFTER A LEAD RAISE
// Subcycles are all S ticks long and M = 1, so every request has a nominal
// instant, its subcycle start less the lead it is placed with, and D_min is
// S. A request before its instant was moved by blanking and may follow the
// previous one by H = max(5, V_LATENCY + 1) ticks. One after it was held by
// the request spacing and must come exactly H ticks after the previous one,
// with no less than the lead before the raise. The request after the
// marked one may come sooner than D_min by the raise, and the one after a
// held request by the ticks of that hold. Every other spacing is D_min or
// more.
bit vsp_watch = 1'b0;
int vsp_lead_old;
int vsp_lead_new;
int vsp_sublen;
int vsp_hold;  // least request spacing H
int vsp_requests;
int vsp_errors;
int vsp_raised_seen;
int vsp_held_seen;
longint vsp_clock;
longint vsp_applied;  // clock of the boundary that took the raise
longint vsp_request_clock[$];

always @(posedge clk) begin
  vsp_clock++;
  if (vsp_watch) begin
    if (vadc_req === 1'b1) vsp_request_clock.push_back(vsp_clock);
    if (dut.tb_apply_done === 1'b1) vsp_applied = vsp_clock;
  end
end

function automatic void vsp_error(input string what);
  vsp_errors++;
  fail(what);
endfunction

function automatic void vsp_judge(input string where);
  int marked;
  int dmin;
  int raise;
  int advance_limit;
  longint nominal[$];
  longint hold[$];
  dmin = vsp_sublen > 5 ? vsp_sublen : 5;
  raise = vsp_lead_new - vsp_lead_old;
  advance_limit = vsp_sublen - 5 < 15 ? vsp_sublen - 5 : 15;
  marked = -1;
  // The marked request is the last one at or before its nominal instant,
  // lead_old ticks ahead of the boundary that took the apply.
  foreach (vsp_request_clock[k])
    if (vsp_applied > 0 && vsp_request_clock[k] <= vsp_applied - vsp_lead_old) marked = k;
  if (vsp_applied == 0 || marked < 0) begin
    vsp_error($sformatf("%s: no apply boundary or marked request seen", where));
    return;
  end
  foreach (vsp_request_clock[k]) begin
    if (k <= marked)
      nominal.push_back(vsp_applied - longint'((marked - k) * vsp_sublen) - vsp_lead_old);
    else nominal.push_back(vsp_applied + longint'((k - marked) * vsp_sublen) - vsp_lead_new);
    hold.push_back(vsp_request_clock[k] - nominal[k]);
  end
  for (int k = 1; k < vsp_request_clock.size(); k++) begin
    int gap;
    int least;
    string which;
    gap = int'(vsp_request_clock[k] - vsp_request_clock[k-1]);
    vsp_requests++;
    checks++;
    which = $sformatf("%s: request %0d after the marked one, at clock %0d", where, k - marked,
                      vsp_request_clock[k]);
    if (gap < vsp_hold) begin
      vsp_error($sformatf("%s, %0d clocks after the previous", which, gap));
      continue;
    end
    if (hold[k] < 0) begin
      if (-hold[k] > advance_limit)
        vsp_error($sformatf("%s, %0d ticks before its nominal instant", which, -hold[k]));
      continue;
    end
    if (hold[k] > 0) begin
      vsp_held_seen++;
      if (gap != vsp_hold || (k > marked && hold[k] > raise) || k <= marked)
        vsp_error($sformatf("%s, held %0d ticks and %0d clocks after the previous", which,
                            hold[k], gap));
      continue;
    end
    least = dmin;
    if (k == marked + 1) begin
      vsp_raised_seen++;
      if (dmin - raise < least) least = dmin - raise;
    end
    if (hold[k-1] > 0 && dmin - int'(hold[k-1]) < least) least = dmin - int'(hold[k-1]);
    if (gap < least)
      vsp_error($sformatf("%s, %0d clocks after the previous, least %0d (D_min %0d)", which, gap,
                          least, dmin));
  end
endfunction

task automatic lead_raise_case(input int count, input int lead_old, input int lead_new);
  string where;
  where = $sformatf("n=%0d p=64 lead %0d to %0d", count, lead_old, lead_new);
  setup_plant(12.0, 0.8);
  reset_block();
  fixed_stage(8, count, 64, lead_old, 9000);
  adc.v_latency = 5;
  staged.v_latency = 3'd5;
  staged.v_timeout = 3'd6;
  staged.v_blank = 3'd1;
  bring_up(20000);
  ticks(20 * 64);
  sb.clear_measurements();
  vsp_sublen = 64 / count;
  vsp_hold = int'(staged.v_latency) + 1 > 5 ? int'(staged.v_latency) + 1 : 5;
  vsp_lead_old = lead_old;
  vsp_lead_new = lead_new;
  vsp_applied = 0;
  vsp_request_clock.delete();
  vsp_watch = 1;
  ticks(4 * 64);
  staged.v_lead = 7'(lead_new);
  reg_write(AddrVTiming, v_timing_word(
            .v_latency(staged.v_latency), .v_miss_limit(staged.v_miss_limit),
            .v_timeout(staged.v_timeout), .v_blank(staged.v_blank), .v_lead(staged.v_lead)));
  apply_and_wait();
  ticks(8 * 64);
  vsp_watch = 0;
  vsp_judge(where);
  measure("latency_clocks", where, real'(sb.latency_max), 12.0,
          sb.latency_max <= 12 && sb.latency_max > 0);
  fixed_release();
endtask

task automatic test_lead_raise();
  vsp_requests = 0;
  vsp_errors = 0;
  vsp_raised_seen = 0;
  vsp_held_seen = 0;
  for (int lead = 20; lead <= 29; lead++) lead_raise_case(8, 19, lead);
  lead_raise_case(8, 18, 29);
  lead_raise_case(4, 19, 27);
  $display("INFO lead raise: %0d spacings judged, %0d raises, %0d held requests, %0d errors",
           vsp_requests, vsp_raised_seen, vsp_held_seen, vsp_errors);
  expect_true(vsp_held_seen > 0, "no request held after a raise");
  measure("spacing_errors", "lead raises", real'(vsp_errors), 0.0, vsp_errors == 0);
endtask

// APB ACCESS AROUND THE RESETS
// Words whose every writable bit is flipped by the test write, so a write
// that is half done shows as a mix of old and new bits.
typedef struct {
  logic [11:0] address;
  logic [31:0] writable;
} cut_word_t;

function automatic void cut_words(output cut_word_t words[$]);
  words = '{};
  words.push_back('{AddrPhase, 32'hffff_ffff});
  words.push_back('{AddrVTiming, 32'h07ff_777f});
  words.push_back('{AddrVOffset, 32'h0000_ffff});
  words.push_back('{AddrIrqEnable, 32'h0000_ff1f});
  words.push_back('{AddrBalGain, 32'h0000_ffff});
  words.push_back('{AddrNltLockout, NltLockoutMask});
  words.push_back('{addr_i_trim(3), 32'hffff_3fff});
  words.push_back('{AddrIrqStatus, 32'h0000_0001});
endfunction

// IRQ_STATUS is set by an apply and cleared by writing 1, so its new value
// is zero. Every other word takes its writable bits flipped.
task automatic cut_prepare(input cut_word_t word, output logic [31:0] old_value,
                           output logic [31:0] new_value);
  bit error;
  if (word.address == AddrIrqStatus) begin
    write_ctrl(1'b0, 1'b1);
    ticks(8);
    apb.read(AddrIrqStatus, old_value, error);
    expect_true(old_value[IrqApplyDoneShift] === 1'b1, "APPLY_DONE not set by an apply");
    new_value = old_value & ~word.writable;
  end else begin
    apb.read(word.address, old_value, error);
    new_value = (old_value ^ word.writable) & word.writable;
    if (word.address == AddrPhase) new_value = phase_flip(old_value);
  end
  expect_true(!error, $sformatf("read of 0x%03h failed", word.address));
endtask

// PHASE moves between counts of 3 and 4 of as many populated phases, which
// differ in the three low bits of both fields and stay legal for an apply.
function automatic logic [31:0] phase_flip(input logic [31:0] old_value);
  if (old_value == phase_word(.count(3), .populated(3))) return phase_word(.count(4), .populated(4));
  return phase_word(.count(3), .populated(3));
endfunction

function automatic logic [31:0] cut_data(input cut_word_t word, input logic [31:0] new_value);
  return word.address == AddrIrqStatus ? word.writable : new_value;
endfunction

int cut_cases;
int cut_errors;

typedef enum int {
  OutcomeEither = 0,
  OutcomeRefused = 1,
  OutcomeWritten = 2
} outcome_e;

function automatic void cut_verdict(input string where, input cut_word_t word,
                                    input logic [31:0] old_value, input logic [31:0] new_value,
                                    input logic [31:0] value, input bit error,
                                    input outcome_e outcome);
  bit is_old;
  bit is_new;
  is_old = (value & word.writable) == (old_value & word.writable);
  is_new = (value & word.writable) == (new_value & word.writable);
  cut_cases++;
  checks++;
  if (!is_old && !is_new) begin
    cut_errors++;
    fail($sformatf("%s: 0x%03h reads 0x%08h, neither old 0x%08h nor new 0x%08h", where,
                   word.address, value, old_value, new_value));
  end else if (is_new == error || (outcome == OutcomeRefused && is_new) ||
               (outcome == OutcomeWritten && !is_new)) begin
    cut_errors++;
    fail($sformatf("%s: 0x%03h %s with pslverr %0d", where, word.address,
                   is_new ? "written" : "unchanged", error));
  end
endfunction

// presetn falls at an offset from one rising edge of the transfer: edge 0
// ends the setup phase, 1 the wait state and 2 the access phase, and edge
// -1 starts the setup phase. The port reset is asserted on the second edge
// after the fall. The transfer completes normally when edge 2 is not later
// than that, and otherwise with pslverr and no effect. A fall within
// PresetnWindow of an edge may count that edge or not.
localparam int PresetnWindow = 100;

task automatic presetn_cut(input cut_word_t word, input int edge_index, input int offset_ps);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] value;
  bit write_error;
  bit read_error;
  realtime first_edge;
  realtime fall_at;
  int assert_edge;
  string where;
  where = $sformatf("presetn %0d ps from edge %0d", offset_ps, edge_index);
  cut_prepare(word, old_value, new_value);
  @(posedge clk);
  first_edge = $realtime;
  #2;
  fork
    apb.write(word.address, cut_data(word, new_value), write_error);
    begin
      // the setup phase starts on the next edge and ends on the one after
      fall_at = first_edge + real'(2 + edge_index) * TickPs + real'(offset_ps);
      #(fall_at - $realtime);
      presetn = 0;
    end
  join
  ticks(6);
  @(negedge clk);
  presetn = 1;
  ticks(4);
  apb.read(word.address, value, read_error);
  expect_true(!read_error, $sformatf("%s: read of 0x%03h after presetn failed", where,
                                     word.address));
  assert_edge = (offset_ps < 0 ? edge_index : edge_index + 1) + 1;
  if (offset_ps >= -PresetnWindow && offset_ps <= PresetnWindow)
    cut_verdict(where, word, old_value, new_value, value, write_error, OutcomeEither);
  else
    cut_verdict(where, word, old_value, new_value, value, write_error,
                assert_edge < 2 ? OutcomeRefused : OutcomeWritten);
endtask

// The first transfers after a reset ends. The reset input rises after
// edge 0, and the setup phase of the write ends on edge j. Edges 1 and 2
// are refused, 3 is the first that the port takes.
task automatic access_after_release(input cut_word_t word, input bit core, input int j);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] value;
  bit read_error;
  bit write_error;
  string where;
  where = $sformatf("%s released, setup ending on edge %0d", core ? "rst_n" : "presetn", j);
  if (word.address == AddrIrqStatus) return;
  if (core) begin
    rst_n = 0;
    ticks(80);
    rst_n = 1;
    ticks(4);
  end
  apb.read(word.address, old_value, read_error);
  new_value = (old_value ^ word.writable) & word.writable;
  if (word.address == AddrPhase) new_value = phase_flip(old_value);
  if (core) begin
    rst_n = 0;
    ticks(80);
  end else begin
    presetn = 0;
    ticks(8);
  end
  @(posedge clk);
  #2;
  fork
    begin
      ticks(1);
      @(negedge clk);
      rst_n   = 1;
      presetn = 1;
    end
    begin
      // the requester starts its setup phase just after the next rising edge
      if (j > 1) ticks(j - 1);
      apb.write(word.address, new_value, write_error);
    end
  join
  ticks(4);
  apb.read(word.address, value, read_error);
  expect_true(!read_error, $sformatf("%s: read of 0x%03h failed", where, word.address));
  cut_verdict(where, word, old_value, new_value, value, write_error,
              j <= 2 ? OutcomeRefused : OutcomeWritten);
endtask

task automatic test_reset_access();
  cut_word_t words[$];
  int offsets[7] = '{-7000, -1000, -100, -2, 1, 3000, 9000};
  setup_plant(12.0, 0.8);
  reset_block();
  cut_cases  = 0;
  cut_errors = 0;
  cut_words(words);
  apb.sample_at_edge = 1;
  foreach (words[k]) begin
    for (int edge_index = -1; edge_index <= 2; edge_index++) begin
      foreach (offsets[o]) presetn_cut(words[k], edge_index, offsets[o]);
    end
  end
  foreach (words[k]) begin
    for (int j = 1; j <= 4; j++) begin
      access_after_release(words[k], 1'b0, j);
      access_after_release(words[k], 1'b1, j);
    end
  end
  apb.sample_at_edge = 0;
  $display("INFO reset access: %0d cases, %0d errors", cut_cases, cut_errors);
  measure("reset_access_errors", "presetn cuts and first accesses", real'(cut_errors), 0.0,
          cut_errors == 0);
endtask
