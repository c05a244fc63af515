// Directed limit cuts in the DPWM output stage, at each chain position.
module tb_bal_cut;
  import wv_pkg::*;

  import "DPI-C" function void wvm_dist_reset();
  import "DPI-C" function void wvm_dist_config(
    input int min_on,
    input int min_off,
    input int period,
    input int scale
  );
  import "DPI-C" function int wvm_dist_step(
    input int command,
    input int count,
    input int sublen,
    input int switching,
    input int restart,
    input int trim[8],
    output int state[8],
    output int off_tick[8],
    output int late[8],
    output int taps[8],
    output int saturated,
    output int error
  );

  localparam int Period = 64;
  localparam int MinOn = 3;
  localparam int MinOff = 3;
  localparam int PlanLead = 4;  // plan written this many clocks before its subcycle
  localparam int PinDelay = 2;  // decision to pin
  localparam int Pulses = 64;

  // CLOCK, GRID AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic switching = 1'b0;
  tick_t tb_tick = '0;
  phase_t tb_subcycle = '0;
  logic tb_sub_start = 1'b0;
  logic tb_period_start = 1'b0;
  count_t tb_count = count_t'(2);
  plan_t plan = '0;
  logic [NumPhases-1:0] cut = '0;

  edge_t [NumPhases-1:0] pending;
  edge_t [NumPhases-1:0] active;
  tick_t [NumPhases-1:0] last_ontime;
  logic edge_write;
  logic rst_safe;
  logic [15:0] corrections;
  logic [NumPhases-1:0] pwm;
  logic [NumPhases-1:0] pwm_oe;
  logic [NumPhases-1:0] stage_en;
  logic [NumPhases-1:0][TapW-1:0] fine_code;

  always #5 clk = ~clk;

  wv_dpwm dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .switching             (switching),
      .rst_req               (1'b0),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count),
      .tb_apply_done         (1'b0),
      .dist_dpwm_plan        (plan),
      .dist_dpwm_forced      (1'b0),
      .bal_dpwm_cut          (cut),
      .nlt_dpwm_force_on     (1'b0),
      .nlt_dpwm_force_off    (1'b0),
      .phase_dpwm_diode      (1'b0),
      .phase_dpwm_restart    (1'b0),
      .dpwm_sense_pending    (pending),
      .dpwm_sense_active     (active),
      .dpwm_sense_last_ontime(last_ontime),
      .dpwm_sense_last_shaped(),
      .dpwm_edge_write       (edge_write),
      .dpwm_sense_on_edge    (),
      .prot_dpwm_stop        (1'b0),
      .prot_dpwm_low         (1'b0),
      .prot_dpwm_block       (1'b0),
      .dpwm_rst_safe         (rst_safe),
      .dpwm_prot_safe        (),
      .dpwm_guard_corrections(corrections),
      .dpwm_late_plans       (),
      .dpwm_dist_high        (),
      .pwm                   (pwm),
      .pwm_oe                (pwm_oe),
      .stage_en              (stage_en),
      .fine_code             (fine_code)
  );

  // RESULTS
  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // GRID AND PLANS
  // Subcycle k starts at tick k*S. Each plan comes from the reference
  // distributor with the residue fed back, as the comb would.
  int count = 2;
  int count_next = 2;
  int count_request = 2;  // taken at the next period boundary
  int ontime_ticks = 10;
  int residue = 0;
  int tick = 0;
  int period_number = 0;  // period starts since reset, as the DPWM counts them
  int plan_state[NumPhases];

  task automatic make_plan(input int subcycle, input int period);
    int trim[8];
    int state[8];
    int off_tick[8];
    int late[8];
    int taps[8];
    int saturated;
    int error;
    int command;
    // no tap codes, so the pins can be sampled mid-clock
    for (int n = 0; n < 8; n++) trim[n] = 0;
    command = ontime_ticks * 512 + residue;
    residue = wvm_dist_step(command, count_next, Period / count_next, 1, 0, trim, state, off_tick,
                            late, taps, saturated, error);
    plan.valid = 1'b1;
    plan.tag = '0;
    plan.tag.count = count_t'(count_next);
    plan.tag.sublen = tick_t'(Period / count_next);
    plan.tag.subcycle = phase_t'(subcycle);
    plan.tag.period = period_id_t'(period);
    for (int n = 0; n < NumPhases; n++) begin
      plan.phase[n].state = phase_state_e'(state[n]);
      plan.phase[n].off_tick = tick_t'(off_tick[n]);
      plan.phase[n].late = 1'b0;
      plan.phase[n].taps = '0;
      plan_state[n] = state[n];
    end
  endtask

  always @(negedge clk) begin
    int sublen;
    if (tick == 0) count = count_next;
    sublen = Period / count;
    plan.valid <= 1'b0;
    tb_tick <= tick_t'(tick);
    tb_count <= count_t'(count);
    tb_sub_start <= switching && (tick % sublen == 0);
    tb_period_start <= switching && tick == 0;
    tb_subcycle <= phase_t'(tick / sublen);
    if (switching && tick == 0) period_number++;
    if (switching && tick % sublen == sublen - PlanLead) begin
      if ((tick / sublen) + 1 == count) begin
        count_next = count_request;
        make_plan(0, period_number + 1);
      end else begin
        make_plan((tick / sublen) + 1, period_number);
      end
    end
    tick = (tick + 1) % Period;
  end

  always @(posedge clk) cycle++;

  // PIN MONITOR
  // Sampled mid-clock, because every edge here launches on the rising edge
  longint rise_at[NumPhases];
  longint fall_at[NumPhases];
  int rises[NumPhases];
  logic [NumPhases-1:0] pwm_last = '0;

  always @(negedge clk) begin
    for (int n = 0; n < NumPhases; n++) begin
      if (pwm[n] && !pwm_last[n]) begin
        rise_at[n] = cycle;
        rises[n]++;
      end
      if (!pwm[n] && pwm_last[n]) fall_at[n] = cycle;
    end
    pwm_last = pwm;
  end

  // HELPERS
  // Wait for the clock at which phase n's pin rises, then return
  task automatic wait_rise(input int n);
    longint seen;
    seen = rise_at[n];
    while (rise_at[n] == seen) @(posedge clk);
  endtask

  task automatic pulse_cut(input int n);
    @(negedge clk);
    cut[n] = 1'b1;
    @(negedge clk);
    cut[n] = 1'b0;
  endtask

  task automatic settle(input int ticks_on, input int phases);
    ontime_ticks = ticks_on;
    count_request = phases;
    repeat (8 * Period) @(posedge clk);
  endtask

  // Normal pulse length of phase n, from its latest complete pulse
  function automatic longint last_width(input int n);
    return fall_at[n] - rise_at[n];
  endfunction

  // CASES
  int cut_cases = 0;

  // Cut a pulse after `delay` clocks of its pin high time. Its width must be
  // the larger of the delay and min on, plus the cut's own latency.
  task automatic cut_newest(input int delay);
    longint normal;
    longint width;
    longint rise;
    int expected;
    settle(10, 2);
    wait_rise(0);
    while (pwm[0]) @(posedge clk);
    normal = last_width(0);
    wait_rise(0);
    rise = rise_at[0];
    repeat (delay - 1) @(posedge clk);
    pulse_cut(0);
    while (pwm[0]) @(posedge clk);
    width = fall_at[0] - rise;
    // one clock for the cut to be sampled, one for the off decision
    expected = (delay + 2 > MinOn) ? delay + 2 : MinOn;
    check(width == longint'(expected),
          $sformatf("newest cut after %0d: width %0d, expected %0d (normal %0d)", delay, width,
                    expected, normal));
    check(width < normal, "a cut newest pulse is not shorter than normal");
    cut_cases++;
  endtask

  // A cut while low shortens the next pulse of that phase to min on
  task automatic cut_while_low();
    longint width;
    settle(10, 2);
    wait_rise(0);
    while (pwm[0]) @(posedge clk);
    repeat (4) @(posedge clk);
    pulse_cut(0);
    wait_rise(1);
    while (pwm[1]) @(posedge clk);
    check(last_width(1) == 10, $sformatf("phase 1 pulse changed to %0d", last_width(1)));
    wait_rise(0);
    while (pwm[0]) @(posedge clk);
    width = last_width(0);
    check(width == MinOn, $sformatf("next pulse after a cut while low is %0d, not min on", width));
    wait_rise(0);
    while (pwm[0]) @(posedge clk);
    check(last_width(0) == 10, $sformatf("the pulse after is %0d, not restored", last_width(0)));
    cut_cases++;
  endtask

  // Cut at `delay` clocks into the pulse of phase 0 with the chain given by
  // count and on-time. The phase must then stay low until its next slot.
  task automatic cut_chain(input int phases, input int ticks_on, input int delay,
                           input string where);
    longint rise;
    longint next_rise;
    longint width;
    int rises_before;
    $display("case %s at cycle %0d", where, cycle);
    settle(ticks_on, phases);
    wait_rise(0);
    rise = rise_at[0];
    rises_before = rises[0];
    repeat (delay - 1) @(posedge clk);
    pulse_cut(0);
    while (pwm[0]) @(posedge clk);
    width = fall_at[0] - rise;
    check(width == longint'(delay + 2),
          $sformatf("%s cut after %0d: width %0d, expected %0d", where, delay, width, delay + 2));
    wait_rise(0);
    next_rise = rise_at[0];
    check(next_rise - rise == longint'(Period),
          $sformatf("%s: next on edge %0d clocks after the cut pulse's, not one period", where,
                    next_rise - rise));
    check(rises[0] == rises_before + 1, $sformatf("%s: extra on edge", where));
    while (pwm[0]) @(posedge clk);
    check(last_width(0) == longint'(ticks_on),
          $sformatf("%s: next pulse %0d, not %0d", where, last_width(0), ticks_on));
    cut_cases++;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int n = 0; n < NumPhases; n++) begin
      rise_at[n] = -1;
      fall_at[n] = -1;
      rises[n] = 0;
    end
    cfg = '0;
    cfg.populated = count_t'(NumPhases);
    cfg.count = count_t'(2);
    cfg.period = tick_t'(Period);
    cfg.min_on = MinTimeW'(MinOn);
    cfg.min_off = MinTimeW'(MinOff);
    cfg.scale = ScaleW'(43008);
    cfg.high_time = FineFracW'(256);
    wvm_dist_reset();
    wvm_dist_config(MinOn, MinOff, Period, 43008);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    tick = 0;
    switching = 1'b1;

    // newest Mod pulse, cut inside and before min on
    cut_newest(5);
    cut_newest(1);
    cut_newest(2);
    cut_while_low();
    // N = 2 at 40 ticks: On for the 32-tick subcycle, then Mod for 8
    cut_chain(2, 40, 12, "full subcycle, N = 2");
    cut_chain(2, 40, 35, "chained Mod, N = 2");
    // N = 4 at 40 ticks: On, On, then Mod for 8 ticks
    cut_chain(4, 40, 6, "full subcycle, N = 4");
    cut_chain(4, 40, 20, "second full subcycle, N = 4");
    cut_chain(4, 40, 36, "chained Mod, N = 4");

    $display("checks %0d, cut cases %0d, guard corrections %0d", checks, cut_cases, corrections);
    if (cut_cases != 9) check(1'b0, "not every cut case ran");
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("RESULT FAIL watchdog");
    $finish;
  end

endmodule
