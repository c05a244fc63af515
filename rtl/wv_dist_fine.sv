// Tap counts for every fraction the Mod phase can end with.
module wv_dist_fine
  import wv_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [FineFracW-1:0]                fine_in_fraction,         // fraction of c, clock 8
    input  logic [NumPhases-1:0][FineFracW-1:0] fine_in_trim_frac,
    input  logic [   ScaleW-1:0]                fine_in_scale,
    // base m: fraction of c plus the trim fraction
    output logic [NumPhases-1:0][ TapFineW-1:0] fine_sum_early_taps_s9,
    output logic [NumPhases-1:0]                fine_sum_early_next_s9,
    output logic [NumPhases-1:0][ TapFineW-1:0] fine_sum_late_taps_s9,
    output logic [NumPhases-1:0]                fine_sum_late_next_s9,
    output logic [NumPhases-1:0]                fine_sum_late_round_s9,
    output logic [NumPhases-1:0]                fine_sum_upper_s9,        // fraction 256 or more
    // capped base: the trim fraction alone
    output logic [NumPhases-1:0][ TapFineW-1:0] fine_trim_early_taps_s9,
    output logic [NumPhases-1:0]                fine_trim_early_next_s9,
    output logic [NumPhases-1:0][ TapFineW-1:0] fine_trim_late_taps_s9,
    output logic [NumPhases-1:0]                fine_trim_late_next_s9,
    output logic [NumPhases-1:0]                fine_trim_late_round_s9,
    output logic [NumPhases-1:0]                fine_trim_upper_s9,
    // clip value with fraction 1, always in reach of both on codes
    output logic [ TapFineW-1:0]                fine_one_taps_s9,
    // clip value with fraction 511
    output logic [ TapFineW-1:0]                fine_max_early_taps_s9,
    output logic                                fine_max_early_next_s9,
    output logic [ TapFineW-1:0]                fine_max_late_taps_s9,
    output logic                                fine_max_late_next_s9,
    output logic                                fine_max_late_round_s9
);

  localparam int unsigned ScaleFracW = 10;
  localparam int unsigned TapShift = FineFracW + ScaleFracW - TapFracW;  // 15
  localparam int unsigned ProdFineW = FineFracW + ScaleW;  // 25
  localparam int unsigned NumW = ProdFineW + 3;  // signed, with room for the offsets
  localparam int unsigned TapNumW = NumW - TapShift;
  localparam logic [TapFineW-1:0] LateTaps = {LateCode, TapFracW'(0)};

  typedef logic [ProdFineW-1:0] prod_t;
  typedef logic signed [NumW-1:0] num_t;
  typedef logic signed [TapNumW-1:0] tap_num_t;  // numerator in 1/16 tap, rounded down

  // Rounding half of x(f) and w(f), and the 496 of w(f), in the numerator
  localparam num_t RoundX = num_t'(1 << (TapShift - 1));
  localparam num_t RoundW = RoundX + (num_t'(LateTaps) <<< TapShift);

  // CLOCK 8: PRODUCTS AND FRACTION CASES
  // Both stages load in every clock and are read only in the clock after a
  // token, so the token valid drives none of their hundreds of flops.
  prod_t                 prod_frac;
  prod_t [NumPhases-1:0] prod_trim;
  logic  [NumPhases-1:0] wrap_sum;
  logic  [NumPhases-1:0] upper_sum;
  logic  [NumPhases-1:0] upper_trim;

  assign prod_frac = prod_t'(fine_in_fraction) * prod_t'(fine_in_scale);

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      logic [FineFracW:0] frac_sum;
      prod_trim[n] = prod_t'(fine_in_trim_frac[n]) * prod_t'(fine_in_scale);
      frac_sum = {1'b0, fine_in_fraction} + {1'b0, fine_in_trim_frac[n]};
      wrap_sum[n] = frac_sum[FineFracW];
      upper_sum[n] = frac_sum[FineFracW-1];
      upper_trim[n] = fine_in_trim_frac[n][FineFracW-1];
    end
  end

  prod_t                 prod_frac_s8;
  prod_t [NumPhases-1:0] prod_trim_s8;
  logic  [NumPhases-1:0] wrap_sum_s8;
  logic  [NumPhases-1:0] upper_sum_s8;
  logic  [NumPhases-1:0] upper_trim_s8;
  logic  [   ScaleW-1:0] scale_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_frac_s8  <= '0;
      prod_trim_s8  <= '0;
      wrap_sum_s8   <= '0;
      upper_sum_s8  <= '0;
      upper_trim_s8 <= '0;
      scale_s8      <= '0;
    end else begin
      prod_frac_s8  <= prod_frac;
      prod_trim_s8  <= prod_trim;
      wrap_sum_s8   <= wrap_sum;
      upper_sum_s8  <= upper_sum;
      upper_trim_s8 <= upper_trim;
      scale_s8      <= fine_in_scale;
    end
  end

  // CLOCK 9: ROWS OF EVERY CANDIDATE
  // The numerators of x(f) and w(f) are rebuilt from the registered products
  // as (frac + trim - 512 * wrap) * scale, so no multiplier follows the trim
  // clip. x(f) is never negative, w(f) never above 496.
  typedef struct packed {
    logic [TapFineW-1:0] early_taps;
    logic                early_next;
    logic [TapFineW-1:0] late_taps;
    logic                late_next;
    logic                late_round;
  } row_t;

  function automatic row_t fraction_row(input num_t x_num, input num_t w_num);
    tap_num_t x;
    tap_num_t w;
    logic     x_reach;
    logic     w_reach;
    x = tap_num_t'(x_num >>> TapShift);
    w = tap_num_t'(w_num >>> TapShift);
    x_reach = (x[TapNumW-1:TapFineW] == '0) && (x[TapFineW-1:0] <= LateTaps);
    w_reach = !w[TapNumW-1];
    fraction_row.early_taps = x_reach ? x[TapFineW-1:0] : '0;
    fraction_row.early_next = !x_reach;
    fraction_row.late_taps = w_reach ? w[TapFineW-1:0] : LateTaps;
    fraction_row.late_next = w_reach;
    fraction_row.late_round = !w_reach;
  endfunction

  num_t                 scale_tick;  // 512 * scale
  num_t                 scale_two;  // 1024 * scale
  row_t [NumPhases-1:0] row_sum;
  row_t [NumPhases-1:0] row_trim;
  row_t                 row_max;
  logic [ TapFineW-1:0] one_taps;

  assign scale_tick = num_t'(scale_s8) <<< FineFracW;
  assign scale_two  = num_t'(scale_s8) <<< (FineFracW + 1);

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      num_t products;
      products = num_t'(prod_frac_s8) + num_t'(prod_trim_s8[n]);
      row_sum[n] = fraction_row(
        products - (wrap_sum_s8[n] ? scale_tick : '0) + RoundX,
        products - (wrap_sum_s8[n] ? scale_two : scale_tick) + RoundW
      );
      row_trim[n] = fraction_row(num_t'(prod_trim_s8[n]) + RoundX,
                                 num_t'(prod_trim_s8[n]) - scale_tick + RoundW);
    end
  end

  assign row_max  = fraction_row(scale_tick - num_t'(scale_s8) + RoundX, RoundW - num_t'(scale_s8));
  assign one_taps = TapFineW'((num_t'(scale_s8) + RoundX) >>> TapShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_sum_early_taps_s9  <= '0;
      fine_sum_early_next_s9  <= '0;
      fine_sum_late_taps_s9   <= '0;
      fine_sum_late_next_s9   <= '0;
      fine_sum_late_round_s9  <= '0;
      fine_sum_upper_s9       <= '0;
      fine_trim_early_taps_s9 <= '0;
      fine_trim_early_next_s9 <= '0;
      fine_trim_late_taps_s9  <= '0;
      fine_trim_late_next_s9  <= '0;
      fine_trim_late_round_s9 <= '0;
      fine_trim_upper_s9      <= '0;
      fine_one_taps_s9        <= '0;
      fine_max_early_taps_s9  <= '0;
      fine_max_early_next_s9  <= 1'b0;
      fine_max_late_taps_s9   <= '0;
      fine_max_late_next_s9   <= 1'b0;
      fine_max_late_round_s9  <= 1'b0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        fine_sum_early_taps_s9[n]  <= row_sum[n].early_taps;
        fine_sum_early_next_s9[n]  <= row_sum[n].early_next;
        fine_sum_late_taps_s9[n]   <= row_sum[n].late_taps;
        fine_sum_late_next_s9[n]   <= row_sum[n].late_next;
        fine_sum_late_round_s9[n]  <= row_sum[n].late_round;
        fine_trim_early_taps_s9[n] <= row_trim[n].early_taps;
        fine_trim_early_next_s9[n] <= row_trim[n].early_next;
        fine_trim_late_taps_s9[n]  <= row_trim[n].late_taps;
        fine_trim_late_next_s9[n]  <= row_trim[n].late_next;
        fine_trim_late_round_s9[n] <= row_trim[n].late_round;
      end
      fine_sum_upper_s9      <= upper_sum_s8;
      fine_trim_upper_s9     <= upper_trim_s8;
      fine_one_taps_s9       <= one_taps;
      fine_max_early_taps_s9 <= row_max.early_taps;
      fine_max_early_next_s9 <= row_max.early_next;
      fine_max_late_taps_s9  <= row_max.late_taps;
      fine_max_late_next_s9  <= row_max.late_next;
      fine_max_late_round_s9 <= row_max.late_round;
    end
  end

endmodule
