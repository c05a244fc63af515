// Banked PID compensator with anti-windup, output clamp and bumpless bank switch.
module wv_comp
  import wv_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    // The shared configuration carries every unit's fields and this unit
    // reads only its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vtok_t   sense_comp_vtok,
    input  ref_t    ref_comp_reference,
    input  logic    ref_comp_preset,
    input  ontime_t ref_comp_preset_value,
    input  logic    dist_comp_saturated,
    input  logic    switching,
    input  bank_t   cfg_light,              // light-load bank, direct
    input  logic    phase_comp_light,
    input  ontime_t phase_comp_entry,
    input  ontime_t phase_comp_resume,
    output utok_t   comp_comb_utok
);

  localparam int unsigned ShiftedW = ProdW + ShiftMax;  // product after the post-shift
  localparam int unsigned AccW = ShiftedW + 2;  // integrator plus P and D
  localparam int unsigned RawW = AccW - IntFracW;  // u before the clamp

  typedef logic signed [ErrW-1:0] err_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [IntW-1:0] integ_t;

  // ACTIVE COPIES
  bank_t [NumPhases-1:0] bank_q;
  ontime_t umax_q;
  logic loaded_q;
  logic copy_en;
  logic copy_token;  // copy_en without the valid, for the coefficient pick
  tick_t room_ticks;
  fine_t room_fine;
  ontime_t umax_next;

  // While the outputs are stopped an apply lands without a marked token, so
  // the copies follow the staging registers until switching starts.
  assign copy_token = !loaded_q || !switching || sense_comp_vtok.tag.apply;
  assign copy_en = !loaded_q || !switching || (sense_comp_vtok.valid && sense_comp_vtok.tag.apply);

  // Chain room is P minus the minimum off time, never below zero
  assign room_ticks = cfg.period - TickW'(cfg.min_off);
  assign room_fine = (TickW'(cfg.min_off) > cfg.period) ? '0 : {room_ticks, {FineFracW{1'b0}}};
  assign umax_next = (room_fine < cfg.ontime_max) ? room_fine : cfg.ontime_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (!loaded_q) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
      umax_q <= '0;
    end else if (copy_en) begin
      bank_q <= cfg.bank;
      umax_q <= umax_next;
    end
  end

  // LOOP STATE
  err_t e_prev_q;
  integ_t integ_q;
  ontime_t u_prev_q;
  logic sat_hi_q;
  logic sat_lo_q;
  phase_t bank_prev_q;
  logic light_prev_q;

  // PRESET
  // A preset waits for a gap between tokens. Writing it while a token is in
  // flight would mix old and new state inside one token.
  logic preset_pending_q;
  ontime_t preset_value_q;
  logic pipe_idle;
  logic preset_go;
  ontime_t preset_value;

  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;

  assign pipe_idle = !(sense_comp_vtok.valid || s2_valid_q || s3_valid_q || s4_valid_q);
  assign preset_go = (ref_comp_preset || preset_pending_q) && pipe_idle;
  assign preset_value = ref_comp_preset ? ref_comp_preset_value : preset_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_pending_q <= 1'b0;
    end else begin
      preset_pending_q <= (ref_comp_preset || preset_pending_q) && !pipe_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_value_q <= '0;
    end else if (ref_comp_preset) begin
      preset_value_q <= ref_comp_preset_value;
    end
  end

  // CLOCK 2: ERROR AND DIFFERENCE
  logic s1_ok;
  logic signed [RefW+4:0] reference_wide;
  logic signed [RefW+4:0] error_fine;
  logic signed [RefW:0] error_full;
  err_t error;
  logic signed [ErrW:0] delta_full;
  logic signed [ErrW:0] delta_quiet_full;
  err_t delta;

  phase_t entry_index;
  logic signed [CoefW-1:0] entry_kp;
  logic signed [CoefW-1:0] entry_ki;
  logic signed [CoefW-1:0] entry_kd;
  logic [ShiftW-1:0] entry_code;
  logic [ShiftW-1:0] entry_shift;

  logic token_light;

  tag_t s2_tag_q;
  logic s2_light_q;
  ontime_t s2_handover_q;  // entry on-time in diode emulation, resume on-time outside it
  err_t s2_error_p_q;
  logic s2_quiet_q;
  err_t s2_error_i_q;
  err_t s2_delta_q;
  logic signed [CoefW-1:0] s2_kp_q;
  logic signed [CoefW-1:0] s2_ki_q;
  logic signed [CoefW-1:0] s2_kd_q;
  logic [ShiftW-1:0] s2_shift_q;

  assign s1_ok = sense_comp_vtok.valid && sense_comp_vtok.tag.sample_ok;

  assign reference_wide = {5'b0, ref_comp_reference};
  assign error_fine = reference_wide - (RefW + 5)'(sense_comp_vtok.volt) + (RefW + 5)'(8);
  assign error_full = (RefW + 1)'(error_fine >>> VFracW);
  assign error = sat_err(error_full);

  // SETTLED STATE
  // P and D see zero while the error stays inside the settled band.
  localparam int unsigned RunW = 6;
  localparam int unsigned RunLen = 32;
  localparam int signed RunSumMax = 4;
  logic settled_q;
  logic [RunW-1:0] run_count_q;
  logic signed [RunW+1:0] run_sum_q;
  logic e_in1;
  logic e_in2;
  logic s1_switch;
  logic [RunW-1:0] run_count_inc;
  logic signed [RunW+1:0] run_sum_inc;
  logic run_full;
  logic run_quiet;
  logic quiet;
  logic settled_next;
  logic [RunW-1:0] run_count_next;
  logic signed [RunW+1:0] run_sum_next;
  err_t error_pd;

  assign e_in1 = (error >= -err_t'(1)) && (error <= err_t'(1));
  assign e_in2 = (error >= -err_t'(2)) && (error <= err_t'(2));
  assign s1_switch = (sense_comp_vtok.tag.bank != bank_prev_q) || (token_light != light_prev_q);
  assign run_count_inc = run_count_q + 1'b1;
  assign run_sum_inc = run_sum_q + (RunW + 2)'(error);
  assign run_full = e_in1 && (run_count_inc == RunW'(RunLen));
  assign run_quiet = run_full && (run_sum_inc >= -(RunW + 2)'(RunSumMax))
                     && (run_sum_inc <= (RunW + 2)'(RunSumMax));

  always_comb begin
    settled_next = settled_q;
    run_count_next = run_count_q;
    run_sum_next = run_sum_q;
    quiet = 1'b0;
    if (s1_switch) begin
      settled_next   = 1'b0;
      run_count_next = '0;
      run_sum_next   = '0;
    end else if (settled_q) begin
      if (e_in2) begin
        quiet = 1'b1;
      end else begin
        settled_next = 1'b0;
      end
    end else if (!e_in1 || run_full) begin
      run_count_next = '0;
      run_sum_next = '0;
      settled_next = run_quiet;
      quiet = run_quiet;
    end else begin
      run_count_next = run_count_inc;
      run_sum_next   = run_sum_inc;
    end
  end

  // FINE ERROR AND FILTER
  // Both are read only on quiet tokens, and there they fit ErrW bits.
  err_t error_sub;  // R - v, 1/16 LSB
  err_t efilt_q;  // filtered error_sub, 1/128 LSB
  err_t efilt_next;
  err_t error_p;
  err_t error_i;

  assign error_sub  = err_t'(error_fine - (RefW + 5)'(8));
  assign efilt_next = quiet ? efilt_q + error_sub - (efilt_q >>> 3) : error_sub <<< 3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      efilt_q <= '0;
    end else if (preset_go) begin
      efilt_q <= '0;
    end else if (s1_ok) begin
      efilt_q <= efilt_next;
    end
  end

  // Both differences are formed, so quiet only drives the select
  assign error_pd = quiet ? '0 : error;
  assign error_p = quiet ? (token_light ? efilt_next : '0) : error;
  assign error_i = quiet ? error_sub : error;
  assign delta_full = (ErrW + 1)'(error) - (ErrW + 1)'(e_prev_q);
  assign delta_quiet_full = -(ErrW + 1)'(e_prev_q);
  assign delta = quiet ? sat_err((RefW + 1)'(delta_quiet_full)) : sat_err((RefW + 1)'(delta_full));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q   <= 1'b0;
      run_count_q <= '0;
      run_sum_q   <= '0;
    end else if (preset_go) begin
      settled_q   <= 1'b0;
      run_count_q <= '0;
      run_sum_q   <= '0;
    end else if (s1_ok) begin
      settled_q   <= settled_next;
      run_count_q <= run_count_next;
      run_sum_q   <= run_sum_next;
    end
  end

  // Coefficients are picked here, off the multiplier path. A marked token
  // takes them straight from cfg because the copy lands on this same edge.
  // The light-load bank serves only N = 1, so a token of another N leaves
  // diode emulation even when the manager has not yet seen the change.
  assign token_light = phase_comp_light && (sense_comp_vtok.tag.count == count_t'(1));
  assign entry_index = sense_comp_vtok.tag.bank;
  assign entry_kp = token_light ? cfg_light.kp
                  : copy_token ? cfg.bank[entry_index].kp : bank_q[entry_index].kp;
  assign entry_ki = token_light ? cfg_light.ki
                  : copy_token ? cfg.bank[entry_index].ki : bank_q[entry_index].ki;
  assign entry_kd = token_light ? cfg_light.kd
                  : copy_token ? cfg.bank[entry_index].kd : bank_q[entry_index].kd;
  assign entry_code = token_light ? cfg_light.shift
                    : copy_token ? cfg.bank[entry_index].shift : bank_q[entry_index].shift;
  assign entry_shift = (entry_code > ShiftW'(ShiftMax)) ? '0 : ShiftW'(ShiftMax) - entry_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= sense_comp_vtok.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_tag_q   <= '0;
      s2_light_q <= 1'b0;
      s2_handover_q <= '0;
      s2_error_p_q <= '0;
      s2_quiet_q <= 1'b0;
      s2_error_i_q <= '0;
      s2_delta_q <= '0;
      s2_kp_q    <= '0;
      s2_ki_q    <= '0;
      s2_kd_q    <= '0;
      s2_shift_q <= '0;
    end else if (sense_comp_vtok.valid) begin
      s2_tag_q   <= sense_comp_vtok.tag;
      s2_light_q <= token_light;
      s2_handover_q <= token_light ? phase_comp_entry : phase_comp_resume;
      s2_error_p_q <= error_p;
      s2_quiet_q <= quiet;
      s2_error_i_q <= error_i;
      s2_delta_q <= delta;
      s2_kp_q    <= entry_kp;
      s2_ki_q    <= entry_ki;
      s2_kd_q    <= entry_kd;
      s2_shift_q <= entry_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_prev_q <= '0;
    end else if (preset_go) begin
      e_prev_q <= '0;
    end else if (s1_ok) begin
      e_prev_q <= error_pd;
    end
  end

  // CLOCK 3: PRODUCTS
  // Quiet tokens scale P and I down. P works on the filtered error (1/128
  // LSB) and I on the fine error (1/16 LSB), so the shifts include 7 and 4.
  localparam int unsigned QuietPShift = 12;
  localparam int unsigned QuietIShift = 9;
  localparam int unsigned LightQuietIShift = 13;
  logic signed [ProdW-1:0] prod_p;
  logic signed [ProdW-1:0] prod_i;
  logic signed [ProdW-1:0] prod_d;

  tag_t s3_tag_q;
  logic s3_light_q;
  ontime_t s3_handover_q;
  logic s3_quiet_q;
  shifted_t s3_p_q;
  shifted_t s3_i_q;
  shifted_t s3_d_q;

  assign prod_p = ProdW'(s2_kp_q) * ProdW'(s2_error_p_q);
  assign prod_i = ProdW'(s2_ki_q) * ProdW'(s2_error_i_q);
  assign prod_d = ProdW'(s2_kd_q) * ProdW'(s2_delta_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_tag_q <= '0;
      s3_light_q <= 1'b0;
      s3_handover_q <= '0;
      s3_quiet_q <= 1'b0;
      s3_p_q <= '0;
      s3_i_q <= '0;
      s3_d_q <= '0;
    end else if (s2_valid_q) begin
      s3_tag_q <= s2_tag_q;
      s3_light_q <= s2_light_q;
      s3_handover_q <= s2_handover_q;
      s3_quiet_q <= s2_quiet_q;
      s3_p_q <= s2_quiet_q ? (ShiftedW'(prod_p) <<< s2_shift_q) >>> QuietPShift
                            : ShiftedW'(prod_p) <<< s2_shift_q;
      s3_i_q <= !s2_quiet_q ? ShiftedW'(prod_i) <<< s2_shift_q
              : s2_light_q ? (ShiftedW'(prod_i) <<< s2_shift_q) >>> LightQuietIShift
              : (ShiftedW'(prod_i) <<< s2_shift_q) >>> QuietIShift;
      s3_d_q <= ShiftedW'(prod_d) <<< s2_shift_q;
    end
  end

  // CLOCK 4: INTEGRATOR
  acc_t int_lo;
  acc_t int_hi;
  logic bank_switch;
  logic light_enter;
  logic light_leave;
  ontime_t u_target;
  logic int_hold;
  acc_t u_prev_wide;
  acc_t integ_bumpless;
  acc_t integ_sum;
  acc_t integ_raw;
  integ_t integ_next;

  tag_t s4_tag_q;
  logic s4_quiet_q;
  shifted_t s4_p_q;
  logic signed [ShiftedW:0] s4_pd_q;

  assign int_lo = AccW'(s3_light_q ? cfg_light.int_min : bank_q[s3_tag_q.bank].int_min) <<< IntFracW;
  assign int_hi = AccW'(s3_light_q ? cfg_light.int_max : bank_q[s3_tag_q.bank].int_max) <<< IntFracW;

  // Entering diode emulation hands over to the on-time for the present
  // current, and leaving it to the continuous-conduction on-time for the
  // present reference and Vin.
  assign light_enter = s3_light_q && !light_prev_q;
  assign light_leave = !s3_light_q && light_prev_q;
  assign bank_switch = (s3_tag_q.bank != bank_prev_q) || light_enter || light_leave;
  assign u_target = (light_enter || light_leave) ? s3_handover_q : u_prev_q;
  assign int_hold = s3_tag_q.hold || dist_comp_saturated ||
      (sat_hi_q && !s3_i_q[ShiftedW-1] && (s3_i_q != '0)) || (sat_lo_q && s3_i_q[ShiftedW-1]);

  // The bank switch solves for the integrator that keeps u unchanged.
  // Leaving diode emulation instead sets the integrator to the resume
  // on-time and lets P and D act on the present error. Solving there would
  // write the D term of a load step into an integrator that Ki takes many
  // periods to drain.
  acc_t handover_p;
  acc_t handover_d;

  assign handover_p = light_leave ? '0 : AccW'(s3_p_q);
  assign handover_d = light_leave ? '0 : AccW'(s3_d_q);
  assign u_prev_wide = AccW'({u_target, {IntFracW{1'b0}}});
  assign integ_bumpless = u_prev_wide - handover_p - handover_d;
  assign integ_sum = AccW'(integ_q) + AccW'(s3_i_q);
  assign integ_raw = bank_switch ? integ_bumpless : integ_sum;
  assign integ_next = IntW'(clamp_acc(integ_raw, int_lo, int_hi));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_tag_q <= '0;
      s4_quiet_q <= 1'b0;
      s4_p_q <= '0;
      s4_pd_q <= '0;
    end else if (s3_valid_q) begin
      s4_tag_q <= s3_tag_q;
      s4_quiet_q <= s3_quiet_q;
      s4_p_q <= s3_p_q;
      s4_pd_q <= (ShiftedW + 1)'(s3_p_q) + (ShiftedW + 1)'(s3_d_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q      <= '0;
      bank_prev_q  <= '0;
      light_prev_q <= 1'b0;
    end else if (preset_go) begin
      integ_q      <= IntW'({preset_value, {IntFracW{1'b0}}});
      light_prev_q <= 1'b0;
    end else if (s3_valid_q && s3_tag_q.sample_ok) begin
      if (bank_switch || !int_hold) begin
        integ_q <= integ_next;
      end
      bank_prev_q  <= s3_tag_q.bank;
      light_prev_q <= s3_light_q;
    end
  end

  // CLOCK 5: SUM AND CLAMP
  localparam int KeepHalf = 1 << (IntFracW - 1);
  acc_t acc;
  logic signed [RawW-1:0] u_raw;
  logic over;
  logic under;
  ontime_t u_new;
  ontime_t u_out;

  utok_t utok_q;

  // A quiet token keeps u until the integrator (with P, which only the
  // light-load bank keeps) has moved a whole fine LSB away from it. Otherwise
  // an integrator resting on a rounding boundary steps u by one LSB in time
  // with the error and pumps the LC resonance.
  acc_t keep_diff;
  logic keep;

  assign keep_diff = AccW'(integ_q) + AccW'(s4_p_q) - AccW'({u_prev_q, {IntFracW{1'b0}}});
  assign keep = s4_quiet_q && (keep_diff >= -AccW'(KeepHalf)) && (keep_diff < AccW'(3 * KeepHalf));

  assign acc = AccW'(integ_q) + AccW'(s4_pd_q);
  assign u_raw = keep ? RawW'(u_prev_q) : RawW'(acc >>> IntFracW);
  assign under = u_raw[RawW-1];
  assign over = !under && (u_raw > $signed({{(RawW - OnTimeW) {1'b0}}, umax_q}));
  assign u_new = under ? '0 : over ? umax_q : ontime_t'(u_raw);
  assign u_out = s4_tag_q.sample_ok ? u_new : u_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_prev_q <= '0;
      sat_hi_q <= 1'b0;
      sat_lo_q <= 1'b0;
    end else if (preset_go) begin
      u_prev_q <= preset_value;
      sat_hi_q <= 1'b0;
      sat_lo_q <= 1'b0;
    end else if (s4_valid_q && s4_tag_q.sample_ok) begin
      u_prev_q <= u_new;
      sat_hi_q <= over;
      sat_lo_q <= under;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      utok_q <= '0;
    end else begin
      utok_q.valid <= s4_valid_q;
      if (s4_valid_q) begin
        utok_q.tag    <= s4_tag_q;
        utok_q.ontime <= u_out;
      end
    end
  end

  assign comp_comb_utok = utok_q;

  // HELPERS
  function automatic err_t sat_err(input logic signed [RefW:0] value);
    logic fits;
    fits = (value[RefW:ErrW-1] == '0) || (value[RefW:ErrW-1] == '1);
    if (fits) begin
      sat_err = err_t'(value);
    end else begin
      sat_err = {value[RefW], {(ErrW - 1) {!value[RefW]}}};
    end
  endfunction

  // The upper limit is tested first, so it wins if the limits cross
  function automatic acc_t clamp_acc(input acc_t value, input acc_t low, input acc_t high);
    if (value > high) begin
      clamp_acc = high;
    end else if (value < low) begin
      clamp_acc = low;
    end else begin
      clamp_acc = value;
    end
  endfunction

endmodule
