// Eight-phase voltage-regulator controller, top level.
module wv_top
  import wv_pkg::*;
  import wv_phase_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             presetn,
    // APB4
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic [           11:0]           paddr,
    input  logic [           31:0]           pwdata,
    input  logic [            3:0]           pstrb,
    input  logic [            2:0]           pprot,
    output logic [           31:0]           prdata,
    output logic                             pready,
    output logic                             pslverr,
    // V ADC
    output logic                             vadc_req,
    input  logic                             vadc_strobe,
    input  logic                             vadc_valid,
    input  logic [      VAdcW-1:0]           vadc_data,
    // I ADC
    output logic                             iadc_req,
    output logic [     PhaseW-1:0]           iadc_req_phase,
    input  logic                             iadc_strobe,
    input  logic                             iadc_valid,
    input  logic [     PhaseW-1:0]           iadc_phase,
    input  logic [      IAdcW-1:0]           iadc_data,
    // slow ADC
    output logic                             sadc_req,
    output logic                             sadc_req_channel,
    input  logic                             sadc_strobe,
    input  logic                             sadc_valid,
    input  logic                             sadc_channel,
    input  logic [      SAdcW-1:0]           sadc_data,
    // fast command
    input  logic                             cmd_valid,
    output logic                             cmd_ready,
    input  logic [TargetCodeW-1:0]           cmd_target,
    input  logic [      SlewW-1:0]           cmd_slew,
    // power stages
    input  logic [  NumPhases-1:0]           stage_fault_n,
    output logic [  NumPhases-1:0]           pwm,
    output logic [  NumPhases-1:0]           pwm_oe,
    output logic [  NumPhases-1:0]           stage_en,
    output logic [  NumPhases-1:0][TapW-1:0] fine_code,
    // delay-line calibration
    output logic                             ring_en,
    output logic [       TapW-1:0]           ring_code,
    input  logic                             ring_out,
    // status
    output logic                             power_good,
    output logic                             fault,
    output logic                             alert_n,
    output logic                             irq
);

  // RESETS
  logic rst_req;
  logic core_rst_n;
  logic apb_rst_n;
  logic dpwm_rst_safe;

  wv_reset_ctrl u_reset_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .dpwm_rst_safe(dpwm_rst_safe),
      .rst_req      (rst_req),
      .core_rst_n   (core_rst_n),
      .apb_rst_n    (apb_rst_n)
  );

  // REGISTERS
  cfg_t regs_cfg;
  logic regs_apply_req;
  logic tb_apply_done;
  logic ref_switching;
  status_t status;
  observe_t observe;
  regbus_t regs_ext_bus;
  regrsp_t [ExtSlots-1:0] regs_ext_rsp;
  logic [ExtIrqW-1:0] ext_regs_irq_set;

  wv_regs u_regs (
      .clk               (clk),
      .apb_rst_n         (apb_rst_n),
      .core_rst_n        (core_rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .regs_cfg          (regs_cfg),
      .regs_apply_req    (regs_apply_req),
      .tb_regs_apply_done(tb_apply_done),
      .switching         (ref_switching),
      .status            (status),
      .observe           (observe),
      .regs_irq          (irq),
      .regs_ext_bus      (regs_ext_bus),
      .regs_ext_rsp      (regs_ext_rsp),
      .ext_regs_irq_set  (ext_regs_irq_set)
  );

  // DELAY-LINE CALIBRATION
  cal_cfg_t regs_cal_cfg;
  cal_status_t cal_status;
  logic cal_reject_event;
  logic cal_stop_event;
  logic cal_valid;
  logic cal_prot_fault;
  logic cal_switch_ready;
  logic [ScaleW-1:0] cal_dist_scale;
  logic cal_dist_track;

  wv_regs_cal u_regs_cal (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .regs_ext_bus(regs_ext_bus),
      .regs_cal_rsp(regs_ext_rsp[SlotCal]),
      .regs_cal_cfg(regs_cal_cfg),
      .cal_status  (cal_status)
  );

  wv_cal u_cal (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg             (regs_cal_cfg),
      .ring_out        (ring_out),
      .ring_en         (ring_en),
      .ring_code       (ring_code),
      .cal_status      (cal_status),
      .cal_reject_event(cal_reject_event),
      .cal_stop_event  (cal_stop_event)
  );

  // With OVERRIDE set the distributor takes the staged SCALE at an apply.
  // No edge is placed from the clock high time, so the staged HIGH_TIME
  // drives nothing.
  assign cal_valid = cal_status.valid;
  assign cal_prot_fault = cal_status.fault;
  assign cal_switch_ready = cal_valid | regs_cal_cfg.reg_override;
  assign cal_dist_track = ~regs_cal_cfg.reg_override;
  assign cal_dist_scale = regs_cal_cfg.reg_override ? regs_cfg.scale : cal_status.scale;

  // Interrupt bits 9:8
  assign ext_regs_irq_set[1:0] = {cal_stop_event, cal_reject_event};

  // PHASE MANAGER
  // The transient path drives these
  logic nlt_phase_undershoot;
  logic nlt_force_on;
  phase_cfg_t cfg_phase;
  logic [DiodeDropW-1:0] regs_sense_diode_drop;
  phase_status_t phase_status;
  count_t phase_count;
  logic phase_follow;
  logic phase_restart;
  count_t phase_restart_count;
  logic phase_diode;
  logic phase_comp_light;
  ontime_t phase_comp_entry;
  ontime_t phase_comp_resume;
  ontime_t comp_phase_ontime;
  ref_t ref_comp_reference;
  logic [SAdcW-1:0] sense_vin;
  cur_total_t phase_level;
  logic phase_irq_count;
  logic phase_irq_diode;
  logic ref_soft_start;

  // TIME BASE
  tick_t tb_tick;
  phase_t tb_subcycle;
  logic tb_sub_start;
  logic tb_period_start;
  count_t tb_count;
  count_t [CountCopies-1:0] tb_count_copy;
  count_t tb_count_next;
  phase_t tb_row_next;
  cur_total_t sense_total_current;
  cur_t sense_light_current;
  cfg_t phase_cfg;  // configuration with the manager's N
  logic sense_epoch;

  wv_regs_phase u_regs_phase (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .regs_ext_bus         (regs_ext_bus),
      .regs_ext_rsp         (regs_ext_rsp[SlotPhase]),
      .cfg_phase            (cfg_phase),
      .regs_sense_diode_drop(regs_sense_diode_drop),
      .phase_status         (phase_status)
  );

  wv_phase u_phase (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .cfg_phase           (cfg_phase),
      .cfg_count           (regs_cfg.count),
      .cfg_populated       (regs_cfg.populated),
      .cfg_period          (regs_cfg.period),
      .switching           (ref_switching),
      .ref_soft_start      (ref_soft_start),
      .tb_period_start     (tb_period_start),
      .tb_apply_done       (tb_apply_done),
      .tb_count            (tb_count_copy[CopyPhase]),
      .tb_light_count      (tb_count_copy[CopyPhaseLight]),
      .sense_total_current (sense_total_current),
      .nlt_phase_undershoot(nlt_phase_undershoot),
      .nlt_force_on        (nlt_force_on),
      .comp_phase_ontime   (comp_phase_ontime),
      .ref_phase_reference (ref_comp_reference),
      .sense_phase_vin     (sense_vin),
      .phase_count         (phase_count),
      .phase_follow        (phase_follow),
      .phase_restart       (phase_restart),
      .phase_restart_count (phase_restart_count),
      .phase_diode         (phase_diode),
      .phase_comp_light    (phase_comp_light),
      .phase_comp_entry    (phase_comp_entry),
      .phase_comp_resume   (phase_comp_resume),
      .phase_level         (phase_level),
      .phase_target        (phase_status.target),
      .phase_adds          (phase_status.adds),
      .phase_sheds         (phase_status.sheds),
      .phase_restarts      (phase_status.restarts),
      .phase_diode_entries (phase_status.diode_entries),
      .phase_irq_count     (phase_irq_count),
      .phase_irq_diode     (phase_irq_diode)
  );

  always_comb begin
    phase_cfg       = regs_cfg;
    phase_cfg.count = phase_count;
  end

  assign phase_status.count = tb_count;
  assign phase_status.diode = phase_diode;
  assign phase_status.level = phase_level;
  assign phase_status.light_current = sense_light_current;
  assign phase_status.light_ontime = phase_comp_entry;

  // Interrupt bits 13:12
  assign ext_regs_irq_set[5:4] = {phase_irq_diode, phase_irq_count};

  // TIME BASE
  logic run;
  logic sense_tb_apply_arm;
  count_t sense_tb_apply_count;
  logic sense_tb_apply_full;
  tick_t [NumPhases-1:0][NumPhases-1:0] tb_starts;
  logic tb_ready;
  tick_t tb_period;

  // Switching enable is a direct control bit, not a staged field. It waits
  // for the first calibration unless software overrides the measured values.
  logic switch_enable;
  logic prot_stop;

  assign switch_enable = regs_cfg.enable & cal_switch_ready & ~prot_stop;
  assign run = switch_enable & tb_ready;

  wv_timebase u_timebase (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .enable                (switch_enable),
      .period                (regs_cfg.period),
      .count                 (phase_count),
      .sense_tb_apply_arm    (sense_tb_apply_arm),
      .sense_tb_apply_count  (sense_tb_apply_count),
      .sense_tb_apply_full   (sense_tb_apply_full),
      .phase_tb_restart      (phase_restart),
      .phase_tb_restart_count(phase_restart_count),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count),
      .tb_count_copy         (tb_count_copy),
      .tb_count_next         (tb_count_next),
      .tb_row_next           (tb_row_next),
      .tb_starts             (tb_starts),
      .tb_ready              (tb_ready),
      .tb_apply_done         (tb_apply_done),
      .tb_period             (tb_period)
  );

  // SENSE FRONT END
  edge_t [NumPhases-1:0] dpwm_sense_pending;
  edge_t [NumPhases-1:0] dpwm_sense_active;
  tick_t [NumPhases-1:0] dpwm_sense_last_ontime;
  logic [NumPhases-1:0] dpwm_sense_last_shaped;
  logic ref_ramping;
  vtok_t sense_nlt_vtok;
  logic nlt_active;
  cur_t [NumPhases-1:0] sense_phase_current;
  logic sense_current_update;
  logic sense_light_update;
  logic [NumPhases-1:0] dpwm_sense_on_edge;
  logic [SAdcW-1:0] sense_temp;

  wv_sense u_sense (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cfg                   (phase_cfg),
      .run                   (run),
      .regs_apply_req        (regs_apply_req),
      .sense_tb_apply_arm    (sense_tb_apply_arm),
      .sense_tb_apply_count  (sense_tb_apply_count),
      .sense_tb_apply_full   (sense_tb_apply_full),
      .phase_sense_follow    (phase_follow),
      .phase_sense_diode     (phase_diode),
      .regs_sense_diode_drop (regs_sense_diode_drop),
      .phase_sense_restart   (phase_restart),
      .sense_epoch           (sense_epoch),
      .dpwm_sense_on_edge    (dpwm_sense_on_edge),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_period             (tb_period),
      .tb_count              (tb_count_copy[CopySense]),
      .tb_edges_count_next   (tb_count_next),
      .tb_edges_row_next     (tb_row_next),
      .tb_current_count      (tb_count_copy[CopyCurrent]),
      .tb_light_count        (tb_count_copy[CopyLight]),
      .tb_starts             (tb_starts),
      .dpwm_sense_pending    (dpwm_sense_pending),
      .dpwm_sense_active     (dpwm_sense_active),
      .dpwm_sense_last_ontime(dpwm_sense_last_ontime),
      .dpwm_sense_last_shaped(dpwm_sense_last_shaped),
      .cal_sense_scale       (cal_dist_scale),
      .learn_freeze          (ref_ramping | ref_soft_start | nlt_active),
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
      .sense_comp_vtok       (sense_nlt_vtok),
      .sense_phase_current   (sense_phase_current),
      .sense_total_current   (sense_total_current),
      .sense_current_update  (sense_current_update),
      .sense_light_current   (sense_light_current),
      .sense_light_update    (sense_light_update),
      .sense_vin             (sense_vin),
      .sense_temp            (sense_temp),
      .sense_v_unblanked     (status.v_unblanked),
      .sense_v_unexpected    (status.v_unexpected),
      .sense_v_missed        (status.v_missed),
      .sense_i_unblanked     (status.i_unblanked),
      .sense_fault           (status.sense_fault)
  );

  // REFERENCE
  logic ref_comp_preset;
  ontime_t ref_comp_preset_value;
  logic ref_comb_start;
  ontime_t ref_comb_start_value;
  logic ref_settled;
  logic ref_prot_ramp_down;
  logic prot_ref_rest;

  wv_ref u_ref (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .cfg                     (regs_cfg),
      .tb_apply_done           (tb_apply_done),
      .run                     (run),
      .prot_ref_rest           (prot_ref_rest),
      .rst_req                 (rst_req),
      .cmd_valid               (cmd_valid),
      .cmd_ready               (cmd_ready),
      .cmd_target              (cmd_target),
      .cmd_slew                (cmd_slew),
      .sense_ref_vtok          (sense_nlt_vtok),
      .sense_ref_vin           (sense_vin),
      .sense_ref_current       (sense_total_current),
      .sense_ref_current_update(sense_current_update),
      .ref_comp_reference      (ref_comp_reference),
      .ref_comp_preset         (ref_comp_preset),
      .ref_comp_preset_value   (ref_comp_preset_value),
      .ref_comb_start          (ref_comb_start),
      .ref_comb_start_value    (ref_comb_start_value),
      .ref_switching           (ref_switching),
      .ref_soft_start          (ref_soft_start),
      .ref_ramping             (ref_ramping),
      .ref_prot_ramp_down      (ref_prot_ramp_down),
      .ref_settled             (ref_settled),
      .ref_target_clamped      (status.target_clamped)
  );

  // TRANSIENT PATH
  // The hold bit is set on the token in the clock it leaves the sense unit,
  // so the path adds no clock to the loop.
  nlt_cfg_t regs_nlt_cfg;
  vtok_t sense_comp_vtok;
  logic nlt_token_hold;
  logic nlt_over;
  logic nlt_lockout;
  logic nlt_force_off;
  logic nlt_bal_hold;
  logic [NltCountW-1:0] nlt_under_events;
  logic [NltCountW-1:0] nlt_over_events;
  logic [NltCountW-1:0] nlt_timeouts;

  wv_nlt u_nlt (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .regs_nlt_cfg        (regs_nlt_cfg),
      .switching           (ref_switching),
      .soft_start          (ref_soft_start),
      .sense_nlt_vtok      (sense_nlt_vtok),
      .ref_nlt_reference   (ref_comp_reference),
      .nlt_token_hold      (nlt_token_hold),
      .nlt_active          (nlt_active),
      .nlt_over            (nlt_over),
      .nlt_lockout         (nlt_lockout),
      .nlt_force_on        (nlt_force_on),
      .nlt_force_off       (nlt_force_off),
      .nlt_phase_undershoot(nlt_phase_undershoot),
      .nlt_bal_hold        (nlt_bal_hold),
      .nlt_under_events    (nlt_under_events),
      .nlt_over_events     (nlt_over_events),
      .nlt_timeouts        (nlt_timeouts),
      .nlt_irq_set         (ext_regs_irq_set[3:2])
  );

  wv_regs_nlt u_regs_nlt (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs_ext_bus    (regs_ext_bus),
      .nlt_under_active(nlt_force_on),
      .nlt_over_active (nlt_force_off),
      .nlt_lockout     (nlt_lockout),
      .nlt_under_events(nlt_under_events),
      .nlt_over_events (nlt_over_events),
      .nlt_timeouts    (nlt_timeouts),
      .regs_nlt_cfg    (regs_nlt_cfg),
      .regs_nlt_rsp    (regs_ext_rsp[SlotNlt])
  );

  always_comb begin
    sense_comp_vtok          = sense_nlt_vtok;
    sense_comp_vtok.tag.hold = sense_nlt_vtok.tag.hold | nlt_token_hold;
  end

  // COMPENSATOR
  utok_t comp_comb_utok;
  logic  dist_comp_saturated;
  logic  bal_comp_hold;

  assign comp_phase_ontime = comp_comb_utok.ontime;

  wv_comp u_comp (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .cfg                  (regs_cfg),
      .sense_comp_vtok      (sense_comp_vtok),
      .ref_comp_reference   (ref_comp_reference),
      .ref_comp_preset      (ref_comp_preset),
      .ref_comp_preset_value(ref_comp_preset_value),
      .dist_comp_saturated  (dist_comp_saturated | bal_comp_hold),
      .switching            (ref_switching),
      .cfg_light            (cfg_phase.light_bank),
      .phase_comp_light     (phase_comp_light),
      .phase_comp_entry     (phase_comp_entry),
      .phase_comp_resume    (phase_comp_resume),
      .comp_comb_utok       (comp_comb_utok)
  );

  // COMB
  ctok_t comb_dist_ctok;
  residue_t dist_comb_residue;

  wv_comb u_comb (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .run                 (run),
      .comp_comb_utok      (comp_comb_utok),
      .ref_comb_start      (ref_comb_start),
      .ref_comb_start_value(ref_comb_start_value),
      .dist_comb_residue   (dist_comb_residue),
      .comb_dist_ctok      (comb_dist_ctok)
  );

  // ACTIVE BALANCE
  trim_t [NumPhases-1:0] bal_dist_trim;
  logic  [NumPhases-1:0] bal_dpwm_cut;
  logic  [NumPhases-1:0] bal_prot_limit;

  wv_bal u_bal (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .switching        (ref_switching),
      .tb_period_start  (tb_period_start),
      .tb_count         (tb_count),
      .sense_bal_current(sense_phase_current),
      .iadc_strobe      (iadc_strobe),
      .iadc_valid       (iadc_valid),
      .iadc_phase       (iadc_phase),
      .comp_bal_utok    (comp_comb_utok),
      .nlt_bal_hold     (nlt_bal_hold),
      .regs_bal_bus     (regs_ext_bus),
      .bal_regs_rsp     (regs_ext_rsp[SlotBal]),
      .bal_regs_irq     (ext_regs_irq_set[7:6]),
      .bal_dist_trim    (bal_dist_trim),
      .bal_dpwm_cut     (bal_dpwm_cut),
      .bal_prot_limit   (bal_prot_limit),
      .bal_comp_hold    (bal_comp_hold)
  );

  // DISTRIBUTOR
  plan_t dist_dpwm_plan;
  plan_t dist_dpwm_plan_kept;
  logic dist_dpwm_forced;
  logic [NumPhases-1:0] dpwm_dist_high;

  // The first token of a restarted grid restarts the distributor. It is
  // seen at the comb input, two clocks ahead, so the comb adds no residue of
  // the old grid to it.
  logic utok_epoch_q;
  logic dist_restart;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      utok_epoch_q <= 1'b0;
    end else if (comp_comb_utok.valid) begin
      utok_epoch_q <= comp_comb_utok.tag.epoch;
    end
  end

  assign dist_restart = comp_comb_utok.valid && (comp_comb_utok.tag.epoch != utok_epoch_q);

  // Plans of tokens requested before a restart never reach the output stage
  always_comb begin
    dist_dpwm_plan_kept       = dist_dpwm_plan;
    dist_dpwm_plan_kept.valid = dist_dpwm_plan.valid && (dist_dpwm_plan.tag.epoch == sense_epoch);
  end

  wv_dist u_dist (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .cfg                (regs_cfg),
      .switching          (ref_switching),
      .restart            (dist_restart),
      .comb_dist_ctok     (comb_dist_ctok),
      .bal_dist_trim      (bal_dist_trim),
      .nlt_dist_force_on  (nlt_force_on),
      .nlt_dist_force_off (nlt_force_off),
      .dpwm_dist_high     (dpwm_dist_high),
      .cal_dist_scale     (cal_dist_scale),
      .cal_dist_track     (cal_dist_track),
      .dist_dpwm_plan     (dist_dpwm_plan),
      .dist_dpwm_forced   (dist_dpwm_forced),
      .dist_comb_residue  (dist_comb_residue),
      .dist_comp_saturated(dist_comp_saturated),
      .dist_residue_error (status.residue_error),
      .dist_residue_errors(status.residue_errors)
  );

  // DPWM
  logic dpwm_edge_write;
  logic prot_dpwm_stop;
  logic prot_dpwm_low;
  logic prot_dpwm_block;
  logic dpwm_prot_safe;

  wv_dpwm u_dpwm (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cfg                   (regs_cfg),
      .switching             (ref_switching),
      .rst_req               (rst_req),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count_copy[CopyDpwm]),
      .tb_apply_done         (tb_apply_done),
      .dist_dpwm_plan        (dist_dpwm_plan_kept),
      .dist_dpwm_forced      (dist_dpwm_forced),
      .bal_dpwm_cut          (bal_dpwm_cut),
      .nlt_dpwm_force_on     (nlt_force_on),
      .nlt_dpwm_force_off    (nlt_force_off),
      .phase_dpwm_diode      (phase_diode),
      .phase_dpwm_restart    (phase_restart),
      .prot_dpwm_stop        (prot_dpwm_stop),
      .prot_dpwm_low         (prot_dpwm_low),
      .prot_dpwm_block       (prot_dpwm_block),
      .dpwm_sense_pending    (dpwm_sense_pending),
      .dpwm_sense_active     (dpwm_sense_active),
      .dpwm_sense_last_ontime(dpwm_sense_last_ontime),
      .dpwm_sense_last_shaped(dpwm_sense_last_shaped),
      .dpwm_edge_write       (dpwm_edge_write),
      .dpwm_sense_on_edge    (dpwm_sense_on_edge),
      .dpwm_rst_safe         (dpwm_rst_safe),
      .dpwm_prot_safe        (dpwm_prot_safe),
      .dpwm_guard_corrections(status.guard_corrections),
      .dpwm_late_plans       (status.late_plans),
      .dpwm_dist_high        (dpwm_dist_high),
      .pwm                   (pwm),
      .pwm_oe                (pwm_oe),
      .stage_en              (stage_en),
      .fine_code             (fine_code)
  );

  // PROTECTION
  prot_fault_e prot_fault_kind;
  phase_t prot_fault_phase;
  logic prot_telem_fault;
  logic prot_telem_warning;

  wv_prot u_prot (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .regs_ext_bus            (regs_ext_bus),
      .prot_regs_rsp           (regs_ext_rsp[SlotProt]),
      .log_regs_rsp            (regs_ext_rsp[SlotFaultLog]),
      .prot_regs_irq           (ext_regs_irq_set[15:8]),
      .regs_enable             (regs_cfg.enable),
      .switching               (ref_switching),
      .ref_soft_start          (ref_soft_start),
      .ref_settled             (ref_settled),
      .ref_prot_ramp_down      (ref_prot_ramp_down),
      .sense_prot_vtok         (sense_nlt_vtok),
      .ref_prot_reference      (ref_comp_reference),
      .sense_prot_phase_current(sense_phase_current),
      .sense_prot_total_current(sense_total_current),
      .tb_count                (tb_count),
      .tb_period_start         (tb_period_start),
      .bal_prot_limit          (bal_prot_limit),
      .iadc_strobe             (iadc_strobe),
      .iadc_valid              (iadc_valid),
      .iadc_phase              (iadc_phase),
      .sense_prot_vin          (sense_vin),
      .sense_prot_temp         (sense_temp),
      .sense_fault             (status.sense_fault),
      .residue_error           (status.residue_error),
      .cal_prot_fault          (cal_prot_fault),
      .stage_fault_n           (stage_fault_n),
      .dpwm_prot_safe          (dpwm_prot_safe),
      .prot_stop               (prot_stop),
      .prot_dpwm_stop          (prot_dpwm_stop),
      .prot_dpwm_low           (prot_dpwm_low),
      .prot_dpwm_block         (prot_dpwm_block),
      .prot_fault_kind         (prot_fault_kind),
      .prot_fault_phase        (prot_fault_phase),
      .prot_telem_fault        (prot_telem_fault),
      .prot_ref_rest           (prot_ref_rest),
      .prot_telem_warning      (prot_telem_warning),
      .fault                   (fault),
      .alert_n                 (alert_n)
  );

  // OBSERVED VALUES
  volt_t   observe_volt_q;
  ontime_t observe_ontime_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      observe_volt_q <= '0;
    end else if (sense_comp_vtok.valid && sense_comp_vtok.tag.sample_ok) begin
      observe_volt_q <= sense_comp_vtok.volt;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      observe_ontime_q <= '0;
    end else if (comp_comb_utok.valid) begin
      observe_ontime_q <= comp_comb_utok.ontime;
    end
  end

  assign observe.volt      = observe_volt_q;
  assign observe.ontime    = observe_ontime_q;
  assign observe.ref_value = ref_comp_reference;
  assign observe.current   = sense_total_current;
  assign observe.vin       = sense_vin;
  assign observe.temp      = sense_temp;

  // RESIDUE reads the residue as the comb adds it, so zero while run is low
  assign observe.residue   = run ? dist_comb_residue : '0;

  // TELEMETRY
  wv_telem u_telem (
      .clk                       (clk),
      .rst_n                     (core_rst_n),
      .regs_ext_bus              (regs_ext_bus),
      .regs_telem_rsp            (regs_ext_rsp[SlotTelem]),
      .telem_regs_irq            (ext_regs_irq_set[23:16]),
      .sense_telem_vtok          (sense_nlt_vtok),
      .sense_telem_current       (sense_total_current),
      .sense_telem_current_update(sense_current_update),
      .ref_telem_reference       (ref_comp_reference),
      .ref_switching             (ref_switching),
      .ref_soft_start            (ref_soft_start),
      .prot_telem_fault          (prot_telem_fault),
      .power_good                (power_good)
  );

  // SPARE WINDOW
  assign regs_ext_rsp[SlotSpare] = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // prot_telem_warning, prot_fault_kind, prot_fault_phase: not read by
  // telemetry in this build
  // nlt_over: testbench
  // ref_settled: observation point, power-good now comes from telemetry
  // dpwm_edge_write, sense_light_update: observation points for the testbench
  logic unused_inputs;
  assign unused_inputs = ^{prot_telem_warning, prot_fault_kind, prot_fault_phase,
                           dpwm_edge_write, regs_ext_bus, nlt_over, sense_light_update,
                           ref_settled};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
