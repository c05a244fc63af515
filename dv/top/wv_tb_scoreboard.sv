// Loop scoreboard: every token stage of the top against the reference model.
module wv_tb_scoreboard
  import wv_pkg::*;
(
    input logic                     clk,
    input logic                     core_rst_n,
    input logic                     run,
    input logic                     switching,
    input logic                     learn_freeze,
    input logic                     preset,
    input ontime_t                  preset_value,
    input logic                     comb_start,
    // V ADC pins
    input logic                     vadc_req,
    input logic                     vadc_strobe,
    input logic                     vadc_valid,
    input logic     [    VAdcW-1:0] vadc_data,
    // observation points
    input vtok_t                    sense_comp_vtok,
    input ref_t                     ref_comp_reference,
    input utok_t                    comp_comb_utok,
    input ctok_t                    comb_dist_ctok,
    input plan_t                    dist_dpwm_plan,
    input residue_t                 comb_residue,        // residue the comb adds
    input logic                     dpwm_edge_write,
    input edge_t    [NumPhases-1:0] dpwm_sense_pending,
    input logic                     tb_sub_start,
    input logic                     tb_period_start,
    input phase_t                   tb_subcycle,
    input count_t                   tb_count,
    input logic                     phase_restart,
    input logic     [         15:0] dpwm_late_plans,
    input logic                     phase_comp_light,
    input ontime_t                  phase_comp_entry,
    input ontime_t                  phase_comp_resume,
    input real                      high_ticks_sum,
    // stage pins
    input logic     [NumPhases-1:0] pwm,
    input logic     [NumPhases-1:0] pwm_oe,
    input logic     [NumPhases-1:0] stage_en,
    input logic     [NumPhases-1:0][TapW-1:0] fine_code
);

  timeunit 1ps; timeprecision 1ps;

  // MODEL
  import "DPI-C" function void wvm_vtrim_reset();
  import "DPI-C" function void wvm_vtrim_config(
    input int v_offset,
    input int v_gain,
    input int ripple_steps,
    input int ripple_shift,
    input int ripple_enable
  );
  import "DPI-C" function int wvm_vtrim_step(
    input int adc,
    input int offset_index,
    input int learn
  );
  import "DPI-C" function void wvm_vtrim_restart();
  import "DPI-C" function void wvm_comp_reset();
  import "DPI-C" function void wvm_comp_bank(
    input int bank,
    input int kp,
    input int ki,
    input int kd,
    input int shift,
    input int int_min,
    input int int_max
  );
  import "DPI-C" function void wvm_comp_limits(
    input int ontime_max,
    input int period,
    input int min_off
  );
  import "DPI-C" function void wvm_comp_preset(input int ontime);
  import "DPI-C" function void wvm_comp_light(
    input int diode,
    input int ontime
  );
  import "DPI-C" function void wvm_comp_resume(input int ontime);
  import "DPI-C" function int wvm_comp_step(
    input int ref_value,
    input int volt,
    input int sample_ok,
    input int bank,
    input int hold,
    input int dist_saturated
  );
  import "DPI-C" function void wvm_comb_reset();
  import "DPI-C" function void wvm_comb_start(input int value);
  import "DPI-C" function int wvm_comb_step(
    input int ontime,
    input int count,
    input int residue
  );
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
  import "DPI-C" function void wvm_dist_force(
    input int force_on,
    input int force_off,
    input int high[8]
  );
  import "DPI-C" function void wvm_dither_reset();
  import "DPI-C" function int wvm_dither_step(
    input int phase,
    input int taps
  );
  import "DPI-C" function int wvm_dither_state(input int phase);
  import "DPI-C" function int wvm_dist_ontime(input int phase);

  localparam int ReportLimit = 20;
  localparam int ResidueBits = 21;  // signed, fine LSB

  typedef struct {
    bit ok;
    int data;
    longint close_edge;
    longint start_edge;  // clock 0 of the token, after any hold
    bit freeze;
  } outcome_t;

  typedef struct {
    bit is_preset;
    int preset_value;
    vtok_t vtok;
    int ref_value;
    longint close_edge;
    longint start_edge;
    longint seen_edge;
    bit stopped;  // outputs stopped when the token entered the compensator
    bit light;  // diode emulation from the phase manager as the token entered
    int entry_ontime;
    int resume_ontime;  // continuous-conduction on-time for an exit from diode emulation
  } comp_entry_t;

  typedef struct {
    utok_t  utok;
    longint close_edge;
    longint start_edge;
    bit     start;  // the comb is refilled from start_value before this token
    int     start_value;
  } comb_entry_t;

  typedef struct {
    ctok_t ctok;
    longint close_edge;
    longint start_edge;
    int commanded;  // comb output y, c less the residue added
    int residue_in;
    bit switching;
    bit restart;
    bit configure;
    int scale;
    bit force_on;
    bit force_off;
    logic [7:0] high;
    int trim[8];
  } dist_entry_t;

  typedef struct {
    longint visible_edge;
    bit saturated;
  } saturation_t;

  // UNIT INPUTS OF THE DISTRIBUTOR AND THE TRIM
  // Driven by the tests of the units that own them, zero otherwise. They are
  // read on the clock the distributor samples them.
  bit force_on_now;
  bit force_off_now;
  logic [7:0] high_now;
  int trim_now[8];
  bit freeze_now;  // learning frozen on the clock a sample is trimmed
  bit hold_now;  // integrator hold of the balance unit's limit events
  bit hold_history[32];

  // CONFIGURATION IN FORCE
  cfg_t staged;  // what software has staged, kept by the configuration layer
  bit follow_cal;  // the distributor takes the calibration engine's values
  int cal_scale;  // engine output, kept current by the testbench
  int v_timeout;  // sense copy of V_TIMEOUT
  int v_latency;  // sense copy of V_LATENCY
  int latency_limit;  // clocks, the target unless a test is outside the V_TIMEOUT bound

  // COUNTS AND RESULTS
  int checks;
  int errors;
  int tokens;
  int misses_expected;
  int unexpected_expected;
  int latency_max;
  int latency_min;
  int latency_other;  // tokens whose latency was not 11
  int latency_held;  // tokens that waited in the hold
  int strobes_held_off;  // strobes dropped with a request outstanding
  bit enable_checks;
  bit plan_model_checks;  // u, comb command, plan, pending edges and residue against the model
  int u_min;
  int u_max;
  int u_last;
  int residue_last;
  longint residue_abs_max;
  int residue_errors;
  int saturated_plans;
  int starts_without_plan;  // subcycle starts while switching with no plan of their own

  // delivered on-time of the latest written plan, for the pin check

  // PIN CONSERVATION
  // Each subcycle's on-time at the stage inputs, summed over all phases,
  // against c - r of its plan, moved by the late pulses that are high across
  // the window ends. A window is 16 periods. The bound is one fine LSB per
  // Mod edge in the window plus one tap, which the dither may hold back
  // across a window end.
  typedef struct {
    longint boundary_edge;
    longint delivered;
    int mod_edges;
    real shift_start;  // late on codes of the pulses high across each boundary
    real shift_end;
    real slack;  // late Mod off edges that fall on either boundary
  } subcycle_t;
  subcycle_t subcycles[$];
  subcycle_t subcycle_now;
  bit subcycle_now_valid;
  real high_ticks_mark;
  bit pins_enable;
  int window_length;  // subcycles per window
  int window_subcycles;
  longint window_expected;
  real window_shift;
  real window_slack;
  real window_seen;
  int window_mod_edges;
  int windows_checked;
  real window_error_max;  // largest window error in fine LSB per Mod edge
  real tap_fine;  // one tap in fine LSB

  // STATE
  longint edge_count;
  bit outstanding;
  longint request_edge;
  longint token_start_last;
  outcome_t outcomes[$];
  comp_entry_t comp_queue[$];
  comb_entry_t comb_queue[$];
  dist_entry_t dist_queue[$];
  saturation_t saturation_history[$];
  bit low_since_arrival;
  bit run_low_seen;
  bit [2:0] run_low_log;  // run low on the last three edges, newest in bit 0
  bit table_restart_due;  // run low since the launch of the last V token
  int previous_count;
  int previous_steps;
  int previous_epoch;
  int ripple_steps_active;
  int expected_offset;
  int expected_state[8];
  int expected_off_tick[8];
  int expected_late[8];
  int expected_code[8];

  // Plans waiting in the DPWM's two-entry pending queue, oldest first
  typedef struct {
    longint delivered;
    longint seq;
    int period;
    int subcycle;
    int count;
    int mod_edges;
    int amount[8];
    int taps[8];
    int state[8];
    int off_tick[8];
    int late[8];
    int code[8];
    bit forced;
    int sublen;
  } queued_plan_t;
  queued_plan_t plan_queue[$];

  // What dpwm_sense_pending shows: the head, or the latest head once the
  // queue has emptied. Unknown after reset and after the cases the notes
  // leave open, up to the next plan written.
  bit shown_known;
  queued_plan_t shown;

  // Period number modulo 4, as the DPWM counts it from the period starts,
  // and the plans it should have counted as late
  int period_now;
  int late_plans;
  int late_plans_last;
  int expected_residue;
  bit residue_update;  // a plan was taken on the last edge
  int residue_visible;  // residue of the latest plan, from its clock 11
  bit residue_pending;  // restart pending in the distributor
  bit [2:0] restart_stages;  // a token that took a restart, in clocks 8 to 10
  bit restart_window;  // a token of a new epoch between the compensator and the distributor
  bit ctok_new_epoch;
  bit preset_pending;
  bit comb_start_pending;  // a start of switching not yet given to a u token
  int comb_start_value;
  int preset_pending_value;
  longint last_vtok_edge;

  // A test clears enable_checks across a stop of switching, which the
  // models do not follow.
  function automatic void fail(input string what);
    if (!enable_checks) return;
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t scoreboard: %s", $time, what);
  endfunction

  function automatic void compare(input string what, input int seen, input int expected);
    checks++;
    if (seen != expected) fail($sformatf("%s seen %0d expected %0d", what, seen, expected));
  endfunction

  // Reset every model to the state the core reset leaves, with the register
  // reset values loaded into the compensator.
  bit epoch_now;  // epoch of the grid in force
  bit ctok_epoch;  // epoch of the latest c token
  bit utok_epoch;  // epoch of the latest u token

  function automatic void reset_models();
    epoch_now = 0;
    ctok_epoch = 0;
    utok_epoch = 0;
    wvm_vtrim_reset();
    wvm_comp_reset();
    for (int b = 0; b < NumPhases; b++) wvm_comp_bank(b, 0, 0, 0, 0, 0, 0);
    wvm_comp_limits(32'h3ffff, 64, 3);
    wvm_comb_reset();
    wvm_dist_reset();
    wvm_dist_config(3, 3, 64, 43008);
    for (int n = 0; n < NumPhases; n++) begin
      flight_high[n] = 0;
      flight_code[n] = 0;
    end
    flight_slack_last = 0.0;
    wvm_dither_reset();
    outstanding = 0;
    token_start_last = -100;
    outcomes.delete();
    comp_queue.delete();
    comb_queue.delete();
    dist_queue.delete();
    saturation_history.delete();
    low_since_arrival = 1;
    run_low_seen = 1;
    run_low_log = '1;
    table_restart_due = 1;
    previous_count = -1;
    previous_steps = 0;
    previous_epoch = -1;
    ripple_steps_active = 0;
    expected_offset = 0;
    shown_known = 0;
    residue_update = 0;
    residue_visible = 0;
    residue_pending = 1;
    restart_stages = '0;
    restart_window = 0;
    ctok_new_epoch = 0;
    preset_pending = 0;
    comb_start_pending = 0;
    comb_start_value = 0;
    last_vtok_edge = -10;
    plan_queue.delete();
    subcycles.delete();
    subcycle_now_valid = 0;
    window_restart();
    period_now = 0;
    late_plans = 0;
    late_plans_last = 0;
  endfunction

  // Subcycle (p, k) lies before the present one, which is at most one
  // period back
  function automatic bit plan_before_now(input int period, input int subcycle);
    return period == (period_now + 3) % 4 || (period == period_now && subcycle < int'(tb_subcycle));
  endfunction

  function automatic void count_late();
    if (late_plans < 65535) late_plans++;
  endfunction

  // The model's plan values are only trusted while they are checked
  function automatic void show(input queued_plan_t plan);
    shown = plan;
    shown_known = plan_model_checks;
  endfunction

  // A late pulse that is high across a subcycle boundary moves LateCode taps
  // of its on-time from the subcycle before into the one after, against its
  // plans. A Mod off edge that falls on the next start is counted in its own
  // subcycle, which leaves up to LateCode taps in the next one.
  bit flight_high[NumPhases];
  int flight_code[NumPhases];
  real flight_slack_last;

  function automatic real flight_shift();
    real total;
    total = 0.0;
    for (int n = 0; n < NumPhases; n++) if (flight_high[n]) total += real'(flight_code[n]);
    return total * tap_fine;
  endfunction

  function automatic void flight_step(input bit taken, input queued_plan_t plan,
                                      inout subcycle_t next);
    real slack;
    slack = 0.0;
    for (int n = 0; n < NumPhases; n++) begin
      int state;
      state = taken ? plan.state[n] : int'(PhOff);
      if ((state == int'(PhOn) || state == int'(PhMod)) && !flight_high[n]) begin
        flight_code[n] = (plan.late[n] != 0 && !plan.forced) ? int'(LateCode) : 0;
        flight_high[n] = 1;
      end
      if (state == int'(PhMod) && flight_code[n] != 0 && plan.off_tick[n] >= plan.sublen)
        slack += real'(LateCode) * tap_fine;
      if (state != int'(PhOn)) flight_high[n] = 0;
    end
    next.shift_end = flight_shift();
    next.slack = slack + flight_slack_last;
    flight_slack_last = slack;
  endfunction

  function automatic void window_restart();
    window_subcycles = 0;
    window_expected = 0;
    window_shift = 0.0;
    window_seen = 0.0;
    window_mod_edges = 0;
  endfunction

  function automatic void clear_measurements();
    latency_max = 0;
    latency_min = 1000;
    latency_other = 0;
    latency_held = 0;
    strobes_held_off = 0;
    u_min = 1 << 30;
    u_max = -1;
    residue_abs_max = 0;
    saturated_plans = 0;
    starts_without_plan = 0;
    windows_checked = 0;
    window_error_max = 0.0;
  endfunction

  function automatic void config_comp(input cfg_t cfg);
    for (int b = 0; b < NumPhases; b++) begin
      wvm_comp_bank(b, int'(cfg.bank[b].kp), int'(cfg.bank[b].ki), int'(cfg.bank[b].kd),
                    int'(cfg.bank[b].shift), int'(cfg.bank[b].int_min), int'(cfg.bank[b].int_max));
    end
    wvm_comp_limits(int'(cfg.ontime_max), int'(cfg.period), int'(cfg.min_off));
  endfunction

  `include "wv_grid.svh"

  initial begin
    checks = 0;
    errors = 0;
    tokens = 0;
    misses_expected = 0;
    unexpected_expected = 0;
    edge_count = 0;
    enable_checks = 1;
    plan_model_checks = 1;
    v_timeout = 6;
    follow_cal = 0;
    v_latency = 6;
    latency_limit = 12;
    residue_errors = 0;
    pins_enable = 0;
    window_length = 16;
    tap_fine = 12.2;
    clear_measurements();
    reset_models();
    compare("residue width", $bits(comb_residue), ResidueBits);
  end

  // Nothing is checked before the first core reset, because the flops come
  // up random and the core reset follows rst_n only after the output hold.
  bit started = 0;

  always @(posedge clk) begin
    edge_count++;
    edge_time = $realtime;
    if (!core_rst_n) started = 1;
    if (!core_rst_n || !started) begin
      reset_models();
    end else begin
      if (tb_period_start) period_now = (period_now + 1) % 4;
      compare("LATE_PLANS", int'(dpwm_late_plans), late_plans_last);
      late_plans_last = late_plans;
      if (!switching) begin
        low_since_arrival = 1;
        plan_queue.delete();
      end
      if (!run) run_low_seen = 1;

      // A V token is seen two edges after its launch clock, and the table
      // restarts when run was low in any clock since the previous launch.
      run_low_log = {run_low_log[1:0], !run};
      if (run_low_log[2]) table_restart_due = 1;

      // A grid restart drops the pending plans and every plan requested
      // before it. The distributor's restart comes later, with the first
      // token of the new epoch, so tokens of the old grid still on their way
      // are planned as usual.
      if (phase_restart) begin
        epoch_now = !epoch_now;
        plan_queue.delete();
      end

      // pending register in every clock, and the residue of the latest plan
      if (plan_model_checks && shown_known) begin
        for (int n = 0; n < NumPhases; n++) begin
          compare($sformatf("pending state phase %0d", n), int'(dpwm_sense_pending[n].state),
                  shown.state[n]);
          if (shown.state[n] == int'(PhMod)) begin
            compare($sformatf("pending off_tick phase %0d", n),
                    int'(dpwm_sense_pending[n].off_tick), shown.off_tick[n]);
          end
          compare($sformatf("pending late phase %0d", n), int'(dpwm_sense_pending[n].late),
                  shown.late[n]);
          compare($sformatf("pending code phase %0d", n), int'(dpwm_sense_pending[n].code),
                  shown.code[n]);
        end
      end
      if (residue_update) begin
        residue_update  = 0;
        residue_visible = expected_residue;
      end

      // the pending plan becomes active at a subcycle start before any write
      if (tb_sub_start) begin
        subcycle_t next;
        bit dropped;
        next.boundary_edge = edge_count + 1;
        next.delivered = 0;
        next.mod_edges = 0;
        next.shift_start = flight_shift();
        next.shift_end = 0.0;
        next.slack = 0.0;
        // A head for an earlier subcycle leaves unused and is counted, and a
        // plan for this subcycle queued behind it is taken in its place.
        dropped = 0;
        if (plan_queue.size() > 0 && plan_before_now(plan_queue[0].period, plan_queue[0].subcycle)) begin
          charged_lost(plan_queue[0], "dropped unused");
          void'(plan_queue.pop_front());
          count_late();
          dropped = 1;
        end
        if (plan_queue.size() > 0 && plan_queue[0].period == period_now &&
            plan_queue[0].subcycle == int'(tb_subcycle)) begin
          next.delivered = plan_queue[0].delivered;
          next.mod_edges = plan_queue[0].mod_edges;
          flight_step(1'b1, plan_queue[0], next);
          pulse_start(1'b1, plan_queue[0], plan_queue[0].seq);
          void'(plan_queue.pop_front());
        end else if (switching) begin
          flight_step(1'b0, no_plan, next);
          starts_without_plan++;
          if (plan_queue.size() > 0) pulse_start(1'b0, plan_queue[0], plan_queue[0].seq);
          else pulse_start(1'b0, no_plan, plan_seq);
        end else begin
          flight_step(1'b0, no_plan, next);
        end

        // An entry left behind moves up and is shown. A taken head stays
        // shown once the queue is empty, but the notes name no fields for a
        // queue emptied by a dropped head.
        if (plan_queue.size() > 0) show(plan_queue[0]);
        else if (dropped) shown_known = 0;
        subcycles.push_back(next);
      end

      // A start refills the comb from the integrator preset, and a u token
      // of the same clock already sees it.
      if (comb_start) begin
        comb_start_pending = 1;
        comb_start_value = int'(preset_value);
      end

      pulse_clock();
      hold_history[edge_count%32] = hold_now;
      pair_v();
      if (sense_comp_vtok.valid) take_vtok();
      if (comp_comb_utok.valid) take_utok();
      if (comb_dist_ctok.valid) take_ctok();
      if (dist_dpwm_plan.valid) take_plan();
      check_residue();
      if (dpwm_edge_write !== (dist_dpwm_plan.valid && dist_dpwm_plan.tag.epoch == epoch_now))
        fail("dpwm_edge_write differs from the kept plan valid");
      // A preset waits for a clock with no token in compensator clocks 2 to 5
      if (preset) begin
        preset_pending = 1;
        preset_pending_value = int'(preset_value);
      end
      if (preset_pending && last_vtok_edge < edge_count - 3) begin
        comp_entry_t entry;
        entry.is_preset = 1;
        entry.preset_value = preset_pending_value;
        comp_queue.push_back(entry);
        preset_pending = 0;
      end
    end
  end

  // The plant has stepped to the rising edge by the falling edge, so the
  // on-time up to a subcycle boundary is read here.
  always @(negedge clk) begin
    real seen;
    real error;
    real bound;
    if (!core_rst_n || !switching || !pins_enable) begin
      subcycle_now_valid = 0;
      window_restart();
      if (subcycles.size() > 0 && subcycles[0].boundary_edge <= edge_count) begin
        subcycle_now = subcycles.pop_front();
        high_ticks_mark = high_ticks_sum;
      end
    end else if (subcycles.size() > 0 && subcycles[0].boundary_edge <= edge_count) begin
      seen = (high_ticks_sum - high_ticks_mark) * 512.0;
      high_ticks_mark = high_ticks_sum;
      if (subcycle_now_valid) begin
        if (window_subcycles == 0) begin
          window_shift = subcycle_now.shift_start;
          window_slack = subcycle_now.slack;
        end
        window_expected += subcycle_now.delivered;
        window_seen += seen;
        window_mod_edges += subcycle_now.mod_edges;
        window_subcycles++;
        if (window_subcycles == window_length) begin
          error = window_seen - real'(window_expected) - window_shift + subcycle_now.shift_end;
          bound = real'(window_mod_edges) + tap_fine + subcycle_now.slack + window_slack;
          checks++;
          windows_checked++;
          if (window_mod_edges > 0 && (error < 0 ? -error : error) / window_mod_edges > window_error_max)
            window_error_max = (error < 0 ? -error : error) / window_mod_edges;
          if ((error < 0 ? -error : error) > bound) begin
            fail($sformatf(
                 "window on-time at the pins %0.1f fine LSB, plans %0d, bound %0.1f",
                 window_seen,
                 window_expected,
                 bound
                 ));
          end
          window_restart();
        end
      end
      subcycle_now = subcycles.pop_front();
      subcycle_now_valid = 1;
    end
  end

  // RESIDUE
  // The comb adds the residue of the latest plan from its clock 11, or zero
  // in every clock with switching or run low, a restart pending or a token
  // that took a restart in clocks 8 to 10. The restart input of a new epoch
  // is raised somewhere between the token's compensator output and its
  // arrival, so zero or the held residue are both taken there.
  function automatic void check_residue();
    logic [ResidueBits-1:0] seen;
    logic [ResidueBits-1:0] held;
    logic [ResidueBits-1:0] expected;
    bit pending;
    bit took;
    seen = comb_residue;
    held = ResidueBits'(residue_visible);
    if (int'($signed(held)) != residue_visible)
      fail($sformatf("model residue %0d outside %0d bits", residue_visible, ResidueBits));
    expected = (residue_pending || !switching || !run || restart_stages != '0) ? '0 : held;
    if (plan_model_checks) begin
      checks++;
      if (restart_window ? (seen !== '0 && seen !== held) : seen !== expected) begin
        fail($sformatf("residue seen %0d expected %0d%s", $signed(seen), $signed(expected),
                       restart_window ? " or 0" : ""));
      end
    end

    // the distributor's pending flag and the restart bits of clocks 8 to 10
    pending = residue_pending || !switching || (comb_dist_ctok.valid && ctok_new_epoch);
    took = comb_dist_ctok.valid && pending;
    restart_stages = {restart_stages[1:0], took};
    residue_pending = !comb_dist_ctok.valid && (residue_pending || !switching);
    if (comb_dist_ctok.valid) restart_window = 0;
  endfunction

  // V PAIRING
  // The pairing rules of the sense front end, rebuilt from the pins.
  function automatic int latency_setting();
    return (v_latency == 0 || v_latency == 7) ? 6 : v_latency;
  endfunction

  // A miss closes at V_LATENCY + V_TIMEOUT, at V_LEAD - 14 or at D_bound - 2
  // if that is sooner, and never before V_LATENCY. D_bound is taken at the N
  // of the request's clock, which the tests that fault strobes keep fixed.
  function automatic int close_age();
    int age;
    int shortest;
    int spacing;
    int steps;
    steps = int'(staged.ripple_steps);
    shortest = int'(shortest_subcycle(int'(staged.period), int'(tb_count), int'(tb_count)));
    spacing = request_spacing_bound(shortest, steps);
    age = latency_setting() + v_timeout;
    if (int'(staged.v_lead) - 14 < age) age = int'(staged.v_lead) - 14;
    if (spacing - 2 < age) age = spacing - 2;
    if (age < latency_setting()) age = latency_setting();
    return age;
  endfunction

  // Shortest V request spacing D_min at the N, P and RIPPLE_STEPS in force
  function automatic int request_spacing();
    return request_spacing_min(int'(staged.period), int'(tb_count), int'(staged.ripple_steps));
  endfunction

  // A close less than 4 clocks after the previous token's clock 0 is held
  // until 4 clocks have passed, because of the residue recurrence.
  function automatic void close_request(input outcome_t outcome);
    outcome.start_edge = outcome.close_edge;
    if (outcome.start_edge < token_start_last + 4) outcome.start_edge = token_start_last + 4;
    token_start_last = outcome.start_edge;
    outcomes.push_back(outcome);
  endfunction

  // Only the next request closes one in the two clocks after a token's
  // clock 0 or while a token waits. A strobe there is unexpected, and a
  // time-out is taken in the third clock.
  function automatic void pair_v();
    outcome_t outcome;
    bit open;
    outcome.freeze = learn_freeze;
    outcome.close_edge = edge_count;
    open = edge_count >= token_start_last + 3;
    if (outstanding && vadc_strobe && open) begin
      outstanding  = 0;
      outcome.ok   = vadc_valid;
      outcome.data = int'(vadc_data);
      if (!vadc_valid) misses_expected++;
      close_request(outcome);
    end else if (outstanding && open && !vadc_strobe &&
                 edge_count >= request_edge + longint'(close_age())) begin
      outstanding  = 0;
      outcome.ok   = 0;
      outcome.data = 0;
      misses_expected++;
      close_request(outcome);
    end else if (vadc_strobe) begin
      unexpected_expected++;
      if (outstanding) strobes_held_off++;
    end
    if (vadc_req) begin
      if (outstanding) begin
        outcome.ok   = 0;
        outcome.data = 0;
        misses_expected++;
        close_request(outcome);
      end
      outstanding  = 1;
      request_edge = edge_count;
    end
  endfunction

  // SENSE TOKEN
  function automatic void take_vtok();
    outcome_t outcome;
    comp_entry_t entry;
    int expected_volt;
    int count;
    int steps;
    tokens++;
    count = int'(sense_comp_vtok.tag.count);
    compare("vtok bank", int'(sense_comp_vtok.tag.bank), count - 1);
    compare("vtok sublen", int'(sense_comp_vtok.tag.sublen), int'(subcycle_length(
            int'(staged.period), count, int'(sense_comp_vtok.tag.subcycle))));
    if (outcomes.size() == 0) begin
      fail("V token without a closed request");
      return;
    end
    outcome = outcomes.pop_front();
    compare("vtok sample_ok", int'(sense_comp_vtok.tag.sample_ok), int'(outcome.ok));

    // trim configuration follows staging while stopped, else the marked token
    if (run_low_seen || sense_comp_vtok.tag.apply) begin
      wvm_vtrim_config(int'(staged.v_offset), int'(staged.v_gain), int'(staged.ripple_steps),
                       int'(staged.ripple_shift), int'(staged.ripple_enable));
      steps = int'(staged.ripple_steps);
      if (run_low_seen) previous_steps = steps;
      run_low_seen = 0;
    end else begin
      steps = previous_steps;
    end
    if (table_restart_due || (previous_count >= 0 && count != previous_count) ||
        steps != previous_steps ||
        (previous_epoch >= 0 && int'(sense_comp_vtok.tag.epoch) != previous_epoch)) begin
      wvm_vtrim_restart();
    end
    table_restart_due = run_low_log[2];
    previous_count = count;
    previous_steps = steps;
    previous_epoch = int'(sense_comp_vtok.tag.epoch);

    if (outcome.ok) begin
      expected_volt = wvm_vtrim_step(outcome.data, int'(sense_comp_vtok.tag.ripple_offset),
                                     (outcome.freeze || freeze_now) ? 0 : 1);
      compare("vtok volt", int'(sense_comp_vtok.volt), expected_volt);
    end else begin
      compare("vtok volt of a miss", int'(sense_comp_vtok.volt), 0);
    end
    entry.is_preset = 0;
    entry.vtok = sense_comp_vtok;
    entry.ref_value = int'(ref_comp_reference);
    entry.close_edge = outcome.close_edge;
    entry.start_edge = outcome.start_edge;
    entry.seen_edge = edge_count;
    entry.stopped = !switching;
    entry.light = phase_comp_light;
    entry.entry_ontime = int'(phase_comp_entry);
    entry.resume_ontime = int'(phase_comp_resume);
    last_vtok_edge = edge_count;
    comp_queue.push_back(entry);
  endfunction

  // COMPENSATOR TOKEN
  function automatic void take_utok();
    comp_entry_t entry;
    comb_entry_t next;
    int expected_u;
    bit saturated;
    while (comp_queue.size() > 0 && comp_queue[0].is_preset) begin
      entry = comp_queue.pop_front();
      wvm_comp_preset(entry.preset_value);
    end
    if (comp_queue.size() == 0) begin
      fail("u token without a V token");
      return;
    end
    entry = comp_queue.pop_front();
    compare("utok delay", int'(edge_count - entry.seen_edge), 4);
    if (comp_comb_utok.tag.epoch != utok_epoch) restart_window = 1;
    utok_epoch = comp_comb_utok.tag.epoch;
    compare("utok tag", int'(comp_comb_utok.tag), int'(entry.vtok.tag));
    // The compensator's copies follow staging while the outputs are stopped
    if (entry.vtok.tag.apply || entry.stopped) config_comp(staged);

    // saturation flag visible to the compensator at its clock 4
    saturated = 0;
    foreach (saturation_history[k]) begin
      if (saturation_history[k].visible_edge <= entry.seen_edge + 2)
        saturated = saturation_history[k].saturated;
    end
    while (saturation_history.size() > 1 && saturation_history[1].visible_edge <= entry.seen_edge + 2)
    void'(saturation_history.pop_front());
    if (hold_history[(entry.seen_edge+2)%32]) saturated = 1;

    wvm_comp_light(int'(entry.light), entry.entry_ontime);
    wvm_comp_resume(entry.resume_ontime);
    expected_u = wvm_comp_step(
        entry.ref_value,
        int'(entry.vtok.volt),
        int'(entry.vtok.tag.sample_ok),
        int'(entry.vtok.tag.bank),
        int'(entry.vtok.tag.hold),
        int'(saturated)
    );
    // The saturation input comes from the model distributor, so u is
    // compared only where the plans are.
    if (plan_model_checks) compare("utok ontime", int'(comp_comb_utok.ontime), expected_u);
    u_last = int'(comp_comb_utok.ontime);
    if (u_last < u_min) u_min = u_last;
    if (u_last > u_max) u_max = u_last;
    next.utok = comp_comb_utok;
    next.start = comb_start_pending;
    next.start_value = comb_start_value;
    comb_start_pending = 0;
    next.close_edge = entry.close_edge;
    next.start_edge = entry.start_edge;
    comb_queue.push_back(next);
  endfunction

  // COMB TOKEN
  function automatic void take_ctok();
    bit epoch_change;
    bit pending;
    comb_entry_t entry;
    dist_entry_t next;
    int residue;
    int expected_c;
    ctok_new_epoch = 0;
    if (comb_queue.size() == 0) begin
      fail("c token without a u token");
      return;
    end
    entry = comb_queue.pop_front();
    compare("ctok tag", int'(comb_dist_ctok.tag), int'(entry.utok.tag));
    epoch_change = comb_dist_ctok.tag.epoch != ctok_epoch;
    ctok_new_epoch = epoch_change;
    ctok_epoch = comb_dist_ctok.tag.epoch;
    pending = low_since_arrival || epoch_change;
    residue = pending ? 0 : residue_last;
    if (entry.start) wvm_comb_start(entry.start_value);
    expected_c = wvm_comb_step(int'(entry.utok.ontime), int'(entry.utok.tag.count), residue);
    if (plan_model_checks) compare("ctok command", int'(comb_dist_ctok.command), expected_c);

    // the distributor takes a pending restart and its configuration here
    next.ctok = comb_dist_ctok;
    next.commanded = expected_c - residue;
    next.residue_in = residue;
    next.close_edge = entry.close_edge;
    next.start_edge = entry.start_edge;
    next.switching = switching;
    next.restart = pending && switching;
    next.configure = low_since_arrival || comb_dist_ctok.tag.apply ||
        (follow_cal && comb_dist_ctok.tag.subcycle == 0);
    next.scale = follow_cal ? cal_scale : int'(staged.scale);
    low_since_arrival = !switching;
    next.force_on = force_on_now;
    next.force_off = force_off_now;
    next.high = high_now;
    for (int n = 0; n < 8; n++) next.trim[n] = trim_now[n];
    dist_queue.push_back(next);
  endfunction

  // PLAN
  function automatic void take_plan();
    dist_entry_t entry;
    int trim[8];
    int high[8];
    int state[8];
    int off_tick[8];
    int late_bit[8];
    int taps[8];
    int saturated;
    int error;
    int residue;
    int latency;
    saturation_t mark;
    bit kept;
    bit late;
    int dither_before[8];
    if (dist_queue.size() == 0) begin
      fail("plan without a c token");
      return;
    end
    entry = dist_queue.pop_front();
    compare("plan tag", int'(dist_dpwm_plan.tag), int'(entry.ctok.tag));
    kept = dist_dpwm_plan.tag.epoch == epoch_now;

    // A plan that arrives in or after the start clock of its own subcycle is
    // dropped, steps no dither and is counted while switching.
    late = kept && switching && (plan_before_now(int'(dist_dpwm_plan.tag.period),
                                                 int'(dist_dpwm_plan.tag.subcycle)) ||
                                 (int'(dist_dpwm_plan.tag.period) == period_now &&
                                  int'(dist_dpwm_plan.tag.subcycle) == int'(tb_subcycle)));
    if (late) count_late();

    // latency from the strobe or time-out edge to the pending write
    latency = int'(edge_count - entry.close_edge);
    if (latency > latency_max) latency_max = latency;
    if (latency < latency_min) latency_min = latency;
    if (latency != 11) latency_other++;
    if (entry.start_edge != entry.close_edge) latency_held++;
    compare("token latency", latency, 11 + int'(entry.start_edge - entry.close_edge));
    checks++;
    if (latency > latency_limit)
      fail($sformatf("token latency %0d clocks, limit %0d", latency, latency_limit));

    if (entry.configure) begin
      wvm_dist_config(int'(staged.min_on), int'(staged.min_off), int'(staged.period),
                      entry.scale);
    end
    for (int n = 0; n < 8; n++) begin
      trim[n] = entry.trim[n];
      high[n] = int'(entry.high[n]);
    end
    wvm_dist_force(int'(entry.force_on), int'(entry.force_off), high);
    residue = wvm_dist_step(
        int'(entry.ctok.command),
        int'(entry.ctok.tag.count),
        int'(entry.ctok.tag.sublen),
        int'(entry.switching),
        int'(entry.restart),
        trim,
        state,
        off_tick,
        late_bit,
        taps,
        saturated,
        error
    );
    for (int n = 0; n < NumPhases; n++) dither_before[n] = wvm_dither_state(n);
    for (int n = 0; n < NumPhases; n++) begin
      if (plan_model_checks) begin
        compare($sformatf("plan state phase %0d", n), int'(dist_dpwm_plan.phase[n].state), state[n]);
        compare($sformatf("plan off_tick phase %0d", n), int'(dist_dpwm_plan.phase[n].off_tick),
                off_tick[n]);
        compare($sformatf("plan late phase %0d", n), int'(dist_dpwm_plan.phase[n].late), late_bit[n]);
        compare($sformatf("plan taps phase %0d", n), int'(dist_dpwm_plan.phase[n].taps), taps[n]);
      end
      expected_state[n] = state[n];
      expected_off_tick[n] = off_tick[n];
      expected_late[n] = late_bit[n];
      expected_code[n] = (state[n] == int'(PhMod) && kept && !late) ? wvm_dither_step(n, taps[n]) : 0;
    end
    residue_update = 1;
    expected_residue = residue;
    residue_last = residue;
    if (error != 0) residue_errors++;
    if (saturated != 0) saturated_plans++;
    if (longint'(residue < 0 ? -residue : residue) > residue_abs_max)
      residue_abs_max = longint'(residue < 0 ? -residue : residue);
    mark.visible_edge = edge_count + 1;
    mark.saturated = saturated != 0;
    saturation_history.push_back(mark);

    // on-time the plan delivers, for the check at the pins
    begin
      queued_plan_t record;
      record.delivered = longint'(entry.ctok.command) - longint'(residue);
      record.seq = plan_seq;
      record.period = int'(dist_dpwm_plan.tag.period);
      record.subcycle = int'(dist_dpwm_plan.tag.subcycle);
      record.count = int'(dist_dpwm_plan.tag.count);
      record.mod_edges = 0;
      record.forced = entry.force_on || entry.force_off;
      record.sublen = int'(entry.ctok.tag.sublen);
      for (int n = 0; n < NumPhases; n++) begin
        if (state[n] == int'(PhMod)) record.mod_edges++;
        record.state[n] = expected_state[n];
        record.off_tick[n] = expected_off_tick[n];
        record.late[n] = expected_late[n];
        record.code[n] = expected_code[n];
        record.amount[n] = wvm_dist_ontime(n);
        record.taps[n] = taps[n];
      end
      log_token(entry, record, residue, dither_before);
      // A written plan lands in the head while switching is low or the queue
      // is empty, and behind the head otherwise. A write into a full queue
      // replaces the second entry.
      if (kept && !late && (!switching || plan_queue.size() == 0)) show(record);
      if (entry.switching && switching && kept && !late) begin
        if (plan_queue.size() >= 2) begin
          fail("plan written into a full pending queue");
          charged_lost(plan_queue[1], "replaced in the pending queue");
          plan_queue[1] = record;
        end else begin
          plan_queue.push_back(record);
        end
      end else begin
        charged_lost(record, "never queued");
      end
    end
  endfunction

  // PIN PULSES
  // With pulse_checks set, every on and off edge at the pins must be the one
  // that the plan taken at its subcycle start and the model's dither give.
  // Every edge switches on a rising clock edge. An on edge comes one clock
  // after the start mark with LateCode when its plan is late and not forced,
  // a Mod off edge off_tick ticks later with the dithered code, and every
  // other off edge, including those of a start without a plan, carries the
  // code of its own on edge. A span of whole subcycles then sums the on-time
  // at the stage inputs against the commands y and the residue change.
  localparam real TickPs = 15625.0;
  localparam real EdgeTolerancePs = 2.0;
  localparam real SpanToleranceLsb = 0.05;

  typedef struct {
    realtime at;
    bit rise;
    int code;
    bit counted;  // belongs to the open span
  } pin_edge_t;

  typedef struct {
    longint seq;
    int commanded;
    int residue_in;
    int residue_out;
    longint charged;
    int dither_before[8];
  } token_t;

  bit pulse_checks;
  real tap_ps;
  int span_periods;  // period starts a span runs for
  bit span_armed;  // open at the first plan of the next start of switching
  bit span_request;  // open at the next subcycle start with a plan

  int pin_edges_checked;
  int pin_edges_missing;
  int pin_edges_unplanned;
  int charged_plans_lost;
  int spans_checked;
  real span_error_max;  // fine LSB
  real span_rounding_max;  // fine LSB, tap rounding and dither held together

  longint plan_seq;
  queued_plan_t no_plan;
  token_t token_log[$];
  pin_edge_t pin_expected[NumPhases][$];
  bit expected_high[NumPhases];
  int expected_on_code[NumPhases];  // code of the on edge of the pulse in flight
  bit pin_high[NumPhases];
  realtime edge_time;
  bit span_open;
  bit span_closing;
  longint span_open_seq;
  longint span_close_seq;
  realtime span_end;
  int span_starts;
  real span_pins_ps;
  real span_rounding;  // fine LSB
  int span_edges;

  initial begin
    pulse_checks = 0;
    tap_ps = TickPs / 42.0;
    span_periods = 4;
    plan_seq = 0;
    pulse_clear();
    clear_pulse_results();
  end

  function automatic void clear_pulse_results();
    pin_edges_checked = 0;
    pin_edges_missing = 0;
    pin_edges_unplanned = 0;
    charged_plans_lost = 0;
    spans_checked = 0;
    span_error_max = 0.0;
    span_rounding_max = 0.0;
  endfunction

  function automatic void pulse_clear();
    for (int n = 0; n < NumPhases; n++) begin
      pin_expected[n].delete();
      expected_high[n] = 0;
      expected_on_code[n] = 0;
    end
    span_open = 0;
    span_closing = 0;
  endfunction

  function automatic string edge_name(input bit rise);
    if (rise) return "on";
    return "off";
  endfunction

  function automatic real tap_lsb();
    return tap_ps / TickPs * 512.0;
  endfunction

  function automatic longint plan_charge(input queued_plan_t plan);
    longint total;
    total = 0;
    for (int n = 0; n < NumPhases; n++) total += longint'(plan.amount[n]);
    return total;
  endfunction

  function automatic void charged_lost(input queued_plan_t plan, input string why);
    if (!pulse_checks || plan_charge(plan) == 0) return;
    charged_plans_lost++;
    fail($sformatf("plan of subcycle %0d charged %0d fine LSB and was %s", plan.subcycle,
                   plan_charge(plan), why));
  endfunction

  function automatic void log_token(input dist_entry_t entry, input queued_plan_t plan,
                                    input int residue, input int dither_before[8]);
    token_t token;
    token.seq = plan_seq;
    token.commanded = entry.commanded;
    token.residue_in = entry.residue_in;
    token.residue_out = residue;
    token.charged = plan_charge(plan);
    token.dither_before = dither_before;
    token_log.push_back(token);
    if (token_log.size() > 256) void'(token_log.pop_front());
    if (pulse_checks && span_armed && entry.switching && switching) begin
      span_armed = 0;
      span_begin(plan_seq, 0.0);
    end
    plan_seq++;
  endfunction

  function automatic void span_begin(input longint seq, input realtime at);
    span_open = 1;
    span_closing = 0;
    span_open_seq = seq;
    span_starts = 0;
    span_pins_ps = 0.0;
    span_rounding = 0.0;
    span_edges = 0;
    for (int n = 0; n < NumPhases; n++) if (expected_high[n]) span_pins_ps -= at;
  endfunction

  function automatic void push_edge(input int n, input realtime at, input bit rise, input int code,
                                    input bit counted);
    pin_edge_t item;
    item.at = at;
    item.rise = rise;
    item.code = code;
    item.counted = counted;
    pin_expected[n].push_back(item);
  endfunction

  // Edges of the plan taken at this subcycle start, or of none
  function automatic void pulse_start(input bit taken, input queued_plan_t plan, input longint seq);
    realtime at;
    bit counted;
    if (!pulse_checks) return;
    at = edge_time + TickPs;
    if (span_request && taken) begin
      span_request = 0;
      span_begin(plan.seq, at);
    end
    if (span_open && !span_closing && tb_period_start && span_starts++ >= span_periods) begin
      span_closing = 1;
      span_close_seq = seq;
      span_end = at + 3.0 * TickPs;
      for (int n = 0; n < NumPhases; n++) if (expected_high[n]) span_pins_ps += at;
    end
    counted = taken && span_open && !span_closing && plan.seq >= span_open_seq;
    for (int n = 0; n < NumPhases; n++) begin
      int state;
      state = taken ? plan.state[n] : int'(PhOff);
      if ((state == int'(PhOn) || state == int'(PhMod)) && !expected_high[n]) begin
        expected_on_code[n] = (plan.late[n] != 0 && !plan.forced) ? int'(LateCode) : 0;
        push_edge(n, at, 1'b1, expected_on_code[n], counted);
        expected_high[n] = 1;
        if (counted) span_rounding -= real'(expected_on_code[n]) * tap_lsb();
      end
      if (state == int'(PhMod)) begin
        push_edge(n, at + real'(plan.off_tick[n]) * TickPs, 1'b0, plan.code[n], counted);
        expected_high[n] = 0;
        if (counted) begin
          span_edges++;
          span_rounding += real'(plan.off_tick[n] * 512 - plan.amount[n]) +
              real'(plan.taps[n]) / 16.0 * tap_lsb();
        end
      end
      if ((state == int'(PhOff) || state == int'(PhTri)) && expected_high[n]) begin
        push_edge(n, at, 1'b0, expected_on_code[n], counted);
        expected_high[n] = 0;
        if (counted) span_rounding += real'(expected_on_code[n]) * tap_lsb();
      end
    end
  endfunction

  // Sum of the span against commanded on-time plus the residue change
  function automatic void span_finish();
    longint commanded;
    longint charged;
    longint residue_in;
    longint residue_out;
    int dither_start[8];
    int dither_end[8];
    int tokens;
    real held;
    real pins;
    real error;
    bit found;
    span_open = 0;
    span_closing = 0;
    commanded = 0;
    charged = 0;
    tokens = 0;
    found = 0;
    for (int n = 0; n < NumPhases; n++) dither_end[n] = wvm_dither_state(n);
    foreach (token_log[k]) begin
      if (token_log[k].seq == span_close_seq) dither_end = token_log[k].dither_before;
      if (token_log[k].seq < span_open_seq || token_log[k].seq >= span_close_seq) continue;
      if (!found) begin
        found = 1;
        residue_in = longint'(token_log[k].residue_in);
        dither_start = token_log[k].dither_before;
      end
      commanded += longint'(token_log[k].commanded);
      charged += token_log[k].charged;
      residue_out = longint'(token_log[k].residue_out);
      tokens++;
    end
    checks++;
    if (!found || tokens != int'(span_close_seq - span_open_seq)) begin
      fail($sformatf("span of plans %0d to %0d has %0d in the log", span_open_seq,
                     span_close_seq, tokens));
      return;
    end
    compare("span planned on-time", int'(charged), int'(commanded + residue_in - residue_out));
    held = 0.0;
    for (int n = 0; n < NumPhases; n++) held += real'(dither_end[n] - dither_start[n]);
    held = held / 16.0 * tap_lsb();
    pins = span_pins_ps / TickPs * 512.0;
    error = pins - span_rounding + held - real'(commanded + residue_in - residue_out);
    spans_checked++;
    if ((error < 0 ? -error : error) > span_error_max) span_error_max = error < 0 ? -error : error;
    if ((span_rounding - held < 0 ? held - span_rounding : span_rounding - held) > span_rounding_max)
      span_rounding_max = span_rounding - held < 0 ? held - span_rounding : span_rounding - held;
    $display("INFO span of %0d plans: pins %0.3f, commanded %0d, residue %0d to %0d, tap rounding %0.3f, dither held %0.3f, error %0.4f fine LSB",
             tokens, pins, commanded, residue_in, residue_out, span_rounding, held, error);
    checks++;
    if ((error < 0 ? -error : error) > SpanToleranceLsb)
      fail($sformatf("span on-time at the stage %0.3f fine LSB, commanded %0d with residue %0d to %0d, off by %0.3f",
                     pins, commanded, residue_in, residue_out, error));
  endfunction

  // Missing edges, the end of a span and a stop, once per rising edge
  function automatic void pulse_clock();
    if (!pulse_checks || !switching) begin
      if (pulse_checks && span_open) fail("switching stopped inside a pin span");
      pulse_clear();
      return;
    end
    for (int n = 0; n < NumPhases; n++) begin
      while (pin_expected[n].size() > 0 && pin_expected[n][0].at + TickPs < edge_time) begin
        pin_edges_missing++;
        fail($sformatf("planned %s edge of phase %0d at %0t never reached the pins",
                       edge_name(pin_expected[n][0].rise), n, pin_expected[n][0].at));
        void'(pin_expected[n].pop_front());
      end
    end
    if (span_closing && edge_time >= span_end) span_finish();
  endfunction

  always @(pwm or pwm_oe or stage_en) begin
    for (int n = 0; n < NumPhases; n++) begin
      bit high;
      realtime at;
      int code;
      high = pwm[n] === 1'b1 && pwm_oe[n] === 1'b1 && stage_en[n] === 1'b1;
      if (high == pin_high[n]) continue;
      pin_high[n] = high;
      if (!pulse_checks || !switching || !core_rst_n) continue;
      at = $realtime;
      code = int'(fine_code[n]);
      if (pin_expected[n].size() > 0 && pin_expected[n][0].rise == high &&
          pin_expected[n][0].at - at < EdgeTolerancePs && at - pin_expected[n][0].at < EdgeTolerancePs) begin
        pin_edges_checked++;
        checks++;
        if (code != pin_expected[n][0].code)
          fail($sformatf("phase %0d %s edge at %0t with code %0d, planned %0d", n,
                         edge_name(high), at, code, pin_expected[n][0].code));
        if (pin_expected[n][0].counted && span_open)
          span_pins_ps += high ? -(at + real'(code) * tap_ps) : at + real'(code) * tap_ps;
        void'(pin_expected[n].pop_front());
      end else begin
        pin_edges_unplanned++;
        fail($sformatf("phase %0d turned %s at %0t, next planned edge %s", n, edge_name(high), at,
                       pin_expected[n].size() > 0 ? $sformatf("%s at %0t",
                       edge_name(pin_expected[n][0].rise), pin_expected[n][0].at) : "none"));
        if (span_open) span_pins_ps += high ? -(at + real'(code) * tap_ps) : at + real'(code) * tap_ps;
      end
    end
  end

endmodule
