// Phase current requests at the on-time midpoint, trim and total current.
module wv_sense_isample
  import wv_pkg::*;
#(
    parameter int unsigned Past  = 7,
    parameter int unsigned Ahead = 23
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       run,
    input  logic                       cfg_copy,
    input  logic       [          2:0] cfg_i_blank,
    input  logic       [ MinTimeW-1:0] cfg_min_off,
    input  ioffset_t   [NumPhases-1:0] cfg_i_offset,
    input  gain_t      [NumPhases-1:0] cfg_i_gain,
    input  logic                       tb_sub_start,
    input  count_t                     tb_count,
    input  tick_t                      tb_period,
    input  logic       [NumPhases-1:0] dpwm_sense_on_edge,
    input  edge_t      [NumPhases-1:0] dpwm_sense_active,
    input  tick_t      [NumPhases-1:0] dpwm_sense_last_ontime,
    input  logic       [NumPhases-1:0] dpwm_sense_last_shaped,
    input  logic       [ Past+Ahead:0] edge_map,
    input  logic       [   SlopeW-1:0] slope_on,
    input  logic       [   SlopeW-1:0] slope_vin,
    input  logic       [ TapTimeW-1:0] tap_time,
    output logic                       iadc_req,
    output phase_t                     iadc_req_phase,
    input  logic                       iadc_strobe,
    input  logic                       iadc_valid,
    input  phase_t                     iadc_phase,
    input  logic       [    IAdcW-1:0] iadc_data,
    output cur_t       [NumPhases-1:0] sense_phase_current,
    output cur_total_t                 sense_total_current,
    output logic                       sense_current_update,
    output cur_t                       isample_light_sample,    // phase 0, not corrected
    output logic                       isample_light_round,     // phase 0 sample a tick later
    output logic       [         15:0] i_unblanked,
    output logic       [NumPhases-1:0] request_due,             // for the checker
    output logic       [NumPhases-1:0] request_waiting          // for the checker
);

  localparam int unsigned DiffW = IAdcW + 6;
  localparam int unsigned ProductW = DiffW + GainW + 1;
  localparam int Round = 1 << (GainFracW - 1);
  localparam int unsigned QuadW = CurW + 2;
  localparam int unsigned FracW = 16;  // sub-tick edge times, 2^-12 tick
  localparam int unsigned DtW = 17;  // signed, twice the offset from the midpoint
  localparam int unsigned LateW = 16;  // sample past the off edge
  localparam int unsigned CorrW = 30;  // signed correction, 2^-14 current LSB
  localparam int unsigned SumW = ProductW + 1;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic [FracW-1:0] frac_t;
  typedef logic signed [DtW-1:0] dt_t;
  typedef logic signed [CorrW-1:0] corr_t;

  // CURRENT FIELDS
  logic [2:0] blank_q;
  ioffset_t [NumPhases-1:0] offset_q;
  gain_t [NumPhases-1:0] gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_q  <= '0;
      offset_q <= '0;
      gain_q   <= '0;
    end else if (cfg_copy) begin
      blank_q  <= cfg_i_blank;
      offset_q <= cfg_i_offset;
      gain_q   <= cfg_i_gain;
    end
  end

  // LOOP ON-TIME
  // A pulse without a planned end takes the latest on-time that the loop's
  // plans alone gave. Force levels, forced plans and cuts can leave any
  // length, so the DPWM marks those pulses and they are passed over. A
  // phase that stays high across its slot start still makes a long pulse,
  // so the on-time must also be at most P - MIN_OFF, which keeps the request
  // within half a period. The kept value is cleared while stopped, because P can
  // change only then.
  localparam logic [MinTimeW-1:0] MinOffFloor = MinTimeW'(3);

  logic [MinTimeW-1:0] min_off;
  tick_t ontime_limit_q;
  tick_t [NumPhases-1:0] ontime_kept_q;
  logic [NumPhases-1:0] ontime_fits;
  tick_t [NumPhases-1:0] ontime;

  assign min_off = (cfg_min_off < MinOffFloor) ? MinOffFloor : cfg_min_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ontime_limit_q <= '0;
    end else if (cfg_copy) begin
      ontime_limit_q <= tb_period - tick_t'(min_off);
    end
  end

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      ontime_fits[n] = (dpwm_sense_last_ontime[n] <= ontime_limit_q) && !dpwm_sense_last_shaped[n];
      ontime[n] = ontime_fits[n] ? dpwm_sense_last_ontime[n] : ontime_kept_q[n];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ontime_kept_q <= '0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        if (!run) begin
          ontime_kept_q[n] <= '0;
        end else if (ontime_fits[n]) begin
          ontime_kept_q[n] <= dpwm_sense_last_ontime[n];
        end
      end
    end
  end

  // PULSE STARTS
  // dpwm_sense_on_edge is high in the clock after the on decision, and the pin
  // rises on the edge that ends that clock. The active register then holds the
  // plan the stage ran in the decision clock, and sub_tick_q the ticks from
  // that subcycle's start to the decision.
  localparam int unsigned MidpointFloor = 2;
  localparam int unsigned TapProdW = TapW + TapTimeW;

  tick_t sub_tick_q;
  logic [NumPhases-1:0] pulse_start;
  logic [NumPhases-1:0] planned_mod;
  tick_t [NumPhases-1:0] width;
  tick_t [NumPhases-1:0] midpoint;
  frac_t [NumPhases-1:0] fraction;  // off edge past the whole ticks
  frac_t [NumPhases-1:0] fraction_early;  // fraction plus the late on delay
  logic [TapProdW-1:0] late_part;
  frac_t late_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_tick_q <= '1;
    end else if (tb_sub_start) begin
      sub_tick_q <= '0;
    end else if (sub_tick_q != '1) begin
      sub_tick_q <= sub_tick_q + tick_t'(1);
    end
  end

  // The late delay is formed from the tap time alone, beside the code
  // multiply, so a pulse start adds it with no extra step in series.
  assign late_part  = TapProdW'(LateCode) * TapProdW'(tap_time);
  assign late_delay = frac_t'((late_part + TapProdW'(2)) >> 2);

  // A pulse whose planned off edge still lies ahead is a Mod pulse of the
  // remaining width. Any other pulse (On, force-on, or an on edge that came
  // after its off tick) takes half the loop on-time. The earliest request
  // is two ticks after the pin edge, one clock after the registered on edge.
  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      logic [TickW:0] half;
      logic [TapProdW-1:0] tap_part;
      pulse_start[n] = run && dpwm_sense_on_edge[n];
      planned_mod[n] = (dpwm_sense_active[n].state == PhMod)
                     && (dpwm_sense_active[n].off_tick > sub_tick_q);
      width[n] = dpwm_sense_active[n].off_tick - sub_tick_q;
      if (planned_mod[n]) begin
        half = ({1'b0, width[n]} + (TickW + 1)'(1)) >> 1;
      end else begin
        half = ({1'b0, ontime[n]} + (TickW + 1)'(1)) >> 1;
      end
      midpoint[n] = (half < (TickW + 1)'(MidpointFloor)) ? tick_t'(MidpointFloor) : tick_t'(half);

      tap_part = TapProdW'(dpwm_sense_active[n].code) * TapProdW'(tap_time);
      fraction[n] = frac_t'((tap_part + TapProdW'(2)) >> 2);
      fraction_early[n] = fraction[n] + (dpwm_sense_active[n].late ? late_delay : '0);
    end
  end

  // MIDPOINT ROUNDING
  // Where the edge codes reach a whole tick and W is even and above 2, the
  // nearest tick to the midpoint is one later. At W of 2 the floor of 2
  // already gives it. The timer then holds for the clock after
  // the on edge, which keeps the compare off the path into the timer load.
  logic [NumPhases-1:0] round_up;
  logic [NumPhases-1:0] round_hold_q;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      round_up[n] = planned_mod[n] && !width[n][0] && (width[n] > tick_t'(2))
                    && (fraction_early[n] >= frac_t'(1 << 12));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_hold_q <= '0;
    end else begin
      round_hold_q <= pulse_start & round_up;
    end
  end

  // phase 0 rounding, kept for the light-load average of its pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isample_light_round <= 1'b0;
    end else if (pulse_start[0]) begin
      isample_light_round <= round_up[0];
    end
  end

  // MIDPOINT TIMERS
  // A timer loaded with m - 1 at the on edge falls due m - 1 clocks later,
  // and the request register adds one, so the sample is m ticks after the pin
  // edge. A new on edge restarts the phase's timer.
  tick_t [NumPhases-1:0] timer_q;
  logic  [NumPhases-1:0] armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
      armed_q <= '0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        if (!run) begin
          armed_q[n] <= 1'b0;
        end else if (pulse_start[n]) begin
          armed_q[n] <= 1'b1;
          timer_q[n] <= midpoint[n] - tick_t'(1);
        end else if (armed_q[n] && !round_hold_q[n]) begin
          armed_q[n] <= timer_q[n] != tick_t'(1);
          timer_q[n] <= timer_q[n] - tick_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      request_due[n] = armed_q[n] && !round_hold_q[n] && (timer_q[n] == tick_t'(1));
    end
  end

  // PULSE POSITION
  // The elapsed count gives the sample's clocks after the on decision if its
  // request leaves in this clock. It is 2 in the clock after the on edge.
  logic  [NumPhases-1:0] mod_q;
  tick_t [NumPhases-1:0] off_q;
  frac_t [NumPhases-1:0] fraction_q;
  frac_t [NumPhases-1:0] fraction_early_q;
  tick_t [NumPhases-1:0] elapsed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod_q            <= '0;
      off_q            <= '0;
      fraction_q       <= '0;
      fraction_early_q <= '0;
      elapsed_q        <= '0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        if (pulse_start[n]) begin
          mod_q[n] <= planned_mod[n];
          off_q[n] <= width[n];
          fraction_q[n] <= fraction[n];
          fraction_early_q[n] <= fraction_early[n];
          elapsed_q[n] <= tick_t'(2);
        end else if (elapsed_q[n] != '1) begin
          elapsed_q[n] <= elapsed_q[n] + tick_t'(1);
        end
      end
    end
  end

  // PENDING SET
  // Requests due in the same clock wait here and leave one per clock, lowest
  // phase first. Results carry their phase, so the order is free.
  logic [NumPhases-1:0] want;
  logic [NumPhases-1:0] pick;
  phase_t pick_phase;

  assign want = request_waiting | request_due;

  always_comb begin
    pick = '0;
    pick_phase = '0;
    for (int n = NumPhases - 1; n >= 0; n--) begin
      if (want[n]) begin
        pick = '0;
        pick[n] = 1'b1;
        pick_phase = phase_t'(n);
      end
    end
  end

  // Blanking of the request tick, one clock after this one
  logic blanked;

  always_comb begin
    blanked = 1'b0;
    for (int x = -7; x <= 7; x++) begin
      if ((x < 0 ? -x : x) <= int'(blank_q)) begin
        blanked = blanked | edge_map[Past+1+x];
      end
    end
  end

  // Twice the offset of the sample from the midpoint at the pin, and the
  // time it lies past the off edge, both in 2^-12 tick
  logic signed [TickW+1:0] early_ticks;
  logic signed [TickW+1:0] late_ticks;
  logic signed [TickW+13:0] early_full;
  logic signed [TickW+13:0] late_full;
  dt_t early;
  logic [LateW-1:0] late;

  assign early_ticks = (TickW + 2)'(off_q[pick_phase]) - ((TickW + 2)'(elapsed_q[pick_phase]) <<< 1);
  assign late_ticks = (TickW + 2)'(elapsed_q[pick_phase]) - (TickW + 2)'(off_q[pick_phase]);
  assign early_full = ((TickW + 14)'(early_ticks) <<< 12)
                    + (TickW + 14)'(fraction_early_q[pick_phase]);
  assign late_full = ((TickW + 14)'(late_ticks) <<< 12) - (TickW + 14)'(fraction_q[pick_phase]);
  assign early = (early_full > (TickW + 14)'(2 ** (DtW - 1) - 1)) ? dt_t'(2 ** (DtW - 1) - 1)
               : (early_full < -(TickW + 14)'(2 ** (DtW - 1))) ? dt_t'(-(2 ** (DtW - 1)))
               : dt_t'(early_full);
  assign late = (late_full[TickW+13] || late_full == '0) ? '0
              : (late_full > (TickW + 14)'(2 ** LateW - 1)) ? '1
              : LateW'(late_full);

  dt_t early_q;
  logic [LateW-1:0] late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_waiting <= '0;
      iadc_req        <= 1'b0;
      iadc_req_phase  <= '0;
      i_unblanked     <= '0;
      early_q         <= '0;
      late_q          <= '0;
    end else begin
      request_waiting <= run ? (want & ~pick) : '0;
      iadc_req        <= run && (want != '0);
      if (run && want != '0) begin
        iadc_req_phase <= pick_phase;
        early_q        <= mod_q[pick_phase] ? early : '0;
        late_q         <= mod_q[pick_phase] ? late : '0;
        if (blanked && i_unblanked != '1) begin
          i_unblanked <= i_unblanked + 16'd1;
        end
      end
    end
  end

  // MIDPOINT CORRECTION
  // Before the off edge the current rises at slope_on, so the midpoint lies
  // slope_on * (W / 2 - s) above the sample. A sample that waited past the
  // off edge has fallen by Vout / L since it, which with the rise it missed
  // adds slope_vin * (s - W). Each phase keeps the correction of its latest
  // request, ready two clocks after the request.
  localparam int unsigned EarlyProdW = SlopeW + DtW + 1;
  localparam int unsigned LateProdW = SlopeW + LateW;

  logic corr_valid_q;
  phase_t corr_phase_q;
  logic signed [EarlyProdW-1:0] early_prod_q;
  logic [LateProdW-1:0] late_prod_q;
  corr_t [NumPhases-1:0] corr_q;  // with the rounding of the trim
  corr_t corr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_q <= 1'b0;
      corr_phase_q <= '0;
      early_prod_q <= '0;
      late_prod_q  <= '0;
    end else begin
      corr_valid_q <= iadc_req;
      if (iadc_req) begin
        corr_phase_q <= iadc_req_phase;
        early_prod_q <= EarlyProdW'($signed({1'b0, slope_on})) * EarlyProdW'(early_q);
        late_prod_q  <= LateProdW'(slope_vin) * LateProdW'(late_q);
      end
    end
  end

  assign corr = corr_t'(early_prod_q >>> 7) + corr_t'(late_prod_q >> 6) + corr_t'(Round);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q <= {NumPhases{corr_t'(Round)}};
    end else if (corr_valid_q) begin
      corr_q[corr_phase_q] <= corr;
    end
  end

  // TRIM
  // The phase's gain and correction are selected in the strobe clock, so the
  // next clock holds only the multiply and the add. A correction written in
  // the strobe clock is taken from its adder, which is the value the phase
  // holds one clock later.
  logic s1_valid_q;
  phase_t s1_phase_q;
  diff_t s1_diff_q;
  gain_t s1_gain_q;
  corr_t s1_corr_q;
  corr_t strobe_corr;
  logic signed [ProductW-1:0] product;
  logic signed [SumW-1:0] rounded;
  logic signed [SumW-1:0] rounded_raw;
  cur_t current;
  cur_t current_raw;

  assign strobe_corr = (corr_valid_q && corr_phase_q == iadc_phase) ? corr : corr_q[iadc_phase];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_phase_q <= '0;
      s1_diff_q  <= '0;
      s1_gain_q  <= '0;
      s1_corr_q  <= '0;
    end else begin
      s1_valid_q <= iadc_strobe && iadc_valid;
      if (iadc_strobe && iadc_valid) begin
        s1_phase_q <= iadc_phase;
        s1_diff_q  <= diff_t'({2'b00, iadc_data, 4'b0000}) - diff_t'(offset_q[iadc_phase]);
        s1_gain_q  <= gain_q[iadc_phase];
        s1_corr_q  <= strobe_corr;
      end
    end
  end

  assign product = ProductW'(s1_diff_q) * ProductW'($signed({1'b0, s1_gain_q}));
  assign rounded = (SumW'(product) + SumW'(s1_corr_q)) >>> GainFracW;
  assign rounded_raw = (SumW'(product) + SumW'(Round)) >>> GainFracW;

  function automatic cur_t clip_current(input logic signed [SumW-1:0] value);
    return (value > SumW'(2 ** (CurW - 1) - 1)) ? cur_t'(2 ** (CurW - 1) - 1)
         : (value < -SumW'(2 ** (CurW - 1))) ? cur_t'(-(2 ** (CurW - 1)))
         : cur_t'(value);
  endfunction

  assign current = clip_current(rounded);
  assign current_raw = clip_current(rounded_raw);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_phase_current  <= '0;
      isample_light_sample <= '0;
    end else if (s1_valid_q) begin
      sense_phase_current[s1_phase_q] <= current;
      if (s1_phase_q == '0) begin
        isample_light_sample <= current_raw;
      end
    end
  end

  // TOTAL
  cur_t [NumPhases-1:0] active_current;
  logic signed [QuadW-1:0] quad_q[2];
  cur_total_t total;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      active_current[n] = (CountW'(n) < tb_count) ? sense_phase_current[n] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_q[0] <= '0;
      quad_q[1] <= '0;
    end else begin
      for (int q = 0; q < 2; q++) begin
        quad_q[q] <= (QuadW'(active_current[4*q]) + QuadW'(active_current[4*q+1]))
                   + (QuadW'(active_current[4*q+2]) + QuadW'(active_current[4*q+3]));
      end
    end
  end

  assign total = cur_total_t'(quad_q[0]) + cur_total_t'(quad_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_total_current  <= '0;
      sense_current_update <= 1'b0;
    end else begin
      sense_total_current  <= total;
      sense_current_update <= total != sense_total_current;
    end
  end

endmodule
