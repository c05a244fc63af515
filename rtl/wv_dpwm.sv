// High-resolution DPWM: dither, edge registers and the eight output stages.
module wv_dpwm
  import wv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  cfg_t                             cfg,
    input  logic                             switching,
    input  logic                             rst_req,
    input  tick_t                            tb_tick,
    input  phase_t                           tb_subcycle,
    input  logic                             tb_sub_start,
    input  logic                             tb_period_start,
    input  count_t                           tb_count,
    input  logic                             tb_apply_done,
    input  plan_t                            dist_dpwm_plan,
    input  logic                             dist_dpwm_forced,
    input  logic   [NumPhases-1:0]           bal_dpwm_cut,
    input  logic                             nlt_dpwm_force_on,
    input  logic                             nlt_dpwm_force_off,
    input  logic                             phase_dpwm_diode,
    input  logic                             phase_dpwm_restart,
    input  logic                             prot_dpwm_stop,
    input  logic                             prot_dpwm_low,
    input  logic                             prot_dpwm_block,
    output edge_t  [NumPhases-1:0]           dpwm_sense_pending,
    output edge_t  [NumPhases-1:0]           dpwm_sense_active,
    output tick_t  [NumPhases-1:0]           dpwm_sense_last_ontime,
    output logic   [NumPhases-1:0]           dpwm_sense_last_shaped,
    output logic                             dpwm_edge_write,
    output logic   [NumPhases-1:0]           dpwm_sense_on_edge,
    output logic                             dpwm_rst_safe,
    output logic                             dpwm_prot_safe,
    output logic   [         15:0]           dpwm_guard_corrections,
    output logic   [         15:0]           dpwm_late_plans,
    output logic   [NumPhases-1:0]           dpwm_dist_high,
    output logic   [NumPhases-1:0]           pwm,
    output logic   [NumPhases-1:0]           pwm_oe,
    output logic   [NumPhases-1:0]           stage_en,
    output logic   [NumPhases-1:0][TapW-1:0] fine_code
);

  localparam logic [MinTimeW-1:0] GuardFloor = MinTimeW'(3);  // keeps code windows apart
  localparam int unsigned CodeHold = 2;  // extra clocks the code is held after loading
  localparam tick_t AgeMax = '1;

  typedef enum logic [1:0] {
    StageTri,
    StageLow,
    StageHigh
  } stage_state_e;

  // ACTIVE CONFIGURATION
  // The new values already apply in the boundary clock itself, because the
  // subcycle 0 edges of the new period are decided in that clock.
  logic [MinTimeW-1:0] min_on_q;
  logic [MinTimeW-1:0] min_off_q;
  count_t populated_q;
  tick_t period_q;
  logic cfg_take;
  tick_t min_on_cfg;
  tick_t min_on_kept;
  tick_t min_off_cfg;
  tick_t min_off_kept;

  assign cfg_take = tb_apply_done || !switching;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_on_q    <= GuardFloor;
      min_off_q   <= GuardFloor;
      populated_q <= '0;
      period_q    <= tick_t'(PeriodMax);
    end else if (cfg_take) begin
      min_on_q    <= cfg.min_on;
      min_off_q   <= cfg.min_off;
      populated_q <= cfg.populated;
      period_q    <= cfg.period;
    end
  end

  function automatic tick_t guard_ticks(input logic [MinTimeW-1:0] value);
    guard_ticks = (value < GuardFloor) ? tick_t'(GuardFloor) : tick_t'(value);
  endfunction

  // The stages compare against both copies, and cfg_take selects the
  // result. It comes from the apply strobe of the timebase, which then
  // reaches no compare or add on its way to the stage registers.
  assign min_on_cfg   = guard_ticks(cfg.min_on);
  assign min_on_kept  = guard_ticks(min_on_q);
  assign min_off_cfg  = guard_ticks(cfg.min_off);
  assign min_off_kept = guard_ticks(min_off_q);

  // DITHER AND PENDING QUEUE
  // Two pending entries, because a long V lead with ripple offsets can bring
  // the plan for the next subcycle before the present pending one is taken.
  localparam int unsigned Depth = 2;
  localparam int unsigned LateCountW = 16;

  logic [NumPhases-1:0][TapFracW-1:0] dither_q;
  edge_t [NumPhases-1:0] plan_edges;
  edge_t [Depth-1:0][NumPhases-1:0] pending_q;
  phase_t [Depth-1:0] pending_subcycle_q;
  period_id_t [Depth-1:0] pending_period_q;
  logic [Depth-1:0] pending_valid_q;
  logic [Depth-1:0] pending_forced_q;  // planned from a forced token
  logic pending_take;
  logic pending_stale;
  logic pending_pop;
  logic pending_skip;  // stale head, and the entry behind it is for this subcycle
  logic write_slot;  // slot the incoming plan lands in after any pop
  logic plan_write;
  logic plan_late;

  // PLAN IDENTITY
  // A plan names its subcycle by index and period number. The period number
  // counts the period starts since reset, as the sense scheduler does, and
  // the period that starts in a clock already has its new number there.
  period_id_t number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_q <= '0;
    end else if (tb_period_start) begin
      number_q <= number_q + period_id_t'(1);
    end
  end

  // Each number is compared with the stored count and its neighbours, and
  // the period start only selects the result. Adding the start to the count
  // first put a carry and a compare behind the timebase strobe on the way to
  // every stage register.
  function automatic logic is_present(input period_id_t number, input period_id_t count,
                                      input logic period_start);
    is_present = period_start ? (number == count + period_id_t'(1)) : (number == count);
  endfunction

  function automatic logic is_previous(input period_id_t number, input period_id_t count,
                                       input logic period_start);
    is_previous = period_start ? (number == count) : (number == count - period_id_t'(1));
  endfunction

  logic plan_present;
  logic plan_previous;
  logic head_present;
  logic head_previous;
  logic second_present;

  assign plan_present = is_present(dist_dpwm_plan.tag.period, number_q, tb_period_start);
  assign plan_previous = is_previous(dist_dpwm_plan.tag.period, number_q, tb_period_start);
  assign head_present = is_present(pending_period_q[0], number_q, tb_period_start);
  assign head_previous = is_previous(pending_period_q[0], number_q, tb_period_start);
  assign second_present = is_present(pending_period_q[1], number_q, tb_period_start);

  // A plan whose subcycle has started, this clock included, is late. It is
  // dropped on arrival and counted.
  assign plan_late = plan_previous
                     || (plan_present && (dist_dpwm_plan.tag.subcycle <= tb_subcycle));
  assign plan_write = dist_dpwm_plan.valid && !(switching && plan_late);

  assign dpwm_edge_write = dist_dpwm_plan.valid;

  assign pending_take = tb_sub_start && pending_valid_q[0] && head_present
                        && (pending_subcycle_q[0] == tb_subcycle);

  // A head for an earlier subcycle is dropped as well. Late plans never
  // enter the queue, so this only clears a plan whose index its period never
  // reached.
  assign pending_stale = tb_sub_start && pending_valid_q[0]
                         && (head_previous
                             || (head_present && (pending_subcycle_q[0] < tb_subcycle)));
  assign pending_pop = pending_take || pending_stale;
  assign pending_skip = pending_stale && pending_valid_q[1] && second_present
                        && (pending_subcycle_q[1] == tb_subcycle);

  // LATE PLAN COUNT
  logic [1:0] late_events;
  logic [LateCountW:0] late_sum;

  assign late_events = 2'(dist_dpwm_plan.valid && switching && plan_late) + 2'(pending_stale);
  assign late_sum = (LateCountW + 1)'(dpwm_late_plans) + (LateCountW + 1)'(late_events);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpwm_late_plans <= '0;
    end else if (late_events != '0) begin
      dpwm_late_plans <= late_sum[LateCountW] ? '1 : late_sum[LateCountW-1:0];
    end
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_dither
    phase_plan_t plan;
    logic [TapFracW:0] sum;
    logic [TapW:0] code_sum;
    logic step;

    assign plan = dist_dpwm_plan.phase[n];
    assign step = plan_write && (plan.state == PhMod);
    assign sum = {1'b0, dither_q[n]} + {1'b0, plan.taps[TapFracW-1:0]};
    assign code_sum = {1'b0, plan.taps[TapFineW-1:TapFracW]} + (TapW + 1)'(sum[TapFracW]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dither_q[n] <= '0;
      end else if (step) begin
        dither_q[n] <= sum[TapFracW-1:0];
      end
    end

    always_comb begin
      plan_edges[n].state    = plan.state;
      plan_edges[n].off_tick = plan.off_tick;
      plan_edges[n].falling  = plan.falling;
      if (plan.state != PhMod) begin
        plan_edges[n].code = '0;
      end else if (code_sum[TapW]) begin
        plan_edges[n].code = '1;
      end else begin
        plan_edges[n].code = code_sum[TapW-1:0];
      end
    end
  end

  // A full queue overwrites its second entry, which the checker flags. While
  // switching is low every plan lands in the head.
  assign write_slot = switching
                    && (pending_pop ? pending_valid_q[1] && !pending_skip : pending_valid_q[0]);

  // Plans written while switching is low land in the head but stay invalid,
  // because the timebase may stop with no subcycle start to empty the queue,
  // and a restart would otherwise pick up a plan from before the stop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q          <= '0;
      pending_valid_q    <= '0;
      pending_subcycle_q <= '0;
      pending_period_q   <= '0;
      pending_forced_q   <= '0;
    end else begin
      // The head keeps its fields after a take with nothing behind it, so
      // the sense unit still sees the last plan.
      if (pending_pop && pending_valid_q[1]) begin
        pending_q[0]          <= pending_q[1];
        pending_subcycle_q[0] <= pending_subcycle_q[1];
        pending_period_q[0]   <= pending_period_q[1];
        pending_forced_q[0]   <= pending_forced_q[1];
        pending_valid_q[1]    <= 1'b0;
        if (pending_skip) begin
          pending_valid_q[0] <= 1'b0;
        end
      end else if (pending_pop) begin
        pending_valid_q[0] <= 1'b0;
      end
      if (plan_write) begin
        pending_q[write_slot]          <= plan_edges;
        pending_valid_q[write_slot]    <= switching;
        pending_subcycle_q[write_slot] <= dist_dpwm_plan.tag.subcycle;
        pending_period_q[write_slot]   <= dist_dpwm_plan.tag.period;
        pending_forced_q[write_slot]   <= dist_dpwm_forced;
      end
      // A restart drops every plan of the old grid
      if (!switching || phase_dpwm_restart) begin
        pending_valid_q <= '0;
      end
    end
  end

  // ACTIVE REGISTER
  // A subcycle start with no plan for it runs every phase as Off.
  edge_t [NumPhases-1:0] active_q;
  edge_t [NumPhases-1:0] plan_now;
  logic active_forced_q;  // the active plan came from a forced token
  logic plan_forced;  // the plan taken at this subcycle start is a forced one
  logic forced_now;
  tick_t sub_tick_q;
  tick_t sub_tick;

  assign plan_forced = (pending_take && pending_forced_q[0])
                       || (pending_skip && pending_forced_q[1]);
  assign forced_now = tb_sub_start ? plan_forced : active_forced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_forced_q <= 1'b0;
    end else if (tb_sub_start) begin
      active_forced_q <= plan_forced;
    end
  end

  always_comb begin
    if (!tb_sub_start) begin
      plan_now = active_q;
    end else if (pending_take) begin
      plan_now = pending_q[0];
    end else if (pending_skip) begin
      plan_now = pending_q[1];
    end else begin
      plan_now = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (tb_sub_start) begin
      active_q <= plan_now;
    end
  end

  // A start with no plan before the first plan of a run is taken belongs to
  // a token planned while stopped, which the distributor plans all Off, so
  // it leaves no chain unknown. The active register keeps its plan through a
  // stop, where the timebase halts, and does not count as live.
  logic run_planned_q;  // a plan of this run was taken or dropped late
  logic missing_hold_q;
  logic missing_hold;  // a subcycle of this period had no plan
  logic single_phase;  // N of 1, where every subcycle start is phase 0's slot
  logic plan_taken;

  assign single_phase = tb_count == count_t'(1);
  assign plan_taken   = pending_take || pending_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_planned_q <= 1'b0;
    end else if (!switching) begin
      run_planned_q <= 1'b0;
    end else if (plan_taken || pending_stale || (dist_dpwm_plan.valid && plan_late)) begin
      run_planned_q <= 1'b1;
    end
  end

  // After a subcycle with no plan the chains that its plan would have
  // continued are unknown, so every phase then low stays low until the next
  // period start. Planned on edges thus stay a period apart.
  assign missing_hold = tb_sub_start
                        ? ((run_planned_q && !plan_taken)
                           || (missing_hold_q && !tb_period_start))
                        : missing_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_hold_q <= 1'b0;
    end else if (!switching) begin
      missing_hold_q <= 1'b0;
    end else if (tb_sub_start) begin
      missing_hold_q <= missing_hold;
    end
  end

  assign sub_tick = tb_sub_start ? '0 : sub_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_tick_q <= AgeMax;
    end else if (sub_tick != AgeMax) begin
      sub_tick_q <= sub_tick + tick_t'(1);
    end
  end

  assign dpwm_sense_pending = pending_q[0];
  assign dpwm_sense_active  = active_q;

  // OUTPUT STAGES
  logic stop;
  logic hold_low;
  logic [NumPhases-1:0] stage_tri;
  logic [NumPhases-1:0] stage_correction;

  // After OVP every populated phase drives low instead of tri-state, except
  // in the reset hold, whose safe report needs every phase tri-stated.
  assign stop = !switching || rst_req || prot_dpwm_stop || prot_dpwm_block;
  assign hold_low = prot_dpwm_low && !rst_req;

  for (genvar n = 0; n < NumPhases; n++) begin : g_stage
    stage_state_e state_q;
    tick_t age_q;  // ticks since the latest edge decision
    tick_t since_on_q;  // ticks since the latest on edge
    tick_t since_slot_q;  // ticks since the slot start that asked for it
    logic fine_off_q;  // latest off edge had a fine part
    logic on_request_q;
    logic on_delayed_q;
    logic off_delayed_q;
    logic fall_event_q;
    logic fall_arm_q;
    logic [1:0] code_hold_q;
    logic [TapW-1:0] code_q;
    logic oe_q;
    logic enable_q;
    tick_t last_ontime_q;
    logic shaped_q;  // a force level, a forced plan or a force-on edge in this pulse
    logic last_shaped_q;
    logic force_any;
    logic restart_hold_q;  // a restart came less than P ticks after the on edge

    // The off tick is compared where the plan is held, not in this copy
    /* verilator lint_off UNUSEDSIGNAL */
    edge_t plan;
    /* verilator lint_on UNUSEDSIGNAL */
    logic released;
    logic populated;
    logic mod_due;
    logic mod_cut;
    logic force_catch;
    logic forced_q;  // a force level or a forced plan since the latest on edge
    logic forced_young;
    logic want_low;
    logic planned;
    logic request;
    logic low_done;
    logic on_event;
    logic on_wait;
    logic on_drop;
    logic off_event;
    logic off_wait;
    logic off_fine;
    logic tri_event;
    logic cut_armed_q;
    logic cut_now;
    logic chain_block;
    logic want_off;
    logic period_old;  // latest on edge at least a period ago
    logic slot_young;  // latest on edge asked for less than a period ago
    logic on_long;  // high for at least min on
    logic start_due;  // Mod off tick of the plan taken at this start is 0
    logic active_due;

    // A forced On holds the phase only while force-on is up. Without it the
    // entry ends the pulse where the loop would have, from the whole tick
    // that the distributor placed in it, so a forced plan taken after a
    // short event never adds a period of on-time.
    assign released = forced_now && (plan_now[n].state == PhOn) && !nlt_dpwm_force_on;

    always_comb begin
      plan = plan_now[n];
      if (released) begin
        plan.state   = plan_now[n].falling ? PhOn : PhMod;
        plan.falling = 1'b0;
      end
    end
    assign populated = cfg_take ? (count_t'(n) < cfg.populated) : (count_t'(n) < populated_q);
    assign period_old = cfg_take ? (since_on_q >= cfg.period) : (since_on_q >= period_q);
    assign on_long = cfg_take ? (age_q >= min_on_cfg) : (age_q >= min_on_kept);

    // At a subcycle start the tick count is 0, so only a zero off tick is
    // due. The compare with the tick count then sees registers alone.
    assign active_due = sub_tick_q >= active_q[n].off_tick;

    always_comb begin
      if (pending_take) begin
        start_due = pending_q[0][n].off_tick == '0;
      end else if (pending_skip) begin
        start_due = pending_q[1][n].off_tick == '0;
      end else begin
        start_due = 1'b1;
      end
    end

    assign mod_due = (plan.state == PhMod) && (tb_sub_start ? start_due : active_due);
    assign want_low = stop || !populated || nlt_dpwm_force_off || (!nlt_dpwm_force_on
                      && (mod_due || (plan.state == PhOff) || (plan.state == PhTri)));

    // Force-on keeps a high phase high and turns a low one on once its
    // latest on edge is a period old, so on edges stay P ticks apart.
    assign mod_cut = mod_due && !nlt_dpwm_force_on;
    assign force_catch = nlt_dpwm_force_on && (state_q != StageHigh) && (plan.state != PhTri)
                         && period_old;

    // After a force level the plans no longer match the pins. A forced on
    // edge opens a period of its own, and a chained phase that force-off cut
    // would turn on again mid-period, so every planned on edge less than P
    // ticks after the latest one is passed over. Forced plans still in the
    // queue at the end of the event set the flag again when they are taken,
    // because a phase can have had its own slot in between.
    assign forced_young = (forced_q || plan_forced) && !period_old;

    // shaped pulse
    // The sense unit takes only pulses that the loop's plans alone shaped as
    // the on-time of a pulse without a planned end.
    assign force_any = nlt_dpwm_force_on || nlt_dpwm_force_off || forced_now;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forced_q <= 1'b0;
      end else if (nlt_dpwm_force_on || nlt_dpwm_force_off || plan_forced) begin
        forced_q <= 1'b1;
      end else if (on_event) begin
        forced_q <= 1'b0;
      end
    end
    // A fine off edge needs one more tick, so the compare is strict then
    assign low_done = cfg_take ? (fine_off_q ? age_q > min_off_cfg : age_q >= min_off_cfg)
                    : (fine_off_q ? age_q > min_off_kept : age_q >= min_off_kept);

    // on edge
    // A forced request is taken afresh every clock and never held, so it
    // ends with the event.
    always_comb begin
      if (tb_sub_start) begin
        planned = (state_q != StageHigh) && ((plan.state == PhOn) || (plan.state == PhMod));
      end else begin
        planned = on_request_q;
      end
      planned  = planned && !stop && populated && !nlt_dpwm_force_off && !forced_young
                 && !chain_block && !(tb_sub_start && (missing_hold || slot_young))
                 && !(restart_hold_q && !period_old);
      request = planned || (force_catch && !stop && populated);
      on_drop = request && mod_cut;
      on_event = request && !mod_cut && low_done;
      on_wait = request && !mod_cut && !low_done;
    end

    // off edge
    assign off_event = (state_q == StageHigh) && want_off && on_long;
    assign off_wait = (state_q == StageHigh) && want_low && !on_long;
    assign off_fine = mod_due && !stop && populated && (plan.falling || (plan.code != '0));

    // A subcycle whose previous plan had the phase On continues its chain.
    // A phase that is low there missed its on edge to a pass-over, a cut or
    // a dropped request, and it waits for its next slot, because an on edge
    // in the chain would be its second in the period. At N = 1 every start
    // is the phase's own slot, and a forced On whose loop plan was a Mod
    // (falling bit clear) ended its pulse in that subcycle, so it does not
    // block. At higher N the next plan still continues the forced On as a
    // chain, so it blocks there.
    assign chain_block = tb_sub_start && run_planned_q && (active_q[n].state == PhOn)
                         && !(active_forced_q && !active_q[n].falling && single_phase);

    // current-limit cut
    // A cut ends the present or next pulse once min on has passed.
    assign cut_now = cut_armed_q || bal_dpwm_cut[n];
    assign want_off = want_low || cut_now;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_armed_q <= 1'b0;
      end else if (stop || off_event) begin
        cut_armed_q <= 1'b0;
      end else if (bal_dpwm_cut[n]) begin
        cut_armed_q <= 1'b1;
      end
    end

    // tri-state after the slot would have begun, or at once when stopped
    assign tri_event = (state_q == StageLow) && !on_event && low_done && !(hold_low && populated)
                       && (stop || ((!populated || (plan.state == PhTri))
                                    && period_old));

    // Diode emulation releases a phase two ticks after its off decision, so
    // an off edge that the delay line holds back is low before pwm_oe falls.
    logic diode_event;
    logic low_event;
    assign diode_event = (state_q == StageLow) && (age_q >= tick_t'(2)) && !on_event
                         && phase_dpwm_diode && !hold_low;
    assign low_event = (state_q == StageTri) && hold_low && populated;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q       <= StageTri;
        age_q         <= AgeMax;
        since_on_q    <= AgeMax;
        fine_off_q    <= 1'b0;
        on_request_q  <= 1'b0;
        on_delayed_q  <= 1'b0;
        off_delayed_q <= 1'b0;
        last_ontime_q <= '0;
        shaped_q      <= 1'b0;
        last_shaped_q <= 1'b0;
      end else begin
        if (on_event) begin
          state_q <= StageHigh;
        end else if (off_event) begin
          state_q <= StageLow;
        end else if (tri_event || diode_event) begin
          state_q <= StageTri;
        end else if (low_event) begin
          state_q <= StageLow;
        end

        if (on_event || off_event) begin
          age_q <= tick_t'(1);
        end else if (age_q != AgeMax) begin
          age_q <= age_q + tick_t'(1);
        end

        if (on_event) begin
          since_on_q <= tick_t'(1);
        end else if (since_on_q != AgeMax) begin
          since_on_q <= since_on_q + tick_t'(1);
        end

        if (off_event) begin
          fine_off_q    <= off_fine;
          last_ontime_q <= age_q;
          last_shaped_q <= shaped_q || force_any || cut_now;
        end

        if (on_event) begin
          shaped_q <= force_any || !planned;
        end else if ((state_q == StageHigh) && force_any) begin
          shaped_q <= 1'b1;
        end

        on_request_q  <= planned && !mod_cut && !low_done;
        on_delayed_q  <= on_wait;
        off_delayed_q <= off_wait;
      end
    end

    // After a grid restart a phase passes over every slot that starts less
    // than P ticks after its latest on edge.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_hold_q <= 1'b0;
      end else if (phase_dpwm_restart) begin
        restart_hold_q <= 1'b1;
      end else if (period_old) begin
        restart_hold_q <= 1'b0;
      end
    end

    // Count a delayed edge once, on its first held clock, and a dropped one
    // only if it was not already counted as delayed. A subcycle start brings
    // a new on request, so it counts again.
    assign stage_correction[n] = !(nlt_dpwm_force_on || nlt_dpwm_force_off)
                                 && (((on_wait || on_drop) && (!on_delayed_q || tb_sub_start))
                                     || (off_wait && !off_delayed_q && !stop));

    // fine code
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q      <= '0;
        code_hold_q <= '0;
      end else if (off_event) begin
        code_q      <= off_fine ? plan.code : '0;
        code_hold_q <= 2'(CodeHold);
      end else if (code_hold_q != '0) begin
        code_hold_q <= code_hold_q - 2'd1;
      end else begin
        code_q <= '0;
      end
    end

    // period guard
    // A planned on edge waits for a later slot while the phase's latest on
    // edge was asked for less than P ticks before. That edge counts from the
    // subcycle start that asked for it, or from itself under force-on.
    assign slot_young = cfg_take ? (since_slot_q < cfg.period) : (since_slot_q < period_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_slot_q <= AgeMax;
      end else if (!switching) begin
        since_slot_q <= AgeMax;
      end else if (on_event) begin
        since_slot_q <= (planned && !nlt_dpwm_force_on) ? sub_tick + tick_t'(1) : tick_t'(1);
      end else if (since_slot_q != AgeMax) begin
        since_slot_q <= since_slot_q + tick_t'(1);
      end
    end

    // pin drive, one clock after the decision
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fall_event_q <= 1'b0;
        fall_arm_q   <= 1'b0;
        oe_q         <= 1'b0;
        enable_q     <= 1'b0;
      end else begin
        fall_event_q <= off_event && off_fine && plan.falling;
        // fall_arm_q feeds the falling-edge flop in the cell, a half-cycle path
        fall_arm_q   <= fall_event_q;
        oe_q         <= state_q != StageTri;
        enable_q     <= (populated && !stop) || (state_q != StageTri);
      end
    end

    // The on edge leaves the unit as a register, because the stop, force and
    // reset inputs reach on_event through gates late in the clock
    logic on_edge_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        on_edge_q <= 1'b0;
      end else begin
        on_edge_q <= on_event;
      end
    end

    wv_pwm_edge_cell u_edge_cell (
        .clk    (clk),
        .rst_n  (rst_n),
        .rise_d ((state_q == StageHigh) || fall_event_q),
        .fall_d (!fall_arm_q),
        .pwm_out(pwm[n])
    );

    assign stage_tri[n] = state_q == StageTri;
    assign dpwm_dist_high[n] = state_q == StageHigh;
    assign dpwm_sense_on_edge[n] = on_edge_q;
    assign pwm_oe[n] = oe_q;
    assign stage_en[n] = enable_q;
    assign fine_code[n] = code_q;
    assign dpwm_sense_last_ontime[n] = last_ontime_q;
    assign dpwm_sense_last_shaped[n] = last_shaped_q;
  end

  // GUARD COUNTER AND RESET HOLD
  // The corrections of a clock are registered first and added to the count
  // in the next clock, outside the register. The stage decisions and the
  // saturating add do not fit one clock in series, and the count seen at the
  // output still includes the corrections of the clock just ended.
  localparam int unsigned CorrectionW = $clog2(NumPhases + 1);
  localparam int unsigned GuardCountW = 16;

  logic [  NumPhases-1:0] correction_q;
  logic [CorrectionW-1:0] correction_count;
  logic [GuardCountW-1:0] guard_count_q;  // count before the latest clock
  logic [  GuardCountW:0] guard_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correction_q  <= '0;
      guard_count_q <= '0;
    end else begin
      correction_q  <= stage_correction;
      guard_count_q <= dpwm_guard_corrections;
    end
  end

  always_comb begin
    correction_count = '0;
    for (int n = 0; n < NumPhases; n++) begin
      correction_count = correction_count + CorrectionW'(correction_q[n]);
    end
  end

  assign guard_sum = (GuardCountW + 1)'(guard_count_q) + (GuardCountW + 1)'(correction_count);
  assign dpwm_guard_corrections = guard_sum[GuardCountW] ? '1 : guard_sum[GuardCountW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpwm_rst_safe <= 1'b0;
    end else begin
      dpwm_rst_safe <= rst_req && (&stage_tri);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpwm_prot_safe <= 1'b0;
    end else begin
      dpwm_prot_safe <= prot_dpwm_stop && !(|dpwm_dist_high);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the guard fields of cfg and the subcycle and period of the tag are
  // read. The output stage counts its own subcycle ticks, so the tick of the
  // timebase bundle is not needed here, and N only marks N = 1.
  logic unused_inputs;
  assign unused_inputs = ^{cfg, tb_tick, dist_dpwm_plan.tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
