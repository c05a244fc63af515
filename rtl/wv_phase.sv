// Phase manager: N selection, immediate add and diode emulation.
module wv_phase
  import wv_pkg::*;
  import wv_phase_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The light-load bank in the phase configuration is the compensator's
    /* verilator lint_off UNUSEDSIGNAL */
    input phase_cfg_t cfg_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input count_t cfg_count,  // staged COUNT
    input count_t cfg_populated,  // staged POPULATED
    input tick_t cfg_period,
    input logic switching,
    input logic ref_soft_start,
    input logic tb_period_start,
    input logic tb_apply_done,
    input count_t tb_count,
    input count_t tb_light_count,  // copy for the single-phase modes
    input cur_total_t sense_total_current,
    input logic nlt_phase_undershoot,
    input logic nlt_force_on,
    input ontime_t comp_phase_ontime,  // u of the latest token
    input ref_t ref_phase_reference,
    input logic [SAdcW-1:0] sense_phase_vin,  // averaged Vin code
    output count_t phase_count,  // N for the timebase and V scheduler
    output logic phase_follow,  // N follows phase_count without an apply
    output logic phase_restart,
    output count_t phase_restart_count,  // N in force after a restart
    output logic phase_diode,
    output logic phase_comp_light,  // diode emulation from the next period start
    output ontime_t phase_comp_entry,  // on-time at diode-emulation entry
    output ontime_t phase_comp_resume,  // on-time at diode-emulation exit
    output cur_total_t phase_level,
    output count_t phase_target,
    output logic [15:0] phase_adds,
    output logic [15:0] phase_sheds,
    output logic [15:0] phase_restarts,
    output logic [15:0] phase_diode_entries,
    output logic phase_irq_count,
    output logic phase_irq_diode
);

  typedef logic signed [FilterW-1:0] filter_t;

  function automatic count_t legal_count(input count_t value);
    if (value == '0) begin
      legal_count = count_t'(1);
    end else if (value > count_t'(NumPhases)) begin
      legal_count = count_t'(NumPhases);
    end else begin
      legal_count = value;
    end
  endfunction

  // LIMITS
  count_t populated_q;
  count_t limit_high;
  count_t limit_low;
  count_t start_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      populated_q <= count_t'(NumPhases);
    end else if (!switching || tb_apply_done) begin
      populated_q <= legal_count(cfg_populated);
    end
  end

  count_t min_legal;
  count_t start_legal;

  assign min_legal = legal_count(cfg_phase.min_count);
  assign start_legal = legal_count(cfg_count);
  assign limit_high = populated_q;
  assign limit_low = (min_legal > limit_high) ? limit_high : min_legal;
  assign start_count = (start_legal > limit_high) ? limit_high
                     : (start_legal < limit_low) ? limit_low : start_legal;

  // CURRENT FILTER
  // The update f + ((x - f) >>> s) is taken apart so that the shifts come
  // first and one carry-save add remains: f - (f >>> s) + (x >>> s), less one
  // where the low s bits of x are below those of f. The subtract, shift and
  // add in series do not fit one clock.
  localparam int unsigned ShiftLowW = 2 ** FilterShiftW - 1;

  typedef logic [ShiftLowW-1:0] shift_low_t;

  filter_t    filter_input;
  filter_t    filter_q;
  filter_t    input_shifted;
  filter_t    filter_shifted;
  shift_low_t low_mask;
  logic       low_borrow;
  filter_t    filter_next;
  logic       evaluate_q;  // clock after a filter update

  // The total current is registered on its way in, so the filter takes the
  // value of the clock before the period start. The select of that current
  // in the sense unit depends on this unit's diode-emulation output, and the
  // loop through both units and the filter add does not fit one clock.
  cur_total_t total_current_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_current_q <= '0;
    end else begin
      total_current_q <= sense_total_current;
    end
  end

  // Give the scaled current a signed type of its own width before widening it,
  // because the concatenation is unsigned and would be zero-extended.
  assign filter_input = {total_current_q, FilterFracW'(0)};
  assign input_shifted = filter_input >>> cfg_phase.filter_shift;
  assign filter_shifted = filter_q >>> cfg_phase.filter_shift;
  assign low_mask = shift_low_t'((ShiftLowW + 1)'(1) << cfg_phase.filter_shift) - shift_low_t'(1);
  assign low_borrow = (shift_low_t'(filter_input) & low_mask) < (shift_low_t'(filter_q) & low_mask);
  assign filter_next = filter_q + ~filter_shifted + input_shifted + filter_t'(!low_borrow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_q <= '0;
    end else if (!switching) begin
      filter_q <= '0;
    end else if (tb_period_start) begin
      filter_q <= filter_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluate_q <= 1'b0;
    end else begin
      evaluate_q <= switching && tb_period_start;
    end
  end

  assign phase_level = cur_total_t'(filter_q >>> FilterFracW);

  // COMPARISONS
  localparam int unsigned CompareW = CurTotW + 1;

  typedef logic signed [CompareW-1:0] compare_t;

  phase_t row;
  logic   above_add;
  logic   below_shed;
  logic   want_up;
  logic   want_down;

  assign row = phase_t'(tb_count - count_t'(1));
  assign above_add = compare_t'(phase_level) > compare_t'({1'b0, cfg_phase.add[row]});
  assign below_shed = compare_t'(phase_level) < compare_t'({1'b0, cfg_phase.shed[row]});
  assign want_up = above_add && (tb_count < limit_high);
  assign want_down = below_shed && (tb_count > limit_low);

  // DWELL AND TARGET
  count_t target_q;
  count_t last_count_q;
  logic [DwellW-1:0] dwell_q;
  logic dwell_up_q;  // direction being counted
  logic decide;
  logic count_moved;
  logic settled;
  logic [DwellW-1:0] dwell_next;
  logic [DwellW-1:0] dwell_need;
  logic take_up;
  logic take_down;
  logic clamp_high;
  logic clamp_low;

  // A limit moved past the target is applied ahead of a decision in the same
  // clock, so a minimum count raised while an add completes never lets the
  // add through for a period.
  assign clamp_high = evaluate_q && (target_q > limit_high);
  assign clamp_low = evaluate_q && (target_q < limit_low);

  assign decide = cfg_phase.auto_count && switching && !ref_soft_start && !nlt_force_on
                  && evaluate_q;
  assign count_moved = tb_count != last_count_q;
  assign settled = target_q == tb_count;
  assign dwell_need = (cfg_phase.dwell == '0) ? DwellW'(1) : cfg_phase.dwell;
  assign dwell_next = (dwell_up_q == want_up) ? dwell_q + DwellW'(1) : DwellW'(1);
  assign take_up = decide && settled && !clamp_high && !clamp_low && want_up
                   && (dwell_next >= dwell_need);
  assign take_down = decide && settled && !clamp_high && !clamp_low && !want_up && want_down
                     && (dwell_next >= dwell_need);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count_q <= count_t'(1);
    end else begin
      last_count_q <= tb_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_q    <= '0;
      dwell_up_q <= 1'b0;
    end else if (!cfg_phase.auto_count || !switching || count_moved || !settled
                 || clamp_high || clamp_low || take_up || take_down) begin
      dwell_q <= '0;
    end else if (decide && (want_up || want_down)) begin
      dwell_q    <= dwell_next;
      dwell_up_q <= want_up;
    end else if (decide) begin
      dwell_q <= '0;
    end
  end

  logic restart_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= count_t'(1);
    end else if (!cfg_phase.auto_count) begin
      target_q <= tb_count;
    end else if (!switching) begin
      target_q <= start_count;
    end else if (restart_request) begin
      target_q <= limit_high;
    end else if (clamp_high) begin
      target_q <= limit_high;
    end else if (clamp_low) begin
      target_q <= limit_low;
    end else if (take_up) begin
      target_q <= target_q + count_t'(1);
    end else if (take_down) begin
      target_q <= target_q - count_t'(1);
    end
  end

  assign phase_count = cfg_phase.auto_count ? target_q : cfg_count;
  assign phase_follow = cfg_phase.auto_count;
  assign phase_target = target_q;

  // IMMEDIATE ADD
  assign restart_request = nlt_phase_undershoot && switching && cfg_phase.undershoot_add
                           && (tb_count < limit_high);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_restart <= 1'b0;
    end else begin
      phase_restart <= restart_request;
    end
  end

  assign phase_restart_count = populated_q;

  // EXIT ON-TIME
  // The on-time that delivers DIODE_EXIT in diode emulation is compared in
  // squares, u^2 > DIODE_EXIT * P * PH_LIGHT_GAIN / 16, so no root is needed.
  // The comparison is taken at each period start, where the latest token is
  // the one that planned the starting period.
  localparam int unsigned ExitGainW = DiodeLevelW + LightGainW;
  localparam int unsigned ExitRadicandW = ExitGainW + TickW - 4;
  localparam int unsigned SquareW = 2 * OnTimeW;

  logic [ExitGainW-1:0] exit_gain_q;
  logic [ExitGainW+TickW-1:0] exit_product;
  logic [ExitRadicandW-1:0] exit_radicand_q;
  logic [SquareW-1:0] ontime_square_q;
  logic ontime_over;
  logic light_ontime_q;  // the token of this period passed the exit on-time

  assign exit_product = exit_gain_q * cfg_period;
  assign ontime_over  = ExitRadicandW'(ontime_square_q) > exit_radicand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_gain_q     <= '0;
      exit_radicand_q <= '0;
      ontime_square_q <= '0;
    end else begin
      exit_gain_q     <= cfg_phase.diode_exit * cfg_phase.light_gain;
      exit_radicand_q <= ExitRadicandW'(exit_product >> 4);
      ontime_square_q <= comp_phase_ontime * comp_phase_ontime;
    end
  end

  // DIODE EMULATION
  // Entry waits for the level to stay below its threshold at the dwell's
  // count of period starts, as N changes do. Exit is taken at the first
  // period start that sees the level above DIODE_EXIT or a light-load token
  // past the exit on-time. The on-time is the earlier sign, because the
  // filtered level trails a load step by several periods while the
  // light-load bank drives the plant into continuous conduction.
  logic light_q;
  logic light_next;
  logic light_turn;
  logic [DwellW-1:0] light_dwell_q;
  logic [DwellW-1:0] light_dwell_next;
  logic [DiodeLevelW-1:0] diode_enter_q;
  logic [DiodeLevelW-1:0] diode_exit_q;
  logic [DwellW-1:0] light_dwell_need_q;
  logic below_enter;
  logic within_exit;

  // The levels and the dwell are compared from copies one clock late,
  // because a compare from the register port does not fit in front of
  // phase_comp_light.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diode_enter_q      <= DiodeEnterReset;
      diode_exit_q       <= DiodeExitReset;
      light_dwell_need_q <= DwellReset;
    end else begin
      diode_enter_q      <= cfg_phase.diode_enter;
      diode_exit_q       <= cfg_phase.diode_exit;
      light_dwell_need_q <= dwell_need;
    end
  end

  assign below_enter = compare_t'(phase_level) < compare_t'({1'b0, diode_enter_q});
  assign within_exit = compare_t'(phase_level) <= compare_t'({1'b0, diode_exit_q});
  assign light_next = light_q ? within_exit && !light_ontime_q : below_enter;
  assign light_dwell_next = light_dwell_q + DwellW'(1);
  assign light_turn = (light_next != light_q)
                      && (light_q || (light_dwell_next >= light_dwell_need_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      light_q       <= 1'b0;
      light_dwell_q <= '0;
    end else if (!cfg_phase.diode || !switching || (tb_light_count != count_t'(1))) begin
      light_q       <= 1'b0;
      light_dwell_q <= '0;
    end else if (tb_period_start) begin
      if (light_next == light_q) begin
        light_dwell_q <= '0;
      end else if (light_turn) begin
        light_q       <= light_next;
        light_dwell_q <= '0;
      end else begin
        light_dwell_q <= light_dwell_next;
      end
    end
  end

  // Soft start runs on the bank of its N, so its on-time says nothing here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      light_ontime_q <= 1'b0;
    end else if (!cfg_phase.diode || !switching || (tb_light_count != count_t'(1))) begin
      light_ontime_q <= 1'b0;
    end else if (tb_period_start) begin
      light_ontime_q <= ontime_over && !ref_soft_start;
    end
  end

  assign phase_diode = cfg_phase.diode && switching
                       && (ref_soft_start || (light_q && (tb_light_count == count_t'(1))));

  // The state the next period start will give light_q. The level and the
  // dwell it reads do not move between period starts, so a token entering
  // the compensator after the first clock of a period learns the mode of the
  // period it plans. Soft start keeps the bank of its N.
  assign phase_comp_light = cfg_phase.diode && switching && !ref_soft_start
                            && (tb_light_count == count_t'(1))
                            && (light_turn ? light_next : light_q);

  // ENTRY ON-TIME
  // In diode emulation the charge of one pulse grows with the square of its
  // on-time, so the on-time for a current I is sqrt(I * P * gain / 16). The
  // product takes two clocks after the filter update and the root one bit
  // per clock after that, 20 in all, and the result changes once per period.
  localparam int unsigned LevelW = CurTotW - 1;
  localparam int unsigned GainProdW = LevelW + LightGainW;
  localparam int unsigned RadicandW = 40;
  localparam int unsigned RootW = RadicandW / 2;
  localparam int unsigned TrialW = RootW + 2;
  localparam int unsigned RootCountW = 5;

  typedef logic [RootW-1:0] root_t;
  typedef logic [TrialW-1:0] trial_t;

  logic [LevelW-1:0] level_clamped;
  logic [GainProdW-1:0] gain_product_q;
  logic [GainProdW+TickW-1:0] period_product;
  logic product_go_q;
  logic [RadicandW-1:0] radicand_q;
  root_t remainder_q;  // at most twice the root so far, so it fits the root's width
  root_t root_q;
  logic [RootCountW-1:0] root_count_q;
  logic root_busy_q;
  trial_t remainder_shifted;
  trial_t root_trial;
  logic root_fits;
  ontime_t entry_q;

  assign level_clamped  = phase_level[CurTotW-1] ? '0 : LevelW'(phase_level);
  assign period_product = gain_product_q * cfg_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_go_q <= 1'b0;
    end else begin
      product_go_q <= evaluate_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_product_q <= '0;
    end else if (evaluate_q) begin
      gain_product_q <= level_clamped * cfg_phase.light_gain;
    end
  end

  assign remainder_shifted = {remainder_q, radicand_q[RadicandW-1-:2]};
  assign root_trial = {root_q, 2'b01};
  assign root_fits = remainder_shifted >= root_trial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radicand_q   <= '0;
      remainder_q  <= '0;
      root_q       <= '0;
      root_count_q <= '0;
      root_busy_q  <= 1'b0;
    end else if (product_go_q) begin
      radicand_q   <= RadicandW'(period_product >> 4);
      remainder_q  <= '0;
      root_q       <= '0;
      root_count_q <= '0;
      root_busy_q  <= 1'b1;
    end else if (root_busy_q) begin
      radicand_q   <= radicand_q << 2;
      remainder_q  <= RootW'(root_fits ? remainder_shifted - root_trial : remainder_shifted);
      root_q       <= {root_q[RootW-2:0], root_fits};
      root_count_q <= root_count_q + RootCountW'(1);
      root_busy_q  <= root_count_q != RootCountW'(RootW - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (root_busy_q && (root_count_q == RootCountW'(RootW - 1))) begin
      entry_q <= (root_q[RootW-2:OnTimeW-1] != '0) ? '1 : {root_q[OnTimeW-2:0], root_fits};
    end
  end

  assign phase_comp_entry = entry_q;

  // RESUME ON-TIME
  // The continuous-conduction on-time R * P * 4 / Vin for the present
  // reference, divided one quotient bit per clock after each filter update,
  // as the soft-start preset is.
  localparam int unsigned ResumeDividendW = RefW + TickW + 2;
  localparam int unsigned ResumeRemW = SAdcW + 1;
  localparam int unsigned ResumeCountW = $clog2(ResumeDividendW);

  logic [ResumeDividendW-1:0] resume_product;
  logic [ResumeDividendW-1:0] resume_divide_q;  // dividend, shifted out as quotient bits come in
  logic [SAdcW-1:0] resume_vin_q;
  logic [SAdcW-1:0] resume_remainder_q;
  logic [ResumeCountW-1:0] resume_count_q;
  logic resume_busy_q;
  logic [ResumeRemW-1:0] resume_shifted;
  logic [ResumeRemW-1:0] resume_divisor;
  logic resume_bit;
  logic [ResumeDividendW-1:0] resume_quotient;
  logic resume_last;
  ontime_t resume_q;

  assign resume_product = ResumeDividendW'(ref_phase_reference)
                          * ResumeDividendW'({cfg_period, 2'b00});
  assign resume_shifted = {resume_remainder_q, resume_divide_q[ResumeDividendW-1]};
  assign resume_divisor = ResumeRemW'(resume_vin_q);
  assign resume_bit = resume_shifted >= resume_divisor;
  assign resume_quotient = {resume_divide_q[ResumeDividendW-2:0], resume_bit};
  assign resume_last = resume_count_q == ResumeCountW'(ResumeDividendW - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_divide_q    <= '0;
      resume_vin_q       <= '0;
      resume_remainder_q <= '0;
      resume_count_q     <= '0;
      resume_busy_q      <= 1'b0;
    end else if (evaluate_q) begin
      resume_divide_q    <= resume_product;
      resume_vin_q       <= sense_phase_vin;
      resume_remainder_q <= '0;
      resume_count_q     <= '0;
      resume_busy_q      <= 1'b1;
    end else if (resume_busy_q) begin
      resume_divide_q    <= resume_quotient;
      resume_remainder_q <= SAdcW'(resume_bit ? resume_shifted - resume_divisor : resume_shifted);
      resume_count_q     <= resume_count_q + ResumeCountW'(1);
      resume_busy_q      <= !resume_last;
    end
  end

  // A Vin of zero would divide by zero, so the on-time falls back to zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q <= '0;
    end else if (resume_busy_q && resume_last) begin
      resume_q <= (resume_vin_q == '0) ? '0
                : (|resume_quotient[ResumeDividendW-1:OnTimeW]) ? '1 : resume_quotient[OnTimeW-1:0];
    end
  end

  assign phase_comp_resume = resume_q;

  // COUNTERS AND INTERRUPTS
  logic diode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diode_q <= 1'b0;
    end else begin
      diode_q <= phase_diode;
    end
  end

  // The N interrupt is registered, because count_moved reads the copy of N
  // that drives every table select here
  logic irq_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_count_q <= 1'b0;
    end else begin
      irq_count_q <= phase_restart || (cfg_phase.auto_count && switching && count_moved);
    end
  end

  assign phase_irq_count = irq_count_q;
  assign phase_irq_diode = phase_diode != diode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_adds          <= '0;
      phase_sheds         <= '0;
      phase_restarts      <= '0;
      phase_diode_entries <= '0;
    end else begin
      if (take_up && phase_adds != '1) begin
        phase_adds <= phase_adds + 16'd1;
      end
      if (take_down && phase_sheds != '1) begin
        phase_sheds <= phase_sheds + 16'd1;
      end
      if (phase_restart && phase_restarts != '1) begin
        phase_restarts <= phase_restarts + 16'd1;
      end
      if (phase_diode && !diode_q && phase_diode_entries != '1) begin
        phase_diode_entries <= phase_diode_entries + 16'd1;
      end
    end
  end

endmodule
