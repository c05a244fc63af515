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
  localparam tick_t AgeMax = '1;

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
      plan_edges[n].late     = plan.late;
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
    logic populated;

    assign populated = cfg_take ? (count_t'(n) < cfg.populated) : (count_t'(n) < populated_q);

    wv_dpwm_stage u_stage (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .stage_in_cfg_take      (cfg_take),
        .stage_in_min_on_cfg    (min_on_cfg),
        .stage_in_min_on_kept   (min_on_kept),
        .stage_in_min_off_cfg   (min_off_cfg),
        .stage_in_min_off_kept  (min_off_kept),
        .stage_in_period_cfg    (cfg.period),
        .stage_in_period_kept   (period_q),
        .stage_in_populated     (populated),
        .stage_in_switching     (switching),
        .stage_in_stop          (stop),
        .stage_in_hold_low      (hold_low),
        .stage_in_sub_start     (tb_sub_start),
        .stage_in_sub_tick      (sub_tick),
        .stage_in_sub_tick_q    (sub_tick_q),
        .stage_in_plan          (plan_now[n]),
        .stage_in_active        (active_q[n]),
        .stage_in_pending       ({pending_q[1][n], pending_q[0][n]}),
        .stage_in_pending_forced(pending_forced_q),
        .stage_in_take          (pending_take),
        .stage_in_skip          (pending_skip),
        .stage_in_plan_forced   (plan_forced),
        .stage_in_forced_now    (forced_now),
        .stage_in_active_forced (active_forced_q),
        .stage_in_missing_hold  (missing_hold),
        .stage_in_run_planned   (run_planned_q),
        .stage_in_single_phase  (single_phase),
        .stage_in_cut           (bal_dpwm_cut[n]),
        .stage_in_force_on      (nlt_dpwm_force_on),
        .stage_in_force_off     (nlt_dpwm_force_off),
        .stage_in_diode         (phase_dpwm_diode),
        .stage_in_restart       (phase_dpwm_restart),
        .stage_tri              (stage_tri[n]),
        .stage_high             (dpwm_dist_high[n]),
        .stage_correction       (stage_correction[n]),
        .stage_on_edge          (dpwm_sense_on_edge[n]),
        .stage_last_ontime      (dpwm_sense_last_ontime[n]),
        .stage_last_shaped      (dpwm_sense_last_shaped[n]),
        .stage_pwm              (pwm[n]),
        .stage_pwm_oe           (pwm_oe[n]),
        .stage_enable           (stage_en[n]),
        .stage_fine_code        (fine_code[n])
    );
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
