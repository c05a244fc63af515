// Phase-pin invariants across phase-count changes, restarts and light load.
module wv_tb_invariants
  import wv_pkg::*;
(
    input logic                     clk,
    input logic                     core_rst_n,
    input logic                     switching,
    input logic     [NumPhases-1:0] pwm,
    input logic     [NumPhases-1:0] pwm_oe,
    input logic     [NumPhases-1:0] stage_en,
    input logic                     fault,
    input logic                     tb_sub_start,
    input logic                     tb_period_start,
    input phase_t                   tb_subcycle,
    input ctok_t                    comb_dist_ctok,
    input plan_t                    dist_dpwm_plan,
    input residue_t                 comb_residue,       // residue the comb adds
    input real                      high_ticks_sum
);

  timeunit 1ps; timeprecision 1ps;

  localparam int ReportLimit = 20;
  localparam int History = 16;
  localparam int PinDelay = 2;  // clocks from an edge decision to the pin sample

  typedef enum int {
    LevelLow  = 0,
    LevelHigh = 1,
    LevelTri  = 2
  } level_e;

  // SETTINGS
  bit enable = 1'b0;
  int period = 64;
  real tap_fine = 12.2;  // one tap in fine LSB
  int window_length = 64;  // subcycles per conservation window
  int min_off = 3;
  bit event_active;  // force-on or force-off in progress
  bit restart;  // one-clock mark of an immediate grid restart
  bit diode_allowed;  // a phase may tri-state after its off edge
  bit fault_active;  // protection may tri-state at any time
  bit cut_seen;  // a limit event of the balance unit on this clock

  // RESULTS
  int checks;
  int errors;
  int rises[NumPhases];
  int sheds;
  int adds;
  int diode_offs;
  int count_changes;
  int relaxed_rises;  // rises checked against the bound of an N change
  int strict_rises;
  int windows_checked;
  int windows_across_change;
  int windows_shifted;  // windows with a late pulse across an end
  int unplanned_subcycles;
  real window_error_max;  // fine LSB per Mod edge
  int rise_lag;  // clocks from a subcycle start mark to the rise at the pins

  // STATE
  longint edge_count;
  level_e level[NumPhases];
  longint last_rise[NumPhases];
  longint last_fall[NumPhases];
  longint shed_edge[NumPhases];  // subcycle start that took its first plan as a shed phase
  bit count_changed_since[NumPhases];
  bit restart_since[NumPhases];
  bit ever_rose[NumPhases];
  longint last_sub_start;
  longint sub_start_edges[$];
  int count_now;
  longint count_change_edge;
  longint last_event_edge;
  longint last_cut_edge;
  int cut_windows;  // windows dropped because a limit cut fell in them
  longint rise_edge_seen;
  int rises_this_edge;

  // conservation state
  typedef struct {
    longint boundary_edge;
    longint delivered;
    int mod_edges;
    int count;
    bit hold;
    bit planned;
    bit count_change;
    bit shift_known;  // the start before was planned, so the shifts below are known
    real shift_start;  // late codes high across each boundary, fine LSB
    real shift_end;
  } subcycle_t;
  typedef struct {
    longint delivered;
    int period;
    int subcycle;
    int mod_edges;
    int count;
    bit hold;
    bit late;
    int sublen;
    phase_plan_t phase[NumPhases];
  } queued_plan_t;
  cmd_t commands[$];
  queued_plan_t plan_queue[$];
  subcycle_t subcycles[$];
  subcycle_t subcycle_now;
  bit subcycle_now_valid;
  bit residue_wait;
  bit command_seen;  // plans count only after the first command of a run
  bit epoch;  // grid epoch, toggled by every restart since the core reset
  int period_now;  // period number modulo 4, counted from the period starts
  queued_plan_t plan_waiting;
  real high_mark;
  int window_subcycles;
  longint window_expected;
  real window_shift;
  real window_seen;
  int window_mod_edges;
  bit window_across_change;
  int window_count_max;  // largest N of the window's subcycles

  function automatic void fail(input string what);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t invariants: %s", $time, what);
  endfunction

  function automatic void clear_measurements();
    for (int n = 0; n < NumPhases; n++) rises[n] = 0;
    sheds = 0;
    adds = 0;
    diode_offs = 0;
    count_changes = 0;
    relaxed_rises = 0;
    strict_rises = 0;
    windows_checked = 0;
    cut_windows = 0;
    windows_across_change = 0;
    windows_shifted = 0;
    unplanned_subcycles = 0;
    window_error_max = 0.0;
  endfunction

  function automatic void window_restart();
    window_subcycles = 0;
    window_expected = 0;
    window_shift = 0.0;
    window_seen = 0.0;
    window_mod_edges = 0;
    window_across_change = 0;
    window_count_max = 1;
  endfunction

  function automatic void restart_all();
    for (int n = 0; n < NumPhases; n++) begin
      last_rise[n] = -1;
      last_fall[n] = -1;
      shed_edge[n] = -1;
      count_changed_since[n] = 0;
      restart_since[n] = 0;
      ever_rose[n] = 0;
    end
    sub_start_edges.delete();
    commands.delete();
    plan_queue.delete();
    subcycles.delete();
    subcycle_now_valid = 0;
    residue_wait = 0;
    command_seen = 0;
    count_now = 0;
    count_change_edge = -1;
    last_event_edge = -1000;
    last_cut_edge = -100000;
    rise_lag = -1;
    flight_clear();
    window_restart();
  endfunction

  initial begin
    checks = 0;
    errors = 0;
    edge_count = 0;
    for (int n = 0; n < NumPhases; n++) level[n] = LevelTri;
    clear_measurements();
    restart_all();
  end

  function automatic level_e pin_level(input int n);
    if (!(pwm_oe[n] === 1'b1 && stage_en[n] === 1'b1)) return LevelTri;
    return pwm[n] === 1'b1 ? LevelHigh : LevelLow;
  endfunction

  function automatic int smallest_subcycle();
    return period / NumPhases;
  endfunction

  // ON EDGES
  // Two-edge rule against the phase's own period. A restart keeps the full
  // period. Only an N change may shorten it, to no less than one subcycle.
  function automatic void phase_rise(input int n);
    longint spacing;
    rise_alignment(n);
    if (last_rise[n] >= 0) begin
      spacing = edge_count - last_rise[n];
      checks++;
      if (count_changed_since[n] && !restart_since[n]) begin
        relaxed_rises++;
        if (spacing < longint'(smallest_subcycle()))
          fail($sformatf("phase %0d turned on again after %0d ticks across an N change", n, spacing));
      end else begin
        strict_rises++;
        if (spacing < longint'(period))
          fail($sformatf("phase %0d turned on again after %0d ticks, period %0d, N %0d changed %0d ticks ago",
                         n, spacing, period, count_now, edge_count - count_change_edge));
      end
    end
    last_rise[n] = edge_count;
    count_changed_since[n] = 0;
    restart_since[n] = 0;
    ever_rose[n] = 1;
    rises[n]++;
  endfunction

  // Outside a transient event every on edge sits at a subcycle start, a
  // fixed number of clocks after its mark, and one subcycle start turns on
  // at most one phase. Together these keep the phases 360/N apart.
  function automatic void rise_alignment(input int n);
    longint lag;
    // An on edge decided in the last clock of a force level reaches the pin
    // two clocks later, so it is exempt as well.
    if (event_active || edge_count - last_event_edge <= PinDelay) return;
    if (rise_edge_seen == edge_count) begin
      checks++;
      if (rises_this_edge > 0) fail($sformatf("phase %0d turned on with another phase at one subcycle start", n));
      rises_this_edge++;
    end else begin
      rise_edge_seen  = edge_count;
      rises_this_edge = 1;
    end
    lag = -1;
    foreach (sub_start_edges[k]) begin
      if (edge_count - sub_start_edges[k] <= 4) begin
        lag = edge_count - sub_start_edges[k];
        break;
      end
    end
    checks++;
    if (sub_start_edges.size() == 0) return;
    if (lag < 0) begin
      fail($sformatf("phase %0d turned on %0d clocks after a subcycle start", n,
                     edge_count - sub_start_edges[0]));
    end else if (rise_lag < 0) begin
      rise_lag = int'(lag);
    end else if (int'(lag) != rise_lag) begin
      fail($sformatf("phase %0d turned on %0d clocks after a subcycle start, others %0d", n, lag,
                     rise_lag));
    end
  endfunction

  // TRI-STATE
  // A shed phase leaves low for tri-state where its next slot would have
  // begun, one period after its last on edge. In diode emulation a phase
  // goes low at its off edge and tri-state on the next tick.
  function automatic void phase_tri(input int n, input level_e from);
    longint since;
    longint late;
    longint low_wait;
    checks++;
    if (fault_active) return;
    if (from == LevelHigh) begin
      fail($sformatf("phase %0d tri-stated while high", n));
      return;
    end
    if (last_fall[n] >= 0 && edge_count - last_fall[n] <= 2 && last_fall[n] > last_rise[n]) begin
      diode_offs++;
      if (!diode_allowed) fail($sformatf("phase %0d tri-stated just after its off edge", n));
      return;
    end
    sheds++;
    since = edge_count - last_rise[n];
    if (last_rise[n] >= 0 && since < 2 * period) begin
      // A phase shed after its next slot would have begun is released at
      // the shed, once it has been low for min off.
      if (shed_edge[n] + PinDelay - last_rise[n] > longint'(period)) begin
        late = edge_count - shed_edge[n] - PinDelay;
        low_wait = last_fall[n] + longint'(min_off) + 2 - shed_edge[n] - PinDelay;
        if (late < 0 || late > (low_wait > 0 ? low_wait : 0))
          fail($sformatf("phase %0d tri-stated %0d ticks after its shed, low since %0d ticks",
                         n, late, edge_count - last_fall[n]));
      end else if (since != longint'(period)) begin
        fail($sformatf("phase %0d tri-stated %0d ticks after its on edge, period %0d", n, since,
                       period));
      end
    end
  endfunction

  // An added phase leaves tri-state at its first on edge.
  function automatic void phase_untri(input int n, input level_e to);
    checks++;
    if (to == LevelHigh) begin
      if (ever_rose[n]) adds++;
    end else if (ever_rose[n] && !fault_active) begin
      fail($sformatf("phase %0d left tri-state low after it had switched", n));
    end
  endfunction

  // CONSERVATION
  // Delivered on-time at the pins against c - r of each plan, with c and r
  // as the design shows them, so the check holds with trims and across N
  // changes where the reference model is not followed. Since c = y + r of
  // the previous plan, the sum over a window is the commanded sum less the
  // residue change. A window never spans a transient event or a subcycle
  // without a plan. N in force changes at the subcycle start that
  // activates the first plan of the new N.
  // A pulse whose on edge carried LateCode taps and is high across a
  // subcycle boundary moves that many taps of its on-time from the subcycle
  // before into the one after, against the plans. A Mod off edge at the next
  // start moves its own taps there. The window takes both out at its ends,
  // so any other error still counts in full. Where the start before took
  // no plan that the testbench recorded, the shift is unknown and no window
  // begins there.
  bit flight_high[NumPhases];
  int flight_code[NumPhases];  // taps of the on edge of the pulse in flight
  real flight_spill;  // taps of Mod off edges on this start, fine LSB
  bit flight_known;

  function automatic void flight_clear();
    for (int n = 0; n < NumPhases; n++) begin
      flight_high[n] = 0;
      flight_code[n] = 0;
    end
    flight_spill = 0.0;
    flight_known = 0;
  endfunction

  function automatic real flight_shift();
    real total;
    total = flight_spill;
    for (int n = 0; n < NumPhases; n++) if (flight_high[n]) total += real'(flight_code[n]) * tap_fine;
    return total;
  endfunction

  function automatic void flight_step(input bit taken, input queued_plan_t plan,
                                      inout subcycle_t next);
    next.shift_known = flight_known;
    next.shift_start = flight_shift();
    if (!taken) begin
      flight_clear();
      next.shift_end = 0.0;
      return;
    end
    flight_spill = 0.0;
    for (int n = 0; n < NumPhases; n++) begin
      phase_state_e state;
      state = plan.phase[n].state;
      if ((state == PhOn || state == PhMod) && !flight_high[n]) begin
        flight_code[n] = (plan.phase[n].late && !event_active) ? int'(LateCode) : 0;
        flight_high[n] = 1;
      end
      if (state == PhMod && int'(plan.phase[n].off_tick) >= plan.sublen)
        flight_spill += real'(plan.phase[n].taps) / 16.0 * tap_fine;
      if (state != PhOn) flight_high[n] = 0;
    end
    flight_known = 1;
    next.shift_end = flight_shift();
  endfunction

  // Subcycle (p, k) lies before the present one
  function automatic bit plan_before_now(input int period, input int subcycle);
    return period == (period_now + 3) % 4 || (period == period_now && subcycle < int'(tb_subcycle));
  endfunction

  function automatic void conservation_edge();
    if (residue_wait) begin
      residue_wait = 0;
      plan_waiting.delivered -= longint'(comb_residue);
      if (plan_waiting.late) begin
        // dropped on arrival by the output stage
      end else if (plan_queue.size() >= 2) begin
        fail("plan written into a full pending queue");
      end else begin
        plan_queue.push_back(plan_waiting);
      end
    end
    if (tb_sub_start) begin
      subcycle_t next;
      next.boundary_edge = edge_count + 1;
      next.delivered = 0;
      next.mod_edges = 0;
      next.count = count_now;
      next.hold = 0;
      next.planned = 0;
      next.count_change = 0;
      if (plan_queue.size() > 0 && plan_before_now(plan_queue[0].period, plan_queue[0].subcycle))
        void'(plan_queue.pop_front());
      if (plan_queue.size() > 0 && plan_queue[0].period == period_now &&
          plan_queue[0].subcycle == int'(tb_subcycle)) begin
        next.planned = 1;
        next.delivered = plan_queue[0].delivered;
        next.mod_edges = plan_queue[0].mod_edges;
        next.hold = plan_queue[0].hold;
        flight_step(1'b1, plan_queue[0], next);
        if (count_now != 0 && plan_queue[0].count != count_now) begin
          for (int n = plan_queue[0].count; n < count_now; n++) shed_edge[n] = edge_count;
          count_changes++;
          count_change_edge = edge_count;
          next.count_change = 1;
          for (int n = 0; n < NumPhases; n++) count_changed_since[n] = 1;
        end
        count_now = plan_queue[0].count;
        next.count = count_now;
        void'(plan_queue.pop_front());
      end else begin
        flight_step(1'b0, plan_waiting, next);
      end
      subcycles.push_back(next);
    end
    if (comb_dist_ctok.valid) begin
      commands.push_back(comb_dist_ctok.command);
      command_seen = 1;
    end
    if (dist_dpwm_plan.valid && command_seen) begin
      if (commands.size() == 0) begin
        fail("plan without a command token");
      end else if (dist_dpwm_plan.tag.epoch != epoch) begin
        // requested before a restart, so the output stage never takes it
        void'(commands.pop_front());
      end else begin
        plan_waiting.delivered = longint'(commands.pop_front());
        plan_waiting.period = int'(dist_dpwm_plan.tag.period);
        plan_waiting.subcycle = int'(dist_dpwm_plan.tag.subcycle);
        plan_waiting.late = plan_before_now(plan_waiting.period, plan_waiting.subcycle) ||
            (plan_waiting.period == period_now && plan_waiting.subcycle == int'(tb_subcycle));
        plan_waiting.count = int'(dist_dpwm_plan.tag.count);
        plan_waiting.hold = dist_dpwm_plan.tag.hold;
        plan_waiting.sublen = int'(dist_dpwm_plan.tag.sublen);
        for (int n = 0; n < NumPhases; n++) plan_waiting.phase[n] = dist_dpwm_plan.phase[n];
        plan_waiting.mod_edges = 0;
        for (int n = 0; n < NumPhases; n++)
          if (dist_dpwm_plan.phase[n].state == PhMod) plan_waiting.mod_edges++;
        residue_wait = 1;
      end
    end
  endfunction

  // PIN SAMPLING
  always @(posedge clk) begin
    edge_count++;
    if (!core_rst_n) period_now = 0;
    else if (tb_period_start) period_now = (period_now + 1) % 4;
    if (!core_rst_n || !switching || !enable) begin
      restart_all();
      for (int n = 0; n < NumPhases; n++) level[n] = pin_level(n);
    end else begin
      if (event_active) last_event_edge = edge_count;
      if (cut_seen) last_cut_edge = edge_count;
      conservation_edge();

      // A restart drops every pending plan, and a plan still waiting for
      // its residue is one the output stage drops with them.
      if (restart) begin
        for (int n = 0; n < NumPhases; n++) restart_since[n] = 1;
        plan_queue.delete();
        residue_wait = 0;
      end

      for (int n = 0; n < NumPhases; n++) begin
        level_e now;
        now = pin_level(n);
        if (now != level[n]) begin
          if (now == LevelHigh) phase_rise(n);
          if (level[n] == LevelHigh) last_fall[n] = edge_count;
          if (now == LevelTri) phase_tri(n, level[n]);
          if (level[n] == LevelTri) phase_untri(n, now);
        end
        level[n] = now;
      end

      if (tb_sub_start) begin
        sub_start_edges.push_front(edge_count);
        if (sub_start_edges.size() > History) void'(sub_start_edges.pop_back());
      end
    end

    // Plans of this clock still belong to the epoch before a restart
    if (!core_rst_n) epoch = 1'b0;
    else if (restart && switching) epoch = !epoch;
  end

  always @(negedge clk) begin
    real seen;
    real error;
    real bound;
    if (!core_rst_n || !switching || !enable) begin
      subcycles.delete();
      subcycle_now_valid = 0;
      window_restart();
    end else if (subcycles.size() > 0 && subcycles[0].boundary_edge <= edge_count) begin
      seen = (high_ticks_sum - high_mark) * 512.0;
      high_mark = high_ticks_sum;
      // A cut shortens the present or the next pulse of its phase, and a
      // forced on edge makes its phase pass over slots for a period, so two
      // periods after either are exempt.
      if (event_active || edge_count - last_event_edge < 2 * period || subcycle_now.hold ||
          !subcycle_now.planned || edge_count - last_cut_edge < 2 * period) begin
        if (!subcycle_now.planned) unplanned_subcycles++;
        if (edge_count - last_cut_edge < 2 * period && window_subcycles > 0) cut_windows++;
        window_restart();
      end else if (subcycle_now_valid && (window_subcycles > 0 || subcycle_now.shift_known)) begin
        if (window_subcycles == 0) window_shift = subcycle_now.shift_start;
        window_expected += subcycle_now.delivered;
        window_seen += seen;
        window_mod_edges += subcycle_now.mod_edges;
        window_subcycles++;
        if (subcycle_now.count_change) window_across_change = 1;
        if (subcycle_now.count > window_count_max) window_count_max = subcycle_now.count;
        if (window_subcycles >= window_length) begin
          error = window_seen - real'(window_expected) - window_shift + subcycle_now.shift_end;
          error = error < 0 ? -error : error;
          // Every phase keeps its own dither accumulator, so each phase that
          // switched in the window may hold back up to one tap across its
          // ends, shed phases included.
          bound = real'(window_mod_edges) + tap_fine * real'(window_count_max);
          checks++;
          windows_checked++;
          if (window_across_change) windows_across_change++;
          if (window_shift != 0.0 || subcycle_now.shift_end != 0.0) windows_shifted++;
          if (window_mod_edges > 0 && error / window_mod_edges > window_error_max)
            window_error_max = error / window_mod_edges;
          if (error > bound)
            fail($sformatf("window on-time at the pins %0.1f fine LSB, plans %0d, late shifts %0.1f in and %0.1f out, bound %0.1f, N %0d changed %0d ticks ago",
                           window_seen, window_expected, window_shift, subcycle_now.shift_end,
                           bound, count_now, edge_count - count_change_edge));
          window_restart();
        end
      end
      subcycle_now = subcycles.pop_front();
      subcycle_now_valid = 1;
    end
  end

  // PROTECTION
  // The bench raises block_expected from its own stimulus, once a latched
  // fault or UVLO must be in force by the latencies of the protection
  // notes, and low_expected or tri_expected once the outputs must have
  // reached their safe state. stop_edge is the clock by which a stop must
  // act, and every pulse then high must end by its minimum on time or by
  // stop_latency clocks after that, whichever is later. These checks run in
  // every test and whatever the enable above.
  bit block_expected;
  bit low_expected;
  bit tri_expected;
  longint stop_edge = -1;
  int stop_latency = 4;
  int min_on = 3;
  int prot_checks;
  int prot_errors;  // counted by every test at its end
  int prot_cuts;  // pulses that were high at a stop and ended in time
  int prot_new_rises;  // on edges after a stop, while fault is high

  longint prot_edge;
  int prot_fault_clocks;  // rising edges with fault high in a row
  bit prot_reset_seen;  // fault and pwm are random until the first core reset
  longint prot_stop_taken = -1;
  longint prot_rise[NumPhases];
  bit prot_high[NumPhases];
  bit prot_cut_pending[NumPhases];

  initial begin
    prot_edge = 0;
    prot_fault_clocks = 0;
    prot_reset_seen = 0;
    prot_checks = 0;
    prot_errors = 0;
    prot_cuts = 0;
    prot_new_rises = 0;
    for (int n = 0; n < NumPhases; n++) begin
      prot_rise[n] = -1;
      prot_high[n] = 0;
      prot_cut_pending[n] = 0;
    end
  end

  function automatic void prot_fail(input string what);
    prot_errors++;
    if (prot_errors <= ReportLimit) $display("ERROR %0t invariants: %s", $time, what);
  endfunction

  function automatic bit driven_high(input int n);
    return pwm_oe[n] === 1'b1 && stage_en[n] === 1'b1 && pwm[n] === 1'b1;
  endfunction

  // Pin levels on both clock edges, so a launch is seen half a clock after
  // the rising edge that made it
  always @(clk) begin
    if (clk === 1'b1) prot_edge++;
    for (int n = 0; n < NumPhases; n++) begin
      bit high;
      high = driven_high(n);
      if (high && !prot_high[n]) begin
        prot_rise[n] = prot_edge;
        if (block_expected) begin
          prot_checks++;
          prot_fail($sformatf("phase %0d turned on with a latched fault or UVLO in force", n));
        end
        // A pulse started on the edge where fault rose reaches the pin a
        // clock later, so only later on edges count.
        if (prot_reset_seen && fault === 1'b1 && core_rst_n === 1'b1 && prot_fault_clocks >= 2) begin
          prot_new_rises++;
          prot_checks++;
          prot_fail($sformatf("phase %0d turned on while fault is high", n));
        end
      end
      if (!high && prot_high[n] && prot_cut_pending[n]) begin
        prot_cut_pending[n] = 0;
        prot_cuts++;
      end
      prot_high[n] = high;
    end
  end

  always @(posedge clk) begin
    longint deadline;
    if (core_rst_n === 1'b0) prot_reset_seen = 1;
    prot_fault_clocks = fault === 1'b1 ? prot_fault_clocks + 1 : 0;
    // the bench posts a new stop in the same time step, in either order
    if (stop_edge >= 0 && stop_edge != prot_stop_taken) begin
      prot_stop_taken = stop_edge;
      for (int n = 0; n < NumPhases; n++) prot_cut_pending[n] = prot_high[n];
    end
    for (int n = 0; n < NumPhases; n++) begin
      if (prot_cut_pending[n] && prot_high[n]) begin
        deadline = prot_rise[n] + longint'(min_on);
        if (deadline < stop_edge + longint'(stop_latency)) deadline = stop_edge + longint'(stop_latency);
        // one clock of launch and one of sampling
        if (prot_edge > deadline + 1) begin
          prot_checks++;
          prot_cut_pending[n] = 0;
          prot_fail($sformatf("phase %0d still high %0d clocks after a stop, on edge %0d clocks before it",
                         n, prot_edge - stop_edge, stop_edge - prot_rise[n]));
        end
      end
      if (core_rst_n === 1'b1 && (low_expected || tri_expected)) begin
        prot_checks++;
        if (low_expected && !(pwm_oe[n] === 1'b1 && stage_en[n] === 1'b1 && pwm[n] === 1'b0))
          prot_fail($sformatf("phase %0d not driven low after OVP: pwm %b oe %b en %b", n, pwm[n],
                         pwm_oe[n], stage_en[n]));
        if (!low_expected && tri_expected && pwm_oe[n] !== 1'b0)
          prot_fail($sformatf("phase %0d not tri-stated after a fault: pwm %b oe %b en %b", n, pwm[n],
                         pwm_oe[n], stage_en[n]));
      end
    end
  end

endmodule
