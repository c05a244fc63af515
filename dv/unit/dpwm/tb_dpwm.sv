// Unit testbench of the DPWM against a clock-accurate output-stage model.
module tb_dpwm;
  import wv_pkg::*;

  import "DPI-C" function void wvm_dither_reset();
  import "DPI-C" function int wvm_dither_step(
    input int phase,
    input int taps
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

  localparam longint WatchdogCycles = 3_000_000;
  localparam int History = 8;
  localparam int Never = -100_000;  // clock of an edge that never happened
  localparam int AgeMax = 511;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic switching = 1'b0;
  logic rst_req = 1'b0;
  tick_t tb_tick = '0;
  phase_t tb_subcycle = '0;
  logic tb_sub_start = 1'b0;
  logic tb_period_start = 1'b0;
  count_t tb_count = count_t'(1);
  logic tb_apply_done = 1'b0;
  plan_t plan = '0;
  logic force_on = 1'b0;
  logic grid_restart = 1'b0;
  logic plan_forced = 1'b0;
  logic diode = 1'b0;
  logic [NumPhases-1:0] cut = '0;

  edge_t [NumPhases-1:0] dpwm_sense_pending;
  edge_t [NumPhases-1:0] dpwm_sense_active;
  tick_t [NumPhases-1:0] dpwm_sense_last_ontime;
  logic [NumPhases-1:0] dpwm_sense_last_shaped;
  logic dpwm_edge_write;
  logic dpwm_rst_safe;
  logic [15:0] dpwm_guard_corrections;
  logic [15:0] dpwm_late_plans;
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
      .rst_req               (rst_req),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count),
      .tb_apply_done         (tb_apply_done),
      .dist_dpwm_plan        (plan),
      .dist_dpwm_forced      (plan_forced),
      .bal_dpwm_cut          (cut),
      .nlt_dpwm_force_on     (force_on),
      .nlt_dpwm_force_off    (1'b0),
      .phase_dpwm_diode      (diode),
      .phase_dpwm_restart    (grid_restart),
      .dpwm_sense_pending    (dpwm_sense_pending),
      .dpwm_sense_active     (dpwm_sense_active),
      .dpwm_sense_last_ontime(dpwm_sense_last_ontime),
      .dpwm_sense_last_shaped(dpwm_sense_last_shaped),
      .dpwm_edge_write       (dpwm_edge_write),
      .dpwm_sense_on_edge    (),
      .prot_dpwm_stop        (1'b0),
      .prot_dpwm_low         (1'b0),
      .prot_dpwm_block       (1'b0),
      .dpwm_rst_safe         (dpwm_rst_safe),
      .dpwm_prot_safe        (),
      .dpwm_guard_corrections(dpwm_guard_corrections),
      .dpwm_late_plans       (dpwm_late_plans),
      .dpwm_dist_high        (),
      .pwm                   (pwm),
      .pwm_oe                (pwm_oe),
      .stage_en              (stage_en),
      .fine_code             (fine_code)
  );

  // BOOKKEEPING
  longint cycle = 0;  // clock that ends at the next rising edge
  int checks = 0;
  int errors = 0;
  string first_error = "";
  int seed = 1;

  bit force_seen = 0;  // a force level or a forced plan has been driven
  int shaped_checks = 0;
  int seen_code_off = 0;  // off edges with a nonzero code
  int seen_late_on = 0;  // on edges with LateCode
  int seen_w_edges = 0;  // Mod off edges in the tick after a late on edge's whole ticks
  int seen_length_offs = 0;  // Mod off edges at the subcycle length, taken at the next start
  int seen_zero_offs = 0;  // Mod off edges at off tick 0
  int seen_extra_on = 0;  // on edges held by the extra tick alone
  int seen_extra_off = 0;  // off edges held by the extra tick alone
  int seen_extra_dist = 0;  // of those, under distributor plans
  int seen_corrections = 0;
  int seen_tri = 0;
  int seen_adds = 0;
  int seen_safe = 0;
  int seen_plans = 0;
  int seen_carry_windows = 0;
  int seen_first_plans = 0;
  int seen_chain_fine = 0;
  int seen_late_drops = 0;  // late plans dropped on arrival
  int seen_late_small = 0;  // of those, at N = 1 and 2
  int seen_missing = 0;  // live subcycle starts with no plan
  int seen_chain_waits = 0;  // low phases held off in a chain they missed
  int seen_period_waits = 0;  // planned on edges held less than P after the latest slot
  int seen_run_waits = 0;  // later starts of a run before its first plan is taken
  bit model_run_started;  // a subcycle start since switching rose
  int seen_diode_code = 0;  // diode releases after an off edge with a code
  int seen_diode_plain = 0;  // and after one with code 0
  bit command_walk = 1;  // random walk of the distributor command
  bit model_on = 1;  // the model has no force levels or grid restarts

  function automatic void fail(input string message);
    errors++;
    if (errors <= 12) $display("ERROR cycle %0d: %s", cycle, message);
    if (first_error == "") first_error = message;
  endfunction

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // OUTPUT STAGE MODEL
  // Written from the DPWM notes: decisions per clock, pins two clocks later.
  typedef enum int {
    ModelTri,
    ModelLow,
    ModelHigh
  } model_state_e;

  model_state_e model_state[NumPhases];
  int model_on_at[NumPhases];
  int model_off_at[NumPhases];
  int model_slot_at[NumPhases];  // subcycle start that asked for the latest on edge
  int model_on_code[NumPhases];  // code of the latest on edge
  int model_off_code[NumPhases];  // code of the latest off edge
  bit model_request[NumPhases];
  bit model_held[NumPhases];  // a Mod off edge held by the guard
  int model_held_code[NumPhases];
  int model_request_code[NumPhases];
  bit model_on_counted[NumPhases];
  bit model_off_counted[NumPhases];
  int model_code[NumPhases];
  int model_code_left[NumPhases];
  int model_last_on[NumPhases];
  edge_t model_pending[NumPhases];  // head of the two-entry queue
  edge_t model_second[NumPhases];
  edge_t model_active[NumPhases];
  bit model_pending_valid;
  int model_pending_sub;
  int model_pending_period;
  bit model_second_valid;
  int model_second_sub;
  int model_second_period;
  int model_period;  // period starts since reset, modulo 4
  int model_late;
  bit model_missing;  // a live subcycle of this period had no plan
  int model_sub_tick;
  bit model_live;  // a plan of the present run was taken or dropped late
  int model_min_on;
  int model_min_off;
  int model_populated;
  int model_length;
  int model_corrections;
  bit model_safe;

  // per decision clock, for the pins two clocks later
  bit history_level[History][NumPhases];
  bit history_tri[History][NumPhases];
  int history_code[History][NumPhases];
  bit history_enable[History][NumPhases];

  logic [NumPhases-1:0] pwm_first_half;

  function automatic int slot(input int at);
    return at % History;
  endfunction

  task automatic model_reset();
    for (int n = 0; n < NumPhases; n++) begin
      model_state[n] = ModelTri;
      model_on_at[n] = Never;
      model_off_at[n] = Never;
      model_slot_at[n] = Never;
      model_on_code[n] = 0;
      model_off_code[n] = 0;
      model_request[n] = 0;
      model_request_code[n] = 0;
      model_held[n] = 0;
      model_held_code[n] = 0;
      model_on_counted[n] = 0;
      model_off_counted[n] = 0;
      model_code[n] = 0;
      model_code_left[n] = 0;
      model_last_on[n] = 0;
      model_pending[n] = '0;
      model_active[n] = '0;
      for (int h = 0; h < History; h++) begin
        history_level[h][n] = 0;
        history_tri[h][n] = 1;
        history_code[h][n] = 0;
        history_enable[h][n] = 0;
      end
    end
    model_pending_valid = 0;
    model_pending_sub = 0;
    model_pending_period = 0;
    model_second_valid = 0;
    model_second_sub = 0;
    model_second_period = 0;
    model_period = 0;
    model_late = 0;
    model_missing = 0;
    model_sub_tick = AgeMax;
    model_live = 0;
    model_run_started = 0;
    model_min_on = 3;
    model_min_off = 3;
    model_populated = 0;
    model_length = PeriodMax;
    model_corrections = 0;
    model_safe = 0;
    wvm_dither_reset();
  endtask

  function automatic int floor3(input int value);
    return value < 3 ? 3 : value;
  endfunction

  // One clock of decisions, from the inputs of clock x
  task automatic model_step(input int x);
    bit stop;
    bit take_cfg;
    int sub_tick;
    int min_on;
    int min_off;
    int populated;
    int period;
    int corrections;
    bit all_tri;
    edge_t now[NumPhases];
    int period_now;
    int period_last;
    bit take;
    bit stale;
    bit skip;
    bit late;

    stop = !switching || rst_req;
    take_cfg = tb_apply_done || !switching;
    min_on = floor3(take_cfg ? int'(cfg.min_on) : model_min_on);
    min_off = floor3(take_cfg ? int'(cfg.min_off) : model_min_off);
    populated = take_cfg ? int'(cfg.populated) : model_populated;
    period = take_cfg ? int'(cfg.period) : model_length;
    sub_tick = tb_sub_start ? 0 : model_sub_tick;

    // A plan names its subcycle by index and period number. The head is
    // taken at its own start, and a head for an earlier subcycle is dropped,
    // with a plan for this subcycle behind it taken instead.
    period_now = (model_period + int'(tb_period_start)) % 4;
    period_last = (period_now + 3) % 4;
    take = tb_sub_start && model_pending_valid && model_pending_period == period_now
        && model_pending_sub == int'(tb_subcycle);
    stale = tb_sub_start && model_pending_valid && (model_pending_period == period_last
        || (model_pending_period == period_now && model_pending_sub < int'(tb_subcycle)));
    skip = stale && model_second_valid && model_second_period == period_now
        && model_second_sub == int'(tb_subcycle);
    // A start with no plan after the first plan of the run holds every low
    // phase low up to the next period start
    if (tb_sub_start)
      model_missing = (model_live && !(take || skip)) || (model_missing && !tb_period_start);
    if (tb_sub_start && model_live && !(take || skip)) seen_missing++;
    if (tb_sub_start && switching && model_run_started && !model_live && !(take || skip))
      seen_run_waits++;
    for (int n = 0; n < NumPhases; n++) begin
      if (!tb_sub_start) now[n] = model_active[n];
      else if (take) now[n] = model_pending[n];
      else if (skip) now[n] = model_second[n];
      else now[n] = '0;
    end

    all_tri = 1;
    corrections = 0;
    for (int n = 0; n < NumPhases; n++) begin
      bit present;
      bit leave;
      bit held;
      bit due;
      bit mod_off;
      bit want_low;
      bit low_ok;
      bit tri_ok;
      bit request;
      int request_code;
      int off_code;
      int on_needed;
      int off_needed;
      bit on;
      bit on_wait;
      bit drop;
      bit off;
      bit off_wait;
      bit go_tri;
      bit hold;
      if (model_state[n] != ModelTri) all_tri = 0;
      present = n < populated;

      // The leaving plan's Mod off edge at the subcycle length is taken in
      // the start clock, ahead of the new plan. A Mod off edge that the guard
      // holds keeps its code until it launches, across a start too.
      held = model_held[n] && model_state[n] == ModelHigh;
      leave = tb_sub_start && model_state[n] == ModelHigh && model_active[n].state == PhMod
          && model_sub_tick >= int'(model_active[n].off_tick);
      due = now[n].state == PhMod && sub_tick >= int'(now[n].off_tick);
      mod_off = (held || leave || due) && !stop && present;
      want_low = stop || !present || held || leave || due || now[n].state == PhOff
          || now[n].state == PhTri;
      off_code = !mod_off ? model_on_code[n] : held ? model_held_code[n]
          : leave ? int'(model_active[n].code) : int'(now[n].code);

      // A low phase whose previous plan had it On waits for its own slot,
      // except at N = 1 after an On with its late bit clear
      if (tb_sub_start) begin
        request = model_state[n] != ModelHigh && (now[n].state == PhOn || now[n].state == PhMod);
        request_code = now[n].late ? int'(LateCode) : 0;
        hold = model_live && model_active[n].state == PhOn
            && !(int'(tb_count) == 1 && !model_active[n].late);
        if (request && hold && !stop && n < populated) seen_chain_waits++;
        request = request && !hold && !model_missing;
        // a planned on edge less than P after the slot of the latest one waits
        if (request && x - model_slot_at[n] < period && !stop && present) begin
          seen_period_waits++;
          check(mode != PlanDist, $sformatf(
                "phase %0d: distributor plan held, latest slot %0d clocks before", n,
                x - model_slot_at[n]));
        end
        request = request && x - model_slot_at[n] >= period;
        model_on_counted[n] = 0;
      end else begin
        request = model_request[n];
        request_code = model_request_code[n];
      end
      request = request && !stop && present;

      // guards, with one tick more where the earlier edge has the larger code
      on_needed = min_off + int'(model_off_code[n] > request_code);
      off_needed = min_on + int'(model_on_code[n] > off_code);
      low_ok = (x - model_off_at[n]) >= on_needed;
      tri_ok = (x - model_off_at[n]) >= min_off + int'(model_off_code[n] != 0);
      on = request && !due && low_ok;
      on_wait = request && !due && !low_ok;
      drop = request && due;
      if ((on_wait || drop) && !model_on_counted[n]) corrections++;
      if (on_wait && (x - model_off_at[n]) >= min_off) begin
        seen_extra_on++;
        if (mode == PlanDist) seen_extra_dist++;
      end
      model_on_counted[n] = on_wait;
      model_request[n] = on_wait;
      model_request_code[n] = request_code;

      off = model_state[n] == ModelHigh && want_low && (x - model_on_at[n]) >= off_needed;
      off_wait = model_state[n] == ModelHigh && want_low && (x - model_on_at[n]) < off_needed;
      if (off_wait && !model_off_counted[n] && !stop) corrections++;
      if (off_wait && !stop && (x - model_on_at[n]) >= min_on) begin
        seen_extra_off++;
        if (mode == PlanDist) seen_extra_dist++;
      end
      model_off_counted[n] = off_wait;
      model_held[n] = off_wait && mod_off;
      model_held_code[n] = off_code;

      go_tri = model_state[n] == ModelLow && !on && tri_ok
               && (stop || ((!present || now[n].state == PhTri) && (x - model_on_at[n]) >= period));
      // Diode emulation releases the stage two clocks after the off decision
      if (model_state[n] == ModelLow && !on && diode && (x - model_off_at[n]) >= 2) begin
        if (!go_tri && x - model_off_at[n] == 2) begin
          if (model_off_code[n] != 0) seen_diode_code++;
          else seen_diode_plain++;
        end
        go_tri = 1;
      end

      if (on) begin
        model_state[n] = ModelHigh;
        model_on_at[n] = x;
        model_slot_at[n] = x - sub_tick;
        model_on_code[n] = request_code;
        if (request_code != 0) seen_late_on++;
      end else if (off) begin
        model_state[n] = ModelLow;
        model_off_at[n] = x;
        model_off_code[n] = off_code;
        model_last_on[n] = (x - model_on_at[n]) > AgeMax ? AgeMax : x - model_on_at[n];
        if (off_code != 0) seen_code_off++;
        if (mod_off && leave && !held) seen_length_offs++;
        if (mod_off && !held && !leave && now[n].off_tick == '0) seen_zero_offs++;
        if (mod_off && !held && !leave && sub_tick == 0 && off_code != 0) seen_chain_fine++;
        if (mod_off && model_on_code[n] == int'(LateCode) && off_code < int'(LateCode))
          seen_w_edges++;
      end else if (go_tri) begin
        model_state[n] = ModelTri;
      end

      // fine code: each edge's code for three clocks, or until the next edge
      if (on || off) begin
        model_code[n] = on ? request_code : off_code;
        model_code_left[n] = 2;
      end else if (model_code_left[n] > 0) begin
        model_code_left[n]--;
      end else begin
        model_code[n] = 0;
      end

      history_level[slot(x)][n] = model_state[n] == ModelHigh;
      history_tri[slot(x)][n] = model_state[n] == ModelTri;
      history_code[slot(x)][n] = model_code[n];
      history_enable[slot(x)][n] = present && !stop;
    end

    // registers that change at the end of clock x
    model_safe = rst_req && all_tri;
    model_corrections = model_corrections + corrections > 65535 ? 65535 : model_corrections + corrections;
    if (corrections > 0) seen_corrections += corrections;
    model_sub_tick = sub_tick == AgeMax ? AgeMax : sub_tick + 1;
    if (tb_sub_start) begin
      for (int n = 0; n < NumPhases; n++) model_active[n] = now[n];
    end
    model_live = switching && (model_live || take || stale);
    model_run_started = switching && (model_run_started || tb_sub_start);
    if (!switching) begin
      model_missing = 0;
      for (int n = 0; n < NumPhases; n++) model_slot_at[n] = Never;
    end
    // Queue pop: a head taken at its subcycle start, or one for an earlier
    // subcycle
    if (take || stale) begin
      if (model_second_valid) begin
        model_pending = model_second;
        model_pending_sub = model_second_sub;
        model_pending_period = model_second_period;
        model_second_valid = 0;
        if (skip) model_pending_valid = 0;
      end else begin
        model_pending_valid = 0;
      end
    end
    if (stale) model_late++;

    // A plan whose subcycle has started, this clock included, is dropped
    late = plan.valid && switching && (int'(plan.tag.period) == period_last
        || (int'(plan.tag.period) == period_now && int'(plan.tag.subcycle) <= int'(tb_subcycle)));
    if (late) begin
      model_live = 1;
      model_late++;
      seen_late_drops++;
      if (tb_count <= 2) seen_late_small++;
    end
    if (model_late > 65535) model_late = 65535;
    if (tb_period_start) model_period = (model_period + 1) % 4;
    if (plan.valid && !late) begin
      edge_t incoming[NumPhases];
      for (int n = 0; n < NumPhases; n++) begin
        incoming[n].state = plan.phase[n].state;
        incoming[n].off_tick = plan.phase[n].off_tick;
        incoming[n].late = plan.phase[n].late;
        incoming[n].code = '0;
        if (plan.phase[n].state == PhMod) begin
          incoming[n].code = TapW'(wvm_dither_step(n, int'(plan.phase[n].taps)));
        end
      end
      seen_plans++;
      if (!switching || !model_pending_valid) begin
        model_pending = incoming;
        model_pending_valid = switching;
        model_pending_sub = int'(plan.tag.subcycle);
        model_pending_period = int'(plan.tag.period);
      end else begin
        model_second = incoming;
        model_second_valid = 1;
        model_second_sub = int'(plan.tag.subcycle);
        model_second_period = int'(plan.tag.period);
      end
    end
    if (!switching) begin
      model_pending_valid = 0;
      model_second_valid  = 0;
    end
    if (take_cfg) begin
      model_min_on = int'(cfg.min_on);
      model_min_off = int'(cfg.min_off);
      model_populated = int'(cfg.populated);
      model_length = int'(cfg.period);
    end
  endtask

  // Pins of clock x against the decisions of clocks x-1 and x-2. The pin
  // must hold its level through both halves of the clock.
  task automatic compare(input int x);
    for (int n = 0; n < NumPhases; n++) begin
      bit level;
      level = history_level[slot(x-2)][n];
      check(pwm[n] == level, $sformatf("phase %0d pwm %0b, expected %0b", n, pwm[n], level));
      check(pwm_first_half[n] == level, $sformatf(
            "phase %0d pwm in the first half %0b, expected %0b", n, pwm_first_half[n], level));
      check(pwm_oe[n] == !history_tri[slot(x-2)][n], $sformatf("phase %0d pwm_oe %0b", n, pwm_oe[n]
            ));
      check(int'(fine_code[n]) == history_code[slot(x-1)][n], $sformatf(
            "phase %0d fine_code %0d, expected %0d", n, fine_code[n], history_code[slot(x-1)][n]));
      check(stage_en[n] == (history_enable[slot(x-1)][n] || !history_tri[slot(x-2)][n]), $sformatf(
            "phase %0d stage_en %0b", n, stage_en[n]));
      check(dpwm_sense_pending[n] == model_pending[n], $sformatf(
            "phase %0d pending %p, expected %p", n, dpwm_sense_pending[n], model_pending[n]));
      check(dpwm_sense_active[n] == model_active[n], $sformatf("phase %0d active register", n));
      check(force_seen || !dpwm_sense_last_shaped[n], $sformatf(
            "phase %0d pulse marked shaped without a force level, forced plan or cut", n));
      check(
          int'(dpwm_sense_last_ontime[n]) == model_last_on[n], $sformatf(
          "phase %0d last on-time %0d, expected %0d", n, dpwm_sense_last_ontime[n], model_last_on[n]
          ));
      if (history_tri[slot(x-2)][n] && !history_tri[slot(x-3)][n]) seen_tri++;
      if (!history_tri[slot(x-2)][n] && history_tri[slot(x-3)][n]) seen_adds++;
    end
    check(int'(dpwm_guard_corrections) == model_corrections, $sformatf(
          "guard corrections %0d, expected %0d", dpwm_guard_corrections, model_corrections));
    check(dpwm_rst_safe == model_safe, $sformatf(
          "rst_safe %0b, expected %0b", dpwm_rst_safe, model_safe));
    check(dpwm_edge_write == plan.valid, "edge write strobe");
    check(int'(dpwm_late_plans) == model_late, $sformatf(
          "late plans %0d, expected %0d", dpwm_late_plans, model_late));
    if (dpwm_rst_safe) seen_safe++;
  endtask

  always @(negedge clk) pwm_first_half <= pwm;

  // TIMEBASE AND PLAN DRIVER
  typedef enum int {
    PlanDist,   // plans from the distributor model
    PlanRaw,    // random plans that ignore the minimum times
    PlanDirected  // phase 0 Mod in subcycle 0 only, the rest Off
  } plan_mode_e;

  plan_mode_e mode = PlanDist;
  bit tb_on = 0;  // timebase running
  bit tb_first = 1;
  int drive_tick = 0;
  int drive_sub = 0;
  int period_ticks = 64;
  int count_now = 1;
  int count_next = 1;
  bit apply_next = 0;  // configuration apply at the next boundary
  int command = 0;
  int dither_taps = 0;
  bit directed_late = 0;
  bit directed_full = 0;  // off tick at the subcycle length, else at half of it
  plan_t plan_next;
  longint plan_at = -1;
  int late_left = 0;  // plans still to be sent after their own start
  plan_t late_plan;
  longint late_at = -1;
  int drive_period = 0;  // number of the driven period, as the DPWM counts it
  int count_planned = 1;  // N of the next period, fixed with its first plan
  bit apply_planned = 0;
  int raw_was_on[NumPhases];
  bit raw_end_off[NumPhases];  // Mod off at the subcycle length, so Off next
  bit restart_wait = 0;  // no plans in the first period of a new grid
  bit dist_restart = 0;  // the next plan is the first of a new grid

  function automatic int start_of(input int p, input int n, input int j);
    return (j * p) / n;
  endfunction

  function automatic int length_of(input int p, input int n, input int j);
    return (j + 1 < n ? start_of(p, n, j + 1) : p) - start_of(p, n, j);
  endfunction

  // Plan of subcycle k of period number p under count n, length s ticks
  function automatic plan_t build_plan(input int k, input int p, input int n, input int s);
    plan_t result;
    int trim[8];
    int state[8];
    int off_tick[8];
    int late[8];
    int taps[8];
    int saturated;
    int error;
    result = '0;
    result.valid = 1'b1;
    result.tag.subcycle = phase_t'(k);
    result.tag.period = period_id_t'(p);
    result.tag.count = count_t'(n);
    result.tag.sublen = tick_t'(s);
    unique case (mode)
      PlanDist: begin
        foreach (trim[i]) trim[i] = 0;
        void'(wvm_dist_step(
            command,
            n,
            s,
            int'(switching),
            int'(dist_restart),
            trim,
            state,
            off_tick,
            late,
            taps,
            saturated,
            error
        ));
        for (int i = 0; i < NumPhases; i++) begin
          result.phase[i].state = phase_state_e'(state[i]);
          result.phase[i].off_tick = tick_t'(off_tick[i]);
          result.phase[i].late = late[i][0];
          result.phase[i].taps = TapFineW'(taps[i]);
        end
      end
      PlanRaw: begin
        for (int i = 0; i < NumPhases; i++) begin
          int pick;
          phase_state_e st;
          pick = $urandom_range(0, 9);
          st   = PhOff;
          if (i >= n) st = PhTri;
          else if (!switching) st = PhOff;
          else if (raw_end_off[i]) st = PhOff;
          else if (i == k || raw_was_on[i] != 0) st = pick < 3 ? PhOn : (pick < 8 ? PhMod : PhOff);
          result.phase[i].state = st;
          result.phase[i].late = 1'($urandom_range(0, 1));
          // A sixth of the Mod off ticks fall on the subcycle length and a
          // sixth a few ticks before it, where the next on edge meets the guard.
          if (st == PhMod) begin
            pick = $urandom_range(0, 5);
            if (pick == 0) result.phase[i].off_tick = tick_t'(s);
            else if (pick == 1) result.phase[i].off_tick = tick_t'(s - $urandom_range(2, 6));
            else result.phase[i].off_tick = tick_t'($urandom_range(0, s));
            result.phase[i].taps = TapFineW'($urandom_range(0, 511));
          end
          raw_was_on[i] = st == PhOn;
          raw_end_off[i] = st == PhMod && int'(result.phase[i].off_tick) == s;
        end
      end
      default: begin
        for (int i = 0; i < NumPhases; i++) result.phase[i].state = i < n ? PhOff : PhTri;
        if (k == 0) begin
          result.phase[0].state = PhMod;
          result.phase[0].off_tick = tick_t'(directed_full ? s : s / 2);
          result.phase[0].late = directed_late;
          result.phase[0].taps = TapFineW'(dither_taps);
        end
      end
    endcase
    return result;
  endfunction

  // A forced token's plan with force-on already fallen at its start. Every
  // Mod entry becomes a forced On that carries the loop's whole off tick,
  // with the late bit clear because the loop's own plan was not On.
  bit forced_plans = 0;

  function automatic plan_t forced_of(input plan_t loop_plan);
    forced_of = loop_plan;
    for (int n = 0; n < NumPhases; n++) begin
      if (loop_plan.phase[n].state == PhMod) begin
        forced_of.phase[n].state   = PhOn;
        forced_of.phase[n].late    = 1'b0;
        forced_of.phase[n].taps    = '0;
      end
    end
  endfunction

  // Next clock's timebase outputs and plan
  task automatic drive(input longint next);
    bit start;
    bit wrap_start;
    bit apply;
    start = 0;
    wrap_start = 0;
    apply = 0;
    if (!tb_on) begin
      tb_first = 1;
      drive_tick = 0;
      drive_sub = 0;
      plan_at = -1;
      count_planned = count_now;
      apply_planned = 0;
    end else begin
      drive_tick = (tb_first || grid_restart) ? 0 : (drive_tick + 1) % period_ticks;
      // A grid restart drops the plan in flight, and the first plan of the
      // new grid is for subcycle 0 of its second period.
      if (grid_restart) begin
        plan_at = -1;
        restart_wait = 1;
      end
      if (drive_tick == 0) begin
        wrap_start = 1;
        start = 1;
        drive_sub = 0;
        drive_period = (drive_period + 1) % 4;
        apply = apply_planned || (count_planned != count_now) || tb_first;
        apply_planned = 0;
        count_now = count_planned;
      end else if (drive_sub + 1 < count_now && drive_tick == start_of(
              period_ticks, count_now, drive_sub + 1
          )) begin
        drive_sub++;
        start = 1;
      end
      tb_first = 0;
    end
    tb_tick <= tick_t'(drive_tick);
    tb_subcycle <= phase_t'(drive_sub);
    tb_sub_start <= start;
    tb_period_start <= wrap_start;
    tb_count <= count_t'(count_now);
    tb_apply_done <= apply;

    // schedule the plan of the following subcycle inside its window
    if (start) begin
      int k;
      int n;
      int window;
      k = drive_sub + 1 < count_now ? drive_sub + 1 : 0;
      if (k == 0) begin
        count_planned = count_next;
        apply_planned = apply_next;
        apply_next = 0;
      end
      n = k == 0 ? count_planned : count_now;
      if (mode == PlanDist && command_walk && command > 0) begin
        int step;
        step = $urandom_range(0, 99) < 5 ? 4096 : 256;
        command = command + $urandom_range(0, 2 * step) - step;
        if (command < 0) command = 0;
        if (command > (period_ticks - int'(cfg.min_off)) * 512)
          command = (period_ticks - int'(cfg.min_off)) * 512;
      end
      dist_restart = restart_wait && k == 0;
      plan_next = build_plan(k, k == 0 ? (drive_period + 1) % 4 : drive_period, n,
                             length_of(period_ticks, n, k));
      window = length_of(period_ticks, count_now, drive_sub);
      if ($urandom_range(0, 1) == 1) plan_at = next + window - 1 - $urandom_range(0, 1);
      else plan_at = next + $urandom_range(0, window - 1);
      // A late plan arrives one or two clocks after its own start, and the
      // on-time plan of the subcycle after it comes later still. At N = 1
      // and 2 its index is that of the present or the next subcycle.
      if (plan_at <= late_at) plan_at = late_at + 1;
      if (late_left > 0 && (count_now <= 2 || (k >= 1 && k + 1 < count_now))) begin
        late_plan = plan_next;
        late_at   = next + window + $urandom_range(1, 2);
        plan_at   = -1;
        late_left--;
        // Its own subcycle runs Off, so no chain may continue into the next
        foreach (raw_was_on[i]) raw_was_on[i] = 0;
      end
      if (restart_wait && k != 0) plan_at = -1;
      if (k == 0) restart_wait = 0;
    end
    plan_forced <= 1'b0;
    if (plan_at == next) begin
      plan <= forced_plans ? forced_of(plan_next) : plan_next;
      plan_forced <= forced_plans;
    end else if (late_at == next) begin
      plan <= late_plan;
    end else begin
      plan <= '0;
    end
  endtask

  // MAIN LOOP
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("RESULT FAIL watchdog expired");
      $finish;
    end
    if (rst_n && model_on) begin
      compare(int'(cycle));
      model_step(int'(cycle));
    end
    drive(cycle + 1);
    cycle++;
  end

  // SCENARIO HELPERS
  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic periods(input int count);
    clocks(count * period_ticks);
  endtask

  // Stop switching and the timebase, then set a new period and count
  task automatic restart(input int p, input int n, input int populated, input int min_on,
                         input int min_off);
    int waited;
    @(negedge clk);
    switching = 1'b0;
    waited = 0;
    while (pwm_oe != '0 && waited < 200) begin
      clocks(1);
      waited++;
    end
    check(pwm_oe == '0, "phases still driving 200 clocks after switching fell");
    tb_on = 0;
    clocks(3);
    period_ticks = p;
    count_now = n;
    count_next = n;
    cfg.period = tick_t'(p);
    cfg.populated = count_t'(populated);
    cfg.count = count_t'(n);
    cfg.min_on = MinTimeW'(min_on);
    cfg.min_off = MinTimeW'(min_off);
    wvm_dist_reset();
    wvm_dist_config(min_on, min_off, p, int'(cfg.scale));
    foreach (raw_was_on[i]) raw_was_on[i] = 0;
    foreach (raw_end_off[i]) raw_end_off[i] = 0;
    clocks(2);
    switching = 1'b1;
    tb_on = 1;
  endtask

  // Random N changes at period boundaries, each after a few periods
  task automatic traffic(input int total_periods);
    int done;
    done = 0;
    while (done < total_periods) begin
      int chunk;
      chunk = $urandom_range(2, 6);
      periods(chunk);
      done += chunk;
      count_next = $urandom_range(1, int'(cfg.populated));
    end
  endtask

  task automatic core_reset();
    int offset;
    offset = $urandom_range(1, 9);
    @(posedge clk);
    #(offset);
    rst_n = 1'b0;
    #1;
    check(pwm == '0 && pwm_oe == '0 && stage_en == '0 && fine_code == '0,
          "outputs not idle in reset");
    clocks(3);
    model_reset();
    foreach (raw_was_on[i]) raw_was_on[i] = 0;
    wvm_dist_reset();
    wvm_dist_config(int'(cfg.min_on), int'(cfg.min_off), period_ticks, int'(cfg.scale));
    foreach (raw_end_off[i]) raw_end_off[i] = 0;
    rst_req = 1'b0;
    rst_n = 1'b1;

    // The DPWM counts periods again from the start driven in this clock
    drive_period = int'(tb_period_start);

    // Move a waiting plan into the first clock out of reset, rebuilt from the
    // reset generator so that it carries no chain from before the reset.
    if (plan_at > cycle + 1) begin
      plan_next = build_plan(
          int'(plan_next.tag.subcycle),
          plan_next.tag.subcycle == '0 ? (drive_period + 1) % 4 : drive_period,
          int'(plan_next.tag.count),
          int'(plan_next.tag.sublen)
      );
      plan_at = cycle + 1;
      seen_first_plans++;
    end
  endtask

  // rst_req one clock after an on edge of phase 0
  task automatic reset_hold();
    int waited;
    waited = 0;
    while (!(pwm[0] && pwm_oe[0]) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, "no pulse on phase 0 before the reset hold");
    @(negedge clk);
    rst_req = 1'b1;
    waited  = 0;
    while (!dpwm_rst_safe && waited < 200) begin
      clocks(1);
      waited++;
    end
    check(dpwm_rst_safe, "rst_safe not reached within 200 clocks");
    check(waited <= int'(cfg.min_on) + int'(cfg.min_off) + 1, $sformatf(
          "reset hold took %0d clocks", waited));
    check(pwm_oe == '0 && pwm == '0, "phases driving with rst_safe high");
    clocks($urandom_range(0, 5));
    core_reset();
  endtask

  // Carries per 16 Mod plans of one phase with constant taps
  task automatic dither_run(input int taps);
    int codes[$];
    int written;
    mode = PlanDirected;
    directed_full = 0;
    directed_late = 0;
    dither_taps = taps;
    written = 0;
    while (written < 40) begin
      @(posedge clk);
      if (plan.valid && plan.phase[0].state == PhMod) begin
        @(negedge clk);
        codes.push_back(int'(dpwm_sense_pending[0].code));
        written++;
      end
    end
    // at taps[8:4] = 31 the code saturates and no carry can show
    for (int start = 8; start + 16 <= codes.size(); start++) begin
      int carries;
      carries = 0;
      for (int i = start; i < start + 16; i++) begin
        if ((taps >> 4) == 31)
          check(codes[i] == 31, $sformatf("taps %0d gave code %0d", taps, codes[i]));
        else if (codes[i] == (taps >> 4) + 1) carries++;
        else check(codes[i] == (taps >> 4), $sformatf("taps %0d gave code %0d", taps, codes[i]));
      end
      if ((taps >> 4) != 31) begin
        check(carries == (taps & 15), $sformatf("taps %0d: %0d carries in 16 plans", taps, carries
              ));
        seen_carry_windows++;
      end
    end
  endtask

  // MISSED CHAIN
  // Pin on edges of every phase, for the directed cases without the model
  bit record_rises = 0;
  longint rise_at[NumPhases][$];
  logic [NumPhases-1:0] pwm_before = '0;

  always @(posedge clk) begin
    for (int n = 0; n < NumPhases; n++) begin
      if (record_rises && pwm[n] && !pwm_before[n]) rise_at[n].push_back(cycle);
    end
    pwm_before <= pwm;
  end

  task automatic wait_tick(input int tick);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (int'(tb_tick) != tick && waited < 1000);
    check(waited < 1000, $sformatf("tick %0d never came", tick));
  endtask

  task automatic wait_period_start();
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!tb_period_start && waited < 1000);
    check(waited < 1000, "no period start");
  endtask

  // Every recorded on edge at least a period after the one before, and
  // every phase on again in the given window
  task automatic check_rises(input string name, input longint origin, input int window_start,
                             input int window_end);
    for (int n = 0; n < NumPhases; n++) begin
      bit seen;
      seen = 0;
      for (int i = 0; i < rise_at[n].size(); i++) begin
        if (i > 0)
          check(rise_at[n][i] - rise_at[n][i-1] >= longint'(period_ticks), $sformatf(
                "%s: phase %0d on again %0d clocks after its latest on edge",
                name,
                n,
                rise_at[n][i] - rise_at[n][i-1]
                ));
        if (rise_at[n][i] - origin >= window_start && rise_at[n][i] - origin <= window_end)
          seen = 1;
      end
      check(seen, $sformatf(
            "%s: phase %0d did not turn on %0d to %0d clocks after the origin",
            name,
            n,
            window_start,
            window_end
            ));
    end
  endtask

  // N = 8, P = 64, c = 1.5 subcycles, so the newest phase is On and the one
  // before it ends 4 ticks into the subcycle. A force-on pulse in subcycle 1
  // turns every phase on at tick 12. In the next period the newest phase of
  // subcycle 1 passes over its slot, 60 ticks after the forced edge. Its
  // plan in subcycle 2 continues the chain it missed, 68 ticks after that
  // edge, and must not turn it on, because its next slot comes 56 ticks
  // later.
  task automatic missed_chain_forced();
    longint origin;
    model_on = 0;
    mode = PlanDist;
    command_walk = 0;
    command = 0;
    restart(64, 8, 8, 3, 3);
    periods(4);
    wait_period_start();
    origin = cycle;
    foreach (rise_at[n]) rise_at[n].delete();
    record_rises = 1;
    wait_tick(12);
    force_seen = 1;
    force_on = 1'b1;
    clocks(2);
    force_on = 1'b0;
    wait_tick(41);
    check(dpwm_sense_last_shaped == '1, $sformatf(
          "forced chain: shaped bits %b after the force-on pulses", dpwm_sense_last_shaped));
    shaped_checks++;
    command = 12 * 512;
    periods(4);
    check(dpwm_sense_last_shaped == '0, $sformatf(
          "forced chain: shaped bits %b after ordinary pulses", dpwm_sense_last_shaped));
    shaped_checks++;
    record_rises = 0;
    for (int n = 0; n < NumPhases; n++) begin
      check(rise_at[n].size() > 0 && rise_at[n][0] - origin <= 16, $sformatf(
            "forced chain: phase %0d not turned on by force-on", n));
    end
    // Every phase turns on in the period after next, two clocks after each
    // decision at the pin
    check_rises("forced chain", origin, 2 * 64 + 2, 3 * 64 + 1);
  endtask

  task automatic wait_rise(input int phase);
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(pwm[phase] && !pwm_before[phase]) && waited < 1000);
    check(waited < 1000, $sformatf("phase %0d did not turn on", phase));
    @(negedge clk);
  endtask

  // The same after back-to-back undershoot events at N = 8, P = 64. The
  // first raises force-on 46 ticks after an on edge of phase 2 and restarts
  // the grid, the second comes 18 ticks into the new grid and turns on the
  // phases whose latest on edge is a period old, phase 2 among them. The
  // plans resume with subcycle 0 of the second period of the new grid,
  // where phase 2 is newest in subcycle 2.
  task automatic missed_chain_restart();
    longint origin;
    model_on = 0;
    mode = PlanDist;
    command_walk = 0;
    command = 12 * 512;
    restart(64, 8, 8, 3, 3);
    periods(6);
    foreach (rise_at[n]) rise_at[n].delete();
    record_rises = 1;
    wait_rise(2);
    clocks(44);
    force_seen = 1;
    force_on = 1'b1;
    clocks(1);
    grid_restart = 1'b1;
    clocks(1);
    force_on = 1'b0;
    grid_restart = 1'b0;
    check(tb_period_start && tb_tick == '0, "no period start after the grid restart");
    origin = cycle;
    wait_tick(17);
    force_on = 1'b1;
    clocks(2);
    force_on = 1'b0;
    periods(4);
    record_rises = 0;
    check_rises("restart chain", origin, 2 * 64 + 2, 3 * 64 + 1);
  endtask

  // N = 8, P = 64, c = 1.5 subcycles, with the plan of one subcycle late.
  // Its subcycle runs Off, so the phase whose slot it was misses its on
  // edge, and the next plan continues that phase's chain. The phase must
  // wait for its next slot, because an on edge there would come less than
  // a period before the one in its slot.
  task automatic missed_chain_late();
    longint origin;
    model_on = 0;
    mode = PlanDist;
    command_walk = 0;
    command = 12 * 512;
    restart(64, 8, 8, 3, 3);
    periods(4);
    wait_period_start();
    origin = cycle;
    foreach (rise_at[n]) rise_at[n].delete();
    record_rises = 1;
    wait_tick(20);
    late_left = 1;
    periods(4);
    record_rises = 0;
    late_left = 0;
    check_rises("late chain", origin, 2 * 64 + 2, 3 * 64 + 1);
  endtask

  // N = 1, P = 64, a Mod plan of 20 ticks. Three forced plans taken after
  // their event has ended each end the pulse at tick 20, and the phase must
  // turn on at every period start, the starts after a forced On included.
  task automatic released_single();
    longint origin;
    model_on = 0;
    mode = PlanDist;
    command_walk = 0;
    command = 20 * 512;
    restart(64, 1, 8, 3, 3);
    periods(4);
    wait_period_start();
    origin = cycle;
    foreach (rise_at[n]) rise_at[n].delete();
    record_rises = 1;
    force_seen = 1;
    forced_plans = 1;
    periods(2);
    check(dpwm_sense_last_shaped[0], "released forced On: pulse under a forced plan not shaped");
    shaped_checks++;
    periods(1);
    forced_plans = 0;
    periods(4);
    check(!dpwm_sense_last_shaped[0], "released forced On: ordinary pulse marked shaped");
    shaped_checks++;
    record_rises = 0;
    check(rise_at[0].size() >= 7, $sformatf(
          "released forced On: phase 0 on %0d times in 7 periods", rise_at[0].size()));
    for (int i = 1; i < rise_at[0].size(); i++) begin
      check(rise_at[0][i] - rise_at[0][i-1] == 64, $sformatf(
            "released forced On: phase 0 on again %0d clocks after its latest on edge",
            rise_at[0][i] - rise_at[0][i-1]
            ));
    end
  endtask

  // LATE EDGES
  // N = 8, P = 64 and c = 5.75 ticks, so the newest phase is a Mod with a
  // fraction of 384. It starts late with LateCode, and its off edge falls in
  // the tick after its whole ticks with a smaller code.
  task automatic late_w_case();
    int w_before;
    int late_before;
    mode = PlanDist;
    command_walk = 0;
    restart(64, 8, 8, 3, 3);
    command = 5 * 512 + 384;
    w_before = seen_w_edges;
    late_before = seen_late_on;
    periods(6);
    check(seen_w_edges - w_before >= 32, $sformatf(
          "w case: %0d off edges after a late on edge in 6 periods", seen_w_edges - w_before));
    check(seen_late_on - late_before >= 32, $sformatf(
          "w case: %0d late on edges in 6 periods", seen_late_on - late_before));
    command_walk = 1;
  endtask

  // N = 2, P = 64, phase 0 Mod in subcycle 0 with its off tick at the
  // subcycle length, so the off edge is taken at the start of subcycle 1
  task automatic mod_at_length();
    int length_before;
    mode = PlanDirected;
    directed_full = 1;
    dither_taps = 200;
    restart(64, 2, 8, 3, 3);
    length_before = seen_length_offs;
    directed_late = 0;
    periods(5);
    directed_late = 1;
    periods(5);
    directed_full = 0;
    directed_late = 0;
    check(seen_length_offs - length_before >= 8, $sformatf(
          "Mod at the subcycle length: %0d off edges in 10 periods", seen_length_offs - length_before));
  endtask

  task automatic wait_level(input int phase, input bit level);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (pwm[phase] != level && waited < 300);
    check(pwm[phase] == level, $sformatf("phase %0d pin never %0b", phase, level));
  endtask

  // A late pulse cut by the current limit ends on whole ticks, with
  // LateCode at both edges. An uncut pulse ends with its own Mod code.
  task automatic late_cut();
    longint rise_cycle;
    model_on = 0;
    force_seen = 1;
    mode = PlanDirected;
    directed_full = 0;
    directed_late = 1;
    dither_taps = 160;  // code 10 on every edge
    restart(64, 2, 8, 4, 4);
    periods(3);
    for (int i = 0; i < 4; i++) begin
      wait_level(0, 1'b1);
      rise_cycle = cycle;
      check(int'(fine_code[0]) == int'(LateCode), $sformatf(
            "late cut: on edge with code %0d", fine_code[0]));
      clocks(5);
      cut[0] = 1'b1;
      clocks(1);
      cut[0] = 1'b0;
      wait_level(0, 1'b0);
      check(int'(fine_code[0]) == int'(LateCode), $sformatf(
            "late cut: off edge with code %0d", fine_code[0]));
      check(cycle - rise_cycle >= 4 && cycle - rise_cycle < 16, $sformatf(
            "late cut: pulse of %0d clocks", cycle - rise_cycle));
      check(dpwm_sense_last_shaped[0], "late cut: cut pulse not marked shaped");
      wait_level(0, 1'b1);
      rise_cycle = cycle;
      check(int'(fine_code[0]) == int'(LateCode), $sformatf(
            "late pulse: on edge with code %0d", fine_code[0]));
      wait_level(0, 1'b0);
      check(int'(fine_code[0]) == 10, $sformatf("late pulse: off edge with code %0d",
                                                fine_code[0]));
      check(cycle - rise_cycle == 16, $sformatf("late pulse: %0d clocks", cycle - rise_cycle));
    end
    directed_late = 0;
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.scale = ScaleW'(42 * 1024);  // 42 taps per tick
    cfg.period = tick_t'(64);
    cfg.populated = count_t'(8);
    cfg.min_on = MinTimeW'(4);
    cfg.min_off = MinTimeW'(4);
    model_reset();
    clocks(4);
    rst_n = 1'b1;

    // chain Mod edge just after the subcycle start, c = S + 0.2 tick
    mode = PlanDist;
    command_walk = 0;
    restart(64, 8, 8, 3, 3);
    command = 8 * 512 + 102;
    periods(20);
    check(seen_chain_fine > 0, "no fine chain edge at a subcycle start");
    command_walk = 1;

    // distributor plans at the required periods, with shedding and adding
    mode = PlanDist;
    restart(64, 8, 8, 4, 3);
    command = 20000;
    traffic(200);
    restart(100, 5, 7, 3, 3);
    command = 30000;
    traffic(120);
    restart(256, 1, 8, 6, 5);
    command = 60000;
    traffic(60);
    restart(200, 7, 8, 5, 4);
    command = 50000;
    traffic(80);

    // raw plans, guards and configuration applies
    mode = PlanRaw;
    restart(64, 4, 8, 4, 4);
    traffic(150);
    for (int i = 0; i < 6; i++) begin
      periods(3);
      @(negedge clk);
      cfg.min_on = MinTimeW'($urandom_range(0, 12));
      cfg.min_off = MinTimeW'($urandom_range(0, 12));
      cfg.populated = count_t'($urandom_range(4, 8));
      count_next = $urandom_range(1, int'(cfg.populated));
      apply_next = 1;
    end
    restart(128, 8, 8, 5, 5);
    traffic(30);

    // raw plans at N = 1, where an on edge follows the Mod off edge of the
    // period before and meets the extra tick of the off-time guard
    restart(64, 1, 8, 4, 4);
    periods(80);

    // late plans, each followed by an on-time plan
    mode = PlanRaw;
    restart(64, 8, 8, 4, 4);
    for (int i = 0; i < 10; i++) begin
      late_left = 1;
      periods(2);
    end
    restart(100, 5, 8, 3, 3);
    for (int i = 0; i < 6; i++) begin
      late_left = 1;
      periods(2);
    end
    restart(64, 1, 8, 4, 4);
    for (int i = 0; i < 6; i++) begin
      late_left = 1;
      periods(3);
    end
    restart(100, 2, 8, 3, 3);
    for (int i = 0; i < 6; i++) begin
      late_left = 1;
      periods(3);
    end
    mode = PlanDist;
    command_walk = 0;
    restart(64, 2, 8, 4, 4);
    command = 6000;
    for (int i = 0; i < 6; i++) begin
      late_left = 1;
      periods(3);
    end
    command_walk = 1;
    late_left = 0;
    check(seen_late_drops >= 34, $sformatf("%0d late plans dropped", seen_late_drops));
    check(seen_late_small >= 18, $sformatf("%0d late plans dropped at N = 1 and 2", seen_late_small
          ));

    // dither carries
    restart(64, 1, 8, 4, 4);
    dither_run(16 * 9 + 5);
    dither_run(16 * 3 + 11);
    dither_run(16 * 30 + 15);
    dither_run(16 * 12);
    dither_run(16 * 31 + 9);

    // switching low in traffic, then back
    mode = PlanRaw;
    restart(64, 4, 8, 6, 6);
    periods(5);
    @(negedge clk);
    switching = 1'b0;
    clocks(80);
    check(pwm_oe == '0, "phases driving 80 clocks after switching fell");
    switching = 1'b1;
    periods(10);

    // reset hold in a pulse, then plans in the first clocks after reset
    for (int i = 0; i < 3; i++) begin
      mode = PlanDist;
      restart(64, 4, 8, 8 + i, 5);
      command_walk = 0;
      command = 9000;
      periods(4);
      reset_hold();
      command_walk = 1;
      restart(100, 3, 8, 4, 4);
      command = 15000;
      traffic(8);
    end

    // core reset in mid-traffic
    for (int i = 0; i < 3; i++) begin
      mode = PlanRaw;
      restart(96, 6, 8, 4, 4);
      clocks($urandom_range(200, 700));
      core_reset();
      restart(96, 6, 8, 4, 4);
      traffic(6);
    end

    // diode emulation at N = 1 from the distributor model, then raw plans
    mode = PlanDist;
    restart(64, 1, 8, 3, 3);
    diode = 1'b1;
    command = 4000;
    periods(60);
    mode = PlanRaw;
    restart(64, 4, 8, 4, 4);
    traffic(40);
    diode = 1'b0;
    check(seen_diode_code > 0 && seen_diode_plain > 0, $sformatf(
          "diode releases: %0d after off edges with a code and %0d with code 0",
          seen_diode_code, seen_diode_plain));

    late_w_case();
    mod_at_length();
    late_cut();
    missed_chain_forced();
    missed_chain_restart();
    missed_chain_late();
    released_single();

    check(shaped_checks == 4, $sformatf("%0d shaped-pulse checks reached, 4 expected", shaped_checks));
    check(seen_code_off > 0 && seen_late_on > 0, "no off edge with a code or no late on edge");
    check(seen_zero_offs > 0, "no Mod off edge at off tick 0");
    check(seen_extra_on > 0 && seen_extra_off > 0, $sformatf(
          "extra-tick guards: %0d on edges and %0d off edges held", seen_extra_on, seen_extra_off));
    check(seen_extra_dist == 0, $sformatf(
          "%0d edges of distributor plans held by the extra tick", seen_extra_dist));
    check(seen_corrections > 0, "no guard correction seen");
    check(seen_tri > 0 && seen_adds > 0, "no shed or add seen");
    check(seen_period_waits > 0, "no planned on edge held by the period guard");
    check(seen_safe > 0, "rst_safe never high");
    check(seen_carry_windows >= 3 * 17, "dither windows missing");
    check(seen_first_plans > 0, "no plan in the first clock after a reset");
    check(seen_run_waits > 0, "no second start of a run before its first plan");
    $display("checks %0d errors %0d plans %0d corrections %0d", checks, errors, seen_plans,
             seen_corrections);
    $display("late on edges %0d, off edges with a code %0d, w-case off edges %0d", seen_late_on,
             seen_code_off, seen_w_edges);
    $display("Mod off edges at the subcycle length %0d, at off tick 0 %0d", seen_length_offs,
             seen_zero_offs);
    $display("held by the extra tick: on edges %0d, off edges %0d", seen_extra_on, seen_extra_off);
    $display("tri %0d adds %0d safe %0d carry windows %0d first plans %0d", seen_tri, seen_adds,
             seen_safe, seen_carry_windows, seen_first_plans);
    $display("fine chain edges at a subcycle start %0d, late plans dropped %0d (%0d at N = 1, 2)",
             seen_chain_fine, seen_late_drops, seen_late_small);
    $display("low phases held off in a missed chain %0d, live starts with no plan %0d",
             seen_chain_waits, seen_missing);
    $display("later starts of a run before its first plan %0d", seen_run_waits);
    $display("diode releases after off edges with a code %0d, with code 0 %0d", seen_diode_code,
             seen_diode_plain);
    $display("planned on edges held less than a period after the latest slot %0d",
             seen_period_waits);
    if (errors == 0 && checks > 0) $display("RESULT PASS");
    else if (checks == 0) $display("RESULT FAIL no checks ran");
    else $display("RESULT FAIL %s", first_error);
    $finish;
  end

endmodule
