// Cover points of the test plan, bound to wv_top.
module wv_cover_chk
  import wv_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              core_rst_n,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic        [             11:0]   paddr,
    input logic        [             31:0]   pwdata,
    input logic        [              3:0]   pstrb,
    input logic                              pready,
    input logic                              pslverr,
    input logic        [    NumPhases-1:0]   pwm,
    input logic        [    NumPhases-1:0]   pwm_oe,
    input logic                              ref_switching,
    input logic                              ref_ramping,
    input logic                              ref_soft_start,
    input count_t                            tb_count,
    input tick_t                             tb_period,
    input logic                              tb_sub_start,
    input logic                              tb_period_start,
    input ctok_t                             comb_dist_ctok,
    input residue_t                          dist_comb_residue,
    input edge_t       [    NumPhases-1:0]   dpwm_sense_active,
    input logic        [    NumPhases-1:0]   bal_dpwm_cut,
    input logic                              prot_stop,
    input logic        [    ProtKinds-1:0]   prot_event,
    input prot_cfg_t                         prot_cfg,
    input logic                              phase_diode,
    input logic                              phase_restart,
    input logic                              nlt_phase_undershoot,
    input logic                              nlt_force_on,
    input logic                              nlt_force_off,
    input nlt_cfg_t                          nlt_cfg,
    input logic                              cal_reject_event,
    input status_t                           status,
    input logic        [      ExtIrqW-1:0]   ext_regs_irq_set
);

  import "DPI-C" function real wvp_load();

  localparam real LoadStepAmps = 4.0;  // load change within one period taken as a step
  localparam int unsigned StepWindow = 64;  // periods after a step
  localparam int unsigned RestartWindow = 64;  // clocks from undershoot to restart
  localparam logic [11:0] AddrIrqStatus = 12'h00C;

  // Flops come up random, so nothing is counted before the first core reset.
  logic started;
  initial started = 1'b0;
  always @(posedge clk) if (!core_rst_n) started <= 1'b1;

  logic active;
  assign active = core_rst_n && started;

  // LOAD STEPS AND PHASE COUNT
  real load_last;
  int unsigned step_up_periods;
  int unsigned step_down_periods;
  count_t count_q;
  logic count_rise;
  logic count_fall;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      step_up_periods   <= 0;
      step_down_periods <= 0;
      load_last         <= wvp_load();
    end else if (tb_period_start) begin
      real load_now;
      load_now = wvp_load();
      if (load_now - load_last >= LoadStepAmps) step_up_periods <= StepWindow;
      else if (step_up_periods != 0) step_up_periods <= step_up_periods - 1;
      if (load_last - load_now >= LoadStepAmps) step_down_periods <= StepWindow;
      else if (step_down_periods != 0) step_down_periods <= step_down_periods - 1;
      load_last <= load_now;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= tb_count;
    end
  end

  assign count_rise = count_q != '0 && tb_count > count_q;
  assign count_fall = tb_count != '0 && tb_count < count_q;

  // CHAIN POSITIONS
  // A Mod phase that was On in the subcycle before continues a chain, and
  // any other Mod phase is the newest. The state before is taken at every
  // change of the active edge register.
  edge_t [NumPhases-1:0] active_q;
  phase_state_e [NumPhases-1:0] state_before;
  int unsigned sub_clocks;
  logic [NumPhases-1:0] high;
  logic [NumPhases-1:0] newest_mod;
  logic [NumPhases-1:0] chained_mod;
  logic [NumPhases-1:0] full_on;
  logic mid_subcycle;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      active_q     <= '0;
      state_before <= {NumPhases{PhOff}};
      sub_clocks   <= 0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        if (dpwm_sense_active[n] != active_q[n]) state_before[n] <= active_q[n].state;
      end
      active_q   <= dpwm_sense_active;
      sub_clocks <= tb_sub_start ? 0 : sub_clocks + 1;
    end
  end

  assign mid_subcycle = !tb_sub_start && sub_clocks >= 2;

  for (genvar n = 0; n < NumPhases; n++) begin : g_position
    assign high[n]        = pwm[n] && pwm_oe[n];
    assign newest_mod[n]  = dpwm_sense_active[n].state == PhMod && state_before[n] != PhOn;
    assign chained_mod[n] = dpwm_sense_active[n].state == PhMod && state_before[n] == PhOn;
    assign full_on[n]     = dpwm_sense_active[n].state == PhOn;
  end

  // TRANSIENT EVENT ENDS
  // An event that lasted max(MAX, 1) clocks ended at its time limit. A
  // shorter one that ended with switching on, no soft start and its
  // direction still enabled was ended by a sample inside its release level.
  int unsigned force_clocks;
  logic force_on_q;
  logic force_off_q;
  logic force_on_timed_out;
  logic force_on_released;
  logic force_off_timed_out;
  logic force_off_released;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      force_clocks <= 0;
      force_on_q   <= 1'b0;
      force_off_q  <= 1'b0;
    end else begin
      force_clocks <= (nlt_force_on || nlt_force_off) ? force_clocks + 1 : 0;
      force_on_q   <= nlt_force_on;
      force_off_q  <= nlt_force_off;
    end
  end

  function automatic logic [NltTimeW-1:0] at_least_one(logic [NltTimeW-1:0] ticks);
    return (ticks == '0) ? NltTimeW'(1) : ticks;
  endfunction

  assign force_on_timed_out = force_on_q && !nlt_force_on
      && force_clocks >= int'(at_least_one(nlt_cfg.under.max_ticks));
  assign force_on_released = force_on_q && !nlt_force_on && ref_switching && !ref_soft_start
      && nlt_cfg.under.enable && force_clocks < int'(at_least_one(nlt_cfg.under.max_ticks));
  assign force_off_timed_out = force_off_q && !nlt_force_off
      && force_clocks >= int'(at_least_one(nlt_cfg.over.max_ticks));
  assign force_off_released = force_off_q && !nlt_force_off && ref_switching && !ref_soft_start
      && nlt_cfg.over.enable && force_clocks < int'(at_least_one(nlt_cfg.over.max_ticks));

  // GRID RESTART AFTER UNDERSHOOT
  int unsigned since_undershoot;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      since_undershoot <= RestartWindow;
    end else if (nlt_phase_undershoot) begin
      since_undershoot <= 0;
    end else if (since_undershoot < RestartWindow) begin
      since_undershoot <= since_undershoot + 1;
    end
  end

  // INTERRUPT SET IN ITS CLEARING CLOCK
  // A write of 1 to an IRQ_STATUS bit acts on the edge that ends its access
  // phase, so a source that fires in that clock meets the clear.
  logic [31:0] irq_clear;
  logic [31:0] irq_set;
  logic [2:0] level_q;
  logic clear_write;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= {status.target_clamped, status.residue_error, status.sense_fault};
    end
  end

  assign clear_write = psel && penable && pready && pwrite && !pslverr && paddr == AddrIrqStatus;

  for (genvar bit_index = 0; bit_index < 32; bit_index++) begin : g_clear
    assign irq_clear[bit_index] = clear_write && pwdata[bit_index] && pstrb[bit_index/8];
  end

  assign irq_set[1:0]  = '0;  // apply logic, not seen from here
  assign irq_set[2]    = status.sense_fault && !level_q[0];
  assign irq_set[3]    = status.residue_error && !level_q[1];
  assign irq_set[4]    = status.target_clamped && !level_q[2];
  assign irq_set[7:5]  = '0;
  assign irq_set[31:8] = ext_regs_irq_set;

  logic [31:0] irq_race;
  assign irq_race = irq_clear & irq_set;

  // RESET UNDER SWITCHING
  logic rst_n_q;
  always @(posedge clk) rst_n_q <= rst_n;

  // FAULT KIND AND ACTION
  function automatic logic fault_acts(prot_fault_e kind, prot_action_e action);
    return prot_event[kind] && prot_cfg.action[kind] == action;
  endfunction

  // N = 1 RELEASE
  // At N = 1 every On is a forced one. An entry with its late bit clear
  // and a nonzero off tick carries the loop's Mod end. The pulse counts as
  // ended there when the pin falls with force-on low over the decision
  // delay, and the case is complete when phase 0 rises right after the next
  // subcycle start, which at N = 1 is its own period start.
  localparam int unsigned PinDelay = 2;  // clocks from decision to pin

  logic high_zero_q;
  logic [PinDelay:0] force_on_recent;
  logic release_mod_end;
  logic release_ended;
  logic release_waiting;
  int unsigned release_clocks;
  logic release_rise;

  assign release_mod_end = tb_count == count_t'(1) && dpwm_sense_active[0].state == PhOn
      && !dpwm_sense_active[0].late && dpwm_sense_active[0].off_tick != '0;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      high_zero_q     <= 1'b0;
      force_on_recent <= '0;
      release_ended   <= 1'b0;
      release_waiting <= 1'b0;
      release_clocks  <= 0;
    end else begin
      high_zero_q     <= high[0];
      force_on_recent <= {force_on_recent[PinDelay-1:0], nlt_force_on};
      if (tb_sub_start) begin
        release_waiting <= release_ended;
        release_ended   <= 1'b0;
        release_clocks  <= 0;
      end else begin
        if (high_zero_q && !high[0] && mid_subcycle && release_mod_end && force_on_recent == '0
            && !nlt_force_on)
          release_ended <= 1'b1;
        if (release_clocks > PinDelay + 1) release_waiting <= 1'b0;
        else release_clocks <= release_clocks + 1;
      end
    end
  end

  assign release_rise = release_waiting && !high_zero_q && high[0] && tb_count == count_t'(1);

  // LOOP COMMAND AND RESIDUE
  logic token;
  int full_command;
  assign token = active && comb_dist_ctok.valid;
  assign full_command = int'(comb_dist_ctok.tag.count) * (int'(comb_dist_ctok.tag.sublen) << FineFracW);

  // COVER POINTS
  nchange_load_step_up :
  cover property (@(posedge clk) active && count_rise && step_up_periods != 0);
  nchange_load_step_down :
  cover property (@(posedge clk) active && count_fall && step_down_periods != 0);

  command_zero :
  cover property (@(posedge clk) token && comb_dist_ctok.command <= 0);
  command_full :
  cover property (@(posedge clk) token && int'(comb_dist_ctok.command) >= full_command);

  residue_n5 :
  cover property (@(posedge clk) token && comb_dist_ctok.tag.count == 5 && tb_period % 5 != 0
                  && dist_comb_residue != 0);
  residue_n7 :
  cover property (@(posedge clk) token && comb_dist_ctok.tag.count == 7 && tb_period % 7 != 0
                  && dist_comb_residue != 0);

  dvid_shed :
  cover property (@(posedge clk) active && ref_ramping && count_fall);

  fault_newest_mod :
  cover property (@(posedge clk) active && prot_stop && !$past(prot_stop) && mid_subcycle
                  && |(high & newest_mod));
  fault_chained_mod :
  cover property (@(posedge clk) active && prot_stop && !$past(prot_stop) && mid_subcycle
                  && |(high & chained_mod));
  fault_full_on :
  cover property (@(posedge clk) active && prot_stop && !$past(prot_stop) && mid_subcycle
                  && |(high & full_on));

  reset_switching :
  cover property (@(posedge clk) started && rst_n_q && !rst_n && ref_switching && |(pwm & pwm_oe));

  fault_phase_oc_none : cover property (@(posedge clk) active && fault_acts(FaultPhaseOc, ActNone));
  fault_phase_oc_shutdown :
  cover property (@(posedge clk) active && fault_acts(FaultPhaseOc, ActShutdown));
  fault_phase_oc_hiccup : cover property (@(posedge clk) active && fault_acts(FaultPhaseOc, ActHiccup));
  fault_phase_oc_latch : cover property (@(posedge clk) active && fault_acts(FaultPhaseOc, ActLatch));
  fault_total_oc_none : cover property (@(posedge clk) active && fault_acts(FaultTotalOc, ActNone));
  fault_total_oc_shutdown :
  cover property (@(posedge clk) active && fault_acts(FaultTotalOc, ActShutdown));
  fault_total_oc_hiccup : cover property (@(posedge clk) active && fault_acts(FaultTotalOc, ActHiccup));
  fault_total_oc_latch : cover property (@(posedge clk) active && fault_acts(FaultTotalOc, ActLatch));
  fault_ovp_none : cover property (@(posedge clk) active && fault_acts(FaultOvp, ActNone));
  fault_ovp_shutdown : cover property (@(posedge clk) active && fault_acts(FaultOvp, ActShutdown));
  fault_ovp_hiccup : cover property (@(posedge clk) active && fault_acts(FaultOvp, ActHiccup));
  fault_ovp_latch : cover property (@(posedge clk) active && fault_acts(FaultOvp, ActLatch));
  fault_uvp_none : cover property (@(posedge clk) active && fault_acts(FaultUvp, ActNone));
  fault_uvp_shutdown : cover property (@(posedge clk) active && fault_acts(FaultUvp, ActShutdown));
  fault_uvp_hiccup : cover property (@(posedge clk) active && fault_acts(FaultUvp, ActHiccup));
  fault_uvp_latch : cover property (@(posedge clk) active && fault_acts(FaultUvp, ActLatch));
  fault_otp_none : cover property (@(posedge clk) active && fault_acts(FaultOtp, ActNone));
  fault_otp_shutdown : cover property (@(posedge clk) active && fault_acts(FaultOtp, ActShutdown));
  fault_otp_hiccup : cover property (@(posedge clk) active && fault_acts(FaultOtp, ActHiccup));
  fault_otp_latch : cover property (@(posedge clk) active && fault_acts(FaultOtp, ActLatch));
  fault_uvlo : cover property (@(posedge clk) active && prot_event[FaultUvlo]);  // no action field
  fault_stage_none : cover property (@(posedge clk) active && fault_acts(FaultStage, ActNone));
  fault_stage_shutdown : cover property (@(posedge clk) active && fault_acts(FaultStage, ActShutdown));
  fault_stage_hiccup : cover property (@(posedge clk) active && fault_acts(FaultStage, ActHiccup));
  fault_stage_latch : cover property (@(posedge clk) active && fault_acts(FaultStage, ActLatch));
  fault_sense_none : cover property (@(posedge clk) active && fault_acts(FaultSense, ActNone));
  fault_sense_shutdown : cover property (@(posedge clk) active && fault_acts(FaultSense, ActShutdown));
  fault_sense_hiccup : cover property (@(posedge clk) active && fault_acts(FaultSense, ActHiccup));
  fault_sense_latch : cover property (@(posedge clk) active && fault_acts(FaultSense, ActLatch));
  fault_residue_none : cover property (@(posedge clk) active && fault_acts(FaultResidue, ActNone));
  fault_residue_shutdown :
  cover property (@(posedge clk) active && fault_acts(FaultResidue, ActShutdown));
  fault_residue_hiccup : cover property (@(posedge clk) active && fault_acts(FaultResidue, ActHiccup));
  fault_residue_latch : cover property (@(posedge clk) active && fault_acts(FaultResidue, ActLatch));
  fault_cal_none : cover property (@(posedge clk) active && fault_acts(FaultCal, ActNone));
  fault_cal_shutdown : cover property (@(posedge clk) active && fault_acts(FaultCal, ActShutdown));
  fault_cal_hiccup : cover property (@(posedge clk) active && fault_acts(FaultCal, ActHiccup));
  fault_cal_latch : cover property (@(posedge clk) active && fault_acts(FaultCal, ActLatch));
  fault_bal_limit_none : cover property (@(posedge clk) active && fault_acts(FaultBalLimit, ActNone));
  fault_bal_limit_shutdown :
  cover property (@(posedge clk) active && fault_acts(FaultBalLimit, ActShutdown));
  fault_bal_limit_hiccup :
  cover property (@(posedge clk) active && fault_acts(FaultBalLimit, ActHiccup));
  fault_bal_limit_latch : cover property (@(posedge clk) active && fault_acts(FaultBalLimit, ActLatch));

  irq_sense_fault_clear : cover property (@(posedge clk) active && irq_race[2]);
  irq_residue_error_clear : cover property (@(posedge clk) active && irq_race[3]);
  irq_target_clamped_clear : cover property (@(posedge clk) active && irq_race[4]);
  irq_cal_reject_clear : cover property (@(posedge clk) active && irq_race[8]);
  irq_cal_ring_stop_clear : cover property (@(posedge clk) active && irq_race[9]);
  irq_nlt_under_clear : cover property (@(posedge clk) active && irq_race[10]);
  irq_nlt_over_clear : cover property (@(posedge clk) active && irq_race[11]);
  irq_ph_count_clear : cover property (@(posedge clk) active && irq_race[12]);
  irq_ph_diode_clear : cover property (@(posedge clk) active && irq_race[13]);
  irq_bal_limit_clear : cover property (@(posedge clk) active && irq_race[14]);
  irq_bal_clip_clear : cover property (@(posedge clk) active && irq_race[15]);
  irq_prot_fault_clear : cover property (@(posedge clk) active && irq_race[16]);
  irq_prot_warning_clear : cover property (@(posedge clk) active && irq_race[17]);
  irq_prot_hold_clear : cover property (@(posedge clk) active && irq_race[18]);
  irq_prot_hiccup_clear : cover property (@(posedge clk) active && irq_race[19]);
  irq_prot_uvlo_clear : cover property (@(posedge clk) active && irq_race[20]);
  irq_prot_uvlo_clear_clear : cover property (@(posedge clk) active && irq_race[21]);
  irq_prot_log_overflow_clear : cover property (@(posedge clk) active && irq_race[22]);
  irq_prot_retry_limit_clear : cover property (@(posedge clk) active && irq_race[23]);
  irq_tm_avg_ready_clear : cover property (@(posedge clk) active && irq_race[24]);
  irq_tm_vout_high_clear : cover property (@(posedge clk) active && irq_race[25]);
  irq_tm_vout_low_clear : cover property (@(posedge clk) active && irq_race[26]);
  irq_tm_iout_high_clear : cover property (@(posedge clk) active && irq_race[27]);
  irq_tm_pout_high_clear : cover property (@(posedge clk) active && irq_race[28]);
  irq_tm_energy_wrap_clear : cover property (@(posedge clk) active && irq_race[29]);
  irq_tm_pg_rise_clear : cover property (@(posedge clk) active && irq_race[30]);
  irq_tm_pg_fall_clear : cover property (@(posedge clk) active && irq_race[31]);

  force_on_release : cover property (@(posedge clk) active && force_on_released);
  force_on_limit : cover property (@(posedge clk) active && force_on_timed_out);
  force_off_release : cover property (@(posedge clk) active && force_off_released);
  force_off_limit : cover property (@(posedge clk) active && force_off_timed_out);

  limit_cut_newest_mod :
  cover property (@(posedge clk) active && mid_subcycle && |(bal_dpwm_cut & high & newest_mod));
  limit_cut_chained_mod :
  cover property (@(posedge clk) active && mid_subcycle && |(bal_dpwm_cut & high & chained_mod));
  limit_cut_full_on :
  cover property (@(posedge clk) active && mid_subcycle && |(bal_dpwm_cut & high & full_on));

  diode_entry : cover property (@(posedge clk) active && phase_diode && !$past(phase_diode));
  diode_exit : cover property (@(posedge clk) active && !phase_diode && $past(phase_diode));

  n1_release_next_on : cover property (@(posedge clk) active && release_rise);

  restart_by_undershoot :
  cover property (@(posedge clk) active && phase_restart && since_undershoot < RestartWindow);

  cal_rejected : cover property (@(posedge clk) active && cal_reject_event);

endmodule

bind wv_top wv_cover_chk u_wv_cover_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_rst_n          (core_rst_n),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .pready              (pready),
    .pslverr             (pslverr),
    .pwm                 (pwm),
    .pwm_oe              (pwm_oe),
    .ref_switching       (ref_switching),
    .ref_ramping         (ref_ramping),
    .ref_soft_start      (ref_soft_start),
    .tb_count            (tb_count),
    .tb_period           (tb_period),
    .tb_sub_start        (tb_sub_start),
    .tb_period_start     (tb_period_start),
    .comb_dist_ctok      (comb_dist_ctok),
    .dist_comb_residue   (dist_comb_residue),
    .dpwm_sense_active   (dpwm_sense_active),
    .bal_dpwm_cut        (bal_dpwm_cut),
    .prot_stop           (prot_stop),
    .prot_event          (u_prot.u_seq.detect_event),
    .prot_cfg            (u_prot.u_seq.cfg),
    .phase_diode         (phase_diode),
    .phase_restart       (phase_restart),
    .nlt_phase_undershoot(nlt_phase_undershoot),
    .nlt_force_on        (nlt_force_on),
    .nlt_force_off       (nlt_force_off),
    .nlt_cfg             (regs_nlt_cfg),
    .cal_reject_event    (cal_reject_event),
    .status              (status),
    .ext_regs_irq_set    (ext_regs_irq_set)
);
