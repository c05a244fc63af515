// Voltage reference with DVID ramp, load line and soft start into pre-bias.
module wv_ref
  import wv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // The shared configuration carries every unit's fields and this unit
    // reads only its own.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         tb_apply_done,
    input  logic                         run,
    input  logic                         prot_ref_rest,
    input  logic                         rst_req,
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  logic       [TargetCodeW-1:0] cmd_target,
    input  logic       [      SlewW-1:0] cmd_slew,
    // Only the sample and its valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  vtok_t                        sense_ref_vtok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      SAdcW-1:0] sense_ref_vin,
    input  cur_total_t                   sense_ref_current,
    input  logic                         sense_ref_current_update,
    output ref_t                         ref_comp_reference,
    output logic                         ref_comp_preset,
    output ontime_t                      ref_comp_preset_value,
    output logic                         ref_comb_start,
    output ontime_t                      ref_comb_start_value,
    output logic                         ref_switching,
    output logic                         ref_soft_start,
    output logic                         ref_ramping,
    output logic                         ref_prot_ramp_down,
    output logic                         ref_settled,
    output logic                         ref_target_clamped
);

  localparam int unsigned RampW = RefW + SlewFracW;
  localparam int unsigned DividendW = RefW + TickW + 2;  // vstart * P * 4
  localparam int unsigned RemW = SAdcW + 1;
  localparam int unsigned DivCountW = $clog2(DividendW);
  localparam int unsigned SettleClocks = 8;
  localparam int unsigned RestWindow = 256;  // clocks between compared samples
  localparam logic signed [VoltW:0] RestTolerance = 512;  // 32 ADC LSB
  localparam int unsigned RestTries = 16;
  localparam volt_t RestFloor = 256;  // 8 mV
  localparam volt_t RestCeiling = 65024;  // 2.032 V, just below ADC full scale
  localparam int unsigned CurLowW = 9;  // load-line product split
  localparam int unsigned CurHighW = CurTotW - CurLowW;
  localparam int unsigned LineProdW = CurTotW + LoadLineW;
  localparam int unsigned DropW = LineProdW - LoadLineW;

  typedef logic [RampW-1:0] ramp_t;

  typedef enum logic [2:0] {
    SsIdle,
    SsWait,
    SsScale,
    SsDivide,
    SsPreset,
    SsSettle,
    SsRamp,
    SsRegulate
  } ss_state_e;

  // ACTIVE COPIES
  logic loaded_q;
  logic copy_en;
  ref_t target_min_q;
  ref_t target_max_q;
  logic [7:0][SlewRateW-1:0] slew_rate_q;
  logic [SlewW-1:0] soft_start_slew_q;
  logic [LoadLineW-1:0] load_line_q;

  assign copy_en = !loaded_q || tb_apply_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (!loaded_q) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_min_q      <= '0;
      target_max_q      <= '0;
      slew_rate_q       <= '0;
      soft_start_slew_q <= '0;
      load_line_q       <= '0;
    end else if (copy_en) begin
      target_min_q      <= cfg.target_min;
      target_max_q      <= cfg.target_max;
      slew_rate_q       <= cfg.slew_rate;
      soft_start_slew_q <= cfg.soft_start_slew;
      load_line_q       <= cfg.load_line;
    end
  end

  // TARGET REQUEST
  // A fast command beats an apply on the same clock. An apply moves the
  // target only when software staged one since the previous apply.
  logic cmd_accept;
  logic apb_take;
  ref_t target_req_q;
  logic [SlewW-1:0] slew_code_q;

  // Ready drops as soon as rst_n is seen low, because a command taken
  // during the output hold would be lost at the core reset.
  assign cmd_ready  = loaded_q & ~rst_req;
  assign cmd_accept = cmd_valid && cmd_ready;
  assign apb_take   = tb_apply_done && cfg.target_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_req_q <= '0;
      slew_code_q  <= '0;
    end else if (cmd_accept) begin
      target_req_q <= RefW'(cmd_target) * RefW'(TargetStep);
      slew_code_q  <= cmd_slew;
    end else if (!loaded_q || apb_take) begin
      target_req_q <= cfg.target;
      slew_code_q  <= '0;
    end
  end

  // CLAMP
  ref_t target_q;
  logic clamped_q;
  ref_t target_floor;

  assign target_floor = (target_req_q < target_min_q) ? target_min_q : target_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q  <= '0;
      clamped_q <= 1'b0;
    end else begin
      target_q  <= (target_floor > target_max_q) ? target_max_q : target_floor;
      clamped_q <= (target_req_q < target_min_q) || (target_req_q > target_max_q);
    end
  end

  assign ref_target_clamped = clamped_q;

  // SOFT START SEQUENCE
  ss_state_e state_q;
  ss_state_e state_next;
  logic switching_q;
  logic settled_q;
  logic soft_start_q;
  logic start_sample;
  ref_t start_volt;
  ref_t start_q;
  logic [SAdcW-1:0] vin_q;
  logic [DividendW-1:0] divide_q;  // dividend, shifted out as quotient bits come in
  logic [SAdcW-1:0] remainder_q;
  logic [DivCountW-1:0] divide_count_q;
  logic [$clog2(SettleClocks)-1:0] settle_count_q;
  logic [RemW-1:0] remainder_shift;
  logic quotient_bit;
  logic [DividendW-1:0] quotient;
  logic divide_last;
  ontime_t preset_next;
  logic preset_q;
  ontime_t preset_value_q;
  ramp_t ramp_q;
  ramp_t ramp_target;
  logic start_take;

  assign start_sample = sense_ref_vtok.valid && sense_ref_vtok.tag.sample_ok;
  assign start_volt = sense_ref_vtok.volt[VoltW-1] ? '0 :
      (|sense_ref_vtok.volt[VoltW-2:RefW]) ? '1 : sense_ref_vtok.volt[RefW-1:0];

  assign ramp_target = {target_q, {SlewFracW{1'b0}}};

  // OUTPUT AT REST
  // After OVP has held the phases low, the start voltage is taken only once
  // the output has stopped moving. An inductor can then still carry a large
  // current that the body diodes hand to the output over some tens of
  // microseconds, and a ramp started below that would trip OVP again.
  logic rest_base_valid_q;
  volt_t rest_base_q;
  logic [$clog2(RestWindow)-1:0] rest_clocks_q;
  logic [$clog2(RestTries)-1:0] rest_tries_q;
  logic rest_window_done;
  volt_t rest_volt;
  logic signed [VoltW:0] rest_drift;
  logic rest_still;
  logic rest_in_range;
  logic rest_rebase;

  assign rest_window_done = rest_clocks_q == $clog2(RestWindow)'(RestWindow - 1);
  assign rest_volt = sense_ref_vtok.volt;
  assign rest_drift = (VoltW + 1)'(rest_volt) - (VoltW + 1)'(rest_base_q);
  assign rest_still = (rest_drift <= RestTolerance) && (rest_drift >= -RestTolerance);
  // A reading near either end of the ADC range may be clipped, so a
  // negative output that is still rising looks still. Such samples never
  // count as at rest, which makes a start from 0 V wait out every try.
  assign rest_in_range = (rest_volt > RestFloor) && (rest_volt < RestCeiling);
  assign start_take = (state_q == SsWait) && start_sample && (!prot_ref_rest
      || (rest_base_valid_q && rest_window_done
      && ((rest_still && rest_in_range) || (rest_tries_q == '1))));
  assign rest_rebase = (state_q == SsWait) && start_sample && !start_take
      && (!rest_base_valid_q || rest_window_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_base_valid_q <= 1'b0;
      rest_base_q       <= '0;
      rest_clocks_q     <= '0;
      rest_tries_q      <= '0;
    end else if (!run || (state_q != SsWait)) begin
      rest_base_valid_q <= 1'b0;
      rest_clocks_q     <= '0;
      rest_tries_q      <= '0;
    end else if (rest_rebase) begin
      rest_base_valid_q <= 1'b1;
      rest_base_q       <= rest_volt;
      rest_clocks_q     <= '0;
      if (rest_base_valid_q) begin
        rest_tries_q <= rest_tries_q + 1'b1;
      end
    end else if (!rest_window_done) begin
      rest_clocks_q <= rest_clocks_q + 1'b1;
    end
  end

  // Restoring division, one quotient bit per clock
  assign remainder_shift = {remainder_q, divide_q[DividendW-1]};
  assign quotient_bit = remainder_shift >= RemW'(vin_q);
  assign quotient = {divide_q[DividendW-2:0], quotient_bit};
  assign divide_last = divide_count_q == DivCountW'(DividendW - 1);

  // Vin of zero would divide by zero, so the preset falls back to zero
  assign preset_next = (vin_q == '0) ? '0 :
      (|quotient[DividendW-1:OnTimeW]) ? '1 : quotient[OnTimeW-1:0];

  // The mode flags leave the unit as registers decoded from the next state,
  // because each of them fans out to most units of the loop.
  always_comb begin
    state_next = state_q;
    if (!run) begin
      state_next = SsIdle;
    end else begin
      unique case (state_q)
        SsIdle: state_next = SsWait;
        SsWait: begin
          if (start_take) begin
            state_next = SsScale;
          end
        end
        SsScale: state_next = SsDivide;
        SsDivide: begin
          if (divide_last) begin
            state_next = SsPreset;
          end
        end
        SsPreset: state_next = SsSettle;
        SsSettle: begin
          if (settle_count_q == $clog2(SettleClocks)'(SettleClocks - 1)) begin
            state_next = SsRamp;
          end
        end
        SsRamp: begin
          if (ramp_q == ramp_target) begin
            state_next = SsRegulate;
          end
        end
        SsRegulate: state_next = SsRegulate;
        default: state_next = SsIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SsIdle;
      switching_q  <= 1'b0;
      settled_q    <= 1'b0;
      soft_start_q <= 1'b0;
    end else begin
      state_q      <= state_next;
      switching_q  <= state_next == SsRamp || state_next == SsRegulate;
      settled_q    <= state_next == SsRegulate;
      soft_start_q <= state_next != SsIdle && state_next != SsRegulate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      vin_q   <= '0;
    end else if (start_take) begin
      start_q <= start_volt;
      vin_q   <= sense_ref_vin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_q       <= '0;
      remainder_q    <= '0;
      divide_count_q <= '0;
    end else if (state_q == SsScale) begin
      divide_q       <= DividendW'(start_q) * DividendW'({cfg.period, 2'b00});
      remainder_q    <= '0;
      divide_count_q <= '0;
    end else if (state_q == SsDivide) begin
      divide_q       <= quotient;
      remainder_q    <= SAdcW'(quotient_bit ? remainder_shift - RemW'(vin_q) : remainder_shift);
      divide_count_q <= divide_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (state_q == SsSettle) begin
      settle_count_q <= settle_count_q + 1'b1;
    end else begin
      settle_count_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_q <= 1'b0;
    end else begin
      preset_q <= run && state_q == SsDivide && divide_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_value_q <= '0;
    end else if (state_q == SsDivide && divide_last) begin
      preset_value_q <= preset_next;
    end
  end

  // The comb is refilled with the preset two clocks before the first Ramp
  // clock. The tokens the compensator passed before its preset have left the
  // comb input by then, and the first token that reaches the distributor
  // while switching already sees the refill.
  logic comb_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_start_q <= 1'b0;
    end else begin
      comb_start_q <= run && state_q == SsSettle &&
          settle_count_q == $clog2(SettleClocks)'(SettleClocks - 3);
    end
  end

  assign ref_comp_preset       = preset_q;
  assign ref_comp_preset_value = preset_value_q;
  assign ref_comb_start        = comb_start_q;
  assign ref_comb_start_value  = preset_value_q;
  assign ref_switching         = switching_q;
  assign ref_settled           = settled_q;
  assign ref_soft_start        = soft_start_q;

  // RAMP
  logic ramp_moving;
  logic [SlewW-1:0] ramp_code;
  logic [SlewRateW-1:0] ramp_rate;
  logic [RampW:0] ramp_up;
  logic signed [RampW+1:0] ramp_down;
  ramp_t ramp_next;

  assign ramp_moving = state_q == SsRamp || state_q == SsRegulate;
  assign ramp_code = (state_q == SsRamp) ? soft_start_slew_q : slew_code_q;
  assign ramp_rate = slew_rate_q[ramp_code];
  assign ramp_up = (RampW + 1)'(ramp_q) + (RampW + 1)'(ramp_rate);
  assign ramp_down = $signed((RampW + 2)'(ramp_q)) - $signed((RampW + 2)'(ramp_rate));

  // A zero rate steps straight to the target rather than never arriving
  always_comb begin
    if (ramp_rate == '0) begin
      ramp_next = ramp_target;
    end else if (ramp_q < ramp_target) begin
      ramp_next = (ramp_up >= (RampW + 1)'(ramp_target)) ? ramp_target : ramp_t'(ramp_up);
    end else begin
      ramp_next = (ramp_down <= $signed((RampW + 2)'(ramp_target))) ? ramp_target :
          ramp_t'(ramp_down);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_q <= '0;
    end else if (run && start_take) begin
      ramp_q <= {start_volt, {SlewFracW{1'b0}}};
    end else if (ramp_moving) begin
      ramp_q <= ramp_next;
    end
  end

  assign ref_ramping = ramp_q != ramp_target;
  assign ref_prot_ramp_down = ramp_q > ramp_target;

  // LOAD LINE
  // The current is split into a low and a high part so that neither
  // multiplier exceeds 18 by 18 bits.
  cur_total_t current_q;
  logic [CurLowW+LoadLineW-1:0] line_low_q;
  logic signed [CurHighW+LoadLineW:0] line_high_q;
  logic signed [LineProdW-1:0] line_product;
  logic signed [DropW-1:0] drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
    end else if (sense_ref_current_update) begin
      current_q <= sense_ref_current;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_low_q  <= '0;
      line_high_q <= '0;
    end else begin
      line_low_q <= (CurLowW + LoadLineW)'(current_q[CurLowW-1:0]) *
          (CurLowW + LoadLineW)'(load_line_q);
      line_high_q <= (CurHighW + LoadLineW + 1)'($signed(
          current_q[CurTotW-1:CurLowW]
      )) * $signed(
          (CurHighW + LoadLineW + 1)'(load_line_q)
      );
    end
  end

  assign line_product = (LineProdW'(line_high_q) <<< CurLowW) + $signed(LineProdW'(line_low_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= DropW'(line_product >>> LoadLineW);
    end
  end

  // REFERENCE
  logic signed [RefW+3:0] reference_raw;
  ref_t reference_q;

  assign reference_raw = $signed((RefW + 4)'(ramp_q[RampW-1:SlewFracW])) - (RefW + 4)'(drop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
    end else begin
      reference_q <= reference_raw[RefW+3] ? '0 : (|reference_raw[RefW+2:RefW]) ? '1 :
          reference_raw[RefW-1:0];
    end
  end

  assign ref_comp_reference = reference_q;

endmodule
