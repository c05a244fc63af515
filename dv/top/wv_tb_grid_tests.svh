// GRID SETUP
// The plant is stopped at the target voltage, so the V ADC answers every
// request with the target's code and neither soft start nor protection acts
// on the pulses, while the zero gains and equal integrator limits pin u.
localparam real GridTapPs = TickPs / 42.0;  // exactly the tap of SCALE 43008
localparam int GridLatency = 3;

int grid_ontime = 9000;

task automatic grid_hold_plant();
  setup_plant(12.0, 0.8);
  ticks(2);
  power.plant_on = 0;
endtask

function automatic void grid_stage(input int populated, input int count, input int period,
                                   input int lead);
  staged = reset_config();
  staged.populated = 4'(populated);
  staged.count = 4'(count);
  staged.period = 9'(period);
  staged.min_on = 5'd3;
  staged.min_off = 5'd3;
  staged.v_lead = 7'(lead);
  staged.v_latency = 3'(GridLatency);
  staged.v_timeout = 3'd6;
  staged.v_blank = 3'd1;
  staged.ripple_steps = 2'd0;
  staged.ripple_enable = 1'b0;
  staged.soft_start_slew = 3'd0;
  for (int n = 0; n < NumPhases; n++) staged.i_offset[n] = 14'(adc.i_offset_codes * 16);
  for (int b = 0; b < NumPhases; b++) begin
    staged.bank[b].kp = '0;
    staged.bank[b].ki = '0;
    staged.bank[b].kd = '0;
    staged.bank[b].shift = '0;
    staged.bank[b].int_min = 20'(grid_ontime);
    staged.bank[b].int_max = 20'(grid_ontime);
  end
  staged.scale = 16'd43008;
  staged.high_time = 9'd256;
  cal_override = 1'b1;
  adc.v_latency = GridLatency;

  clock_high_ps = 7812;
  power.tap_ps = GridTapPs;
  power.min_on = 3;
  power.min_off = 3;
  power.period = period;
  power.monitor_period = 1;
  sb.tap_ps = GridTapPs;
  sb.tap_fine = 512.0 / 42.0;
endfunction

// Largest V_LEAD of the sense notes with one sampling offset: 11 + L + 2S
// less the blanking advance, S the shortest subcycle
function automatic int grid_lead_max(input int count, input int period);
  int shortest;
  int advance;
  int lead;
  shortest = period / count;
  advance = shortest - 5 < 15 ? shortest - 5 : 15;
  lead = 11 + GridLatency + 2 * shortest - advance;
  return lead > 127 ? 127 : lead;
endfunction

function automatic int grid_lead_min();
  return 13 + GridLatency;
endfunction

task automatic grid_wait_span(input int spans, input int limit, input string where);
  int waited;
  waited = 0;
  while (sb.spans_checked < spans && waited < limit) begin
    ticks(16);
    waited += 16;
  end
  expect_true(sb.spans_checked >= spans, $sformatf("%s: pin span not closed after %0d ticks",
                                                    where, waited));
endtask

