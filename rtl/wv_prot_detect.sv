// Protection sources: fault and warning conditions, armed flags and events.
module wv_prot_detect
  import wv_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // The actions, the hiccup fields and the deglitch count are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  prot_cfg_t                                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           switching,
    input  logic                                           soft_start,
    input  logic                                           ref_prot_ramp_down,
    input  vtok_t                                          sense_prot_vtok,
    input  ref_t                                           ref_prot_reference,
    input  cur_t       [    NumPhases-1:0]                 sense_prot_phase_current,
    input  cur_total_t                                     sense_prot_total_current,
    input  count_t                                         tb_count,
    input  logic                                           tb_period_start,
    input  logic       [    NumPhases-1:0]                 bal_prot_limit,
    input  logic                                           iadc_strobe,
    input  logic                                           iadc_valid,
    input  phase_t                                         iadc_phase,
    input  logic       [        SAdcW-1:0]                 sense_prot_vin,
    input  logic       [        SAdcW-1:0]                 sense_prot_temp,
    input  logic       [    NumPhases-1:0]                 pins_detect_fault,
    input  logic                                           sense_fault,
    input  logic                                           residue_error,
    input  logic                                           cal_fault,
    input  logic                                           seq_detect_rearm,
    output logic       [    ProtKinds-1:0]                 detect_event,
    output phase_t     [    ProtKinds-1:0]                 detect_event_phase,
    output logic       [    ProtKinds-1:0][ProtValueW-1:0] detect_event_value,
    output logic       [    ProtKinds-1:0]                 detect_active,
    output logic       [ProtWarnKinds-1:0]                 detect_warn_rise,
    output logic                                           detect_warning,
    output logic                                           detect_uvlo
);

  localparam int unsigned LevelW = RefW + 2;  // reference plus a 16-bit offset, signed

  function automatic phase_t lowest(input logic [NumPhases-1:0] mask);
    lowest = '0;
    for (int n = NumPhases - 1; n >= 0; n--) begin
      if (mask[n]) lowest = phase_t'(n);
    end
  endfunction

  // VOLTAGE
  // Levels are whole ADC LSB, the sample and the reference 1/16 LSB.
  logic evaluate;
  logic uvp_masked;
  logic signed [LevelW-1:0] ovp_level;
  logic signed [LevelW-1:0] ovp_warn_level;
  logic signed [LevelW-1:0] uvp_level;
  logic signed [LevelW-1:0] uvp_warn_level;
  logic signed [LevelW-1:0] volt_wide;
  logic ovp_q;
  logic ovp_warn_q;
  logic uvp_q;
  logic uvp_warn_q;
  volt_t volt_q;

  assign evaluate = sense_prot_vtok.valid && sense_prot_vtok.tag.sample_ok;
  assign uvp_masked = soft_start || ref_prot_ramp_down;
  assign volt_wide = LevelW'(sense_prot_vtok.volt);
  assign ovp_level = $signed({2'b00, ref_prot_reference}) + $signed(LevelW'({cfg.ovp, 4'h0}));
  assign ovp_warn_level = $signed(
      {2'b00, ref_prot_reference}
  ) + $signed(
      LevelW'({cfg.ovp_warn, 4'h0})
  );
  assign uvp_level = $signed({2'b00, ref_prot_reference}) - $signed(LevelW'({cfg.uvp, 4'h0}));
  assign uvp_warn_level = $signed(
      {2'b00, ref_prot_reference}
  ) - $signed(
      LevelW'({cfg.uvp_warn, 4'h0})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovp_q      <= 1'b0;
      ovp_warn_q <= 1'b0;
      uvp_q      <= 1'b0;
      uvp_warn_q <= 1'b0;
    end else if (!switching) begin
      ovp_q      <= 1'b0;
      ovp_warn_q <= 1'b0;
      uvp_q      <= 1'b0;
      uvp_warn_q <= 1'b0;
    end else begin
      if (evaluate) begin
        ovp_q      <= volt_wide > ovp_level;
        ovp_warn_q <= volt_wide > ovp_warn_level;
      end
      if (uvp_masked) begin
        uvp_q      <= 1'b0;
        uvp_warn_q <= 1'b0;
      end else if (evaluate) begin
        uvp_q      <= volt_wide < uvp_level;
        uvp_warn_q <= volt_wide < uvp_warn_level;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      volt_q <= '0;
    end else if (evaluate) begin
      volt_q <= sense_prot_vtok.volt;
    end
  end

  // FRESH SAMPLES
  // A phase counts only once it has a sample taken since switching started,
  // because the current registers keep their values across a stop. The sense
  // unit writes a phase two clocks after its strobe and the total two clocks
  // later still, so the flags follow the same delays.
  logic sample_q;
  phase_t sample_phase_q;
  logic [NumPhases-1:0] fresh_q;
  logic [1:0] all_fresh_q;
  logic all_fresh;

  always_comb begin
    all_fresh = 1'b1;
    for (int n = 0; n < NumPhases; n++) begin
      if (count_t'(n) < tb_count) all_fresh = all_fresh && fresh_q[n];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q       <= 1'b0;
      sample_phase_q <= '0;
      fresh_q        <= '0;
      all_fresh_q    <= '0;
    end else if (!switching) begin
      sample_q       <= 1'b0;
      sample_phase_q <= '0;
      fresh_q        <= '0;
      all_fresh_q    <= '0;
    end else begin
      sample_q       <= iadc_strobe && iadc_valid;
      sample_phase_q <= iadc_phase;
      if (sample_q) begin
        fresh_q[sample_phase_q] <= 1'b1;
      end
      all_fresh_q <= {all_fresh_q[0], all_fresh};
    end
  end

  // CURRENT
  logic [NumPhases-1:0] phase_over;
  logic [NumPhases-1:0] phase_oc_q;
  logic [NumPhases-1:0] phase_warn_q;
  logic total_oc_q;
  logic total_warn_q;
  cur_t [NumPhases-1:0] phase_current_q;
  cur_total_t total_current_q;

  for (genvar n = 0; n < NumPhases; n++) begin : g_over
    assign phase_over[n] = switching && fresh_q[n] && (count_t'(n) < tb_count)
                           && (sense_prot_phase_current[n] > $signed(
        {1'b0, cfg.phase_oc}
    ));
  end

  // Samples in a row above the level before the latest one. A sample is
  // judged in its last clock as the latest, the clock in which sample_q
  // announces the next one, so a single count covers every position.
  logic [ProtOcCountW-1:0] oc_samples;
  logic [NumPhases-1:0][ProtOcCountW-1:0] streak_q;
  logic [NumPhases-1:0] streak_met;

  assign oc_samples = (cfg.oc_samples == '0) ? ProtOcCountW'(1) : cfg.oc_samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streak_q <= '0;
    end else if (!switching) begin
      streak_q <= '0;
    end else if (sample_q) begin
      if (!phase_over[sample_phase_q]) begin
        streak_q[sample_phase_q] <= '0;
      end else if (streak_q[sample_phase_q] != '1) begin
        streak_q[sample_phase_q] <= streak_q[sample_phase_q] + ProtOcCountW'(1);
      end
    end
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_streak
    assign streak_met[n] = ({1'b0, streak_q[n]} + (ProtOcCountW + 1)'(1)) >= {1'b0, oc_samples};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_oc_q      <= '0;
      phase_warn_q    <= '0;
      total_oc_q      <= 1'b0;
      total_warn_q    <= 1'b0;
      phase_current_q <= '0;
      total_current_q <= '0;
    end else begin
      phase_oc_q <= phase_over & streak_met;
      for (int n = 0; n < NumPhases; n++) begin
        phase_warn_q[n] <= switching && fresh_q[n] && (count_t'(n) < tb_count)
                           && (sense_prot_phase_current[n] > $signed({1'b0, cfg.phase_oc_warn}));
      end
      total_oc_q <= switching && all_fresh_q[1] && (sense_prot_total_current > $signed(
          {1'b0, cfg.total_oc}
      ));
      total_warn_q <= switching && all_fresh_q[1] && (sense_prot_total_current > $signed(
          {1'b0, cfg.total_oc_warn}
      ));
      phase_current_q <= sense_prot_phase_current;
      total_current_q <= sense_prot_total_current;
    end
  end

  // CURRENT LIMIT PERIODS
  logic [NumPhases-1:0] limit_q;
  logic [ProtOcCountW-1:0] oc_count;

  assign oc_count = (cfg.oc_count == '0) ? ProtOcCountW'(1) : cfg.oc_count;

  for (genvar n = 0; n < NumPhases; n++) begin : g_limit
    logic [ProtOcCountW-1:0] periods_q;
    logic seen_q;  // a limit event since the latest period start
    logic [ProtOcCountW-1:0] periods_next;

    always_comb begin
      periods_next = periods_q;
      if (tb_period_start && !seen_q) begin
        periods_next = '0;
      end
      if (bal_prot_limit[n] && (tb_period_start || !seen_q) && (periods_next != '1)) begin
        periods_next = periods_next + ProtOcCountW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        periods_q  <= '0;
        seen_q     <= 1'b0;
        limit_q[n] <= 1'b0;
      end else if (!switching) begin
        periods_q  <= '0;
        seen_q     <= 1'b0;
        limit_q[n] <= 1'b0;
      end else begin
        periods_q  <= periods_next;
        seen_q     <= bal_prot_limit[n] || (seen_q && !tb_period_start);
        limit_q[n] <= periods_next >= oc_count;
      end
    end
  end

  // SLOW CHANNEL AND LEVELS
  logic otp_q;
  logic otp_warn_q;
  logic uvlo_q;
  logic [SAdcW-1:0] vin_q;
  logic [SAdcW-1:0] temp_q;
  logic [NumPhases-1:0] stage_q;
  logic sense_q;
  logic residue_q;
  logic cal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_q      <= 1'b0;
      otp_warn_q <= 1'b0;
      uvlo_q     <= 1'b0;
      vin_q      <= '0;
      temp_q     <= '0;
      stage_q    <= '0;
      sense_q    <= 1'b0;
      residue_q  <= 1'b0;
      cal_q      <= 1'b0;
    end else begin
      if (sense_prot_temp > cfg.temp_fault) begin
        otp_q <= 1'b1;
      end else if (sense_prot_temp < cfg.temp_release) begin
        otp_q <= 1'b0;
      end
      if (sense_prot_vin < cfg.uvlo_fall) begin
        uvlo_q <= 1'b1;
      end else if (sense_prot_vin > cfg.uvlo_rise) begin
        uvlo_q <= 1'b0;
      end
      otp_warn_q <= sense_prot_temp > cfg.temp_warn;
      vin_q      <= sense_prot_vin;
      temp_q     <= sense_prot_temp;
      stage_q    <= pins_detect_fault;
      sense_q    <= sense_fault;
      residue_q  <= residue_error;
      cal_q      <= cal_fault;
    end
  end

  // CONDITIONS BY KIND
  // Kinds with a phase keep one condition per phase
  logic [ProtKinds-1:0][NumPhases-1:0] condition;

  always_comb begin
    condition                = '0;
    condition[FaultPhaseOc]  = phase_oc_q;
    condition[FaultTotalOc]  = {{(NumPhases - 1) {1'b0}}, total_oc_q};
    condition[FaultOvp]      = {{(NumPhases - 1) {1'b0}}, ovp_q};
    condition[FaultUvp]      = {{(NumPhases - 1) {1'b0}}, uvp_q};
    condition[FaultOtp]      = {{(NumPhases - 1) {1'b0}}, otp_q};
    condition[FaultUvlo]     = {{(NumPhases - 1) {1'b0}}, uvlo_q};
    condition[FaultStage]    = stage_q;
    condition[FaultSense]    = {{(NumPhases - 1) {1'b0}}, sense_q};
    condition[FaultResidue]  = {{(NumPhases - 1) {1'b0}}, residue_q};
    condition[FaultCal]      = {{(NumPhases - 1) {1'b0}}, cal_q};
    condition[FaultBalLimit] = limit_q;
  end

  // ARMED FLAGS AND EVENTS
  logic [ProtKinds-1:0][NumPhases-1:0] armed_q;
  logic [ProtKinds-1:0][NumPhases-1:0] qualify;

  always_comb begin
    for (int k = 0; k < ProtKinds; k++) begin
      qualify[k]            = cfg.enable[k] ? (condition[k] & armed_q[k]) : '0;
      detect_event[k]       = |qualify[k];
      detect_active[k]      = |condition[k];
      detect_event_phase[k] = lowest(qualify[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '1;
    end else if (seq_detect_rearm) begin
      armed_q <= '1;
    end else begin
      for (int k = 0; k < ProtKinds; k++) begin
        armed_q[k] <= (armed_q[k] & ~qualify[k]) | ~condition[k];
      end
    end
  end

  // LOGGED VALUES
  always_comb begin
    detect_event_value                = '0;
    detect_event_value[FaultPhaseOc]  = phase_current_q[detect_event_phase[FaultPhaseOc]];
    detect_event_value[FaultBalLimit] = phase_current_q[detect_event_phase[FaultBalLimit]];
    detect_event_value[FaultTotalOc]  = ProtValueW'(total_current_q >>> 3);
    detect_event_value[FaultOvp]      = ProtValueW'(volt_q >>> 2);
    detect_event_value[FaultUvp]      = ProtValueW'(volt_q >>> 2);
    detect_event_value[FaultOtp]      = ProtValueW'(temp_q);
    detect_event_value[FaultUvlo]     = ProtValueW'(vin_q);
    detect_event_value[FaultStage]    = ProtValueW'(qualify[FaultStage]);
  end

  // WARNINGS
  logic [ProtWarnKinds-1:0] warning;
  logic [ProtWarnKinds-1:0] warning_q;

  assign warning = cfg.enable[ProtWarnKinds-1:0]
                   & {otp_warn_q, uvp_warn_q, ovp_warn_q, total_warn_q, |phase_warn_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warning_q <= '0;
    end else begin
      warning_q <= warning;
    end
  end

  assign detect_warn_rise = warning & ~warning_q;
  assign detect_warning = |warning;
  assign detect_uvlo = cfg.enable[FaultUvlo] && uvlo_q;

endmodule
