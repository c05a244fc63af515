// Protection: fault sources, fault sequence, output gating and fault log.
module wv_prot
  import wv_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // registers
    input  regbus_t                     regs_ext_bus,
    output regrsp_t                     prot_regs_rsp,
    output regrsp_t                     log_regs_rsp,
    output logic        [          7:0] prot_regs_irq,
    input  logic                        regs_enable,
    // measurements
    input  logic                        switching,
    input  logic                        ref_soft_start,
    input  logic                        ref_settled,
    input  logic                        ref_prot_ramp_down,
    input  vtok_t                       sense_prot_vtok,
    input  ref_t                        ref_prot_reference,
    input  cur_t        [NumPhases-1:0] sense_prot_phase_current,
    input  cur_total_t                  sense_prot_total_current,
    input  count_t                      tb_count,
    input  logic                        tb_period_start,
    input  logic        [NumPhases-1:0] bal_prot_limit,
    input  logic                        iadc_strobe,
    input  logic                        iadc_valid,
    input  phase_t                      iadc_phase,
    input  logic        [    SAdcW-1:0] sense_prot_vin,
    input  logic        [    SAdcW-1:0] sense_prot_temp,
    input  logic                        sense_fault,
    input  logic                        residue_error,
    input  logic                        cal_prot_fault,
    input  logic        [NumPhases-1:0] stage_fault_n,
    // output stage
    input  logic                        dpwm_prot_safe,
    output logic                        prot_stop,
    output logic                        prot_dpwm_stop,
    output logic                        prot_dpwm_low,
    output logic                        prot_dpwm_block,
    // status
    output prot_fault_e                 prot_fault_kind,
    output phase_t                      prot_fault_phase,
    output logic                        prot_telem_fault,
    output logic                        prot_ref_rest,
    output logic                        prot_telem_warning,
    output logic                        fault,
    output logic                        alert_n
);

  // REGISTERS
  prot_cfg_t cfg;
  prot_status_t seq_status;
  logic regs_prot_clear;
  logic regs_log_clear;
  logic [StampW-1:0] log_stamp;
  logic [NumPhases-1:0] pins_detect_fault;
  logic [ProtKinds-1:0] detect_event;
  phase_t [ProtKinds-1:0] detect_event_phase;
  logic [ProtKinds-1:0][ProtValueW-1:0] detect_event_value;
  logic [ProtKinds-1:0] detect_active;
  logic [ProtWarnKinds-1:0] detect_warn_rise;
  logic detect_warning;
  logic detect_uvlo;
  logic seq_detect_rearm;
  prot_log_t [ProtLogDepth-1:0] log_entries;
  logic [ProtLogW:0] log_count;
  logic log_overflow;
  logic log_irq_overflow;

  wv_regs_prot u_regs_prot (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_ext_bus     (regs_ext_bus),
      .seq_status       (seq_status),
      .detect_active    (detect_active),
      .pins_detect_fault(pins_detect_fault),
      .detect_event     (detect_event),
      .detect_warn_rise (detect_warn_rise),
      .regs_prot_cfg    (cfg),
      .regs_prot_rsp    (prot_regs_rsp),
      .regs_prot_clear  (regs_prot_clear),
      .alert_n          (alert_n)
  );

  wv_regs_faultlog u_regs_faultlog (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_ext_bus  (regs_ext_bus),
      .log_entries   (log_entries),
      .log_count     (log_count),
      .log_overflow  (log_overflow),
      .regs_log_rsp  (log_regs_rsp),
      .regs_log_clear(regs_log_clear),
      .log_stamp     (log_stamp)
  );

  // SOURCES
  wv_prot_pins u_pins (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_fault_n    (stage_fault_n),
      .cfg_deglitch     (cfg.deglitch),
      .pins_detect_fault(pins_detect_fault)
  );

  wv_prot_detect u_detect (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .switching               (switching),
      .soft_start              (ref_soft_start),
      .ref_prot_ramp_down      (ref_prot_ramp_down),
      .sense_prot_vtok         (sense_prot_vtok),
      .ref_prot_reference      (ref_prot_reference),
      .sense_prot_phase_current(sense_prot_phase_current),
      .sense_prot_total_current(sense_prot_total_current),
      .tb_count                (tb_count),
      .tb_period_start         (tb_period_start),
      .bal_prot_limit          (bal_prot_limit),
      .iadc_strobe             (iadc_strobe),
      .iadc_valid              (iadc_valid),
      .iadc_phase              (iadc_phase),
      .sense_prot_vin          (sense_prot_vin),
      .sense_prot_temp         (sense_prot_temp),
      .pins_detect_fault       (pins_detect_fault),
      .sense_fault             (sense_fault),
      .residue_error           (residue_error),
      .cal_fault               (cal_prot_fault),
      .seq_detect_rearm        (seq_detect_rearm),
      .detect_event            (detect_event),
      .detect_event_phase      (detect_event_phase),
      .detect_event_value      (detect_event_value),
      .detect_active           (detect_active),
      .detect_warn_rise        (detect_warn_rise),
      .detect_warning          (detect_warning),
      .detect_uvlo             (detect_uvlo)
  );

  // SEQUENCE
  logic seq_irq_hold;
  logic seq_irq_hiccup;
  logic seq_irq_retry_limit;

  wv_prot_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .detect_event       (detect_event),
      .detect_event_phase (detect_event_phase),
      .detect_uvlo        (detect_uvlo),
      .dpwm_prot_safe     (dpwm_prot_safe),
      .regs_prot_clear    (regs_prot_clear),
      .regs_enable        (regs_enable),
      .ref_settled        (ref_settled),
      .seq_detect_rearm   (seq_detect_rearm),
      .prot_stop          (prot_stop),
      .prot_dpwm_low      (prot_dpwm_low),
      .prot_dpwm_block    (prot_dpwm_block),
      .prot_telem_fault   (prot_telem_fault),
      .prot_ref_rest      (prot_ref_rest),
      .seq_status         (seq_status),
      .seq_irq_hold       (seq_irq_hold),
      .seq_irq_hiccup     (seq_irq_hiccup),
      .seq_irq_retry_limit(seq_irq_retry_limit)
  );

  assign prot_dpwm_stop     = prot_stop;
  assign fault              = prot_telem_fault;
  assign prot_telem_warning = detect_warning;
  assign prot_fault_kind    = seq_status.first_kind;
  assign prot_fault_phase   = seq_status.first_phase;

  // LOG ENTRIES
  // Events are registered with their time stamp, then written a clock later
  logic [ProtKinds-1:0] log_write_q;
  prot_log_t [ProtKinds-1:0] log_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_write_q <= '0;
      log_entry_q <= '0;
    end else begin
      log_write_q <= detect_event;
      for (int k = 0; k < ProtKinds; k++) begin
        if (detect_event[k]) begin
          log_entry_q[k].kind  <= prot_fault_e'(k);
          log_entry_q[k].phase <= detect_event_phase[k];
          log_entry_q[k].value <= detect_event_value[k];
          log_entry_q[k].stamp <= log_stamp;
        end
      end
    end
  end

  wv_prot_log u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .prot_log_write  (log_write_q),
      .prot_log_entry  (log_entry_q),
      .regs_log_clear  (regs_log_clear),
      .log_entries     (log_entries),
      .log_count       (log_count),
      .log_overflow    (log_overflow),
      .log_irq_overflow(log_irq_overflow)
  );

  // INTERRUPTS
  // IRQ_STATUS bits 23 to 16
  logic uvlo_q;
  logic [ProtWarnKinds-1:0] warn_rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uvlo_q      <= 1'b0;
      warn_rise_q <= '0;
    end else begin
      uvlo_q      <= detect_uvlo;
      warn_rise_q <= detect_warn_rise;
    end
  end

  assign prot_regs_irq = {
    seq_irq_retry_limit,
    log_irq_overflow,
    uvlo_q && !detect_uvlo,
    detect_uvlo && !uvlo_q,
    seq_irq_hiccup,
    seq_irq_hold,
    |warn_rise_q,
    |log_write_q
  };

endmodule
