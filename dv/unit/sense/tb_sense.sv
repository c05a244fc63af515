module tb_sense;
  import wv_pkg::*;

  import "DPI-C" function void wvm_vtrim_reset();
  import "DPI-C" function void wvm_vtrim_config(
    int v_offset,
    int v_gain,
    int ripple_steps,
    int ripple_shift,
    int ripple_enable
  );
  import "DPI-C" function int wvm_vtrim_step(
    int adc,
    int offset_index,
    int learn
  );
  import "DPI-C" function void wvm_vtrim_restart();
  import "DPI-C" function int wvm_itrim(
    int adc,
    int i_offset,
    int i_gain
  );
  import "DPI-C" function int wvm_itrim_corrected(
    int adc,
    int i_offset,
    int i_gain,
    int correction
  );
  import "DPI-C" function int wvm_isense_tap(int scale);
  import "DPI-C" function int wvm_isense_slope(
    int vin,
    int volt,
    int i_slope,
    int which
  );
  import "DPI-C" function int wvm_icorrect(
    int mod,
    int off_tick,
    int late,
    int code,
    int tap,
    int elapsed,
    int slope_on,
    int slope_vin
  );
  import "DPI-C" function int wvm_light_average(
    int i_sample,
    int off_tick,
    int late,
    int code,
    int tap,
    int plan_on,
    int between,
    int vin,
    int drop,
    int volt
  );

  localparam int Ring = 8192;  // history depth in clocks
  localparam int LatencyMax = 6;  // v_latency of 0 and 7 acts as this
  localparam int MaxPeriods = 4096;
  localparam int LightDelay = 19;  // on edge to sense_light_update
  localparam int LightTimeout = 4095;  // ticks without an on edge that zero the average

  // CLOCK, RESET AND DUT
  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic run;
  logic regs_apply_req;
  logic sense_tb_apply_arm;
  count_t sense_tb_apply_count;
  logic sense_tb_apply_full;
  tick_t tb_tick;
  phase_t tb_subcycle;
  logic tb_sub_start;
  logic tb_period_start;
  count_t tb_count;
  tick_t [NumPhases-1:0][NumPhases-1:0] tb_starts;
  edge_t [NumPhases-1:0] pending;
  edge_t [NumPhases-1:0] active;
  tick_t [NumPhases-1:0] last_ontime;
  logic [NumPhases-1:0] last_shaped;
  logic learn_freeze;
  logic vadc_req;
  logic [ScaleW-1:0] cal_scale;
  logic vadc_strobe;
  logic vadc_valid;
  logic [VAdcW-1:0] vadc_data;
  logic iadc_req;
  phase_t iadc_req_phase;
  logic iadc_strobe;
  logic iadc_valid;
  phase_t iadc_phase;
  logic [IAdcW-1:0] iadc_data;
  logic sadc_req;
  logic sadc_req_channel;
  logic sadc_strobe;
  logic sadc_valid;
  logic sadc_channel;
  logic [SAdcW-1:0] sadc_data;
  vtok_t vtok;
  cur_t [NumPhases-1:0] phase_current;
  cur_total_t total_current;
  logic current_update;
  logic [SAdcW-1:0] vin;
  logic [SAdcW-1:0] temp;
  logic [15:0] v_unblanked;
  logic [15:0] v_unexpected;
  logic [15:0] v_missed;
  logic [15:0] i_unblanked;
  logic sense_fault;
  logic [NumPhases-1:0] on_edge_q;  // one clock after the on decision, as the DPWM drives it
  logic light_diode;
  logic [DiodeDropW-1:0] light_drop;
  cur_t light_current;
  logic light_update;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wv_sense dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .run                   (run),
      .regs_apply_req        (regs_apply_req),
      .sense_tb_apply_arm    (sense_tb_apply_arm),
      .sense_tb_apply_count  (sense_tb_apply_count),
      .sense_tb_apply_full   (sense_tb_apply_full),
      .phase_sense_follow    (1'b0),
      .phase_sense_diode     (light_diode),
      .regs_sense_diode_drop (light_drop),
      .phase_sense_restart   (1'b0),
      .sense_epoch           (),
      .dpwm_sense_on_edge    (on_edge_q),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_period             (cfg.period),
      .tb_count              (tb_count),
      .tb_edges_count_next   (tb_count_next),
      .tb_edges_row_next     (tb_row_next),
      .tb_current_count      (tb_count),
      .tb_light_count        (tb_count),
      .tb_starts             (tb_starts),
      .dpwm_sense_pending    (pending),
      .dpwm_sense_active     (active),
      .dpwm_sense_last_ontime(last_ontime),
      .dpwm_sense_last_shaped(last_shaped),
      .cal_sense_scale       (cal_scale),
      .learn_freeze          (learn_freeze),
      .vadc_req              (vadc_req),
      .vadc_strobe           (vadc_strobe),
      .vadc_valid            (vadc_valid),
      .vadc_data             (vadc_data),
      .iadc_req              (iadc_req),
      .iadc_req_phase        (iadc_req_phase),
      .iadc_strobe           (iadc_strobe),
      .iadc_valid            (iadc_valid),
      .iadc_phase            (iadc_phase),
      .iadc_data             (iadc_data),
      .sadc_req              (sadc_req),
      .sadc_req_channel      (sadc_req_channel),
      .sadc_strobe           (sadc_strobe),
      .sadc_valid            (sadc_valid),
      .sadc_channel          (sadc_channel),
      .sadc_data             (sadc_data),
      .sense_comp_vtok       (vtok),
      .sense_phase_current   (phase_current),
      .sense_total_current   (total_current),
      .sense_current_update  (current_update),
      .sense_light_current   (light_current),
      .sense_light_update    (light_update),
      .sense_vin             (vin),
      .sense_temp            (temp),
      .sense_v_unblanked     (v_unblanked),
      .sense_v_unexpected    (v_unexpected),
      .sense_v_missed        (v_missed),
      .sense_i_unblanked     (i_unblanked),
      .sense_fault           (sense_fault)
  );

  // CHECK BOOKKEEPING
  int cyc;  // index of the present clock, advanced at each falling edge
  int checks;
  int stat_requests;
  int stat_early;
  int stat_marks;
  int stat_deferred_arms;
  int stat_holds;
  int stat_collisions;
  int stat_tokens_ok;
  bit debug;
  int errors;
  int watchdog_limit;
  int error_prints = 20;
  string test_name;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= error_prints) $display("ERROR cycle %0d: %s", cyc, what);
    end
  endfunction

  function automatic int legal(input int count);
    return count < 1 ? 1 : count > 8 ? 8 : count;
  endfunction

  function automatic int legal_latency(input int latency);
    return (latency < 1 || latency > LatencyMax) ? LatencyMax : latency;
  endfunction

  `include "wv_grid.svh"

  // Largest v_timeout that keeps every token out of the hold
  function automatic int timeout_bound(input int period, input int count, input int steps);
    int bound;
    bound = request_spacing_min(period, count, steps) - 4;
    return bound > 7 ? 7 : bound;
  endfunction

  function automatic int grid(input int k, input int period, input int count);
    return (k * period) / count;
  endfunction

  // TIMEBASE MODEL
  logic tb_running;
  logic tb_armed;
  int   tb_armed_count;
  logic tb_apply_done;

  always_comb begin
    for (int n = 1; n <= NumPhases; n++) begin
      for (int j = 0; j < NumPhases; j++) begin
        tb_starts[n-1][j] = (j < n) ? tick_t'(grid(j, int'(cfg.period), n)) : '0;
      end
    end
  end

  // N of the next clock and its table row, which the edge map registers its
  // own copies from
  count_t tb_count_next;
  phase_t tb_row_next;

  assign tb_row_next = phase_t'(tb_count_next - count_t'(1));

  always_comb begin
    bit wrap;
    bit apply_now;
    wrap = tb_running && (int'(tb_tick) == int'(cfg.period) - 1);
    apply_now = tb_armed && (!tb_running || wrap);
    if (apply_now) tb_count_next = count_t'(tb_armed_count);
    else if (!tb_running) tb_count_next = count_t'(legal(int'(cfg.count)));
    else tb_count_next = tb_count;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_running <= 1'b0;
      tb_tick <= '0;
      tb_subcycle <= '0;
      tb_sub_start <= 1'b0;
      tb_period_start <= 1'b0;
      tb_count <= count_t'(legal(int'(cfg.count)));
      tb_armed <= 1'b0;
      tb_armed_count <= 1;
      tb_apply_done <= 1'b0;
    end else begin
      bit wrap;
      bit apply_now;
      wrap = tb_running && (int'(tb_tick) == int'(cfg.period) - 1);
      apply_now = tb_armed && (!tb_running || wrap);
      tb_armed <= sense_tb_apply_arm || (tb_armed && !apply_now);
      if (sense_tb_apply_arm) tb_armed_count <= legal(int'(sense_tb_apply_count));
      tb_apply_done <= apply_now;
      tb_count <= tb_count_next;
      if (!run) begin
        tb_running <= 1'b0;
        tb_tick <= '0;
        tb_subcycle <= '0;
        tb_sub_start <= 1'b0;
        tb_period_start <= 1'b0;
      end else if (!tb_running || wrap) begin
        tb_running <= 1'b1;
        tb_tick <= '0;
        tb_subcycle <= '0;
        tb_sub_start <= 1'b1;
        tb_period_start <= 1'b1;
      end else begin
        int next;
        next = int'(tb_subcycle) + 1;
        tb_tick <= tb_tick + 1'b1;
        tb_period_start <= 1'b0;
        if (next < int'(tb_count) && int'(tb_tick) + 1 == grid(
                next, int'(cfg.period), int'(tb_count)
            )) begin
          tb_sub_start <= 1'b1;
          tb_subcycle  <= phase_t'(next);
        end else begin
          tb_sub_start <= 1'b0;
        end
      end
    end
  end

  // Timebase RTL, compared with the model when asked for
  bit use_real_timebase;
  tick_t rt_tick;
  phase_t rt_subcycle;
  logic rt_sub_start;
  logic rt_period_start;
  count_t rt_count;
  tick_t [NumPhases-1:0][NumPhases-1:0] rt_starts;
  logic rt_ready;
  logic rt_apply_done;

  wv_timebase u_timebase (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (run),
      .period              (cfg.period),
      .count               (cfg.count),
      .sense_tb_apply_arm  (sense_tb_apply_arm),
      .sense_tb_apply_count(sense_tb_apply_count),
      .sense_tb_apply_full (sense_tb_apply_full),
      .phase_tb_restart    (1'b0),
      .phase_tb_restart_count(count_t'(1)),
      .tb_tick             (rt_tick),
      .tb_subcycle         (rt_subcycle),
      .tb_sub_start        (rt_sub_start),
      .tb_period_start     (rt_period_start),
      .tb_count            (rt_count),
      .tb_count_copy       (),
      .tb_count_next       (),
      .tb_row_next         (),
      .tb_starts           (rt_starts),
      .tb_ready            (rt_ready),
      .tb_apply_done       (rt_apply_done),
      .tb_period           ()
  );

  task automatic compare_timebase();
    bit same;
    same = rt_tick == tb_tick && rt_subcycle == tb_subcycle && rt_sub_start == tb_sub_start
        && rt_period_start == tb_period_start && rt_count == tb_count
        && rt_apply_done == tb_apply_done;
    for (int n = 1; n <= NumPhases; n++) begin
      for (int j = 0; j < n; j++) begin
        if (rt_ready && rt_starts[n-1][j] != tb_starts[n-1][j]) same = 1'b0;
      end
    end
    check(same, $sformatf(
          "timebase RTL tick %0d sub %0d start %0b period %0b count %0d done %0b, model %0d %0d %0b %0b %0d %0b",
          rt_tick,
          rt_subcycle,
          rt_sub_start,
          rt_period_start,
          rt_count,
          rt_apply_done,
          tb_tick,
          tb_subcycle,
          tb_sub_start,
          tb_period_start,
          tb_count,
          tb_apply_done
          ));
  endtask

  // Register file stand-in: the apply request falls when the timebase applies
  bit apply_kick;

  always @(posedge clk) begin
    if (!rst_n) regs_apply_req <= 1'b0;
    else if (apply_kick) begin
      regs_apply_req <= 1'b1;
      apply_kick = 1'b0;
    end else if (tb_apply_done) regs_apply_req <= 1'b0;
  end

  // PLANS
  // Static plans hold the same edges in every subcycle. Dynamic plans are
  // built per subcycle for the current tests and move from pending to active
  // at each subcycle start, as the DPWM does.
  bit dynamic_plans;
  edge_t [NumPhases-1:0] static_plan;
  int plan_index;  // subcycle count since run rose
  int newest_off;  // off tick of the newest Mod pulse
  bit chain_mode;
  bit collide_mode;
  bit random_codes;  // random late bits and tap codes, and now and then an off tick of 0 or S
  int stat_late_plans;  // newest Mod plans with the late bit set
  int stat_off_zero;  // Mod plans with an off tick of 0
  int stat_off_full;  // Mod plans with an off tick of S

  // Light-load plans of phase 0: a fixed plan, or a draw of Off, On and Mod
  // with a random off tick, late bit and tap code
  bit light_mode;
  bit light_fixed;
  edge_t light_fixed_plan;
  int light_off_percent;
  int light_on_percent;
  int light_off_max;  // longest drawn off tick
  int light_diode_percent;
  int light_skip;  // Off plans still to come before the draws go on

  function automatic edge_t make_edge(input phase_state_e state, input int off_tick,
                                      input bit late);
    edge_t value;
    value = '0;
    value.state = state;
    value.off_tick = tick_t'(off_tick);
    value.late = late;
    return value;
  endfunction

  // Off tick of a drawn Mod plan in subcycle k: the set value, or 0 or S.
  // An off tick of S is drawn only at N of 2 or more, because at N = 1 the
  // distributor keeps min_off before the next start.
  function automatic int draw_off_tick(input int k, input int count);
    int sublen;
    int draw;
    sublen = grid(k + 1, int'(cfg.period), count) - grid(k, int'(cfg.period), count);
    draw = int'($urandom_range(0, 99));
    if (!random_codes || draw >= 16) return newest_off;
    if (draw < 8) begin
      stat_off_zero++;
      return 0;
    end
    if (count < 2) return newest_off;
    stat_off_full++;
    return sublen;
  endfunction

  function automatic edge_t light_plan();
    edge_t plan;
    int draw;
    if (light_skip > 0) begin
      light_skip--;
      return make_edge(PhOff, 0, 1'b0);
    end
    if (light_fixed) return light_fixed_plan;
    draw = int'($urandom_range(0, 99));
    if (draw < light_off_percent) return make_edge(PhOff, 0, 1'b0);
    if (draw < light_off_percent + light_on_percent) return make_edge(PhOn, 0, 1'b0);
    plan = make_edge(PhMod, int'($urandom_range(0, light_off_max)), 1'($urandom_range(0, 1)));
    plan.code = TapW'($urandom_range(0, 31));
    return plan;
  endfunction

  function automatic edge_t [NumPhases-1:0] dynamic_plan(input int index, input int count);
    edge_t [NumPhases-1:0] plan;
    int k;
    k = index % count;
    for (int n = 0; n < NumPhases; n++) begin
      plan[n] = make_edge(n < count ? PhOff : PhTri, 0, 1'b0);
    end
    if (light_mode) begin
      plan[0] = light_plan();
    end else if (chain_mode && count > 1) begin
      plan[k] = make_edge(PhOn, 0, random_codes ? 1'($urandom_range(0, 1)) : 1'b0);
      plan[(k+count-1)%count] = make_edge(PhMod, draw_off_tick(k, count),
                                          random_codes ? 1'($urandom_range(0, 1)) : 1'b0);
    end else begin
      plan[k] = make_edge(PhMod, draw_off_tick(k, count), 1'b1);
      if (random_codes) begin
        plan[k].late = 1'($urandom_range(0, 1));
        plan[k].code = TapW'($urandom_range(0, 31));
      end
      if (plan[k].late) stat_late_plans++;
      if (collide_mode && count > 2 && index % 3 == 0) begin
        plan[(k+1)%count] = make_edge(PhOn, 0, 1'b0);
      end
    end
    return plan;
  endfunction

  // DPWM AND PHASE MANAGER STAND-INS
  // The output stage decides an on edge in one clock and reports it in the
  // next. At a subcycle start it takes the pending plan and turns on every
  // phase whose plan goes high from low. Draws can make it take no plan at a
  // start, pass a phase over, or delay an on edge by 1 to 3 ticks, and
  // force-on can turn on a resting phase between starts. A forced phase
  // passes over its planned on edges for a period after, as the DPWM does.
  // The diode report changes only at a start, so it is steady from the clock
  // after an on edge.
  int edge_noplan_percent;
  int edge_pass_percent;
  int edge_delay_percent;
  int edge_force_permille;  // per clock and resting phase
  int edge_last_on[NumPhases];  // decision clock of the latest on edge
  int edge_forced_until[NumPhases];  // planned on edges before this clock are passed over
  int edge_delay_left[NumPhases];  // ticks to a delayed on edge, 0 for none
  int edge_sub_tick;  // ticks from the subcycle start to this clock
  edge_t [NumPhases-1:0] edge_plan;  // plan in force in the decision clock
  int edge_decision_tick[NumPhases];  // its ticks from the subcycle start
  int stat_noplan;
  int stat_passed;
  int stat_delayed;
  int stat_forced;

  always @(posedge clk) begin
    logic [NumPhases-1:0] decide;
    edge_t [NumPhases-1:0] running;
    bit take;
    int count;
    count = legal(int'(tb_count));
    decide = '0;
    take = 1'b1;
    if (run && tb_sub_start && dynamic_plans && !light_mode) begin
      take = int'($urandom_range(0, 99)) >= edge_noplan_percent;
    end
    running = !(run && tb_sub_start) ? active : take ? pending : '0;
    edge_sub_tick = (run && tb_sub_start) ? 0 : edge_sub_tick + 1;

    if (!dynamic_plans) begin
      pending <= static_plan;
      active  <= static_plan;
    end else if (!run) begin
      plan_index <= 0;
      pending <= dynamic_plan(0, int'(tb_count));
      for (int n = 0; n < NumPhases; n++) active[n] <= make_edge(PhOff, 0, 1'b0);
    end else if (tb_sub_start) begin
      if (!take) stat_noplan++;
      active <= running;
      if (take) begin
        pending <= dynamic_plan(plan_index + 1, int'(tb_count));
        plan_index <= plan_index + 1;
      end
    end

    if (!rst_n || !run) begin
      for (int n = 0; n < NumPhases; n++) begin
        edge_delay_left[n] = 0;
        edge_last_on[n] = -100000;
        edge_forced_until[n] = 0;
      end
    end else begin
      for (int n = 0; n < count; n++) begin
        if (tb_sub_start) begin
          edge_delay_left[n] = 0;
          // static plans hold in every subcycle, so a phase turns on only in its own slot
          if ((running[n].state == PhOn || running[n].state == PhMod) && active[n].state != PhOn
              && cyc >= edge_forced_until[n] && (dynamic_plans || int'(tb_subcycle) == n)) begin
            if (int'($urandom_range(0, 99)) < edge_pass_percent) begin
              stat_passed++;
            end else if (int'($urandom_range(0, 99)) < edge_delay_percent
                         && (running[n].state == PhOn || running[n].off_tick > 4)) begin
              edge_delay_left[n] = int'($urandom_range(1, 3));
              stat_delayed++;
            end else begin
              decide[n] = 1'b1;
            end
          end
        end else if (edge_delay_left[n] > 0) begin
          edge_delay_left[n]--;
          decide[n] = edge_delay_left[n] == 0;
        end else if (running[n].state == PhOff && cyc - edge_last_on[n] >= int'(cfg.period)
                     && int'($urandom_range(0, 999)) < edge_force_permille) begin
          decide[n] = 1'b1;
          edge_forced_until[n] = cyc + int'(cfg.period);
          stat_forced++;
        end
        if (decide[n]) begin
          edge_last_on[n] = cyc;
          edge_plan[n] = running[n];
          edge_decision_tick[n] = edge_sub_tick;
        end
      end
    end
    if (pin_mode) pin_step(decide);
    on_edge_q <= decide;

    if (!rst_n || !light_mode) begin
      light_diode <= 1'b0;
    end else if (run && tb_sub_start) begin
      light_diode <= int'($urandom_range(0, 99)) < light_diode_percent;
    end
  end

  // PIN STAND-IN
  // Each phase turns on in its own slot at least a period after its latest
  // on edge and a minimum off time after its off edge, and stays on for a
  // drawn on-time. After a few such pulses force-on holds it for a drawn
  // length, from its slot start or from any clock between starts. The off
  // edge reports the on-time on last_ontime in the next clock, saturated at
  // 511 ticks, with the shaped bit set for a forced pulse, as the DPWM does.
  localparam int ForceLengthMax = 4095;  // UNDER_MAX
  bit pin_mode;
  bit pin_high[NumPhases];
  int pin_off_at[NumPhases];  // decision clock of the off edge
  int pin_last_on[NumPhases];  // decision clock of the latest on edge
  int pin_last_off[NumPhases];
  int pin_ordinary_left[NumPhases];  // pulses before the next forced one
  int pin_force_at[NumPhases];  // earliest clock of the next forced on edge
  bit pin_force_slot[NumPhases];  // the next forced on edge comes at a slot start
  int pin_length[NumPhases];  // on-time of the pulse now high or of the latest one
  bit pin_forced[NumPhases];  // the pulse now high is a forced one
  int stat_force_short;  // forced pulses of at most P - MIN_OFF
  int stat_force_near;  // forced pulses longer than P - MIN_OFF and at most P
  int stat_force_short_long;  // longer than P and shorter than 2P
  int stat_force_long;  // 2P or more
  int stat_force_saturated;  // 512 or more

  function automatic int min_off_ticks();
    return cfg.min_off < 5'd3 ? 3 : int'(cfg.min_off);
  endfunction

  // the reported on-time may stand for the loop's own pulse
  function automatic bit loop_ontime(input int n);
    return int'(last_ontime[n]) <= int'(cfg.period) - min_off_ticks() && !last_shaped[n];
  endfunction

  function automatic int draw_forced_length(input int period);
    case ($urandom_range(0, 5))
      0: return int'($urandom_range(period - min_off_ticks() + 1, period));
      4: return int'($urandom_range(3, period - min_off_ticks()));
      1, 2: return int'($urandom_range(period + 1, 2 * period - 1));
      3: return int'($urandom_range(2 * period, 4 * period));
      default: return int'($urandom_range(512, ForceLengthMax));
    endcase
  endfunction

  task automatic pin_step(inout logic [NumPhases-1:0] decide);
    int count;
    int period;
    count = legal(int'(tb_count));
    period = int'(cfg.period);
    for (int n = 0; n < NumPhases; n++) begin
      if (!rst_n || !run) begin
        pin_high[n] = 1'b0;
        pin_last_on[n] = -100000;
        pin_last_off[n] = -100000;
        pin_force_at[n] = 0;
        pin_force_slot[n] = 1'b0;
        pin_ordinary_left[n] = int'($urandom_range(0, 3));
      end else if (pin_high[n]) begin
        if (cyc == pin_off_at[n]) begin
          pin_high[n] = 1'b0;
          pin_last_off[n] = cyc;
          last_ontime[n] <= tick_t'(pin_length[n] > 511 ? 511 : pin_length[n]);
          last_shaped[n] <= pin_forced[n];
        end
      end else if (n < count && cyc - pin_last_on[n] >= period
                   && cyc - pin_last_off[n] >= min_off_ticks()) begin
        bit slot;
        bit force_now;
        slot = tb_sub_start && int'(tb_subcycle) == n;
        force_now = pin_ordinary_left[n] == 0 && cyc >= pin_force_at[n]
                    && (slot || !pin_force_slot[n]);
        if (force_now || slot) begin
          if (force_now) begin
            pin_length[n] = draw_forced_length(period);
            pin_ordinary_left[n] = int'($urandom_range(1, 4));
            if (pin_length[n] <= period - min_off_ticks()) stat_force_short++;
            else if (pin_length[n] <= period) stat_force_near++;
            else if (pin_length[n] < 2 * period) stat_force_short_long++;
            else stat_force_long++;
            if (pin_length[n] >= 512) stat_force_saturated++;
          end else begin
            // the longest pulse of the loop now and then
            pin_length[n] = int'($urandom_range(3, period - min_off_ticks()));
            if ($urandom_range(0, 5) == 0) pin_length[n] = period - min_off_ticks();
            if (pin_ordinary_left[n] > 0) pin_ordinary_left[n]--;
            if (pin_ordinary_left[n] == 0 && cyc >= pin_force_at[n]) begin
              // the next forced on edge in its slot or between starts
              pin_force_slot[n] = 1'($urandom_range(0, 1));
              pin_force_at[n] = cyc + int'($urandom_range(period, 2 * period));
            end
          end
          pin_forced[n] = force_now;
          pin_high[n] = 1'b1;
          pin_last_on[n] = cyc;
          pin_off_at[n] = cyc + pin_length[n];
          decide[n] = 1'b1;
          edge_plan[n] = make_edge(PhOn, 0, 1'b0);
          edge_decision_tick[n] = edge_sub_tick;
        end
      end
    end
  endtask

  // PULSE SCOREBOARD
  // Every on edge opens a pulse. Its request must sample m ticks after the
  // on edge at the pin, m = max(2, (T + 1) >> 1) with T the latest
  // last_ontime of at most P - MIN_OFF with its shaped bit low since run rose
  // (0 if there is none),
  // or later by exactly the clocks in which the ADC took another phase. The
  // pulse closes with its request, which must come before the phase's next
  // on edge and no later than half a period plus those clocks.
  bit pulse_check;
  bit pulse_open[NumPhases];
  int pulse_due[NumPhases];  // clock of iadc_req if it does not wait
  int pulse_pin[NumPhases];  // clock that begins with the on edge at the pin
  int pulse_m[NumPhases];
  int pulse_waited[NumPhases];
  bit pulse_after_shaped[NumPhases];  // the phase's previous pulse was shaped or too long
  int pulse_kept[NumPhases];  // latest last_ontime that T may take
  int pulse_ontime[NumPhases];  // T of the notes at the on edge
  int pulse_checked;
  int pulse_checked_after_shaped;
  int pulse_waits;

  always @(posedge clk) begin
    for (int n = 0; n < NumPhases; n++) begin
      if (!rst_n || !run || !pulse_check) pulse_open[n] = 1'b0;
    end
    if (rst_n && run && pulse_check) begin
      if (iadc_req) begin
        int p;
        p = int'(iadc_req_phase);
        check(pulse_open[p], $sformatf("I request of phase %0d with no pulse open", p));
        if (pulse_open[p]) begin
          int offset;
          offset = cyc + 1 - pulse_pin[p];
          check(cyc == pulse_due[p] + pulse_waited[p], $sformatf(
                "phase %0d samples %0d ticks after its on edge, expected %0d (m = %0d, %0d clocks waited)",
                p, offset, pulse_m[p] + pulse_waited[p], pulse_m[p], pulse_waited[p]));
          check(2 * (offset - pulse_waited[p]) <= int'(cfg.period), $sformatf(
                "phase %0d sample due %0d ticks after its on edge, more than half of P = %0d",
                p, offset - pulse_waited[p], cfg.period));
          pulse_open[p] = 1'b0;
          pulse_checked++;
          if (pulse_after_shaped[p]) pulse_checked_after_shaped++;
        end
      end
      for (int n = 0; n < NumPhases; n++) begin
        if (pulse_open[n] && cyc >= pulse_due[n] + pulse_waited[n]) begin
          if (iadc_req) begin
            pulse_waited[n]++;
            pulse_waits++;
          end else begin
            check(1'b0, $sformatf(
                  "phase %0d: no I request %0d ticks after its on edge (m = %0d, on-time %0d)",
                  n, pulse_m[n], pulse_m[n], pulse_ontime[n]));
            pulse_open[n] = 1'b0;
          end
        end
      end
      for (int n = 0; n < NumPhases; n++) begin
        if (on_edge_q[n]) begin
          int ontime;
          check(!pulse_open[n], $sformatf(
                "phase %0d turns on again with the request of its pulse from clock %0d still to come",
                n, pulse_pin[n] - 1));
          ontime = loop_ontime(n) ? int'(last_ontime[n]) : pulse_kept[n];
          pulse_ontime[n] = ontime;
          pulse_m[n] = (ontime + 1) / 2 < 2 ? 2 : (ontime + 1) / 2;
          pulse_open[n] = 1'b1;
          pulse_due[n] = cyc + pulse_m[n];
          pulse_pin[n] = cyc + 1;
          pulse_waited[n] = 0;
          pulse_after_shaped[n] = !loop_ontime(n);
        end
      end
    end
    for (int n = 0; n < NumPhases; n++) begin
      if (!rst_n || !run) pulse_kept[n] = 0;
      else if (loop_ontime(n)) pulse_kept[n] = int'(last_ontime[n]);
    end
  end

  // V ADC MODEL
  // Each request draws a fault kind. Strobes due in the same clock merge.
  typedef enum int {
    FaultNone,
    FaultInvalid,
    FaultMissing,
    FaultLate,
    FaultDoubled,
    FaultUnexpected
  } fault_e;

  int v_latency;
  int fault_percent;  // share of requests with a fault
  int ripple_amplitude;  // ADC codes over one subcycle
  int v_base;
  bit strobe_due[Ring];
  bit strobe_valid[Ring];
  int strobe_data[Ring];

  function automatic int sample_value(input int tick_in_sub, input int sublen);
    int value;
    value = v_base + (ripple_amplitude * tick_in_sub) / (sublen > 0 ? sublen : 1);
    if (fault_percent > 0) value += int'($urandom_range(0, 3));
    return value > 4095 ? 4095 : value;
  endfunction

  task automatic schedule_strobe(input int at, input bit valid, input int data);
    strobe_due[at%Ring]   = 1'b1;
    strobe_valid[at%Ring] = valid;
    strobe_data[at%Ring]  = data;
  endtask

  always @(posedge clk) begin
    int next;
    next = cyc + 1;
    if (!rst_n) begin
      vadc_strobe <= 1'b0;
    end else begin
      if (vadc_req) begin
        fault_e kind;
        int draw;
        int data;
        int sub_start_tick;
        sub_start_tick = int'(tb_starts[legal(int'(tb_count))-1][tb_subcycle]);
        data = sample_value(int'(tb_tick) - sub_start_tick, sublen_now());
        kind = FaultNone;
        if (fault_percent > 0 && int'($urandom_range(0, 99)) < fault_percent) begin
          draw = int'($urandom_range(1, 5));
          kind = fault_e'(draw);
        end
        // The marked request on the old limit gets no strobe, or one in the
        // second clock after its time-out
        if (steps_watch && steps_issue == cyc) begin
          kind = FaultMissing;
          if (marked_fault == 2) begin
            steps_late_at = cyc + ref_close_age + 2;
            schedule_strobe(steps_late_at, 1'b1, data);
          end
        end
        case (kind)
          FaultNone: schedule_strobe(cyc + v_latency, 1'b1, data);
          FaultInvalid: schedule_strobe(cyc + v_latency, 1'b0, data);
          FaultMissing: ;
          FaultLate: schedule_strobe(cyc + v_latency + int'($urandom_range(1, 9)), 1'b1, data);
          FaultDoubled: begin
            schedule_strobe(cyc + v_latency, 1'b1, data);
            schedule_strobe(cyc + v_latency + int'($urandom_range(1, 3)), 1'b1, data + 7);
          end
          default: begin
            schedule_strobe(cyc + v_latency, 1'b1, data);
            schedule_strobe(cyc + v_latency + 1, 1'b1, data + 11);
          end
        endcase
      end
      vadc_strobe <= strobe_due[next%Ring];
      vadc_valid  <= strobe_valid[next%Ring];
      vadc_data   <= VAdcW'(strobe_data[next%Ring]);
      strobe_due[next%Ring] = 1'b0;
    end
  end

  function automatic int sublen_now();
    int count;
    int k;
    count = legal(int'(tb_count));
    k = int'(tb_subcycle);
    return grid(k + 1, int'(cfg.period), count) - grid(k, int'(cfg.period), count);
  endfunction

  // I ADC MODEL
  int i_latency;
  int i_fixed_data;  // data of every result, or random when negative
  int i_invalid_percent;
  bit i_due[Ring];
  int i_due_phase[Ring];
  bit i_due_valid[Ring];
  int i_due_data[Ring];

  always @(posedge clk) begin
    int next;
    next = cyc + 1;
    if (!rst_n) begin
      iadc_strobe <= 1'b0;
    end else begin
      if (iadc_req) begin
        int at;
        at = (cyc + i_latency) % Ring;
        i_due[at] = 1'b1;
        i_due_phase[at] = int'(iadc_req_phase);
        i_due_valid[at] = int'($urandom_range(0, 99)) >= i_invalid_percent;
        i_due_data[at] = i_fixed_data >= 0 ? i_fixed_data : int'($urandom_range(0, 1023));
      end
      iadc_strobe <= i_due[next%Ring];
      iadc_phase  <= phase_t'(i_due_phase[next%Ring]);
      iadc_valid  <= i_due_valid[next%Ring];
      iadc_data   <= IAdcW'(i_due_data[next%Ring]);
      i_due[next%Ring] = 1'b0;
    end
  end

  // SLOW ADC MODEL
  int s_due_at;
  bit s_due_channel;
  bit s_due_valid;
  int s_due_data;
  int slow_fault_percent;
  int slow_vin_data;  // data of every Vin result, or random when negative

  always @(posedge clk) begin
    int next;
    next = cyc + 1;
    if (!rst_n) begin
      sadc_strobe <= 1'b0;
      s_due_at = -1;
    end else begin
      if (sadc_req) begin
        int draw;
        draw = int'($urandom_range(0, 99));
        s_due_at = cyc + int'($urandom_range(1, 5));
        s_due_channel = sadc_req_channel;
        s_due_valid = 1'b1;
        s_due_data = (!sadc_req_channel && slow_vin_data >= 0) ? slow_vin_data
                                                               : int'($urandom_range(0, 4095));
        if (draw < slow_fault_percent / 3) s_due_at = -1;
        else if (draw < 2 * slow_fault_percent / 3) s_due_valid = 1'b0;
        else if (draw < slow_fault_percent) s_due_channel = !sadc_req_channel;
      end
      sadc_strobe <= (s_due_at == next);
      sadc_valid <= s_due_valid;
      sadc_channel <= s_due_channel;
      sadc_data <= SAdcW'(s_due_data);
    end
  end

  // HISTORY OF THE PRESENT CLOCK
  bit run_log[Ring];
  bit apply_req_log[Ring];
  bit out_log[Ring];  // a V request is outstanding in this clock
  int last_close_log[Ring];  // latest close at or before this clock
  int last_request_log[Ring];

  // V PAIRING REFERENCE
  bit ref_out;
  int ref_age;
  tag_t ref_out_tag;
  int ref_last_close;
  int ref_last_launch;
  bit ref_hold;
  tag_t ref_hold_tag;
  int ref_hold_data;
  int ref_missed;
  int ref_unexpected;
  int ref_miss_run;
  bit ref_fault;
  bit ref_last_missed;
  int ref_last_request;
  int ref_request_gap;
  bit latency_check;  // no token may wait
  int stat_waits_early;  // waits after a strobe before its v_latency
  int stat_after_miss;  // tokens after a miss that did not wait
  int stat_after_miss_short;  // the same at an ADC latency of 1 or 2
  int stat_held_off;  // strobes dropped with a request outstanding
  bit ref_floor_seen;  // a time-out age held at v_latency above D_bound - 2 since run rose
  int ref_close_age;  // age at which the outstanding request closes as a miss
  int ref_request_lead;  // lead the latest request was placed with, or its own if less
  int ref_request_start;  // subcycle start of the latest request, or -1
  int ref_out_start;  // the same for the request outstanding
  bit ref_out_held;  // the request outstanding was held by the spacing rule
  int ref_held_wait;  // ticks the spacing rule held the latest request
  int ref_held_issue;
  int ref_held_count;
  int stat_held;  // requests held 2 ticks or more
  int stat_after_held;  // requests that followed one by less than D_min
  int stat_held_misses;  // time-outs of held requests, checked against their start
  int ref_request_limit;  // latest close age of the latest request
  int ref_timeout;  // copies of the scheduling fields
  int ref_latency;
  int ref_miss_limit;

  // APPLY THAT LOWERS RIPPLE_STEPS
  // The marked request keeps the time-out limit of the old M while the next
  // request is placed with the new one.
  int marked_fault;  // 1 drops the strobe of a marked request, 2 sends it late
  bit steps_watch;  // the latest marked request times out on the limit of the old M
  int steps_issue;
  int steps_age;  // its time-out age
  int steps_spacing;  // clocks from it to the next request, or -1
  bit steps_hold_ok;  // a close may be held off until the next request closes
  int steps_late_at;  // clock of its late strobe, or -1
  int steps_unexpected;  // v_unexpected in that clock
  bit steps_late_held;  // that strobe came with the next request outstanding
  int stat_steps_timeouts;
  int stat_steps_cut;
  int stat_steps_dropped;

  // Expected tokens, by clock
  bit token_due[Ring];
  tag_t token_tag[Ring];
  int token_volt[Ring];

  // Trim copies and model history
  int trim_offset;
  int trim_gain;
  int trim_steps;
  int trim_shift;
  int trim_enable;
  bit trim_have_last;
  bit trim_stopped;  // run low since the last launch, which restarts the table
  int trim_last_count;
  int trim_last_steps;

  // CURRENT REFERENCE
  bit i_check;
  int ref_current[NumPhases];
  int ref_total_log[4];
  bit i_waiting[NumPhases];
  logic [NumPhases-1:0] i_due_at[Ring];
  bit i_expect_req[Ring];
  int i_expect_phase[Ring];
  int ref_i_unblanked;
  int i_requests;
  int i_short_pulses;  // requests of pulses under four ticks
  int i_on_pin[Ring][NumPhases];  // by due clock, clock that begins with the pin on edge
  int i_width[Ring][NumPhases];  // by due clock, coarse on-time at the pin in ticks
  int i_fine[Ring][NumPhases];  // by due clock, f + g in 2^-12 tick
  bit i_round_up[Ring][NumPhases];  // by due clock, h = 1 with an even width
  bit i_round_late[Ring][NumPhases];  // and a late on edge
  int i_midpoint_checks;
  int i_midpoint_far;  // requests not compared, because f + g is two ticks or more
  int i_rounded;  // requests with h = 1 and an even width, on edge not late
  int i_rounded_late;  // the same with a late on edge
  int i_rounded_short;  // requests with h = 1 at a width of 2
  int i_ontime[NumPhases];  // latest unshaped last_ontime of at most P - MIN_OFF since run rose

  // Pin and ADC timing of the specification. The on edge reaches the pin at
  // the start of the second clock after its decision clock, and the ADC
  // samples on the edge that ends the clock of its request.
  localparam int PinOnDelay = 2;
  localparam int SampleDelay = 1;
  bit last_istrobe;
  int last_iphase;
  int last_idata;
  int ref_light_sample;  // phase 0 without the midpoint correction

  // MIDPOINT CORRECTION REFERENCE
  // The tap delay follows the scale 13 clocks after a change, the slopes
  // follow Vin and the latest good V token two clocks after their registers,
  // and each request's correction is formed in the clock after it.
  int mid_tap;
  int mid_scale_taken;
  int mid_tap_at;  // clock from which mid_tap_next holds, or -1
  int mid_tap_next;
  int mid_volt;  // latest good trimmed V sample before this clock
  int mid_vin_log[Ring];
  int mid_volt_log[Ring];
  bit mid_mod[NumPhases];
  int mid_off[NumPhases];
  int mid_late[NumPhases];
  int mid_code[NumPhases];
  int mid_tap_start[NumPhases];
  int mid_start_cyc[NumPhases];
  bit mid_pick;
  int mid_pick_phase;
  int mid_pick_elapsed;
  bit mid_pick_mod;
  int mid_pick_off;
  int mid_pick_late;
  int mid_pick_code;
  int mid_pick_tap;
  int ref_corr[NumPhases];
  int mid_corrections;  // requests of Mod pulses with a nonzero correction
  int mid_late_corrections;  // of those, pulses whose on edge was late

  // SLOW REFERENCE
  bit slow_check;
  int slow_sum[2];
  int slow_count[2];
  int slow_vin;
  int slow_temp;
  int slow_expected_channel;
  int slow_last_request;
  int slow_averages;
  int slow_log2_last;

  // LIGHT-LOAD REFERENCE
  bit light_check;
  int light_volt;  // latest trimmed V sample, or -1 when not known
  bit light_have_pulse;  // an on edge of phase 0 since run rose
  int light_edge_cyc;  // clock of that on edge
  edge_t light_pulse_plan;  // active plan of phase 0 in the clock after it
  int light_pulse_tap;  // tap delay in that clock
  bit light_pulse_diode;
  bit light_wait;  // an update is expected from light_wait_from to light_wait_until
  int light_wait_from;
  int light_wait_until;
  bit light_wait_optional;  // the window may also pass without an update
  bit light_wait_known;  // and the update carries light_wait_value
  int light_wait_value;
  bit light_wait_late;  // a Mod pulse with a late on edge, in discontinuous conduction
  bit light_wait_empty;  // and its on-time reads zero
  bit light_wait_rounded;  // and its sample tick was rounded up at an even off tick
  bit light_last_known;
  int light_last;
  int light_total_free;  // clocks left in which the midpoint total is not compared
  int light_diode_since;  // first clock of the present diode report, or -1
  int light_checked;
  int light_unknown;
  int light_full;  // continuous or On, so the sample itself
  int light_diode_checked;
  int light_long_gaps;  // averages over 4095 ticks or more
  int light_zero_checks;
  int light_total_checks;
  int light_late_checked;
  int light_empty_checked;
  int light_rounded_checked;
  int light_rounded_late_checked;

  // SCHEDULER REFERENCE
  bit v_check;  // compare request timing and tags
  bit ref_loaded;
  bit sched_locked;
  bit sched_started;
  int lock_cycle;
  int period_starts;  // period starts since reset, before this clock
  int lock_number;  // number of the period that starts at the lock
  int period_count[MaxPeriods];
  int target_period;
  int target_sub;
  int target_offset;
  bit target_marked;
  bit arm_pending;
  int arm_expected_at;
  int arm_expected_count;
  bit apply_taken;
  int sched_lead;
  int sched_blank;
  int sched_steps;
  bit static_mod[NumPhases];
  int static_off[NumPhases];
  int ref_unblanked;
  int expected_nominal;

  function automatic int period_of(input int at);
    return (at - lock_cycle) / int'(cfg.period);
  endfunction

  function automatic int start_abs(input int p, input int k);
    return lock_cycle + p * int'(cfg.period) + grid(k, int'(cfg.period), period_count[p]);
  endfunction

  function automatic int sublen_of(input int p, input int k);
    return grid(k + 1, int'(cfg.period), period_count[p]) -
        grid(k, int'(cfg.period), period_count[p]);
  endfunction

  // EDGE KNOWLEDGE
  // Logged every clock from the timebase and plan inputs, as the edge rules
  // of the design note describe them.
  bit own_edge_log[Ring];  // an edge at this tick, known in this tick
  int present_start_log[Ring];
  int next_start_log[Ring];
  int future_start_log[Ring][3];
  edge_t [NumPhases-1:0] present_plan_log[Ring];
  edge_t [NumPhases-1:0] next_plan_log[Ring];
  bit next_known_log[Ring];

  task automatic log_edges();
    int count;
    int row;
    int sub;
    int present;
    edge_t [NumPhases-1:0] plan;
    count = legal(int'(tb_count));
    row = count - 1;
    sub = int'(tb_subcycle);
    present = cyc - (int'(tb_tick) - int'(tb_starts[row][sub]));
    present_start_log[cyc%Ring] = present;
    next_start_log[cyc%Ring] = present - int'(tb_starts[row][sub])
        + (sub + 1 < count ? int'(tb_starts[row][sub+1]) : int'(cfg.period));
    for (int m = 1; m <= 3; m++) begin
      int index;
      int at;
      index = sub + m;
      at = -1000;
      if (index < count) at = present - int'(tb_starts[row][sub]) + int'(tb_starts[row][index]);
      else if (index < 2 * count)
        at = present - int'(tb_starts[row][sub]) + int'(cfg.period)
           + int'(tb_starts[row][index-count]);
      future_start_log[cyc%Ring][m-1] = run ? at : -1000;
    end
    plan = tb_sub_start ? pending : active;
    present_plan_log[cyc%Ring] = plan;
    next_plan_log[cyc%Ring] = pending;
    next_known_log[cyc%Ring] = !tb_sub_start;
    own_edge_log[cyc%Ring] = run && tb_sub_start;
    for (int n = 0; n < NumPhases; n++) begin
      if (run && plan[n].state == PhMod && present + int'(plan[n].off_tick) == cyc) begin
        own_edge_log[cyc%Ring] = 1'b1;
      end
    end
  endtask

  // An edge at tick x as seen from the map registered in clock k
  function automatic bit edge_seen(input int k, input int x);
    if (x <= k) return own_edge_log[x%Ring];
    if (!run_log[k%Ring]) return 1'b0;
    for (int m = 0; m < 3; m++) if (future_start_log[k%Ring][m] == x) return 1'b1;
    for (int n = 0; n < NumPhases; n++) begin
      if (present_plan_log[k%Ring][n].state == PhMod
          && present_start_log[k%Ring] + int'(present_plan_log[k%Ring][n].off_tick) == x)
        return 1'b1;
      if (next_known_log[k%Ring] && next_plan_log[k%Ring][n].state == PhMod
          && next_start_log[k%Ring] + int'(next_plan_log[k%Ring][n].off_tick) == x)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tick t lies within blank ticks of an edge seen from clock k
  function automatic bit blanked(input int k, input int t, input int blank);
    for (int x = t - blank; x <= t + blank; x++) if (edge_seen(k, x)) return 1'b1;
    return 1'b0;
  endfunction

  // Start of the subcycle that contains clock y
  function automatic int start_of_clock(input int y);
    int p;
    int best;
    p = period_of(y);
    best = start_abs(p, 0);
    for (int k = 1; k < period_count[p]; k++) begin
      if (start_abs(p, k) <= y) best = start_abs(p, k);
    end
    return best;
  endfunction

  function automatic int next_start_after(input int y);
    int p;
    p = period_of(y);
    for (int k = 0; k < period_count[p]; k++) begin
      if (start_abs(p, k) > y) return start_abs(p, k);
    end
    return start_abs(p + 1, 0);
  endfunction

  // Least spacing of a V request from the previous one, which keeps the
  // previous strobe ahead of the next request
  function automatic int request_hold(input int latency);
    return latency + 1 > 5 ? latency + 1 : 5;
  endfunction

  function automatic bit allowed(input int t);
    if (out_log[t%Ring]) return 1'b0;
    if (t - last_request_log[(t-1)%Ring] < request_hold(ref_latency)) return 1'b0;
    if (t - last_close_log[(t-1)%Ring] < 4) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int expected_issue(input int p, input int k, input int offset_index,
                                        output bit unblanked);
    int sublen;
    int shortest;
    int advance_max;
    int nominal;
    sublen = sublen_of(p, k);
    shortest = period_count[p] == 1 ? int'(cfg.period) : grid(1, int'(cfg.period), period_count[p]);
    advance_max = shortest - 5 > 15 ? 15 : shortest - 5;
    nominal = start_abs(p, k) - sched_lead - ((offset_index * sublen) >> sched_steps);
    expected_nominal = nominal;
    unblanked = 1'b0;
    for (int t = nominal - advance_max; t < nominal; t++) begin
      bit ok;
      if (t <= last_request_log[(cyc-1)%Ring]) continue;
      ok = allowed(t) && !blanked(t - 2, t, sched_blank);
      for (int u = t + 1; ok && u <= nominal; u++) begin
        if (!blanked(t - 2, u, sched_blank)) ok = 1'b0;
      end
      if (ok) return t;
    end
    if (nominal < last_request_log[(cyc-1)%Ring] + request_hold(ref_latency))
      nominal = last_request_log[(cyc-1)%Ring] + request_hold(ref_latency);
    unblanked = blanked(nominal - 2, nominal, sched_blank);
    return nominal;
  endfunction

  // V_LATENCY + V_TIMEOUT, or V_LEAD - 14 or D_bound - 2 if sooner, never
  // before V_LATENCY
  function automatic int timeout_age(input int latency, input int timeout, input int lead,
                                     input int limit);
    int age;
    age = latency + timeout;
    if (lead - 14 < age) age = lead - 14;
    if (limit < age) age = limit;
    return age < latency ? latency : age;
  endfunction

  // Latest time-out age of a request for a subcycle under count n
  function automatic int close_limit(input int n, input int steps);
    int spacing;
    spacing = request_spacing_bound(int'(cfg.period) / n, steps);
    return spacing - 2 > 15 ? 15 : spacing - 2;
  endfunction

  function automatic tag_t expected_tag(input int p, input int k, input int offset_index,
                                        input bit mark);
    tag_t tag;
    tag = '0;
    tag.apply = mark;
    tag.count = count_t'(period_count[p]);
    tag.bank = phase_t'(period_count[p] - 1);
    tag.subcycle = phase_t'(k);
    tag.sublen = tick_t'(sublen_of(p, k));
    tag.ripple_offset = 3'(offset_index);
    tag.period = period_id_t'(lock_number + p);
    return tag;
  endfunction

  // Expected tag of the request now outstanding in the reference pairing
  tag_t request_tag;

  bit   first_at_nominal;

  task automatic schedule_request();
    bit unblanked;
    int expected;
    int offset_index;
    offset_index = target_marked ? 0 : target_offset & ((1 << sched_steps) - 1);
    if (!sched_started) begin
      bit found;
      found = 1'b0;
      for (int p = 1; p <= 6 && !found; p++) begin
        for (int k = 0; k < period_count[p] && !found; k++) begin
          if (expected_issue(p, k, 0, unblanked) == cyc) begin
            found = 1'b1;
            target_period = p;
            target_sub = k;
          end
        end
      end
      // The first request may also go at its nominal instant, when the
      // scheduler was still walking its targets at the earlier clear tick.
      for (int p = 1; p <= 6 && !found; p++) begin
        for (int k = 0; k < period_count[p] && !found; k++) begin
          void'(expected_issue(p, k, 0, unblanked));
          if (expected_nominal == cyc) begin
            found = 1'b1;
            first_at_nominal = 1'b1;
            target_period = p;
            target_sub = k;
          end
        end
      end
      check(found, "first V request matches no subcycle");
      sched_started = 1'b1;
      offset_index  = 0;
    end
    expected = expected_issue(target_period, target_sub, offset_index, unblanked);
    if (first_at_nominal) begin
      expected = expected_nominal;
      unblanked = blanked(cyc - 2, cyc, sched_blank);
      first_at_nominal = 1'b0;
    end
    check(expected == cyc, $sformatf(
          "V request for period %0d subcycle %0d at %0d, expected %0d (nominal %0d)",
          target_period,
          target_sub,
          cyc,
          expected,
          expected_nominal
          ));
    if (debug && expected != cyc) begin
      for (int t = cyc - 12; t <= cyc; t++) begin
        $display("  t=%0d out=%0b last_req=%0d last_close=%0d allowed=%0b blank_self=%0b", t,
                 out_log[t%Ring], last_request_log[t%Ring], last_close_log[t%Ring], allowed(t),
                 blanked(t - 2, t, sched_blank));
      end
    end
    if (unblanked) ref_unblanked++;
    stat_requests++;
    if (expected < expected_nominal) stat_early++;
    request_tag = expected_tag(target_period, target_sub, offset_index, target_marked);
    ref_request_limit = close_limit(period_count[target_period], sched_steps);
    // An apply that raises the lead brings the next request nearer by the raise
    if (target_marked && int'(cfg.v_lead) > sched_lead)
      ref_request_limit = ref_request_limit - (int'(cfg.v_lead) - sched_lead);
    if (ref_request_limit < 0) ref_request_limit = 0;

    // Apply mark and arm
    if (target_marked) begin
      int boundary;
      boundary = start_abs(target_period, 0);
      arm_pending = 1'b1;
      arm_expected_at = (boundary - cyc <= int'(cfg.period) - 1) ? cyc
                      : boundary - (int'(cfg.period) - 1);
      arm_expected_count = period_count[target_period];
      stat_marks++;
      if (arm_expected_at != cyc) stat_deferred_arms++;
      sched_lead = int'(cfg.v_lead);
      sched_blank = int'(cfg.v_blank);
      sched_steps = int'(cfg.ripple_steps);
      ref_timeout = int'(cfg.v_timeout);
      ref_latency = legal_latency(int'(cfg.v_latency));
      ref_miss_limit = int'(cfg.v_miss_limit);
    end

    // A request held by the spacing rule goes with less than its lead, and a
    // miss closes 14 ticks before its own start. The next request may then
    // follow by less than D_min, by as much as this one was held.
    ref_request_start = start_abs(target_period, target_sub);
    if (ref_request_start - cyc < ref_request_lead) ref_request_lead = ref_request_start - cyc;
    if (ref_held_wait > 0
        && cyc - ref_held_issue < request_spacing_min(int'(cfg.period), ref_held_count, sched_steps))
      stat_after_held++;
    ref_held_wait = cyc > expected_nominal ? cyc - expected_nominal : 0;
    ref_held_issue = cyc;
    ref_held_count = period_count[target_period];
    if (ref_held_wait >= 2) stat_held++;

    // Next target
    target_offset = (offset_index + 1) & 7;
    target_marked = 1'b0;
    if (target_sub + 1 < period_count[target_period]) begin
      target_sub++;
    end else begin
      target_sub = 0;
      target_period++;
      if (apply_req_log[(cyc-1)%Ring] && !apply_taken && !arm_pending) begin
        target_marked = 1'b1;
        for (int p = target_period; p < MaxPeriods; p++) period_count[p] = legal(int'(cfg.count));
      end
    end
  endtask

  task automatic reset_references();
    light_volt = -1;
    ref_out_start = -1;
    ref_held_wait = 0;
    light_have_pulse = 1'b0;
    light_last_known = 1'b0;
    light_total_free = 0;
    light_diode_since = -1;
    light_wait = 1'b0;
    ref_out = 1'b0;
    ref_age = 0;
    ref_last_close = -100;
    ref_last_launch = -100;
    ref_hold = 1'b0;
    ref_last_missed = 1'b0;
    ref_last_request = -100;
    ref_request_gap = 0;
    ref_missed = 0;
    ref_unexpected = 0;
    ref_miss_run = 0;
    ref_fault = 1'b0;
    ref_unblanked = 0;
    ref_i_unblanked = 0;
    sched_locked = 1'b0;
    sched_started = 1'b0;
    target_marked = 1'b0;
    arm_pending = 1'b0;
    apply_taken = 1'b0;
    trim_have_last = 1'b0;
    trim_stopped = 1'b1;
    trim_offset = 0;
    trim_gain = 0;
    trim_steps = 0;
    trim_shift = 0;
    trim_enable = 0;
    ref_timeout = 0;
    ref_close_age = LatencyMax;
    ref_request_lead = 0;
    ref_request_limit = 15;
    steps_watch = 1'b0;
    steps_hold_ok = 1'b0;
    steps_late_at = -1;
    period_starts = 0;
    lock_number = 0;
    ref_latency = LatencyMax;
    ref_miss_limit = 0;
    for (int i = 0; i < Ring; i++) begin
      token_due[i] = 1'b0;
      i_expect_req[i] = 1'b0;
      i_due_at[i] = 8'd0;
      for (int n = 0; n < NumPhases; n++) begin
        i_on_pin[i][n] = 0;
        i_width[i][n] = 0;
        i_fine[i][n] = 0;
        i_round_up[i][n] = 1'b0;
        i_round_late[i][n] = 1'b0;
      end
      last_close_log[i] = -100;
      last_request_log[i] = -100;
      out_log[i] = 1'b0;
    end
    for (int n = 0; n < NumPhases; n++) begin
      ref_current[n] = 0;
      i_waiting[n]   = 1'b0;
      i_ontime[n]    = 0;
      ref_corr[n]    = 1 << 13;
      mid_start_cyc[n] = -100000;
      mid_mod[n] = 1'b0;
    end
    ref_light_sample = 0;
    mid_tap = 4095;
    mid_scale_taken = 0;
    mid_tap_at = -1;
    mid_volt = 0;
    mid_pick = 1'b0;
    for (int i = 0; i < Ring; i++) begin
      mid_vin_log[i]  = 0;
      mid_volt_log[i] = 0;
    end
    for (int i = 0; i < 4; i++) ref_total_log[i] = 0;
    last_istrobe = 1'b0;
    slow_sum[0] = 0;
    slow_sum[1] = 0;
    slow_count[0] = 0;
    slow_count[1] = 0;
    slow_vin = 0;
    slow_temp = 0;
    slow_expected_channel = 0;
    slow_last_request = -1;
    slow_log2_last = 0;
    ref_loaded = 1'b0;
    wvm_vtrim_reset();
  endtask


  // MONITOR
  always @(negedge clk) begin
    cyc++;
    run_log[cyc%Ring] = run;
    apply_req_log[cyc%Ring] = regs_apply_req;
    if (!rst_n) begin
      reset_references();
    end else begin
      if (use_real_timebase) compare_timebase();
      log_edges();
      monitor_slope();
      monitor_v();
      watch_raise();
      monitor_light();
      monitor_i();
      monitor_slow();
      if (tb_period_start) period_starts++;
    end
    if (cyc > watchdog_limit) begin
      $display("RESULT FAIL watchdog expired at cycle %0d", cyc);
      $finish;
    end
  end

  task automatic monitor_v();
    bit   close_open;
    bit   paired;
    bit   unexpected;
    bit   timed_out;
    bit   cut_short;
    bit   close;
    bit   close_ok;
    bit   gap_ok;
    bit   waits;
    tag_t event_tag;
    int   event_data;

    // Outstanding state of this clock, for the scheduler
    out_log[cyc%Ring] = ref_out;

    if (vadc_req) begin
      if (debug)
        $display(
            "%0d vreq P=%0d N=%0d lead=%0d steps=%0d tgt %0d/%0d started %0b",
            cyc,
            cfg.period,
            cfg.count,
            sched_lead,
            sched_steps,
            target_period,
            target_sub,
            sched_started
        );
      check(run_log[(cyc-1)%Ring], "V request while stopped");
      ref_request_lead = sched_lead;
      ref_request_start = -1;
      if (v_check && sched_locked) schedule_request();
      else request_tag = '0;
    end
    last_request_log[cyc%Ring] = vadc_req ? cyc : last_request_log[(cyc-1)%Ring];

    // Lock and scheduling fields follow cfg while stopped
    if (!run || !ref_loaded) begin
      if (!ref_out) ref_floor_seen = 1'b0;
      ref_loaded = 1'b1;
      sched_locked = 1'b0;
      sched_started = 1'b0;
      target_offset = 0;
      target_marked = 1'b0;
      arm_pending = 1'b0;
      sched_lead = int'(cfg.v_lead);
      sched_blank = int'(cfg.v_blank);
      sched_steps = int'(cfg.ripple_steps);
      ref_timeout = int'(cfg.v_timeout);
      ref_latency = legal_latency(int'(cfg.v_latency));
      ref_miss_limit = int'(cfg.v_miss_limit);
      trim_offset = int'(cfg.v_offset);
      trim_gain = int'(cfg.v_gain);
      trim_steps = int'(cfg.ripple_steps);
      trim_shift = int'(cfg.ripple_shift);
      trim_enable = int'(cfg.ripple_enable);
      trim_stopped = 1'b1;
    end else if (!sched_locked && tb_period_start) begin
      sched_locked = 1'b1;
      lock_cycle   = cyc;
      lock_number  = period_starts + 1;
      for (int p = 0; p < MaxPeriods; p++) period_count[p] = int'(tb_count);
    end
    if (!regs_apply_req) apply_taken = 1'b0;

    // Timebase arm
    if (sense_tb_apply_arm) begin
      if (run_log[(cyc-1)%Ring] && v_check) begin
        check(arm_pending && cyc == arm_expected_at, $sformatf(
              "timebase arm at %0d, expected %0d", cyc, arm_expected_at));
        check(int'(sense_tb_apply_count) == arm_expected_count, "arm count");
        arm_pending = 1'b0;
      end
      apply_taken = 1'b1;
    end else if (arm_pending && v_check) begin
      check(cyc < arm_expected_at, "timebase arm missing");
      if (cyc >= arm_expected_at) arm_pending = 1'b0;
    end

    // Pairing. Only the next request closes one in the two clocks after a
    // token starts or while a token waits.
    close_open = !ref_hold && (cyc - ref_last_launch >= 3);
    paired = vadc_strobe && ref_out && close_open;
    unexpected = vadc_strobe && !paired;
    timed_out = ref_out && !vadc_strobe && close_open && (ref_age >= ref_close_age);
    cut_short = ref_out && !paired && !timed_out && vadc_req;
    close = paired || timed_out || cut_short;
    close_ok = paired && vadc_valid;
    event_tag = ref_out_tag;
    event_tag.sample_ok = close_ok;
    event_data = close_ok ? int'(vadc_data) : 0;
    if (unexpected) ref_unexpected++;
    if (vadc_strobe && ref_out && !close_open) stat_held_off++;
    // Where every time-out age is within D_bound - 2 no close is held off
    if (ref_out && !close_open && (vadc_strobe || ref_age >= ref_close_age))
      check(ref_floor_seen || steps_hold_ok,
            "close held off with every time-out age within D_bound - 2");
    if (close && !event_tag.apply) steps_hold_ok = 1'b0;

    // Late strobe of a marked request on the old limit, in the two clocks
    // after its token started
    if (cyc == steps_late_at) begin
      steps_unexpected = int'(v_unexpected);
      steps_late_held = vadc_strobe && ref_out && !close_open && ref_out_tag.subcycle == 1;
    end
    if (cyc == steps_late_at + 3) begin
      check(int'(v_unexpected) == steps_unexpected + 1, $sformatf(
            "late strobe of the marked request at %0d: v_unexpected went from %0d to %0d",
            steps_late_at,
            steps_unexpected,
            v_unexpected
            ));
      if (steps_late_held && int'(v_unexpected) == steps_unexpected + 1) stat_steps_dropped++;
      steps_late_at = -1;
    end
    // A miss that is not held off closes 13 ticks or more before the start
    // of its subcycle
    if (timed_out && ref_age == ref_close_age && ref_out_start >= 0) begin
      check(ref_out_start - cyc >= 13, $sformatf(
            "V request for the subcycle at %0d timed out at %0d", ref_out_start, cyc));
      if (ref_out_held) stat_held_misses++;
    end
    if (close) begin
      ref_last_close = cyc;
      if (close_ok) ref_miss_run = 0;
      else begin
        ref_missed++;
        if (ref_miss_run >= ref_miss_limit) ref_fault = 1'b1;
        ref_miss_run++;
      end
    end
    last_close_log[cyc%Ring] = ref_last_close;

    gap_ok = cyc - ref_last_launch >= 4;
    if (ref_hold) check(gap_ok, "a token waits more than one clock");
    waits = close && (ref_hold || !gap_ok);
    if (waits && latency_check) begin
      check(paired && ref_age < ref_latency, $sformatf(
            "token waits with v_latency %0d, v_timeout %0d, age %0d, request spacing %0d",
            ref_latency,
            ref_timeout,
            ref_age,
            ref_request_gap
            ));
    end
    if (waits && paired && ref_age < ref_latency) stat_waits_early++;
    if (close && !waits && ref_last_missed) begin
      stat_after_miss++;
      if (v_latency <= 2) stat_after_miss_short++;
    end
    if (close) ref_last_missed = !close_ok;
    if (gap_ok && (ref_hold || close)) begin
      launch_token(ref_hold ? ref_hold_tag : event_tag, ref_hold ? ref_hold_data : event_data);
      ref_last_launch = cyc;
      if (ref_hold && close) begin
        ref_hold_tag  = event_tag;
        ref_hold_data = event_data;
      end else begin
        ref_hold = 1'b0;
      end
    end else if (close) begin
      check(!ref_hold, "reference hold overrun");
      stat_holds++;
      ref_hold = 1'b1;
      ref_hold_tag = event_tag;
      ref_hold_data = event_data;
    end

    if (vadc_req) begin
      ref_request_gap = cyc - ref_last_request;
      ref_last_request = cyc;
      ref_out = 1'b1;
      ref_age = 1;
      ref_out_tag = request_tag;
      ref_out_start = ref_request_start;
      ref_out_held = ref_request_start >= 0 && ref_held_wait >= 2;
      ref_close_age = timeout_age(ref_latency, ref_timeout, ref_request_lead, ref_request_limit);
      if (ref_close_age > ref_request_limit) ref_floor_seen = 1'b1;
      if (steps_watch && steps_spacing < 0) steps_spacing = cyc - steps_issue;
      if (request_tag.apply) begin
        int new_limit;
        new_limit = close_limit(int'(request_tag.count), int'(cfg.ripple_steps));
        steps_watch = marked_fault != 0 && ref_close_age == ref_request_limit
            && timeout_age(ref_latency, ref_timeout, ref_request_lead, new_limit) < ref_close_age;
        steps_issue = cyc;
        steps_age = ref_close_age;
        steps_spacing = -1;
        // With the limit of the old M the time-out may fall within 2 clocks
        // of the next request, and its close rule may then hold a close off.
        if (ref_close_age > new_limit) steps_hold_ok = 1'b1;
      end
    end else begin
      if (close) ref_out = 1'b0;
      ref_age++;
    end

    // Tokens
    if (v_check) begin
      check(vtok.valid == token_due[cyc%Ring], $sformatf(
            "token valid %0b, expected %0b", vtok.valid, token_due[cyc%Ring]));
      if (vtok.valid && token_due[cyc%Ring]) begin
        check(vtok.tag == token_tag[cyc%Ring], $sformatf(
              "token tag %h, expected %h", vtok.tag, token_tag[cyc%Ring]));
        check(int'(vtok.volt) == token_volt[cyc%Ring], $sformatf(
              "token volt %0d, expected %0d", int'(vtok.volt), token_volt[cyc%Ring]));
      end
      if (token_due[cyc%Ring])
        light_volt = token_tag[cyc%Ring].sample_ok ? token_volt[cyc%Ring] : -1;

      // A marked request on the old limit closes at its own age, or at the
      // next request if that comes first, and its token starts there
      if (vtok.valid && vtok.tag.apply && steps_watch) begin
        int closed;
        bit cut;
        cut = steps_spacing >= 0 && steps_spacing <= steps_age;
        closed = steps_issue + (cut ? steps_spacing : steps_age);
        check(cyc == closed + 2 && !vtok.tag.sample_ok, $sformatf(
              "marked request at %0d with the age %0d of the old M and the next request %0d clocks later: token at %0d, sample_ok %0b, expected at %0d",
              steps_issue,
              steps_age,
              steps_spacing,
              cyc,
              vtok.tag.sample_ok,
              closed + 2
              ));
        if (cyc == closed + 2 && steps_spacing >= 0 && steps_spacing < steps_age + 2) begin
          if (cut) stat_steps_cut++;
          else stat_steps_timeouts++;
        end
        steps_watch = 1'b0;
      end
      token_due[cyc%Ring] = 1'b0;
    end

    // Missing request
    if (v_check && sched_started && run && run_log[(cyc-1)%Ring]) begin
      int nominal;
      int sublen;
      sublen = sublen_of(target_period, target_sub);
      nominal = start_abs(target_period, target_sub) - sched_lead - (
          ((target_marked ? 0 : target_offset & ((1 << sched_steps) - 1)) * sublen) >> sched_steps);
      // the spacing rule can hold it past its nominal instant
      if (nominal < last_request_log[cyc%Ring] + request_hold(ref_latency))
        nominal = last_request_log[cyc%Ring] + request_hold(ref_latency);
      check(cyc <= nominal + 2 || target_period >= MaxPeriods - 2, $sformatf(
            "no V request for period %0d subcycle %0d", target_period, target_sub));
    end
  endtask

  // Trim copies follow cfg while stopped and at the marked token
  task automatic launch_token(input tag_t tag, input int data);
    bit copy;
    int volt;
    int steps_now;
    copy = !run || tag.apply;
    if (copy) begin
      trim_offset = int'(cfg.v_offset);
      trim_gain   = int'(cfg.v_gain);
      trim_steps  = int'(cfg.ripple_steps);
      trim_shift  = int'(cfg.ripple_shift);
      trim_enable = int'(cfg.ripple_enable);
    end
    steps_now = trim_steps;
    wvm_vtrim_config(trim_offset, trim_gain, trim_steps, trim_shift, trim_enable);
    if (trim_stopped ||
        (trim_have_last && (int'(tag.count) != trim_last_count || steps_now != trim_last_steps))) begin
      wvm_vtrim_restart();
    end
    trim_stopped = !run;
    trim_have_last = 1'b1;
    trim_last_count = int'(tag.count);
    trim_last_steps = steps_now;
    volt = 0;
    if (tag.sample_ok) stat_tokens_ok++;
    if (tag.sample_ok) volt = wvm_vtrim_step(data, int'(tag.ripple_offset), int'(!learn_freeze));
    token_due[(cyc+2)%Ring]  = 1'b1;
    token_tag[(cyc+2)%Ring]  = tag;
    token_volt[(cyc+2)%Ring] = volt;
  endtask

  task automatic monitor_slope();
    if (mid_tap_at == cyc) mid_tap = mid_tap_next;
    if (int'(cal_scale) != mid_scale_taken) begin
      mid_scale_taken = int'(cal_scale);
      mid_tap_next = wvm_isense_tap(int'(cal_scale));
      mid_tap_at = int'(cal_scale) <= 4096 ? cyc + 1 : cyc + 13;
    end
    mid_vin_log[cyc%Ring]  = slow_vin;
    mid_volt_log[cyc%Ring] = mid_volt;
    if (token_due[cyc%Ring] && token_tag[cyc%Ring].sample_ok) begin
      mid_volt = token_volt[cyc%Ring] < 0 ? 0 : token_volt[cyc%Ring];
    end
  endtask

  // Off-edge fraction plus on-edge delay of a Mod pulse, f + g in 2^-12 tick
  function automatic int fine_delay(input int code, input bit late, input int tap);
    int fraction;
    int on_delay;
    fraction = ((code & 31) * (tap & 4095) + 2) >> 2;
    on_delay = late ? (31 * (tap & 4095) + 2) >> 2 : 0;
    return fraction + on_delay;
  endfunction

  task automatic monitor_i();
    logic [NumPhases-1:0] want;
    logic [NumPhases-1:0] waited;
    int count;
    bit new_start[NumPhases];
    bit new_mod[NumPhases];
    int new_width[NumPhases];
    count = legal(int'(tb_count));

    // Correction of the request picked in the previous clock
    if (mid_pick) begin
      int slope_on;
      int slope_vin;
      slope_on = wvm_isense_slope(mid_vin_log[(cyc-2)%Ring], mid_volt_log[(cyc-2)%Ring],
                                  int'(cfg.i_slope), 0);
      slope_vin = wvm_isense_slope(mid_vin_log[(cyc-2)%Ring], mid_volt_log[(cyc-2)%Ring],
                                   int'(cfg.i_slope), 1);
      ref_corr[mid_pick_phase] = wvm_icorrect(int'(mid_pick_mod), mid_pick_off, mid_pick_late,
                                              mid_pick_code, mid_pick_tap, mid_pick_elapsed,
                                              slope_on, slope_vin);
      if (i_check && mid_pick_mod && ref_corr[mid_pick_phase] != (1 << 13)) begin
        mid_corrections++;
        if (mid_pick_late != 0) mid_late_corrections++;
      end
      mid_pick = 1'b0;
    end
    for (int n = 0; n < NumPhases; n++) new_start[n] = 1'b0;

    // Pulse starts, one per on edge, in the clock after its decision. A Mod
    // plan whose off tick lies after the decision samples at the whole tick
    // nearest the midpoint of its remaining width at the pin, taps included,
    // and every other pulse at half the latest on-time of at most P - MIN_OFF
    // with its shaped bit low since run rose, at least 2.
    for (int n = 0; n < NumPhases; n++) begin
      if (!run) begin
        i_ontime[n] = 0;
      end else if (loop_ontime(n)) begin
        i_ontime[n] = int'(last_ontime[n]);
      end
    end
    if (run) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (on_edge_q[n]) begin
          int half;
          int width;
          int request_at;
          int on_pin;
          int fine;
          bit round_up;
          bit mod;
          width = int'(edge_plan[n].off_tick) - edge_decision_tick[n];
          mod = edge_plan[n].state == PhMod && width > 0;
          fine = mod ? fine_delay(int'(edge_plan[n].code), edge_plan[n].late, mid_tap) : 0;
          round_up = fine >= 4096;
          half = mod ? (width + 1 + int'(round_up)) / 2 : (i_ontime[n] + 1) / 2;
          if (half < 2) half = 2;
          on_pin = cyc + PinOnDelay - 1;

          // the sample edge is half the on-time after the pin on edge
          request_at = on_pin + half - SampleDelay;
          for (int d = 1; d < 512; d++) i_due_at[(cyc+d)%Ring][n] = 1'b0;
          i_due_at[(request_at-1)%Ring][n] = 1'b1;
          i_on_pin[(request_at-1)%Ring][n] = on_pin;
          i_width[(request_at-1)%Ring][n] = mod ? width : i_ontime[n];
          i_fine[(request_at-1)%Ring][n] = fine;
          i_round_up[(request_at-1)%Ring][n] = round_up && width % 2 == 0;
          i_round_late[(request_at-1)%Ring][n] = edge_plan[n].late;
          if (i_check && mod && width < 4) i_short_pulses++;
          new_start[n] = 1'b1;
          new_mod[n] = mod;
          new_width[n] = width;
        end
      end
    end

    // Pending set
    for (int n = 0; n < NumPhases; n++) want[n] = i_waiting[n] || i_due_at[cyc%Ring][n];
    i_due_at[cyc%Ring] = '0;
    if (!run) begin
      want = '0;
      for (int d = 1; d < 512; d++) i_due_at[(cyc+d)%Ring] = '0;
    end
    if ($countones(want) > 1 && i_check) stat_collisions++;
    for (int n = 0; n < NumPhases; n++) waited[n] = i_waiting[n];
    for (int n = 0; n < NumPhases; n++) i_waiting[n] = want[n];
    for (int n = 0; n < NumPhases; n++) begin
      if (want[n]) begin
        // A request that did not wait samples within half a tick of the
        // midpoint at the pin, taps included, for pulses of 3 ticks or more.
        // Where f + g reaches two ticks (about 31 taps per tick or fewer) h is
        // still 1 and the sample can fall further from it, so those are only
        // counted.
        if (i_check && !waited[n] && i_round_up[cyc%Ring][n]) begin
          if (i_round_late[cyc%Ring][n]) i_rounded_late++;
          else i_rounded++;
          if (i_width[cyc%Ring][n] == 2) i_rounded_short++;
        end
        if (i_check && !waited[n] && i_width[cyc%Ring][n] >= 3) begin
          if (i_fine[cyc%Ring][n] >= 8192) begin
            i_midpoint_far++;
          end else begin
            int offset;
            offset = 8192 * (cyc + 1 + SampleDelay - i_on_pin[cyc%Ring][n])
                     - 4096 * i_width[cyc%Ring][n] - i_fine[cyc%Ring][n];
            i_midpoint_checks++;
            check(offset >= -4096 && offset <= 4096, $sformatf(
                  "phase %0d sampled %0.3f ticks from its pin midpoint", n,
                  real'(offset) / 8192.0));
          end
        end
        i_waiting[n] = 1'b0;
        mid_pick = 1'b1;
        mid_pick_phase = n;
        mid_pick_elapsed = cyc - mid_start_cyc[n] > 511 ? 511 : cyc - mid_start_cyc[n];
        mid_pick_mod = mid_mod[n];
        mid_pick_off = mid_off[n];
        mid_pick_late = mid_late[n];
        mid_pick_code = mid_code[n];
        mid_pick_tap = mid_tap_start[n];
        i_expect_req[(cyc+1)%Ring] = 1'b1;
        i_expect_phase[(cyc+1)%Ring] = n;
        if (i_check && blanked(cyc - 1, cyc + 1, int'(cfg.i_blank))) ref_i_unblanked++;
        break;
      end
    end

    if (i_check) begin
      check(iadc_req == i_expect_req[cyc%Ring], $sformatf(
            "I request %0b, expected %0b", iadc_req, i_expect_req[cyc%Ring]));
      if (iadc_req && i_expect_req[cyc%Ring]) begin
        check(int'(iadc_req_phase) == i_expect_phase[cyc%Ring], $sformatf(
              "I request phase %0d, expected %0d", iadc_req_phase, i_expect_phase[cyc%Ring]));
        i_requests++;
      end
    end
    i_expect_req[cyc%Ring] = 1'b0;

    // Currents, two clocks after each result, and the total two clocks later
    if (i_check) begin
      int total;
      for (int n = 0; n < NumPhases; n++) begin
        check(int'(phase_current[n]) == ref_current[n], $sformatf(
              "phase %0d current %0d, expected %0d", n, int'(phase_current[n]), ref_current[n]));
      end
      // The light-load average stands in for the total in diode emulation.
      if (light_total_free == 0) begin
        check(int'(total_current) == ref_total_log[(cyc+2)%4], $sformatf(
              "total current %0d, expected %0d", int'(total_current), ref_total_log[(cyc+2)%4]));
      end
      total = 0;
      for (int n = 0; n < count; n++) total += ref_current[n];
      ref_total_log[cyc%4] = total;
    end
    if (last_istrobe) begin
      ref_current[last_iphase] = wvm_itrim_corrected(
          last_idata, int'(cfg.i_offset[last_iphase]), int'(cfg.i_gain[last_iphase]),
          ref_corr[last_iphase]);
      if (last_iphase == 0) begin
        ref_light_sample = wvm_itrim(last_idata, int'(cfg.i_offset[0]), int'(cfg.i_gain[0]));
      end
    end

    // Pulse fields of this clock's starts, after the pick that still used the old ones
    for (int n = 0; n < NumPhases; n++) begin
      if (new_start[n]) begin
        mid_mod[n] = new_mod[n];
        mid_off[n] = new_width[n];
        mid_late[n] = int'(edge_plan[n].late);
        mid_code[n] = int'(edge_plan[n].code);
        mid_tap_start[n] = mid_tap;
        mid_start_cyc[n] = cyc - 1;
      end
    end
    last_istrobe = iadc_strobe && iadc_valid;
    last_iphase  = int'(iadc_phase);
    last_idata   = int'(iadc_data);

  endtask


  // Light-load average of phase 0, from the previous pulse at each on edge.
  // A pulse in continuous conduction or with an On plan needs no division,
  // so its update is expected anywhere within the 20 clocks of the phase
  // manager notes, and every other one exactly 19 clocks after its on edge.
  function automatic bit light_continuous(input edge_t plan, input int between, input int vin,
                                          input int drop, input int volt);
    longint ontime;
    longint v;
    if (plan.state == PhOn) return 1'b1;
    ontime = (longint'(plan.off_tick) << 3) + ((longint'(plan.code) * 3) >> 4)
           - (plan.late ? 6 : 0);
    if (ontime < 0) ontime = 0;
    v = volt < 16 ? 16 : volt > 65535 ? 65535 : volt;
    return ontime * (vin + drop) * 16 >= (v + (longint'(drop) << 7)) * between;
  endfunction

  task automatic monitor_light();
    int since_edge;
    if (!light_check) return;
    if (light_diode) begin
      light_total_free = 8;
      if (light_diode_since < 0) light_diode_since = cyc;
    end else begin
      if (light_total_free > 0) light_total_free--;
      light_diode_since = -1;
    end
    if (!run) begin
      light_have_pulse = 1'b0;
      light_last_known = 1'b0;
      light_wait = 1'b0;
      return;
    end
    since_edge = light_have_pulse ? cyc - light_edge_cyc : 0;

    // Updates against the window of the latest on edge
    if (light_update) begin
      if (light_wait && cyc >= light_wait_from && cyc <= light_wait_until) begin
        if (light_wait_known) begin
          check(int'(light_current) == light_wait_value, $sformatf(
                "light-load average %0d, expected %0d", int'(light_current), light_wait_value));
          light_checked++;
          if (light_wait_late) light_late_checked++;
          if (light_wait_empty) light_empty_checked++;
          if (light_wait_rounded && light_wait_late) light_rounded_late_checked++;
          else if (light_wait_rounded) light_rounded_checked++;
        end
        light_last_known = light_wait_known;
        light_last = light_wait_value;
        light_wait = 1'b0;
      end else begin
        check(since_edge >= LightTimeout, $sformatf(
              "light-load update %0d clocks after the on edge of phase 0", since_edge));
        light_last_known = 1'b0;
      end
    end else begin
      if (light_wait && cyc >= light_wait_until) begin
        check(light_wait_optional, $sformatf(
              "no light-load update within %0d to %0d clocks of the on edge of phase 0",
              light_wait_from - light_edge_cyc,
              light_wait_until - light_edge_cyc
              ));
        light_wait = 1'b0;
      end
      if (light_last_known && since_edge < LightTimeout) begin
        check(int'(light_current) == light_last, $sformatf(
              "light-load average %0d without an update, expected %0d",
              int'(light_current),
              light_last
              ));
      end
    end

    // Zero once 4095 ticks pass without an on edge, allowing for the dividers
    if (light_have_pulse && since_edge >= LightTimeout + LightDelay + 1) begin
      check(light_current == '0, $sformatf(
            "light-load average %0d after %0d ticks without an on edge",
            int'(light_current),
            since_edge
            ));
      if (since_edge == LightTimeout + LightDelay + 1) light_zero_checks++;
      light_last_known = 1'b1;
      light_last = 0;
    end

    // In diode emulation at N = 1 the total is the average, once it has
    // settled after its update
    if (light_have_pulse && since_edge == 2 * LightDelay + 2 && light_last_known &&
        light_diode_since >= 0 && light_diode_since <= light_edge_cyc + 1 && int'(tb_count) == 1)
    begin
      check(int'(total_current) == light_last, $sformatf(
            "total current %0d in diode emulation, light-load average %0d",
            int'(total_current),
            light_last
            ));
      light_total_checks++;
    end

    // The DUT sees the on edge one clock after its decision clock
    if (on_edge_q[0]) begin
      int decided;
      decided = cyc - 1;
      light_wait = 1'b1;
      light_wait_from = decided + 1;
      light_wait_until = decided + LightDelay + 1;
      light_wait_optional = 1'b1;
      light_wait_known = 1'b0;
      light_wait_value = 0;
      light_wait_late = 1'b0;
      light_wait_empty = 1'b0;
      light_wait_rounded = 1'b0;
      if (light_have_pulse) begin
        int between;
        int drop;
        between = decided - light_edge_cyc;
        drop = light_pulse_diode ? int'(light_drop) : 0;
        // The first on edge after the average went to zero may leave it there.
        light_wait_optional = between >= LightTimeout;
        if (between >= LightTimeout) light_long_gaps++;
        if (between > LightTimeout) between = LightTimeout;
        light_wait_known = light_volt >= 0 && slow_vin_data >= 0 && slow_vin == slow_vin_data;
        light_wait_value = wvm_light_average(
            ref_light_sample,
            int'(light_pulse_plan.off_tick),
            int'(light_pulse_plan.late),
            int'(light_pulse_plan.code),
            light_pulse_tap,
            int'(light_pulse_plan.state == PhOn),
            between,
            slow_vin,
            drop,
            light_volt
        );
        if (light_continuous(light_pulse_plan, between, slow_vin, drop, light_volt)) begin
          if (light_wait_known) light_full++;
        end else begin
          light_wait_from  = decided + LightDelay;
          light_wait_until = decided + LightDelay;
          light_wait_late  = light_pulse_plan.late;
          light_wait_empty = light_pulse_plan.late
                             && (int'(light_pulse_plan.off_tick) << 3)
                                + ((int'(light_pulse_plan.code) * 3) >> 4) <= 6;
          light_wait_rounded = int'(light_pulse_plan.off_tick) % 2 == 0
                               && fine_delay(int'(light_pulse_plan.code), light_pulse_plan.late,
                                             light_pulse_tap) >= 4096;
        end
        if (!light_wait_known) light_unknown++;
        if (light_wait_known && light_pulse_diode) light_diode_checked++;
      end
      light_have_pulse = 1'b1;
      light_edge_cyc   = decided;
    end
    if (light_have_pulse && cyc == light_edge_cyc + 1) begin
      light_pulse_plan  = active[0];
      light_pulse_tap   = mid_tap;
      light_pulse_diode = light_diode;
    end
  endtask

  int slow_last_strobe;

  task automatic monitor_slow();
    bit restarted;
    if (!slow_check) return;
    restarted = int'(cfg.slow_avg_log2) != slow_log2_last;
    if (restarted) begin
      slow_sum[0]   = 0;
      slow_sum[1]   = 0;
      slow_count[0] = 0;
      slow_count[1] = 0;
    end
    slow_log2_last = int'(cfg.slow_avg_log2);
    if (sadc_req) begin
      check(int'(sadc_req_channel) == slow_expected_channel, "slow channel order");
      if (slow_last_request >= 0) begin
        check(cyc - slow_last_strobe == 2 || cyc - slow_last_request == 65, $sformatf(
              "slow request at %0d, previous %0d, strobe %0d",
              cyc,
              slow_last_request,
              slow_last_strobe
              ));
      end
      slow_expected_channel = 1 - slow_expected_channel;
      slow_last_request = cyc;
      slow_last_strobe = -1000;
    end
    check(int'(vin) == slow_vin && int'(temp) == slow_temp, $sformatf(
          "slow outputs %0d %0d, expected %0d %0d", vin, temp, slow_vin, slow_temp));
    if (sadc_strobe) begin
      int channel;
      slow_last_strobe = cyc;
      channel = 1 - slow_expected_channel;
      if (!restarted && sadc_valid && int'(sadc_channel) == channel) begin
        slow_sum[channel] += int'(sadc_data);
        slow_count[channel]++;
        if (slow_count[channel] >= (1 << int'(cfg.slow_avg_log2))) begin
          if (channel == 0) slow_vin = slow_sum[channel] >> int'(cfg.slow_avg_log2);
          else slow_temp = slow_sum[channel] >> int'(cfg.slow_avg_log2);
          slow_sum[channel]   = 0;
          slow_count[channel] = 0;
          slow_averages++;
        end
      end
    end
  endtask

  // COUNTER CHECK
  task automatic check_counters();
    if (v_check) begin
      check(int'(v_missed) == ref_missed, $sformatf(
            "v_missed %0d, expected %0d", v_missed, ref_missed));
      check(int'(v_unexpected) == ref_unexpected, $sformatf(
            "v_unexpected %0d, expected %0d", v_unexpected, ref_unexpected));
      check(int'(v_unblanked) == ref_unblanked, $sformatf(
            "v_unblanked %0d, expected %0d", v_unblanked, ref_unblanked));
      check(sense_fault == ref_fault, $sformatf(
            "sense_fault %0b, expected %0b", sense_fault, ref_fault));
    end
    if (i_check) begin
      check(int'(i_unblanked) == ref_i_unblanked, $sformatf(
            "i_unblanked %0d, expected %0d", i_unblanked, ref_i_unblanked));
    end
  endtask

  // STIMULUS
  task automatic set_defaults();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.populated = 4'd8;
    cfg.count = 4'd1;
    cfg.period = tick_t'(64);
    cfg.min_on = 5'd3;
    cfg.min_off = 5'd3;
    cfg.v_lead = 7'd20;
    cfg.v_blank = 3'd1;
    cfg.v_timeout = 3'd2;
    cfg.v_latency = 3'd6;
    cfg.v_miss_limit = 8'd8;
    cfg.v_gain = 16'd16384;
    cfg.ripple_shift = 4'd4;
    cfg.i_blank = 3'd1;
    for (int n = 0; n < NumPhases; n++) begin
      cfg.i_gain[n]  = gain_t'(16384);
      static_mod[n]  = 1'b0;
      static_off[n]  = 0;
      static_plan[n] = make_edge(PhOff, 0, 1'b0);
      last_ontime[n] = '0;
      last_shaped[n] = 1'b0;
    end
    cfg.slow_avg_log2 = 4'd2;
    cal_scale = ScaleW'(43008);
  endtask

  task automatic set_static_plan();
    for (int n = 0; n < NumPhases; n++) begin
      static_plan[n] = make_edge(static_mod[n] ? PhMod : PhOff, static_off[n],
                                 1'($urandom_range(0, 1)));
    end
  endtask

  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  // The timebase rebuilds its start table after a new period
  task automatic wait_ready();
    wait_clocks(3);
    while (use_real_timebase && !rt_ready) @(posedge clk);
  endtask

  // Stop, let every request close, and compare the counters
  task automatic stop_and_drain();
    @(posedge clk);
    run <= 1'b0;
    wait_clocks(30);
    check_counters();
  endtask

  task automatic run_segment(input int count, input int period, input int lead, input int steps,
                             input int periods);
    @(posedge clk);
    cfg.count <= count_t'(count);
    cfg.period <= tick_t'(period);
    cfg.v_lead <= LeadW'(lead);
    cfg.ripple_steps <= RippleStepsW'(steps);
    wait_ready();
    @(posedge clk);
    run <= 1'b1;
    wait_clocks(periods * period + 4 * period);
    stop_and_drain();
  endtask

  task automatic do_reset(input int clocks);
    @(posedge clk);
    rst_n <= 1'b0;
    wait_clocks(clocks);
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // TESTS
  task automatic test_sched();
    int counts [5] = '{1, 2, 3, 5, 8};
    int periods[3] = '{64, 100, 256};
    foreach (counts[c]) begin
      foreach (periods[p]) begin
        int sublen;
        int lead;
        sublen = periods[p] / counts[c];
        // a lead inside one subcycle, one past several and one past the period
        lead   = 19 + int'($urandom_range(0, 6));
        cfg.v_blank <= 3'(c % 2);
        run_segment(counts[c], periods[p], lead, int'($urandom_range(0, 3)), 12);
        lead = sublen + 19 > 127 ? 127 : sublen + 19 + int'($urandom_range(0, 3));
        run_segment(counts[c], periods[p], lead, int'($urandom_range(0, 3)), 8);
        if (periods[p] < 127) run_segment(counts[c], periods[p], 120, 2, 8);
      end
    end
  endtask

  task automatic test_blank();
    // Edges on the nominal instant, single and stacked
    for (int round = 0; round < 40; round++) begin
      int count;
      int period;
      int lead;
      int sublen;
      int pick;
      pick   = int'($urandom_range(0, 5));
      count  = pick == 0 ? 8 : int'($urandom_range(1, 8));
      period = pick == 0 ? 64 : int'($urandom_range(64, 256));
      sublen = period / count;
      lead   = 19 + int'($urandom_range(0, 20));
      cfg.v_blank <= 3'($urandom_range(1, 3));
      for (int n = 0; n < NumPhases; n++) static_mod[n] = 1'b0;
      // the nominal instant sits (-lead mod S) after a subcycle start
      static_mod[0] = 1'b1;
      static_off[0] = ((-lead % sublen) + sublen) % sublen;
      if (static_off[0] == 0) static_off[0] = 1;
      if (round % 2 == 1) begin
        static_mod[1] = 1'b1;
        static_off[1] = static_off[0] > 3 ? static_off[0] - int'(cfg.v_blank) * 2 - 1 : 2;
        if (static_off[1] < 1) static_off[1] = 1;
      end
      if (round % 5 == 4) begin
        static_mod[2] = 1'b1;
        static_off[2] = int'($urandom_range(0, sublen));
      end
      set_static_plan();
      run_segment(count, period, lead, round % 3 == 0 ? int'($urandom_range(1, 3)) : 0, 6);
    end
  endtask

  // Short subcycles with several off edges, where what is known in which
  // clock decides the request tick
  task automatic test_blank_dense();
    for (int round = 0; round < 30; round++) begin
      for (int n = 0; n < NumPhases; n++) begin
        static_mod[n] = n < 3;
        static_off[n] = int'($urandom_range(0, 8));
      end
      cfg.v_blank <= 3'($urandom_range(0, 3));
      set_static_plan();
      run_segment(8, int'($urandom_range(64, 71)), 19 + int'($urandom_range(0, 30)),
                  int'($urandom_range(0, 3)), 6);
    end
  endtask

  // Subcycle starts alone, with the nominal instant swept over every tick of
  // an 8-tick subcycle
  task automatic test_blank_starts();
    for (int n = 0; n < NumPhases; n++) static_mod[n] = 1'b0;
    set_static_plan();
    for (int lead = 19; lead < 27; lead++) begin
      cfg.v_blank <= 3'(2 + lead % 2);
      run_segment(8, 64, lead, 0, 4);
    end
  endtask

  task automatic test_faults();
    fault_percent = 30;
    for (int round = 0; round < 24; round++) begin
      cfg.v_timeout <= 3'($urandom_range(0, 7));
      cfg.v_miss_limit <= 8'($urandom_range(0, 3));
      v_latency = int'($urandom_range(round % 3 == 0 ? 1 : 4, 6));
      // at or above the ADC latency, and the two values that act as 6
      case (round % 4)
        0: cfg.v_latency <= 3'(v_latency);
        1: cfg.v_latency <= 3'($urandom_range(v_latency, 6));
        2: cfg.v_latency <= 3'd0;
        default: cfg.v_latency <= 3'd7;
      endcase
      cfg.v_blank <= 3'($urandom_range(0, 2));
      run_segment(int'($urandom_range(1, 8)), int'($urandom_range(64, 256)),
                  19 + int'($urandom_range(0, 40)), int'($urandom_range(0, 3)), 10);
    end
    // missing strobes at eight phases with a short latency and a time-out past
    // its bound close early and put the next token in the hold
    for (int round = 0; round < 4; round++) begin
      cfg.v_timeout <= 3'd7;
      cfg.v_latency <= round < 2 ? 3'd6 : 3'd2;
      cfg.v_miss_limit <= 8'd200;
      v_latency = 2;
      run_segment(8, 64, 19 + int'($urandom_range(0, 10)), round % 2 == 0 ? 0 : 3, 10);
    end
    // D_min below v_latency + 2, with eight and with two sampling offsets. A
    // late strobe soon after the previous token starts is dropped. At M = 2
    // every second request is held to v_latency + 1 ticks after the one
    // before.
    for (int round = 0; round < 4; round++) begin
      cfg.v_timeout <= 3'd7;
      cfg.v_latency <= 3'd6;
      cfg.v_miss_limit <= 8'd200;
      v_latency = 6;
      run_segment(8, 64, 20, round % 2 == 0 ? 3 : 1, 30);
    end
    // a dead ADC raises the fault
    fault_percent = 0;
    cfg.v_miss_limit <= 8'd4;
    v_latency = 40;
    run_segment(2, 100, 30, 0, 6);
    check(sense_fault, "dead ADC did not raise the sense fault");
    v_latency = 5;
  endtask

  // Every ADC latency with v_latency at it and v_timeout at its bound, at
  // N = 8, P = 64 with each ripple step setting, then at random N and P
  task automatic test_latency();
    fault_percent = 30;
    latency_check = 1'b1;
    cfg.v_miss_limit <= 8'd200;
    for (int latency = 1; latency <= LatencyMax; latency++) begin
      for (int steps = 0; steps < 4; steps++) begin
        v_latency = latency;
        cfg.v_latency <= 3'(latency);
        cfg.v_timeout <= 3'(timeout_bound(64, 8, steps));
        cfg.v_blank   <= 3'($urandom_range(0, 2));
        run_segment(8, 64, 19 + latency + int'($urandom_range(0, 8)), steps, 16);
      end
    end
    for (int round = 0; round < 24; round++) begin
      int count;
      int period;
      int steps;
      count = int'($urandom_range(1, 8));
      period = int'($urandom_range(64, 256));
      steps = int'($urandom_range(0, 3));
      v_latency = round < 8 ? 1 + round % 2 : int'($urandom_range(1, LatencyMax));
      cfg.v_latency <= 3'(v_latency);
      cfg.v_timeout <= 3'(timeout_bound(period, count, steps));
      cfg.v_blank   <= 3'($urandom_range(0, 2));
      run_segment(count, period, 19 + v_latency + int'($urandom_range(0, 30)), steps, 8);
    end
    latency_check = 1'b0;
  endtask

  // Trimmed samples seen while learning, to show that learning starts
  // without a disturbance: the table may only move a sample toward the
  // mean, never outside the range of the untrimmed ripple.
  bit ripple_watch = 1'b0;
  int ripple_watch_low;
  int ripple_watch_high;

  always @(negedge clk) begin
    if (ripple_watch && vtok.valid && vtok.tag.sample_ok) begin
      if (int'(vtok.volt) < ripple_watch_low) ripple_watch_low = int'(vtok.volt);
      if (int'(vtok.volt) > ripple_watch_high) ripple_watch_high = int'(vtok.volt);
    end
  end

  function automatic int trimmed_code(input int adc, input int offset, input int gain);
    return ((adc * 16 - offset) * gain + 8192) >>> 14;
  endfunction

  task automatic test_ripple();
    int spread_raw;
    int raw_low;
    int raw_high;
    fault_percent = 0;
    ripple_amplitude = 60;
    v_base = 1600;
    cfg.ripple_enable <= 1'b1;
    cfg.ripple_shift <= 4'd2;
    cfg.v_offset <= 16'sd40;
    cfg.v_gain <= 16'd17000;
    for (int round = 0; round < 4; round++) begin
      int count;
      int period;
      int low;
      int high;
      count  = round == 0 ? 1 : round == 1 ? 2 : round == 2 ? 4 : 8;
      period = round == 0 ? 256 : round == 3 ? 64 : 128;
      @(posedge clk);
      cfg.count <= count_t'(count);
      cfg.period <= tick_t'(period);
      cfg.v_lead <= 7'd20;
      cfg.ripple_steps <= 2'(round == 3 ? 2 : 3);
      learn_freeze <= round == 1;
      wait_ready();
      @(posedge clk);
      run <= 1'b1;
      ripple_watch_low = 1 << 20;
      ripple_watch_high = -(1 << 20);
      ripple_watch = 1'b1;
      wait_clocks(200 * period / count + 4 * period);
      ripple_watch = 1'b0;
      raw_low = trimmed_code(v_base, 40, 17000);
      raw_high = trimmed_code(v_base + ripple_amplitude, 40, 17000);
      check(ripple_watch_low >= raw_low - 1 && ripple_watch_high <= raw_high + 1, $sformatf(
            "trimmed samples %0d..%0d while learning, outside the raw ripple %0d..%0d",
            ripple_watch_low,
            ripple_watch_high,
            raw_low,
            raw_high
            ));
      // after learning, the trimmed samples no longer follow the ripple
      low  = 1 << 20;
      high = -(1 << 20);
      for (int i = 0; i < 32; i++) begin
        do @(negedge clk); while (!vtok.valid);
        if (int'(vtok.volt) < low) low = int'(vtok.volt);
        if (int'(vtok.volt) > high) high = int'(vtok.volt);
      end
      spread_raw = ripple_amplitude * 16;
      if (round == 1) begin
        check(high - low > spread_raw / 4, $sformatf(
              "frozen table still removed the ripple (spread %0d)", high - low));
      end else begin
        check(high - low <= spread_raw / 8, $sformatf(
              "ripple spread %0d after learning, raw %0d", high - low, spread_raw));
      end
      learn_freeze <= 1'b0;
      stop_and_drain();
    end
  endtask

  // Late pulses, off ticks at 0 and S, and midpoint rounding reached
  task automatic check_late_reach(input int late_min);
    check(mid_late_corrections > late_min, $sformatf(
          "only %0d midpoint corrections of late pulses", mid_late_corrections));
    check(stat_off_zero > 20 && stat_off_full > 20, $sformatf(
          "only %0d Mod plans with an off tick of 0 and %0d of S", stat_off_zero, stat_off_full));
    check(i_rounded > 20 && i_rounded_late > 20, $sformatf(
          "only %0d requests rounded up at an even width with the on edge on time and %0d late",
          i_rounded, i_rounded_late));
  endtask

  task automatic test_current();
    int counts [5] = '{1, 2, 3, 5, 8};
    int periods[3] = '{64, 100, 256};
    dynamic_plans = 1'b1;
    i_check = 1'b1;
    i_invalid_percent = 10;
    random_codes = 1'b1;
    cfg.i_slope <= ISlopeW'($urandom_range(2000, 30000));
    for (int n = 0; n < NumPhases; n++) begin
      cfg.i_offset[n] <= ioffset_t'($urandom_range(0, 400)) - ioffset_t'(200);
      cfg.i_gain[n]   <= gain_t'($urandom_range(12000, 20000));
      last_ontime[n] = tick_t'($urandom_range(3, 40));
    end
    // the 3.7-tick pulse at P = 64 and eight phases
    newest_off = 3;
    cfg.i_blank <= 3'd2;
    run_segment(8, 64, 20, 0, 20);
    check(i_short_pulses > 0, "no short pulse was planned");

    // 2-tick pulses, where h = 1 gives m = 2 with nothing to raise
    newest_off = 2;
    cal_scale <= ScaleW'($urandom_range(8192, 16384));
    run_segment(8, 64, 20, 0, 20);
    check(i_rounded_short > 5, $sformatf("only %0d 2-tick pulses rounded up", i_rounded_short));
    foreach (counts[c]) begin
      foreach (periods[p]) begin
        newest_off   = int'($urandom_range(3, periods[p] / counts[c] - 1));
        chain_mode   = (c + p) % 3 == 1;
        collide_mode = (c + p) % 3 == 2;
        if (collide_mode) begin
          for (int n = 0; n < NumPhases; n++) last_ontime[n] = tick_t'(newest_off);
        end
        cfg.i_blank <= 3'($urandom_range(0, 3));
        // scales from 4 taps per tick and below to 64
        cal_scale <= ScaleW'((c + p) % 4 == 3 ? $urandom_range(1000, 4096)
                                              : $urandom_range(4097, 65535));
        run_segment(counts[c], periods[p], 20, 0, 10);
        chain_mode   = 1'b0;
        collide_mode = 1'b0;
      end
    end
    check(i_requests > 200, $sformatf("only %0d current requests", i_requests));
    check(mid_corrections > 200, $sformatf("only %0d midpoint corrections", mid_corrections));
    check_late_reach(50);

    // RESULTS ONE AND TWO CLOCKS AFTER THEIR REQUEST
    // At one clock the correction is written in the clock of the strobe.
    for (int latency = 1; latency <= 2; latency++) begin
      int corrections;
      corrections = mid_corrections;
      i_latency = latency;
      newest_off = int'($urandom_range(3, 7));
      cal_scale <= ScaleW'($urandom_range(4097, 65535));
      run_segment(8, 64, 20, 0, 10);
      newest_off = int'($urandom_range(3, 40));
      run_segment(2, 100, 20, 0, 10);
      check(mid_corrections - corrections > 20, $sformatf(
            "only %0d midpoint corrections at ADC latency %0d", mid_corrections - corrections,
            latency));
    end
    i_latency = 3;
  endtask

  // On edges that the plans alone do not show: subcycle starts where the
  // output stage takes no plan, passed-over and delayed on edges, and
  // force-on between starts. Every request must follow a real on edge.
  task automatic test_current_edges();
    int counts [4] = '{1, 3, 4, 8};
    int periods[2] = '{64, 128};
    dynamic_plans = 1'b1;
    i_check = 1'b1;
    i_invalid_percent = 10;
    random_codes = 1'b1;
    edge_noplan_percent = 10;
    edge_pass_percent = 10;
    edge_delay_percent = 15;
    edge_force_permille = 20;
    cfg.i_slope <= ISlopeW'($urandom_range(2000, 30000));
    for (int n = 0; n < NumPhases; n++) begin
      cfg.i_offset[n] <= ioffset_t'($urandom_range(0, 400)) - ioffset_t'(200);
      cfg.i_gain[n]   <= gain_t'($urandom_range(12000, 20000));
    end
    foreach (counts[c]) begin
      foreach (periods[p]) begin
        int sublen;
        sublen = periods[p] / counts[c];
        newest_off = int'($urandom_range(4, sublen - 1));
        chain_mode = (c + p) % 2 == 1;
        for (int n = 0; n < NumPhases; n++) begin
          last_ontime[n] = tick_t'($urandom_range(3, sublen));
        end
        cfg.i_blank <= 3'($urandom_range(0, 3));
        // at up to 16 taps per tick the tap code alone can round the sample tick up
        cal_scale <= ScaleW'((c + p) % 2 == 0 ? $urandom_range(4097, 16384)
                                              : $urandom_range(16385, 65535));
        run_segment(counts[c], periods[p], 20, 0, 16);
        chain_mode = 1'b0;
      end
    end
    check(stat_noplan > 20 && stat_passed > 20 && stat_delayed > 20 && stat_forced > 20,
          $sformatf("on edges not exercised: %0d starts without a plan, %0d passed over, %0d delayed, %0d forced",
                    stat_noplan, stat_passed, stat_delayed, stat_forced));
    check(i_requests > 300, $sformatf("only %0d current requests", i_requests));
    check(mid_corrections > 100, $sformatf("only %0d midpoint corrections", mid_corrections));
    check_late_reach(25);
  endtask

  // Force-on pulses from 3 ticks to UNDER_MAX, each followed
  // by pulses whose end is not planned. Every pulse must be sampled from the
  // latest on-time of the loop, within half a period of its on edge.
  task automatic test_current_forced();
    int counts [3] = '{1, 4, 8};
    int periods[3] = '{64, 100, 256};
    i_check = 1'b1;
    pulse_check = 1'b1;
    pin_mode = 1'b1;
    for (int n = 0; n < NumPhases; n++) begin
      static_plan[n] = make_edge(PhOn, 0, 1'b0);
      last_ontime[n] = tick_t'($urandom_range(3, 40));
    end
    foreach (counts[c]) begin
      foreach (periods[p]) begin
        cfg.min_off <= 5'($urandom_range(2, 9));
        cfg.i_blank <= 3'($urandom_range(0, 3));
        run_segment(counts[c], periods[p], 20, 0, 16000 / periods[p]);
      end
    end
    check(stat_force_short > 5, $sformatf("only %0d forced pulses of at most P - MIN_OFF",
          stat_force_short));
    check(stat_force_near > 5 && stat_force_short_long > 10 && stat_force_long > 5
          && stat_force_saturated > 5, $sformatf(
          "forced pulses not exercised: %0d up to P, %0d from P to 2P, %0d of 2P or more, %0d of 512 or more",
          stat_force_near, stat_force_short_long, stat_force_long, stat_force_saturated));
    check(pulse_checked > 1000 && pulse_checked_after_shaped > 100 && pulse_waits > 20, $sformatf(
          "only %0d pulses checked, %0d after a forced one, %0d waits",
          pulse_checked, pulse_checked_after_shaped, pulse_waits));
  endtask

  // One stretch at N = 1 with Vin, V and the diode drop held, after the slow
  // average has settled on the Vin code. Pulses may be skipped for a while
  // from period skip_at on.
  task automatic light_segment(input int period, input int vin_code, input int v_code,
                               input int drop, input int periods, input int skip_at,
                               input int skips);
    @(posedge clk);
    cfg.count  <= 4'd1;
    cfg.period <= tick_t'(period);
    light_drop <= DiodeDropW'(drop);
    slow_vin_data = vin_code;
    v_base = v_code;
    wait_clocks(600);
    @(posedge clk);
    run <= 1'b1;
    if (skips > 0) begin
      wait_clocks(skip_at * period);
      light_skip = skips;
      wait_clocks((periods - skip_at) * period);
    end else begin
      wait_clocks(periods * period);
    end
    stop_and_drain();
  endtask

  task automatic test_light();
    dynamic_plans = 1'b1;
    light_mode = 1'b1;
    light_check = 1'b1;
    i_check = 1'b1;
    cfg.i_slope <= ISlopeW'($urandom_range(2000, 30000));
    for (int n = 0; n < NumPhases; n++) last_ontime[n] = tick_t'($urandom_range(3, 40));

    // 10 ticks of 256 at Vin code 3000 and V code 1600, without and with a
    // diode drop of 175, then with a late on edge and a tap code
    i_fixed_data = 20;
    light_fixed = 1'b1;
    light_fixed_plan = make_edge(PhMod, 10, 1'b0);
    light_segment(256, 3000, 1600, 175, 12, 0, 0);
    light_diode_percent = 100;
    light_segment(256, 3000, 1600, 175, 12, 0, 0);
    light_fixed_plan = make_edge(PhMod, 10, 1'b1);
    light_fixed_plan.code = TapW'(16);
    light_segment(256, 3000, 1600, 175, 12, 0, 0);

    // late pulses of 0.25 and 0 tick, the second limited to zero on-time
    light_fixed_plan = make_edge(PhMod, 1, 1'b1);
    light_segment(256, 3000, 1600, 175, 8, 0, 0);
    light_fixed_plan = make_edge(PhMod, 0, 1'b1);
    light_fixed_plan.code = TapW'(31);
    light_segment(256, 3000, 1600, 0, 8, 0, 0);

    // continuous conduction, then gaps of 15 and 18 periods, below and
    // above the 4095-tick limit
    light_diode_percent = 0;
    light_fixed_plan = make_edge(PhMod, 200, 1'b0);
    light_segment(256, 3000, 1600, 0, 8, 0, 0);
    light_fixed_plan = make_edge(PhMod, 12, 1'b1);
    light_segment(256, 3000, 1600, 0, 24, 4, 14);
    light_diode_percent = 50;
    light_segment(256, 2500, 1200, 200, 28, 4, 17);

    // random plans, trims, levels and drops
    light_fixed = 1'b0;
    i_fixed_data = -1;
    i_invalid_percent = 10;
    light_off_percent = 20;
    light_on_percent = 10;
    for (int round = 0; round < 14; round++) begin
      int period;
      int vin_code;
      int v_code;
      int limit;
      period = int'($urandom_range(64, 256));
      vin_code = int'($urandom_range(1500, 4000));
      v_code = int'($urandom_range(600, 2600));
      // about half the drawn pulses end in discontinuous conduction
      limit = 2 * period * v_code / (8 * vin_code);
      light_off_max = limit < 2 ? 2 : limit > period - 4 ? period - 4 : limit;
      light_diode_percent = int'($urandom_range(0, 100));
      cfg.i_offset[0] <= ioffset_t'($urandom_range(0, 400)) - ioffset_t'(200);
      cfg.i_gain[0]   <= gain_t'($urandom_range(12000, 20000));
      last_ontime[0] = tick_t'($urandom_range(3, period - 4));
      // at 8 to 16 taps per tick the tap code alone can round the sample tick up
      cal_scale <= ScaleW'(round % 2 == 1 ? $urandom_range(8192, 16384)
                                          : $urandom_range(32768, 54613));
      light_segment(period, vin_code, v_code, int'($urandom_range(0, 255)), 40, 0, 0);
    end
  endtask

  task automatic test_slow();
    slow_fault_percent = 20;
    for (int round = 0; round < 6; round++) begin
      @(posedge clk);
      cfg.slow_avg_log2 <= 4'(round % 4);
      run <= 1'b0;
      wait_clocks(4000);
    end
    check(slow_averages > 20, $sformatf("only %0d slow averages", slow_averages));
  endtask

  task automatic test_apply();
    // Count changes under switching, with a lead longer than one period and
    // a learned ripple table that must restart at each change
    int counts[6] = '{3, 8, 5, 1, 2, 7};
    ripple_amplitude = 30;
    cfg.ripple_enable <= 1'b1;
    cfg.ripple_shift <= 4'd1;
    cfg.count <= 4'd2;
    cfg.period <= tick_t'(100);
    cfg.v_lead <= 7'd120;
    cfg.v_blank <= 3'd0;
    cfg.ripple_steps <= 2'd1;
    wait_ready();
    @(posedge clk);
    run <= 1'b1;
    wait_clocks(600);
    foreach (counts[i]) begin
      @(posedge clk);
      cfg.count <= count_t'(counts[i]);
      cfg.v_offset <= 16'(int'($urandom_range(0, 200)) - 100);
      cfg.ripple_steps <= 2'($urandom_range(0, 3));
      apply_kick = 1'b1;
      wait_clocks(700);
      check(!regs_apply_req, "apply was not taken");
      check(int'(tb_count) == counts[i], $sformatf("count %0d after apply", tb_count));
    end
    stop_and_drain();
    // the same with a short lead, where the arm goes with the marked request
    cfg.v_lead <= 7'd25;
    cfg.period <= tick_t'(64);
    wait_ready();
    @(posedge clk);
    run <= 1'b1;
    wait_clocks(300);
    foreach (counts[i]) begin
      @(posedge clk);
      cfg.count  <= count_t'(counts[5-i]);
      cfg.v_gain <= gain_t'($urandom_range(15000, 18000));
      apply_kick = 1'b1;
      wait_clocks(300);
      check(!regs_apply_req, "apply was not taken");
      check(int'(tb_count) == counts[5-i], $sformatf("count %0d after apply", tb_count));
    end
    stop_and_drain();
    // an apply while stopped goes straight to the timebase
    @(posedge clk);
    cfg.count <= 4'd6;
    apply_kick = 1'b1;
    wait_clocks(6);
    check(!regs_apply_req && int'(tb_count) == 6, "apply while stopped");
    run_segment(6, 100, 25, 0, 6);
  endtask

  // Applies that lower ripple_steps from 3 while the marked request gets no
  // strobe. Every subcycle is 16 ticks at N = 8, P = 128 and at N = 4,
  // P = 64, so with V_LATENCY 6, V_TIMEOUT 7 and a lead of 31 the old M of 8
  // gives the marked request an age of 11, where M = 4 would give 9 and
  // M = 2 would give 6. The next request follows it by 12 ticks at M = 4,
  // one clock after its time-out, and by 8 ticks at M = 2, while it is still
  // outstanding. The odd lead keeps every nominal instant off a subcycle
  // start.
  task automatic test_apply_steps();
    int counts[2] = '{8, 4};
    int periods[2] = '{128, 64};
    fault_percent = 0;
    v_latency = 6;
    cfg.v_latency <= 3'd6;
    cfg.v_timeout <= 3'd7;
    cfg.v_miss_limit <= 8'd200;
    cfg.v_blank <= 3'd0;
    for (int round = 0; round < 6; round++) begin
      int period;
      int low_steps;
      period = periods[round/3];
      low_steps = round % 3 == 2 ? 1 : 2;
      marked_fault = round % 3 == 1 ? 2 : 1;
      @(posedge clk);
      cfg.count <= count_t'(counts[round/3]);
      cfg.period <= tick_t'(period);
      cfg.v_lead <= 7'd31;
      cfg.ripple_steps <= 2'd3;
      wait_ready();
      @(posedge clk);
      run <= 1'b1;
      wait_clocks(4 * period);
      for (int i = 0; i < 3; i++) begin
        @(posedge clk);
        cfg.ripple_steps <= 2'(low_steps);
        apply_kick = 1'b1;
        wait_clocks(4 * period);
        check(!regs_apply_req, "apply that lowers ripple_steps was not taken");
        @(posedge clk);
        cfg.ripple_steps <= 2'd3;
        apply_kick = 1'b1;
        wait_clocks(4 * period);
        check(!regs_apply_req, "apply that raises ripple_steps was not taken");
      end
      stop_and_drain();
    end
    marked_fault = 0;
  endtask

  // Raise v_lead by an apply while switching and lower it again, three
  // times, four periods apart
  task automatic raise_segment(input int count, input int steps, input int from, input int to);
    @(posedge clk);
    cfg.count <= count_t'(count);
    cfg.period <= tick_t'(64);
    cfg.v_lead <= LeadW'(from);
    cfg.ripple_steps <= RippleStepsW'(steps);
    wait_ready();
    @(posedge clk);
    run <= 1'b1;
    wait_clocks(4 * 64);
    for (int round = 0; round < 6; round++) begin
      @(posedge clk);
      cfg.v_lead <= LeadW'(round % 2 == 0 ? to : from);
      apply_kick = 1'b1;
      wait_clocks(4 * 64);
      check(!regs_apply_req, $sformatf("apply of lead %0d after %0d was not taken", to, from));
    end
    stop_and_drain();
  endtask

  // The request after a raise can be held by the spacing rule, and the next
  // one then follows it by less than D_min. First the case of N = 8, P = 64,
  // M = 1, ADC latency 5 and a raise from 19 to 24, then every raise from
  // the lowest lead the notes allow at N = 8 and 4, P = 64, with misses.
  task automatic test_lead_raise();
    int latencies[3] = '{1, 2, 5};
    int steps_list[3] = '{0, 1, 3};
    int counts[2] = '{8, 4};
    int segments;
    cfg.v_miss_limit <= 8'd250;
    v_latency = 5;
    cfg.v_latency <= 3'd5;
    cfg.v_timeout <= 3'd6;
    cfg.v_blank <= 3'd1;
    raise_segment(8, 0, 19, 24);
    check(stat_after_held > 0, "no request followed a held one by less than D_min");
    segments = 1;
    fault_percent = 50;
    foreach (latencies[l]) begin
      foreach (steps_list[s]) begin
        foreach (counts[c]) begin
          int sublen;
          int offsets;
          int low;
          int high;
          int advance;
          sublen = 64 / counts[c];
          offsets = 1 << steps_list[s];
          advance = sublen - 5 > 15 ? 15 : sublen - 5;
          low = 13 + latencies[l];
          high = 11 + latencies[l] + 2 * sublen - (((offsets - 1) * sublen) >> steps_list[s])
               - advance;
          v_latency = latencies[l];
          cfg.v_latency <= 3'(latencies[l]);
          cfg.v_timeout <= 3'd7;
          cfg.v_blank <= 3'($urandom_range(0, 2));
          for (int to = low + 1; to <= high; to++) begin
            raise_segment(counts[c], steps_list[s], low, to);
            segments++;
          end
        end
      end
    end
    fault_percent = 0;
    check(stat_marks >= 6 * segments, $sformatf("%0d marks in %0d segments", stat_marks, segments));
  endtask

  // LEAD RAISES AT EVERY ADC LATENCY
  // With a fault-free ADC at V_LATENCY, every request gets its strobe. The
  // watch checks the spacing and lead of every request and the clock of every
  // token against its strobe and its subcycle start.
  bit raise_watch;
  int raise_latency;  // ADC latency and V_LATENCY of the segment
  int raise_last_request;
  int raise_issue[$];  // requests without a token, oldest first
  int raise_start[$];
  bit raise_have_tag;
  tag_t raise_last_tag;
  int stat_raise_requests;
  int stat_raise_tokens;
  int stat_raise_held;  // requests held to the latency spacing above 5 ticks
  int stat_raise_segments;

  task automatic watch_raise();
    if (!raise_watch) return;
    if (!run_log[(cyc-1)%Ring] && raise_issue.size() == 0) begin
      raise_last_request = -1000;
      raise_have_tag = 1'b0;
    end

    if (vadc_req) begin
      int gap;
      int lead;
      int shortest;
      gap = cyc - raise_last_request;
      lead = ref_request_start - cyc;
      shortest = int'(cfg.period) / int'(request_tag.count);
      check(gap >= request_hold(raise_latency), $sformatf(
            "V request %0d ticks after the previous one at ADC latency %0d", gap, raise_latency));
      check(ref_request_start >= 0 && lead >= 13 + raise_latency, $sformatf(
            "V request with a lead of %0d at ADC latency %0d", lead, raise_latency));
      check(lead <= 11 + raise_latency + 2 * shortest, $sformatf(
            "V request with a lead of %0d above 11 + L + 2S at ADC latency %0d", lead,
            raise_latency));
      if (raise_latency + 1 > 5 && gap == raise_latency + 1 && ref_held_wait > 0)
        stat_raise_held++;
      raise_last_request = cyc;
      raise_issue.push_back(cyc);
      raise_start.push_back(ref_request_start);
      stat_raise_requests++;
    end

    // Clock 0 of the token is its strobe, or one clock later when it waits,
    // and its plan is written 11 clocks on, before the subcycle starts
    if (vtok.valid) begin
      int issue;
      int start;
      int clock0;
      tag_t expected;
      check(raise_issue.size() > 0, "V token without a request");
      if (raise_issue.size() > 0) begin
        issue = raise_issue.pop_front();
        start = raise_start.pop_front();
        clock0 = cyc - 2;
        check(vtok.tag.sample_ok, $sformatf(
              "V token of the request at %0d lost its sample", issue));
        check(clock0 - (issue + raise_latency) inside {[0 : 1]}, $sformatf(
              "V token of the request at %0d starts at %0d, its strobe at %0d", issue, clock0,
              issue + raise_latency));
        check(clock0 + 11 <= start - 1, $sformatf(
              "V token of the request at %0d writes its plan at %0d for the subcycle at %0d",
              issue, clock0 + 11, start));
      end
      if (raise_have_tag) begin
        expected = raise_last_tag;
        if (CountW'(raise_last_tag.subcycle) + CountW'(1) < raise_last_tag.count) begin
          expected.subcycle = raise_last_tag.subcycle + phase_t'(1);
        end else begin
          expected.subcycle = '0;
          expected.period = raise_last_tag.period + period_id_t'(1);
        end
        check(vtok.tag.subcycle == expected.subcycle && vtok.tag.period == expected.period,
              $sformatf("V token for period %0d subcycle %0d after period %0d subcycle %0d",
                        vtok.tag.period, vtok.tag.subcycle, raise_last_tag.period,
                        raise_last_tag.subcycle));
      end
      raise_have_tag = 1'b1;
      raise_last_tag = vtok.tag;
      stat_raise_tokens++;
    end
  endtask

  // From reset, switch at one lead, then raise and lower it by applies, the
  // raises with V_MISS_LIMIT 2. No sample may be lost.
  task automatic latency_raise_segment(input int count, input int period, input int steps,
                                       input int blank, input int from, input int to,
                                       input int rounds);
    do_reset(2);
    @(posedge clk);
    v_latency = raise_latency;
    cfg.v_latency <= 3'(raise_latency);
    cfg.v_timeout <= 3'd6;
    cfg.v_miss_limit <= 8'd8;
    cfg.count <= count_t'(count);
    cfg.period <= tick_t'(period);
    cfg.v_lead <= LeadW'(from);
    cfg.v_blank <= 3'(blank);
    cfg.ripple_steps <= RippleStepsW'(steps);
    wait_ready();
    @(posedge clk);
    run <= 1'b1;
    wait_clocks(4 * period);
    for (int round = 0; round < rounds; round++) begin
      @(posedge clk);
      cfg.v_lead <= LeadW'(round % 2 == 0 ? to : from);
      cfg.v_miss_limit <= round % 2 == 0 ? 8'd2 : 8'd8;
      apply_kick = 1'b1;
      wait_clocks(4 * period);
      check(!regs_apply_req, $sformatf("apply of lead %0d was not taken", to));
    end
    stop_and_drain();
    check(v_missed == '0 && v_unexpected == '0 && !sense_fault, $sformatf(
          "N %0d, P %0d, M %0d, V_BLANK %0d, latency %0d, V_LEAD %0d to %0d: V_MISSED %0d, V_UNEXPECTED %0d, SENSE_FAULT %0b",
          count,
          period,
          1 << steps,
          blank,
          raise_latency,
          from,
          to,
          v_missed,
          v_unexpected,
          sense_fault
          ));
    stat_raise_segments++;
  endtask

  // Highest lead the notes allow: v_lead plus the largest ripple offset and
  // blanking advance at most 11 + L + 2 S_min. With V_BLANK 0 and no off
  // edges, only a nominal instant on a subcycle start moves, by one tick.
  function automatic int raise_high(input int count, input int period, input int steps,
                                    input int blank, input int latency);
    int shortest;
    int advance;
    shortest = period / count;
    advance = blank == 0 ? 1 : (shortest - 5 > 15 ? 15 : shortest - 5);
    return 11 + latency + 2 * shortest - (((1 << steps) - 1) * shortest >> steps) - advance;
  endfunction

  // First the two cases of 8 phases at P = 64 and 6 at P = 256 with an ADC
  // latency of 6, then raises from the lowest lead at every latency and M
  task automatic test_lead_raise_latency();
    fault_percent = 0;
    raise_watch = 1'b1;
    raise_latency = 6;
    latency_raise_segment(8, 64, 0, 0, 19, 30, 2);
    latency_raise_segment(6, 256, 0, 0, 33, 84, 2);
    latency_raise_segment(6, 256, 0, 0, 23, 82, 2);
    for (int latency = 1; latency <= LatencyMax; latency++) begin
      raise_latency = latency;
      for (int steps = 0; steps < 4; steps++) begin
        int low;
        low = 13 + latency;
        for (int to = low + 1; to <= raise_high(8, 64, steps, 0, latency); to++) begin
          int blank;
          blank = (to % 2 == 1 && to <= raise_high(8, 64, steps, 1, latency)) ? 1 : 0;
          latency_raise_segment(8, 64, steps, blank, low, to, 4);
        end
        for (int to = low + 1; to <= raise_high(4, 64, steps, 0, latency); to += 3) begin
          latency_raise_segment(4, 64, steps, 0, low, to, 2);
        end
        if (steps % 3 == 0) begin
          for (int to = low + 2; to <= raise_high(6, 256, steps, 0, latency); to += 8) begin
            latency_raise_segment(6, 256, steps, 0, low, to, 2);
          end
        end
      end
    end
    raise_watch = 1'b0;
  endtask

  task automatic test_reset();
    fault_percent = 10;
    dynamic_plans = 1'b0;
    for (int round = 0; round < 10; round++) begin
      int period;
      period = int'($urandom_range(64, 256));
      @(posedge clk);
      cfg.count <= count_t'($urandom_range(1, 8));
      cfg.period <= tick_t'(period);
      cfg.v_lead <= LeadW'($urandom_range(19, 90));
      cfg.ripple_steps <= 2'($urandom_range(0, 3));
      cfg.ripple_enable <= 1'b1;
      wait_ready();
      @(posedge clk);
      run <= 1'b1;
      wait_clocks(int'($urandom_range(3, 12)) * period + int'($urandom_range(0, period)));
      do_reset(int'($urandom_range(1, 5)));
      // the first clock after reset already counts again
      wait_clocks(int'($urandom_range(4, 10)) * period);
      stop_and_drain();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sched";
    debug = $test$plusargs("debug");
    void'($value$plusargs("error_prints=%d", error_prints));
    use_real_timebase = $test$plusargs("real_timebase");
    void'($urandom(seed));
    cyc = 0;
    checks = 0;
    stat_requests = 0;
    stat_early = 0;
    stat_marks = 0;
    stat_deferred_arms = 0;
    stat_holds = 0;
    stat_collisions = 0;
    stat_tokens_ok = 0;
    stat_waits_early = 0;
    stat_after_miss = 0;
    stat_after_miss_short = 0;
    stat_held_off = 0;
    stat_steps_timeouts = 0;
    stat_steps_cut = 0;
    stat_steps_dropped = 0;
    marked_fault = 0;
    latency_check = 1'b0;
    errors = 0;
    watchdog_limit = 3_000_000;
    v_check = 1'b1;
    i_check = 1'b0;
    slow_check = 1'b1;
    dynamic_plans = 1'b0;
    chain_mode = 1'b0;
    collide_mode = 1'b0;
    random_codes = 1'b0;
    mid_corrections = 0;
    mid_late_corrections = 0;
    stat_late_plans = 0;
    stat_off_zero = 0;
    stat_off_full = 0;
    edge_noplan_percent = 0;
    edge_pass_percent = 0;
    edge_delay_percent = 0;
    edge_force_permille = 0;
    pin_mode = 1'b0;
    pulse_check = 1'b0;
    pulse_checked = 0;
    pulse_checked_after_shaped = 0;
    pulse_waits = 0;
    stat_force_short = 0;
    stat_force_near = 0;
    stat_force_short_long = 0;
    stat_force_long = 0;
    stat_force_saturated = 0;
    stat_noplan = 0;
    stat_passed = 0;
    stat_delayed = 0;
    stat_forced = 0;
    stat_held = 0;
    stat_after_held = 0;
    stat_held_misses = 0;
    raise_watch = 1'b0;
    raise_latency = LatencyMax;
    raise_last_request = -1000;
    raise_have_tag = 1'b0;
    stat_raise_requests = 0;
    stat_raise_tokens = 0;
    stat_raise_held = 0;
    stat_raise_segments = 0;
    ref_held_wait = 0;
    ref_out_start = -1;
    ref_out_held = 1'b0;
    newest_off = 4;
    plan_index = 0;
    fault_percent = 0;
    ripple_amplitude = 0;
    v_base = 1500;
    v_latency = 5;
    i_latency = 3;
    i_invalid_percent = 0;
    i_fixed_data = -1;
    slow_fault_percent = 0;
    slow_vin_data = -1;
    light_mode = 1'b0;
    light_check = 1'b0;
    light_fixed = 1'b0;
    light_fixed_plan = '0;
    light_off_percent = 0;
    light_on_percent = 0;
    light_off_max = 2;
    light_diode_percent = 0;
    light_skip = 0;
    light_drop = '0;
    light_checked = 0;
    light_unknown = 0;
    light_full = 0;
    light_diode_checked = 0;
    light_long_gaps = 0;
    light_zero_checks = 0;
    light_total_checks = 0;
    light_late_checked = 0;
    light_empty_checked = 0;
    light_rounded_checked = 0;
    light_rounded_late_checked = 0;
    slow_averages = 0;
    i_requests = 0;
    i_short_pulses = 0;
    i_midpoint_checks = 0;
    i_midpoint_far = 0;
    i_rounded = 0;
    i_rounded_late = 0;
    i_rounded_short = 0;
    slow_last_strobe = -1000;
    learn_freeze = 1'b0;
    apply_kick = 1'b0;
    run = 1'b0;
    set_defaults();
    rst_n = 1'b0;
    wait_clocks(4);
    @(posedge clk);
    rst_n <= 1'b1;
    wait_clocks(4);

    case (test_name)
      "sched": test_sched();
      "blank": begin
        test_blank();
        test_blank_dense();
        test_blank_starts();
      end
      "faults": test_faults();
      "latency": test_latency();
      "ripple": test_ripple();
      "current": test_current();
      "current_edges": test_current_edges();
      "current_forced": test_current_forced();
      "light": test_light();
      "slow": test_slow();
      "apply": test_apply();
      "apply_steps": test_apply_steps();
      "lead_raise": test_lead_raise();
      "lead_raise_latency": test_lead_raise_latency();
      "reset": test_reset();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    wait_clocks(10);

    $display("%s: %0d V requests (%0d moved earlier, %0d unblanked), %0d good samples", test_name,
             stat_requests, stat_early, ref_unblanked, stat_tokens_ok);
    $display("%s: %0d missed, %0d unexpected, %0d held, %0d marks (%0d arms deferred)", test_name,
             ref_missed, ref_unexpected, stat_holds, stat_marks, stat_deferred_arms);
    $display("%s: %0d strobes dropped after a token start", test_name, stat_held_off);
    $display(
        "%s: %0d tokens after a miss without a wait (%0d at latency 1 and 2), %0d waits after an early strobe",
        test_name, stat_after_miss, stat_after_miss_short, stat_waits_early);
    $display(
        "%s: %0d I requests (%0d collisions, %0d short pulses, %0d unblanked, %0d at the midpoint, %0d corrected, %0d of them late), %0d slow averages",
        test_name, i_requests, stat_collisions, i_short_pulses, ref_i_unblanked, i_midpoint_checks,
        mid_corrections, mid_late_corrections, slow_averages);
    if (random_codes) begin
      $display("%s: %0d newest Mod plans with a late on edge, %0d Mod plans ending at 0, %0d at S",
               test_name, stat_late_plans, stat_off_zero, stat_off_full);
      $display(
          "%s: %0d requests rounded up at an even width (%0d with a late on edge, %0d at a width of 2), %0d too far from the midpoint to compare",
          test_name, i_rounded + i_rounded_late, i_rounded_late, i_rounded_short, i_midpoint_far);
    end
    if (test_name == "lead_raise")
      $display(
          "%s: %0d requests held 2 ticks or more, %0d requests less than D_min after a held one, %0d time-outs of held requests",
          test_name, stat_held, stat_after_held, stat_held_misses);
    if (test_name == "lead_raise_latency")
      $display("%s: %0d segments, %0d V requests, %0d tokens, %0d requests held to the latency spacing",
               test_name, stat_raise_segments, stat_raise_requests, stat_raise_tokens,
               stat_raise_held);
    if (test_name == "current_edges")
      $display(
          "%s: %0d starts without a plan, %0d on edges passed over, %0d delayed, %0d forced between starts",
          test_name, stat_noplan, stat_passed, stat_delayed, stat_forced);
    if (test_name == "current_forced")
      $display(
          "%s: %0d forced pulses up to P, %0d from P to 2P, %0d of 2P or more (%0d of 512 or more), %0d pulses checked, %0d after a forced one",
          test_name, stat_force_near, stat_force_short_long, stat_force_long, stat_force_saturated,
          pulse_checked, pulse_checked_after_shaped);
    if (test_name == "apply_steps")
      $display(
          "%s: marked requests on the limit of the old M: %0d timed out within 2 clocks of the next request, %0d cut short by it, %0d late strobes dropped",
          test_name, stat_steps_timeouts, stat_steps_cut, stat_steps_dropped);
    if (light_check)
      $display(
          "%s: %0d light-load averages compared (%0d continuous or On, %0d with the diode drop, %0d over 4095 ticks, %0d not known, %0d late, %0d of zero on-time, %0d rounded up on time, %0d rounded up late), %0d zero checks, %0d totals in diode emulation",
          test_name,
          light_checked,
          light_full,
          light_diode_checked,
          light_long_gaps,
          light_unknown,
          light_late_checked,
          light_empty_checked,
          light_rounded_checked,
          light_rounded_late_checked,
          light_zero_checks,
          light_total_checks
      );
    case (test_name)
      "sched": check(stat_requests > 1500, "too few V requests");
      "blank": check(stat_early > 50 && ref_unblanked > 5, "blanking not exercised");
      "faults":
      check(ref_missed > 50 && ref_unexpected > 20 && stat_holds > 0 && stat_held_off > 10,
            "faults not exercised");
      "latency":
      check(ref_missed > 200 && stat_after_miss_short > 100 && ref_unexpected > 20,
            "misses at short latencies not exercised");
      "ripple": check(stat_tokens_ok > 500, "too few ripple samples");
      "current":
      check(i_requests > 500 && stat_collisions > 5 && ref_i_unblanked > 10
            && i_midpoint_checks > 400, "currents not exercised");
      "lead_raise":
      check(stat_held > 200 && stat_after_held > 150 && stat_held_misses > 20,
            "raised leads not exercised");
      "lead_raise_latency":
      check(stat_raise_segments > 400 && stat_raise_held > 500
            && stat_raise_tokens == stat_raise_requests, "raises at every latency not exercised");
      "current_edges":
      check(i_requests > 300 && stat_collisions > 5 && i_midpoint_checks > 200,
            "currents not exercised");
      "light":
      check(
          light_checked > 300 && light_full > 30 && light_checked - light_full > 150
            && light_diode_checked > 50 && light_long_gaps > 0 && light_zero_checks > 0
            && light_total_checks > 30 && light_late_checked > 50 && light_empty_checked > 0
            && light_rounded_checked > 10 && light_rounded_late_checked > 10,
          "light-load average not exercised");
      "slow": check(slow_averages > 20, "too few slow averages");
      "apply":
      check(stat_marks >= 12 && stat_deferred_arms >= 3 && stat_deferred_arms < stat_marks,
            "applies not exercised");
      "apply_steps":
      check(stat_steps_timeouts >= 12 && stat_steps_cut >= 6 && stat_steps_dropped >= 6,
            "applies that lower ripple_steps not reached");
      "reset": check(stat_requests > 200, "too few V requests around resets");
      default: ;
    endcase
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0 && checks > 0) $display("RESULT PASS");
    else if (checks == 0) $display("RESULT FAIL no checks ran");
    else $display("RESULT FAIL %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
