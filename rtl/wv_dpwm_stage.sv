// Output stage of one DPWM phase: edge decisions, guards, tap code and pin.
module wv_dpwm_stage
  import wv_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // active configuration, both copies
    input  logic             stage_in_cfg_take,
    input  tick_t            stage_in_min_on_cfg,
    input  tick_t            stage_in_min_on_kept,
    input  tick_t            stage_in_min_off_cfg,
    input  tick_t            stage_in_min_off_kept,
    input  tick_t            stage_in_period_cfg,
    input  tick_t            stage_in_period_kept,
    input  logic             stage_in_populated,
    // run state
    input  logic             stage_in_switching,
    input  logic             stage_in_stop,
    input  logic             stage_in_hold_low,
    input  logic             stage_in_sub_start,
    input  tick_t            stage_in_sub_tick,
    input  tick_t            stage_in_sub_tick_q,
    // plans of this phase
    input  edge_t            stage_in_plan,            // plan in force this clock
    input  edge_t            stage_in_active,
    input  edge_t [     1:0] stage_in_pending,
    input  logic  [     1:0] stage_in_pending_forced,
    input  logic             stage_in_take,            // head taken at this start
    input  logic             stage_in_skip,            // second entry taken at this start
    input  logic             stage_in_plan_forced,
    input  logic             stage_in_forced_now,
    input  logic             stage_in_active_forced,
    input  logic             stage_in_missing_hold,
    input  logic             stage_in_run_planned,
    input  logic             stage_in_single_phase,
    // force levels and events
    input  logic             stage_in_cut,
    input  logic             stage_in_force_on,
    input  logic             stage_in_force_off,
    input  logic             stage_in_diode,
    input  logic             stage_in_restart,
    output logic             stage_tri,
    output logic             stage_high,
    output logic             stage_correction,
    output logic             stage_on_edge,
    output tick_t            stage_last_ontime,
    output logic             stage_last_shaped,
    output logic             stage_pwm,
    output logic             stage_pwm_oe,
    output logic             stage_enable,
    output logic  [TapW-1:0] stage_fine_code
);

  localparam int unsigned CodeHold = 2;  // extra clocks the code is held after loading
  localparam tick_t AgeMax = '1;

  typedef enum logic [1:0] {
    StageTri,
    StageLow,
    StageHigh
  } stage_state_e;

  // A guard time is met at the limit, or one tick past it when the edge
  // before carried the larger code
  function automatic logic time_met(input tick_t age, input tick_t limit, input logic extra);
    time_met = extra ? (age > limit) : (age >= limit);
  endfunction

  stage_state_e state_q;
  tick_t age_q;  // ticks since the latest edge decision
  tick_t since_on_q;  // ticks since the latest on edge
  tick_t since_slot_q;  // ticks since the slot start that asked for it
  logic fine_off_q;  // latest off edge had a nonzero code
  logic on_late_q;  // latest on edge carried LateCode
  logic on_request_q;
  logic request_late_q;  // the held on request carries LateCode
  logic on_delayed_q;
  logic off_delayed_q;
  logic held_valid_q;  // a Mod off edge is held back by min on
  logic [TapW-1:0] held_code_q;
  logic [1:0] code_hold_q;
  logic [TapW-1:0] code_q;
  logic oe_q;
  logic enable_q;
  tick_t last_ontime_q;
  logic shaped_q;  // a force level, a forced plan or a force-on edge in this pulse
  logic last_shaped_q;
  logic force_any;
  logic restart_hold_q;  // a restart came less than P ticks after the on edge

  // The off tick and code are taken where the plan is held, not in this copy
  /* verilator lint_off UNUSEDSIGNAL */
  edge_t plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic released;
  logic mod_due;
  logic leave_due;  // the plan being left ends the pulse at this start
  logic mod_cut;
  logic mod_coded;  // the off edge takes the code of a Mod plan
  logic mod_short;  // that code is below LateCode
  logic [TapW-1:0] mod_code;
  logic held_use;
  logic [TapW-1:0] on_code;  // code of the latest on edge
  logic [TapW-1:0] off_code;
  logic on_late;
  logic on_extra;  // the latest off edge's code is above this on edge's
  logic off_extra;  // the latest on edge's code is above this off edge's
  logic force_catch;
  logic forced_q;  // a force level or a forced plan since the latest on edge
  logic forced_young;
  logic want_low;
  logic planned;
  logic request;
  logic low_done;
  logic low_settled;  // low time for tri-state
  logic on_event;
  logic on_wait;
  logic on_drop;
  logic off_event;
  logic off_wait;
  logic tri_event;
  logic cut_armed_q;
  logic cut_now;
  logic chain_block;
  logic want_off;
  logic period_old;  // latest on edge at least a period ago
  logic slot_young;  // latest on edge asked for less than a period ago
  logic on_long;  // high for at least min on
  logic start_due;  // Mod off tick of the plan taken at this start is 0
  logic start_late;  // that plan asks for a late on edge
  logic start_short;  // its code is below LateCode
  logic [TapW-1:0] start_code;
  logic active_due;

  // A forced On holds the phase only while force-on is up. Without it the
  // entry ends the pulse where the loop would have, from the whole tick
  // that the distributor placed in it, so a forced plan taken after a
  // short event never adds a period of on-time.
  assign released = stage_in_forced_now && (stage_in_plan.state == PhOn) && !stage_in_force_on;

  always_comb begin
    plan = stage_in_plan;
    if (released) begin
      plan.state = stage_in_plan.late ? PhOn : PhMod;
      plan.late  = 1'b0;
    end
  end
  assign period_old = stage_in_cfg_take ? (since_on_q >= stage_in_period_cfg)
                    : (since_on_q >= stage_in_period_kept);

  // At a subcycle start the tick count is 0, so only a zero off tick is
  // due. The compare with the tick count then sees registers alone, and
  // the codes of the plan taken there are compared before the select.
  assign active_due = stage_in_sub_tick_q >= stage_in_active.off_tick;

  always_comb begin
    if (stage_in_take) begin
      start_due   = stage_in_pending[0].off_tick == '0;
      start_late  = stage_in_pending[0].late && !stage_in_pending_forced[0];
      start_short = stage_in_pending[0].code != LateCode;
      start_code  = stage_in_pending[0].code;
    end else if (stage_in_skip) begin
      start_due   = stage_in_pending[1].off_tick == '0;
      start_late  = stage_in_pending[1].late && !stage_in_pending_forced[1];
      start_short = stage_in_pending[1].code != LateCode;
      start_code  = stage_in_pending[1].code;
    end else begin
      start_due   = 1'b1;
      start_late  = 1'b0;
      start_short = 1'b1;
      start_code  = '0;
    end
  end

  // A Mod off tick equal to the subcycle length is due at the next start.
  // The plan being left ends the pulse there with its own code, ahead of
  // the new plan. A phase that is already low ignores it.
  assign leave_due = stage_in_sub_start && (stage_in_active.state == PhMod)
                     && !stage_in_active_forced && active_due;

  assign mod_due = (plan.state == PhMod) && (stage_in_sub_start ? start_due : active_due);
  assign want_low = stage_in_stop || !stage_in_populated || stage_in_force_off
                    || (!stage_in_force_on && (mod_due || leave_due || (plan.state == PhOff)
                                               || (plan.state == PhTri)));

  // Force-on keeps a high phase high and turns a low one on once its
  // latest on edge is a period old, so on edges stay P ticks apart.
  assign mod_cut = mod_due && !stage_in_force_on;
  assign force_catch = stage_in_force_on && (state_q != StageHigh) && (plan.state != PhTri)
                       && period_old;

  // After a force level the plans no longer match the pins. A forced on
  // edge opens a period of its own, and a chained phase that force-off cut
  // would turn on again mid-period, so every planned on edge less than P
  // ticks after the latest one is passed over. Forced plans still in the
  // queue at the end of the event set the flag again when they are taken,
  // because a phase can have had its own slot in between.
  assign forced_young = (forced_q || stage_in_plan_forced) && !period_old;

  // shaped pulse
  // The sense unit takes only pulses that the loop's plans alone shaped as
  // the on-time of a pulse without a planned end.
  assign force_any = stage_in_force_on || stage_in_force_off || stage_in_forced_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_q <= 1'b0;
    end else if (stage_in_force_on || stage_in_force_off || stage_in_plan_forced) begin
      forced_q <= 1'b1;
    end else if (on_event) begin
      forced_q <= 1'b0;
    end
  end

  // tap codes
  // A held on request keeps the code of the start that asked for it. The
  // off edge of a Mod plan that is not forced, held back by min on or not,
  // carries the plan's code, and every other off edge the code of the
  // pulse's own on edge.
  assign on_late = !stage_in_force_on && (stage_in_sub_start ? start_late : request_late_q);
  assign on_code = on_late_q ? LateCode : '0;

  assign mod_coded = !stage_in_stop && stage_in_populated
                     && (leave_due || (mod_due && !stage_in_forced_now));
  assign mod_code = (stage_in_sub_start && !leave_due) ? start_code : stage_in_active.code;
  assign mod_short = (stage_in_sub_start && !leave_due) ? start_short
                   : (stage_in_active.code != LateCode);
  assign held_use = held_valid_q && !stage_in_stop && stage_in_populated;

  always_comb begin
    if (mod_coded) begin
      off_code = mod_code;
    end else if (held_use) begin
      off_code = held_code_q;
    end else begin
      off_code = on_code;
    end
  end

  // An on code is 0 or LateCode, so each extra tick reduces to a flag
  assign on_extra = fine_off_q && !on_late;
  assign off_extra = on_late_q && (mod_coded ? mod_short : (held_use && (held_code_q != LateCode)));

  assign low_done = stage_in_cfg_take ? time_met(
      age_q, stage_in_min_off_cfg, on_extra
  ) : time_met(
      age_q, stage_in_min_off_kept, on_extra
  );
  assign low_settled = stage_in_cfg_take ? time_met(
      age_q, stage_in_min_off_cfg, fine_off_q
  ) : time_met(
      age_q, stage_in_min_off_kept, fine_off_q
  );
  assign on_long = stage_in_cfg_take ? time_met(
      age_q, stage_in_min_on_cfg, off_extra
  ) : time_met(
      age_q, stage_in_min_on_kept, off_extra
  );

  // on edge
  // A forced request is taken afresh every clock and never held, so it
  // ends with the event.
  always_comb begin
    if (stage_in_sub_start) begin
      planned = (state_q != StageHigh) && ((plan.state == PhOn) || (plan.state == PhMod));
    end else begin
      planned = on_request_q;
    end
    planned  = planned && !stage_in_stop && stage_in_populated && !stage_in_force_off
               && !forced_young && !chain_block
               && !(stage_in_sub_start && (stage_in_missing_hold || slot_young))
               && !(restart_hold_q && !period_old);
    request = planned || (force_catch && !stage_in_stop && stage_in_populated);
    on_drop = request && mod_cut;
    on_event = request && !mod_cut && low_done;
    on_wait = request && !mod_cut && !low_done;
  end

  // off edge
  assign off_event = (state_q == StageHigh) && want_off && on_long;
  assign off_wait = (state_q == StageHigh) && want_low && !on_long;

  // A subcycle whose previous plan had the phase On continues its chain.
  // A phase that is low there missed its on edge to a pass-over, a cut or
  // a dropped request, and it waits for its next slot, because an on edge
  // in the chain would be its second in the period. At N = 1 every start
  // is the phase's own slot, and a forced On whose loop plan was a Mod
  // (late bit clear) ended its pulse in that subcycle, so it does not
  // block. At higher N the next plan still continues the forced On as a
  // chain, so it blocks there.
  assign chain_block = stage_in_sub_start && stage_in_run_planned && (stage_in_active.state == PhOn)
                       && !(stage_in_active_forced && !stage_in_active.late
                            && stage_in_single_phase);

  // current-limit cut
  // A cut ends the present or next pulse once min on has passed.
  assign cut_now = cut_armed_q || stage_in_cut;
  assign want_off = want_low || cut_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_armed_q <= 1'b0;
    end else if (stage_in_stop || off_event) begin
      cut_armed_q <= 1'b0;
    end else if (stage_in_cut) begin
      cut_armed_q <= 1'b1;
    end
  end

  // tri-state after the slot would have begun, or at once when stopped
  assign tri_event = (state_q == StageLow) && !on_event && low_settled
                     && !(stage_in_hold_low && stage_in_populated)
                     && (stage_in_stop
                         || ((!stage_in_populated || (plan.state == PhTri)) && period_old));

  // Diode emulation releases a phase two ticks after its off decision, so
  // an off edge that the delay line holds back is low before pwm_oe falls.
  logic diode_event;
  logic low_event;
  assign diode_event = (state_q == StageLow) && (age_q >= tick_t'(2)) && !on_event
                       && stage_in_diode && !stage_in_hold_low;
  assign low_event = (state_q == StageTri) && stage_in_hold_low && stage_in_populated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StageTri;
      age_q         <= AgeMax;
      since_on_q    <= AgeMax;
      fine_off_q    <= 1'b0;
      on_late_q     <= 1'b0;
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

      if (on_event) begin
        on_late_q <= on_late;
      end

      if (off_event) begin
        fine_off_q    <= off_code != '0;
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

  // held codes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_late_q <= 1'b0;
    end else if (stage_in_sub_start) begin
      request_late_q <= start_late;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= off_wait && (mod_coded || held_use);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_code_q <= '0;
    end else if (off_wait && mod_coded) begin
      held_code_q <= mod_code;
    end
  end

  // After a grid restart a phase passes over every slot that starts less
  // than P ticks after its latest on edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_hold_q <= 1'b0;
    end else if (stage_in_restart) begin
      restart_hold_q <= 1'b1;
    end else if (period_old) begin
      restart_hold_q <= 1'b0;
    end
  end

  // Count a delayed edge once, on its first held clock, and a dropped one
  // only if it was not already counted as delayed. A subcycle start brings
  // a new on request, so it counts again.
  assign stage_correction = !(stage_in_force_on || stage_in_force_off)
                               && (((on_wait || on_drop) && (!on_delayed_q || stage_in_sub_start))
                                   || (off_wait && !off_delayed_q && !stage_in_stop));

  // fine code
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q      <= '0;
      code_hold_q <= '0;
    end else if (on_event) begin
      code_q      <= on_late ? LateCode : '0;
      code_hold_q <= 2'(CodeHold);
    end else if (off_event) begin
      code_q      <= off_code;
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
  assign slot_young = stage_in_cfg_take ? (since_slot_q < stage_in_period_cfg)
                    : (since_slot_q < stage_in_period_kept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_slot_q <= AgeMax;
    end else if (!stage_in_switching) begin
      since_slot_q <= AgeMax;
    end else if (on_event) begin
      since_slot_q <= (planned && !stage_in_force_on) ? stage_in_sub_tick + tick_t'(1) : tick_t'(1);
    end else if (since_slot_q != AgeMax) begin
      since_slot_q <= since_slot_q + tick_t'(1);
    end
  end

  // pin drive, one clock after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oe_q     <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      oe_q     <= state_q != StageTri;
      enable_q <= (stage_in_populated && !stage_in_stop) || (state_q != StageTri);
    end
  end

  // The on edge leaves the unit as a register, because the stage_in_stop, force and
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
      .clk     (clk),
      .rst_n   (rst_n),
      .launch_d(state_q == StageHigh),
      .pwm_out (stage_pwm)
  );

  assign stage_tri = state_q == StageTri;
  assign stage_high = state_q == StageHigh;
  assign stage_on_edge = on_edge_q;
  assign stage_pwm_oe = oe_q;
  assign stage_enable = enable_q;
  assign stage_fine_code = code_q;
  assign stage_last_ontime = last_ontime_q;
  assign stage_last_shaped = last_shaped_q;

endmodule
