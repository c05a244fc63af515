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
    input count_t                 phase_count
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

  // Exit takes no dwell.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_period_start && light && (level > $signed({3'b000, diode_exit})) |=> !light);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_period_start && light && light_ontime |=> !light);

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
    .phase_count         (phase_count)
);
