// Sense front end: V, I and slow-channel sampling and trim.
module wv_sense
  import wv_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // The shared configuration carries every unit's fields and this unit
    // reads only its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       run,
    input  logic                                       regs_apply_req,
    output logic                                       sense_tb_apply_arm,
    output count_t                                     sense_tb_apply_count,
    output logic                                       sense_tb_apply_full,
    input  logic                                       phase_sense_follow,
    input  logic                                       phase_sense_diode,
    input  logic       [DiodeDropW-1:0]                regs_sense_diode_drop,
    input  logic                                       phase_sense_restart,
    output logic                                       sense_epoch,
    input  logic       [ NumPhases-1:0]                dpwm_sense_on_edge,
    input  tick_t                                      tb_tick,
    input  phase_t                                     tb_subcycle,
    input  logic                                       tb_sub_start,
    input  logic                                       tb_period_start,
    input  tick_t                                      tb_period,
    input  count_t                                     tb_count,
    input  count_t                                     tb_edges_count_next,
    input  phase_t                                     tb_edges_row_next,
    input  count_t                                     tb_current_count,
    input  count_t                                     tb_light_count,
    input  tick_t      [ NumPhases-1:0][NumPhases-1:0] tb_starts,
    input  edge_t      [ NumPhases-1:0]                dpwm_sense_pending,
    input  edge_t      [ NumPhases-1:0]                dpwm_sense_active,
    input  tick_t      [ NumPhases-1:0]                dpwm_sense_last_ontime,
    input  logic       [ NumPhases-1:0]                dpwm_sense_last_shaped,
    input  logic       [    ScaleW-1:0]                cal_sense_scale,
    input  logic                                       learn_freeze,
    output logic                                       vadc_req,
    input  logic                                       vadc_strobe,
    input  logic                                       vadc_valid,
    input  logic       [     VAdcW-1:0]                vadc_data,
    output logic                                       iadc_req,
    output phase_t                                     iadc_req_phase,
    input  logic                                       iadc_strobe,
    input  logic                                       iadc_valid,
    input  phase_t                                     iadc_phase,
    input  logic       [     IAdcW-1:0]                iadc_data,
    output logic                                       sadc_req,
    output logic                                       sadc_req_channel,
    input  logic                                       sadc_strobe,
    input  logic                                       sadc_valid,
    input  logic                                       sadc_channel,
    input  logic       [     SAdcW-1:0]                sadc_data,
    output vtok_t                                      sense_comp_vtok,
    output cur_t       [ NumPhases-1:0]                sense_phase_current,
    output cur_total_t                                 sense_total_current,
    output logic                                       sense_current_update,
    output cur_t                                       sense_light_current,
    output logic                                       sense_light_update,
    output logic       [     SAdcW-1:0]                sense_vin,
    output logic       [     SAdcW-1:0]                sense_temp,
    output logic       [          15:0]                sense_v_unblanked,
    output logic       [          15:0]                sense_v_unexpected,
    output logic       [          15:0]                sense_v_missed,
    output logic       [          15:0]                sense_i_unblanked,
    output logic                                       sense_fault
);

  localparam int unsigned Past = 7;
  localparam int unsigned Ahead = 23;

  // EDGE MAP
  logic [Past+Ahead:0] edge_map;

  wv_sense_edges #(
      .Past (Past),
      .Ahead(Ahead)
  ) u_edges (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .period            (tb_period),
      .tb_tick           (tb_tick),
      .tb_subcycle       (tb_subcycle),
      .tb_sub_start      (tb_sub_start),
      .tb_count_next     (tb_edges_count_next),
      .tb_row_next       (tb_edges_row_next),
      .tb_starts         (tb_starts),
      .dpwm_sense_pending(dpwm_sense_pending),
      .dpwm_sense_active (dpwm_sense_active),
      .edge_map          (edge_map)
  );

  // V REQUESTS
  logic sched_copy;
  logic pair_idle_next;
  tag_t sched_tag;
  logic [LeadW-1:0] sched_lead;
  logic [3:0] sched_close_limit;

  wv_sense_vsched #(
      .Past (Past),
      .Ahead(Ahead)
  ) u_vsched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (run),
      .regs_apply_req      (regs_apply_req),
      .cfg_count           (cfg.count),
      .phase_follow        (phase_sense_follow),
      .phase_restart       (phase_sense_restart),
      .sense_epoch         (sense_epoch),
      .cfg_period          (tb_period),
      .cfg_v_lead          (cfg.v_lead),
      .cfg_v_blank         (cfg.v_blank),
      .cfg_ripple_steps    (cfg.ripple_steps),
      .cfg_v_latency       (cfg.v_latency),
      .tb_period_start     (tb_period_start),
      .tb_count            (tb_count),
      .tb_starts           (tb_starts),
      .edge_map            (edge_map),
      .pair_idle_next      (pair_idle_next),
      .sched_copy          (sched_copy),
      .vadc_req            (vadc_req),
      .sched_tag           (sched_tag),
      .sched_lead          (sched_lead),
      .sched_close_limit   (sched_close_limit),
      .sense_tb_apply_arm  (sense_tb_apply_arm),
      .sense_tb_apply_count(sense_tb_apply_count),
      .sense_tb_apply_full (sense_tb_apply_full),
      .v_unblanked         (sense_v_unblanked)
  );

  // PAIRING
  logic launch;
  tag_t launch_tag;
  logic [VAdcW-1:0] launch_data;
  logic hold_overrun;

  wv_sense_vpair u_vpair (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_copy         (sched_copy),
      .cfg_v_latency    (cfg.v_latency),
      .cfg_v_timeout    (cfg.v_timeout),
      .cfg_v_miss_limit (cfg.v_miss_limit),
      .vadc_req         (vadc_req),
      .sched_tag        (sched_tag),
      .sched_lead       (sched_lead),
      .sched_close_limit(sched_close_limit),
      .vadc_strobe      (vadc_strobe),
      .vadc_valid       (vadc_valid),
      .vadc_data        (vadc_data),
      .pair_idle_next   (pair_idle_next),
      .launch           (launch),
      .launch_tag       (launch_tag),
      .launch_data      (launch_data),
      .hold_overrun     (hold_overrun),
      .v_unexpected     (sense_v_unexpected),
      .v_missed         (sense_v_missed),
      .sense_fault      (sense_fault)
  );

  // V TRIM
  wv_sense_vtrim u_vtrim (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .cfg_v_offset     (cfg.v_offset),
      .cfg_v_gain       (cfg.v_gain),
      .cfg_ripple_steps (cfg.ripple_steps),
      .cfg_ripple_shift (cfg.ripple_shift),
      .cfg_ripple_enable(cfg.ripple_enable),
      .learn_freeze     (learn_freeze),
      .launch           (launch),
      .launch_tag       (launch_tag),
      .launch_data      (launch_data),
      .sense_comp_vtok  (sense_comp_vtok)
  );

  // SLOPES
  logic [  SlopeW-1:0] slope_on;
  logic [  SlopeW-1:0] slope_vin;
  logic [TapTimeW-1:0] tap_time;

  wv_sense_slope u_slope (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_copy       (sched_copy),
      .cfg_i_slope    (cfg.i_slope),
      .sense_vin      (sense_vin),
      .sense_comp_vtok(sense_comp_vtok),
      .cal_sense_scale(cal_sense_scale),
      .slope_on       (slope_on),
      .slope_vin      (slope_vin),
      .tap_time       (tap_time)
  );

  // CURRENT
  logic [NumPhases-1:0] request_due;
  logic [NumPhases-1:0] request_waiting;
  cur_total_t midpoint_total;
  logic midpoint_update;
  cur_t light_sample;
  logic light_round;

  wv_sense_isample #(
      .Past (Past),
      .Ahead(Ahead)
  ) u_isample (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .run                   (run),
      .cfg_copy              (sched_copy),
      .cfg_i_blank           (cfg.i_blank),
      .cfg_min_off           (cfg.min_off),
      .cfg_i_offset          (cfg.i_offset),
      .cfg_i_gain            (cfg.i_gain),
      .tb_sub_start          (tb_sub_start),
      .tb_count              (tb_current_count),
      .tb_period             (tb_period),
      .dpwm_sense_on_edge    (dpwm_sense_on_edge),
      .dpwm_sense_active     (dpwm_sense_active),
      .dpwm_sense_last_ontime(dpwm_sense_last_ontime),
      .dpwm_sense_last_shaped(dpwm_sense_last_shaped),
      .edge_map              (edge_map),
      .slope_on              (slope_on),
      .slope_vin             (slope_vin),
      .tap_time              (tap_time),
      .iadc_req              (iadc_req),
      .iadc_req_phase        (iadc_req_phase),
      .iadc_strobe           (iadc_strobe),
      .iadc_valid            (iadc_valid),
      .iadc_phase            (iadc_phase),
      .iadc_data             (iadc_data),
      .sense_phase_current   (sense_phase_current),
      .sense_total_current   (midpoint_total),
      .sense_current_update  (midpoint_update),
      .isample_light_sample  (light_sample),
      .isample_light_round   (light_round),
      .i_unblanked           (sense_i_unblanked),
      .request_due           (request_due),
      .request_waiting       (request_waiting)
  );

  // LIGHT LOAD
  logic light_total_q;

  wv_sense_light u_light (
      .clk                  (clk),
      .rst_n                (rst_n),
      .run                  (run),
      .dpwm_sense_on_edge   (dpwm_sense_on_edge[0]),
      .phase_sense_diode    (phase_sense_diode),
      .dpwm_sense_active    (dpwm_sense_active[0]),
      .sense_phase_current  (light_sample),
      .isample_light_round  (light_round),
      .sense_vin            (sense_vin),
      .regs_sense_diode_drop(regs_sense_diode_drop),
      .sense_comp_vtok      (sense_comp_vtok),
      .sense_light_current  (sense_light_current),
      .sense_light_update   (sense_light_update)
  );

  // In diode emulation at one phase the rebuilt average stands for the total.
  // The select is registered, one clock behind the mode, because the diode
  // flag is a decode in the phase manager and would otherwise pass through
  // this unit to its outputs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      light_total_q <= 1'b0;
    end else begin
      light_total_q <= phase_sense_diode && (tb_light_count == count_t'(1));
    end
  end

  assign sense_total_current  = light_total_q ? cur_total_t'(sense_light_current) : midpoint_total;
  assign sense_current_update = light_total_q ? sense_light_update : midpoint_update;

  // SLOW CHANNEL
  wv_sense_slow u_slow (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_copy         (sched_copy),
      .cfg_slow_avg_log2(cfg.slow_avg_log2),
      .sadc_req         (sadc_req),
      .sadc_req_channel (sadc_req_channel),
      .sadc_strobe      (sadc_strobe),
      .sadc_valid       (sadc_valid),
      .sadc_channel     (sadc_channel),
      .sadc_data        (sadc_data),
      .sense_vin        (sense_vin),
      .sense_temp       (sense_temp)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker reads these
  logic unused_checker;
  assign unused_checker = ^{hold_overrun, request_due, request_waiting};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
