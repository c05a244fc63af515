// Light-load average current of phase 0 in discontinuous conduction.
module wv_sense_light
  import wv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   run,
    input  logic                   dpwm_sense_on_edge,     // phase 0 turned on
    input  logic                   phase_sense_diode,
    input  edge_t                  dpwm_sense_active,      // phase 0 active plan
    input  cur_t                   sense_phase_current,    // phase 0 sampled current
    input  logic                   isample_light_round,    // that sample a tick past (W + 1) >> 1
    input  logic  [     SAdcW-1:0] sense_vin,
    input  logic  [DiodeDropW-1:0] regs_sense_diode_drop,
    input  vtok_t                  sense_comp_vtok,
    output cur_t                   sense_light_current,
    output logic                   sense_light_update
);

  localparam int unsigned PeriodW = 12;  // T in ticks, at most 4095
  localparam int unsigned OnW = TickW + 4;  // on-time in 1/8 tick
  localparam int unsigned RatioFracW = 14;
  localparam int unsigned VinShift = 4;  // 4 mV over 1/16 of 0.5 mV, per 1/8 tick
  localparam int unsigned VoltFloor = 16;  // one ADC LSB
  localparam int unsigned VoltClampW = 16;
  localparam int unsigned DropShift = 7;  // 4 mV over 1/16 of 0.5 mV
  localparam int unsigned VinSumW = SAdcW + 1;
  localparam int unsigned VoltSumW = VoltClampW + 1;
  localparam int unsigned NumW = OnW + VinSumW + VinShift;  // 30
  localparam int unsigned DenW = VoltSumW + PeriodW;  // 29
  localparam int unsigned SpanW = TickW + 5;  // 32 times the sample offset
  localparam int unsigned MagW = CurW - 1;  // sampled current, clipped at zero
  localparam int unsigned StepW = $clog2(RatioFracW + 1);

  typedef logic [PeriodW-1:0] period_t;
  typedef logic [OnW-1:0] pulse_time_t;
  typedef logic [SpanW-1:0] span_t;

  // LATEST V SAMPLE
  logic [VoltClampW-1:0] volt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      volt_q <= VoltClampW'(VoltFloor);
    end else if (sense_comp_vtok.valid && sense_comp_vtok.tag.sample_ok) begin
      if (sense_comp_vtok.volt < volt_t'(VoltFloor)) begin
        volt_q <= VoltClampW'(VoltFloor);
      end else if (sense_comp_vtok.volt > volt_t'(2 ** VoltClampW - 1)) begin
        volt_q <= '1;
      end else begin
        volt_q <= VoltClampW'(sense_comp_vtok.volt);
      end
    end
  end

  // PULSE TIMING
  // The active plan of phase 0 is its new pulse one clock after the on edge.
  // The tap code counts at its nominal 1/42 tick (3/16 of 1/8 tick), and the
  // LateCode taps of a late on edge as 6/8 tick. The drop is taken only for a
  // pulse that starts in diode emulation, because otherwise the low-side FET
  // carries the freewheel current and the conduction is continuous.
  localparam int unsigned LateEighths = 6;
  localparam int unsigned LateSpan = 4 * LateEighths;  // ramp delay in span units

  logic run_q;
  logic pulse_start;
  period_t since_q;
  logic have_pulse_q;
  pulse_time_t planned_ontime;
  pulse_time_t ontime;
  pulse_time_t ontime_q;
  tick_t offset;
  span_t span_q;  // 32 m, m the ticks from the on edge to the sample
  logic full_q;
  logic [DiodeDropW-1:0] drop_q;  // freewheel drop of the pulse
  logic timeout;
  logic launch;

  // The code part is at most 5/8 tick, so it fills the low bits of the off tick
  assign planned_ontime = pulse_time_t'({
    dpwm_sense_active.off_tick, 3'((7'(dpwm_sense_active.code) * 7'd3) >> 4)
  });
  assign ontime = !dpwm_sense_active.late ? planned_ontime
                : (planned_ontime < pulse_time_t'(LateEighths)) ? '0
                : planned_ontime - pulse_time_t'(LateEighths);
  assign offset = tick_t'(({1'b0, dpwm_sense_active.off_tick} + (TickW + 1)'(1)) >> 1);

  assign timeout = run && have_pulse_q && (since_q == '1) && !pulse_start;
  assign launch = pulse_start && have_pulse_q;

  // The DPWM registers the on edge, so it arrives one clock after the pulse
  // starts, and run is taken from the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run;
    end
  end

  assign pulse_start = run_q && dpwm_sense_on_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q      <= '0;
      have_pulse_q <= 1'b0;
      ontime_q     <= '0;
      span_q       <= '0;
      full_q       <= 1'b0;
      drop_q       <= '0;
    end else if (!run || timeout) begin
      since_q      <= '0;
      have_pulse_q <= 1'b0;
    end else if (pulse_start) begin
      since_q <= period_t'(1);
      have_pulse_q <= 1'b1;
      ontime_q <= ontime;
      span_q       <= {((offset < tick_t'(2)) ? tick_t'(2) : offset), 5'b00000}
                    - (dpwm_sense_active.late ? span_t'(LateSpan) : '0);
      full_q <= dpwm_sense_active.state != PhMod;
      drop_q <= phase_sense_diode ? regs_sense_diode_drop : '0;
    end else if (since_q != '1) begin
      since_q <= since_q + period_t'(1);
    end
  end

  // PRODUCTS
  logic busy_q;
  logic [StepW-1:0] step_q;
  logic [NumW-1:0] numerator_q;
  logic [DenW-1:0] denominator_q;
  pulse_time_t ontime_hold_q;
  span_t span_hold_q;
  logic [MagW-1:0] magnitude_q;
  logic saturate_q;  // continuous conduction, the sample is the average
  logic start_q;
  logic [NumW-1:0] numerator;
  logic [DenW-1:0] denominator;

  // The freewheel drop is added to both Vin and Vout, because the current
  // falls at (Vout + drop) / L while the stage conducts through a diode.
  logic [VinSumW-1:0] vin_sum;
  logic [VoltSumW-1:0] volt_sum;

  assign vin_sum     = VinSumW'(sense_vin) + VinSumW'(drop_q);
  assign volt_sum    = VoltSumW'(volt_q) + (VoltSumW'(drop_q) << DropShift);
  assign numerator   = (NumW'(ontime_q) * NumW'(vin_sum)) << VinShift;
  assign denominator = DenW'(volt_sum) * DenW'(since_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q       <= 1'b0;
      numerator_q   <= '0;
      denominator_q <= '0;
      ontime_hold_q <= '0;
      span_hold_q   <= '0;
      magnitude_q   <= '0;
      saturate_q    <= 1'b0;
    end else begin
      start_q <= launch;
      if (launch) begin
        numerator_q   <= numerator;
        denominator_q <= denominator;
        ontime_hold_q <= ontime_q;
        span_hold_q   <= span_q + (isample_light_round ? span_t'(1 << 5) : '0);
        magnitude_q   <= sense_phase_current[CurW-1] ? '0 : sense_phase_current[MagW-1:0];
        saturate_q    <= full_q || (numerator >= NumW'(denominator));
      end
    end
  end

  // SERIAL DIVISION
  // Restoring, one quotient bit per clock, only while the ratio is below one.
  // The second divider runs in step and gives t_on / (4 m), which scales the
  // sample taken m ticks after the on edge to the current at t_on / 2.
  logic [DenW:0] remainder_q;
  logic [RatioFracW:0] ratio_q;
  logic [DenW+1:0] trial;
  logic fits;
  logic [SpanW:0] span_remainder_q;
  logic [RatioFracW-1:0] scale_q;  // t_on / (4 m), below one
  logic [SpanW+1:0] span_trial;
  logic span_fits;
  logic done;

  assign trial = {remainder_q, 1'b0};
  assign fits = trial >= (DenW + 2)'(denominator_q);
  assign span_trial = {span_remainder_q, 1'b0};
  assign span_fits = span_trial >= (SpanW + 2)'(span_hold_q);
  assign done = busy_q && (step_q == StepW'(RatioFracW - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= 1'b0;
      step_q           <= '0;
      remainder_q      <= '0;
      ratio_q          <= '0;
      span_remainder_q <= '0;
      scale_q          <= '0;
    end else if (!run || launch) begin
      busy_q <= 1'b0;
    end else if (start_q) begin
      busy_q           <= !saturate_q;
      step_q           <= '0;
      remainder_q      <= (DenW + 1)'(numerator_q);
      ratio_q          <= saturate_q ? (RatioFracW + 1)'(2 ** RatioFracW) : '0;
      span_remainder_q <= (SpanW + 1)'(ontime_hold_q);
      scale_q          <= saturate_q ? RatioFracW'(2 ** (RatioFracW - 1)) : '0;
    end else if (busy_q) begin
      step_q <= step_q + StepW'(1);
      remainder_q <= fits ? (DenW + 1)'(trial - (DenW + 2)'(denominator_q)) : trial[DenW:0];
      ratio_q <= {ratio_q[RatioFracW-1:0], fits};
      span_remainder_q <= span_fits ? (SpanW + 1)'(span_trial - (SpanW + 2)'(span_hold_q))
                                    : span_trial[SpanW:0];
      scale_q <= {scale_q[RatioFracW-2:0], span_fits};
      busy_q <= !done;
    end
  end

  // AVERAGE
  // Two products in two clocks, the sample times the conduction ratio, then
  // times twice the midpoint scale.
  localparam int unsigned AvgW = MagW + RatioFracW + 1;
  localparam int unsigned MidW = MagW + RatioFracW + 2;
  localparam int unsigned LimitW = MagW + 1;

  logic finish_q;
  logic scale_step_q;
  logic [AvgW-1:0] product;
  logic [MagW-1:0] conducted_q;
  logic [MidW-1:0] mid_product;
  logic [LimitW-1:0] rebuilt;

  assign product = AvgW'(magnitude_q) * AvgW'(ratio_q) + AvgW'(2 ** (RatioFracW - 1));
  assign mid_product = MidW'(conducted_q) * MidW'(scale_q) + MidW'(2 ** (RatioFracW - 2));
  assign rebuilt = LimitW'(mid_product >> (RatioFracW - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q     <= 1'b0;
      scale_step_q <= 1'b0;
      conducted_q  <= '0;
    end else begin
      finish_q     <= run && ((start_q && saturate_q) || done);
      scale_step_q <= run && finish_q;
      if (finish_q) begin
        conducted_q <= MagW'(product >> RatioFracW);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_light_current <= '0;
      sense_light_update  <= 1'b0;
    end else begin
      sense_light_update <= scale_step_q || timeout;
      if (timeout) begin
        sense_light_current <= '0;
      end else if (scale_step_q) begin
        sense_light_current <= rebuilt[MagW] ? cur_t'(2 ** MagW - 1) : cur_t'(rebuilt);
      end
    end
  end

endmodule
