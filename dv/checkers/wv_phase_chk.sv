// Assertions on the phase manager, bound to every wv_phase instance.
module wv_phase_chk
  import wv_pkg::*;
  import wv_phase_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   auto_count,
    input logic                   undershoot_add,
    input logic                   switching,
    input logic                   ref_soft_start,
    input logic                   evaluate,
    input count_t                 limit_low,
    input count_t                 limit_high,
    input count_t                 target,
    input count_t                 tb_count,
    input logic                   nlt_phase_undershoot,
    input logic                   phase_restart,
    input logic                   phase_diode,
    input logic                   tb_period_start,
    input logic                   light,
    input cur_total_t             level,
    input logic [DiodeLevelW-1:0] diode_exit,
    input logic                   light_ontime,
    input logic                   phase_comp_light,
    input count_t                 phase_count,
    input tick_t                  cfg_period,
    input ref_t                   ref_phase_reference,
    input logic [      SAdcW-1:0] sense_phase_vin,
    input ontime_t                phase_comp_resume
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // TARGET
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    auto_count |-> phase_count == target && target inside {[1 : NumPhases]});

  // A decision moves the target by one, and only at an evaluation.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    auto_count && $past(auto_count) && switching && $past(switching) && !$past(phase_restart)
    && !$past(nlt_phase_undershoot) && target != $past(target)
    |-> $past(evaluate) && (target == $past(target) + count_t'(1)
                            || target == $past(target) - count_t'(1)
                            || target == $past(limit_low) || target == $past(limit_high)));

  // After every evaluation the target lies inside the limits in force in that
  // clock, so a limit moved past N wins over a decision taken with it.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    auto_count && $past(auto_count) && switching && $past(switching) && $past(evaluate)
    && !$past(nlt_phase_undershoot)
    |-> target >= $past(limit_low) && target <= $past(limit_high));

  // No new decision while the last one is on its way.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    auto_count && $past(auto_count) && switching && $past(switching)
    && $past(target) != $past(tb_count) && !$past(nlt_phase_undershoot)
    && $past(target) >= $past(limit_low) && $past(target) <= $past(limit_high)
    |-> target == $past(target));

  // IMMEDIATE ADD
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    phase_restart |-> $past(nlt_phase_undershoot) && $past(undershoot_add) && $past(switching)
                      && $past(tb_count) < $past(limit_high));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    nlt_phase_undershoot && undershoot_add && switching && tb_count < limit_high
    |=> phase_restart);

  // DIODE EMULATION
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    phase_diode |-> switching && (ref_soft_start || tb_count == count_t'(1)));

  // The compensator's flag announces the mode of the next period exactly.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    phase_comp_light |-> switching && !ref_soft_start && tb_count == count_t'(1));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_period_start && !ref_soft_start |=> light == $past(phase_comp_light));

  // Exit takes no dwell. The level is compared with DIODE_EXIT of the clock
  // before.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_period_start && light && (level > $signed({3'b000, $past(diode_exit)})) |=> !light);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_period_start && light && light_ontime |=> !light);

  // RESUME ON-TIME
  // R * P * 4 / Vin of the evaluation clock lands 28 clocks later. An
  // evaluation before that, at a restart, drops it, except in its last
  // clock, where it still lands.
  localparam int unsigned ResumeClocks = 28;

  logic resume_pending_q;
  logic [4:0] resume_age_q;
  ontime_t resume_want_q;
  logic resume_land_q;
  ontime_t resume_land_want_q;

  function automatic ontime_t resume_formula(input ref_t reference, input tick_t period,
                                             input logic [SAdcW-1:0] vin);
    longint quotient;
    if (vin == '0) return '0;
    quotient = (longint'(reference) * longint'(period) * 4) / longint'(vin);
    return (quotient > longint'(2 ** OnTimeW - 1)) ? '1 : ontime_t'(quotient);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_pending_q <= 1'b0;
      resume_age_q <= '0;
      resume_want_q <= '0;
      resume_land_q <= 1'b0;
      resume_land_want_q <= '0;
    end else begin
      resume_land_q <= resume_pending_q && (resume_age_q == 5'(ResumeClocks - 1));
      resume_land_want_q <= resume_want_q;
      if (evaluate) begin
        resume_pending_q <= 1'b1;
        resume_age_q <= 5'd1;
        resume_want_q <= resume_formula(ref_phase_reference, cfg_period, sense_phase_vin);
      end else if (resume_pending_q) begin
        resume_pending_q <= resume_age_q != 5'(ResumeClocks - 1);
        resume_age_q <= resume_age_q + 5'd1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    resume_land_q |-> phase_comp_resume == resume_land_want_q);

  // The clock after a reset compares with a value sampled in reset
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    $past(rst_n) && $changed(phase_comp_resume) |-> resume_land_q);

endmodule

bind wv_phase wv_phase_chk u_phase_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .auto_count          (cfg_phase.auto_count),
    .undershoot_add      (cfg_phase.undershoot_add),
    .switching           (switching),
    .ref_soft_start      (ref_soft_start),
    .evaluate            (evaluate_q),
    .limit_low           (limit_low),
    .limit_high          (limit_high),
    .target              (target_q),
    .tb_count            (tb_count),
    .nlt_phase_undershoot(nlt_phase_undershoot),
    .phase_restart       (phase_restart),
    .phase_diode         (phase_diode),
    .tb_period_start     (tb_period_start),
    .light               (light_q),
    .level               (phase_level),
    .diode_exit          (cfg_phase.diode_exit),
    .light_ontime        (light_ontime_q),
    .phase_comp_light    (phase_comp_light),
    .phase_count         (phase_count),
    .cfg_period          (cfg_period),
    .ref_phase_reference (ref_phase_reference),
    .sense_phase_vin     (sense_phase_vin),
    .phase_comp_resume   (phase_comp_resume)
);
