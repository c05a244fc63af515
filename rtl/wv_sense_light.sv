// Light-load average current of phase 0 in discontinuous conduction.
module wv_sense_light
  import wv_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              run,
    input  logic              dpwm_sense_on_edge,   // phase 0 turned on
    input  edge_t             dpwm_sense_active,    // phase 0 active plan
    input  cur_t              sense_phase_current,  // phase 0 midpoint current
    input  logic  [SAdcW-1:0] sense_vin,
    input  vtok_t             sense_comp_vtok,
    output cur_t              sense_light_current,
    output logic              sense_light_update
);

  localparam int unsigned PeriodW = 12;  // T in ticks, at most 4095
  localparam int unsigned HalfW = TickW + 1;  // on-time in half ticks
  localparam int unsigned RatioFracW = 14;
  localparam int unsigned VinShift = 6;  // 4 mV over 1/16 of 0.5 mV, per half tick
  localparam int unsigned VoltFloor = 16;  // one ADC LSB
  localparam int unsigned VoltClampW = 16;
  localparam int unsigned NumW = HalfW + SAdcW + VinShift;  // 28
  localparam int unsigned DenW = VoltClampW + PeriodW;  // 28
  localparam int unsigned MagW = CurW - 1;  // midpoint current, clipped at zero
  localparam int unsigned StepW = $clog2(RatioFracW + 1);

  typedef logic [PeriodW-1:0] period_t;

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
  logic edge_q;
  period_t since_q;
  logic have_pulse_q;
  logic [HalfW-1:0] half_ticks_q;
  logic full_q;
  logic timeout;
  logic launch;

  assign timeout = run && have_pulse_q && (since_q == '1) && !edge_q;
  assign launch  = edge_q && have_pulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_q <= 1'b0;
    end else begin
      edge_q <= run && dpwm_sense_on_edge;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q      <= '0;
      have_pulse_q <= 1'b0;
      half_ticks_q <= '0;
      full_q       <= 1'b0;
    end else if (!run || timeout) begin
      since_q      <= '0;
      have_pulse_q <= 1'b0;
    end else if (edge_q) begin
      since_q      <= period_t'(1);
      have_pulse_q <= 1'b1;
      half_ticks_q <= {dpwm_sense_active.off_tick, dpwm_sense_active.falling};
      full_q       <= dpwm_sense_active.state != PhMod;
    end else if (since_q != '1) begin
      since_q <= since_q + period_t'(1);
    end
  end

  // PRODUCTS
  logic busy_q;
  logic [StepW-1:0] step_q;
  logic [NumW-1:0] numerator_q;
  logic [DenW-1:0] denominator_q;
  logic [MagW-1:0] magnitude_q;
  logic saturate_q;  // ratio is one
  logic start_q;
  logic [NumW-1:0] numerator;
  logic [DenW-1:0] denominator;

  assign numerator   = (NumW'(half_ticks_q) * NumW'(sense_vin)) << VinShift;
  assign denominator = DenW'(volt_q) * DenW'(since_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q       <= 1'b0;
      numerator_q   <= '0;
      denominator_q <= '0;
      magnitude_q   <= '0;
      saturate_q    <= 1'b0;
    end else begin
      start_q <= launch;
      if (launch) begin
        numerator_q   <= numerator;
        denominator_q <= denominator;
        magnitude_q   <= sense_phase_current[CurW-1] ? '0 : sense_phase_current[MagW-1:0];
        saturate_q    <= full_q || (numerator >= NumW'(denominator));
      end
    end
  end

  // SERIAL DIVISION
  // Restoring, one quotient bit per clock, only while the ratio is below one.
  logic [DenW:0] remainder_q;
  logic [RatioFracW:0] ratio_q;
  logic [DenW+1:0] trial;
  logic fits;
  logic done;

  assign trial = {remainder_q, 1'b0};
  assign fits  = trial >= (DenW + 2)'(denominator_q);
  assign done  = busy_q && (step_q == StepW'(RatioFracW - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      step_q      <= '0;
      remainder_q <= '0;
      ratio_q     <= '0;
    end else if (!run || launch) begin
      busy_q <= 1'b0;
    end else if (start_q) begin
      busy_q      <= !saturate_q;
      step_q      <= '0;
      remainder_q <= (DenW + 1)'(numerator_q);
      ratio_q     <= saturate_q ? (RatioFracW + 1)'(2 ** RatioFracW) : '0;
    end else if (busy_q) begin
      step_q      <= step_q + StepW'(1);
      remainder_q <= fits ? (DenW + 1)'(trial - (DenW + 2)'(denominator_q)) : trial[DenW:0];
      ratio_q     <= {ratio_q[RatioFracW-1:0], fits};
      busy_q      <= !done;
    end
  end

  // AVERAGE
  localparam int unsigned AvgW = MagW + RatioFracW + 1;

  logic finish_q;
  logic [AvgW-1:0] product;

  assign product = AvgW'(magnitude_q) * AvgW'(ratio_q) + AvgW'(2 ** (RatioFracW - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= run && ((start_q && saturate_q) || done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_light_current <= '0;
      sense_light_update  <= 1'b0;
    end else begin
      sense_light_update <= finish_q || timeout;
      if (timeout) begin
        sense_light_current <= '0;
      end else if (finish_q) begin
        sense_light_current <= cur_t'(product >> RatioFracW);
      end
    end
  end

  // The tap code only refines the off edge below half a tick.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_code;
  assign unused_code = ^dpwm_sense_active.code;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