task automatic grid_stop();
  sb.pulse_checks = 0;
  write_ctrl(1'b0, 1'b0);
  ticks(300);
  expect_true(pwm_oe === '0, $sformatf("pwm_oe %b after a stop", pwm_oe));
endtask

task automatic grid_report(input string where);
  $display("INFO grid %s: edges %0d, missing %0d, unplanned %0d, charged plans lost %0d, spans %0d, worst span error %0.4f LSB, rounding up to %0.3f LSB, u %0d..%0d",
           where, sb.pin_edges_checked, sb.pin_edges_missing, sb.pin_edges_unplanned,
           sb.charged_plans_lost, sb.spans_checked, sb.span_error_max, sb.span_rounding_max,
           sb.u_min, sb.u_max);
  expect_true(sb.pin_edges_checked > 0, $sformatf("%s: no pin edge checked", where));
  expect_true(sb.u_min == grid_ontime && sb.u_max == grid_ontime, $sformatf(
              "%s: u %0d..%0d, pinned at %0d", where, sb.u_min, sb.u_max, grid_ontime));
endtask

// START OF SWITCHING
// Reset, stage with switching stopped, then starts of switching from a
// stop. Each start sums its first four periods.
task automatic grid_start_case(input int count, input int period, input int lead,
                               input int starts);
  string where;
  where = $sformatf("start n=%0d p=%0d lead=%0d", count, period, lead);
  grid_hold_plant();
  reset_block();
  grid_stage(8, count, period, lead);
  write_config();
  apply_and_wait();
  sb.clear_measurements();
  sb.clear_pulse_results();
  invariants_on();
  sb.span_periods = 4;
  for (int start = 0; start < starts; start++) begin
    sb.pulse_checks = 1;
    sb.span_armed = 1;
    write_ctrl(1'b1, 1'b0);
    grid_wait_span(start + 1, 4000 + 8 * period, $sformatf("%s start %0d", where, start));
    grid_stop();
  end
  grid_report(where);
  invariants_report(where);
  inv.enable = 0;
endtask

task automatic test_grid_start();
  int counts[9];
  int periods[9];
  int lead;
  grid_ontime = 9000;

  // the case of the defect report first
  grid_start_case(8, 64, 27, 3);

  // every lead at N = 8 and P = 64
  for (lead = grid_lead_min(); lead < grid_lead_max(8, 64); lead++) grid_start_case(8, 64, lead, 2);

  // both ends and one lead between at other N and P
  counts = '{4, 3, 6, 2, 5, 1, 8, 7, 8};
  periods = '{64, 100, 256, 128, 80, 64, 100, 64, 256};
  for (int k = 0; k < 9; k++) begin
    int high;
    high = grid_lead_max(counts[k], periods[k]);
    grid_ontime = 9000 + int'($urandom % 4000);
    grid_start_case(counts[k], periods[k], high, 2);
    grid_start_case(counts[k], periods[k],
                    grid_lead_min() + int'($urandom % (high - grid_lead_min() + 1)), 2);
    grid_start_case(counts[k], periods[k], grid_lead_min(), 1);
  end
endtask

// PHASE-COUNT CHANGES
// Applies of PHASE.COUNT while switching, a few periods apart. One span
// covers every change, from a period before the first apply.
task automatic grid_count_case(input int populated, input int period, input int lead,
                               input int counts[$], input int gaps[$]);
  string where;
  where = $sformatf("count p=%0d lead=%0d u=%0d", period, lead, grid_ontime);
  grid_hold_plant();
  reset_block();
  grid_stage(populated, counts[0], period, lead);
  write_config();
  apply_and_wait();
  sb.clear_measurements();
  sb.clear_pulse_results();
  sb.pulse_checks = 1;
  write_ctrl(1'b1, 1'b0);
  ticks(8 * period + 2000);
  invariants_on();
  sb.span_periods = 4 * counts.size() + 4;
  foreach (gaps[k]) sb.span_periods += gaps[k];
  sb.span_request = 1;
  ticks(period);
  for (int k = 1; k < counts.size(); k++) begin
    staged.count = 4'(counts[k]);
    reg_write(AddrPhase, phase_word(.count(staged.count), .populated(staged.populated)));
    apply_and_wait();
    inv.window_length = 16 * counts[k];
    ticks(gaps[k-1] * period);
  end
  grid_wait_span(1, sb.span_periods * period + 4000, where);
  expect_true(inv.count_changes == counts.size() - 1, $sformatf(
              "%s: %0d N changes seen, %0d applied", where, inv.count_changes, counts.size() - 1));
  grid_stop();
  grid_report(where);
  invariants_report(where);
  inv.enable = 0;
endtask

task automatic test_grid_count();
  int counts[$];
  int gaps[$];
  int periods[4];

  // the case of the defect report first
  grid_ontime = 6000;
  counts = '{4, 2, 3, 4, 1, 2};
  gaps = '{3, 3, 3, 3, 3};
  grid_count_case(4, 128, 24, counts, gaps);

  // random changes at several P, u and leads, u below the minimum on time
  // included so that slots rotate
  periods = '{64, 100, 128, 256};
  for (int k = 0; k < 12; k++) begin
    int period;
    int populated;
    int high;
    period = periods[k%4];
    populated = 2 + int'($urandom % 7);
    counts.delete();
    gaps.delete();
    counts.push_back(1 + int'($urandom % populated));
    high = 127;
    for (int change = 0; change < 6; change++) begin
      int count;
      do count = 1 + int'($urandom % populated); while (count == counts[$]);
      counts.push_back(count);
      gaps.push_back(1 + int'($urandom % 4));
    end
    foreach (counts[j]) if (grid_lead_max(counts[j], period) < high) high = grid_lead_max(counts[j], period);
    case (k % 3)
      0: grid_ontime = 512 + int'($urandom % 1024);
      1: grid_ontime = 2048 + int'($urandom % (period * 256));
      default: grid_ontime = period * 256 + int'($urandom % (period * 200));
    endcase
    grid_count_case(populated, period, grid_lead_min() + int'($urandom % (high - grid_lead_min() + 1)),
                    counts, gaps);
  end
endtask
