// Tap counts for every fraction the Mod phase can end with.
module wv_dist_fine
  import wv_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [FineFracW-1:0]                fine_in_fraction,      // fraction of c, clock 8
    input  logic [NumPhases-1:0][FineFracW-1:0] fine_in_trim_frac,
    input  logic [   ScaleW-1:0]                fine_in_scale,
    input  logic [HighTimeW-1:0]                fine_in_high_time,
    // base m: fraction of c plus the trim fraction
    output logic [NumPhases-1:0][ TapFineW-1:0] fine_taps_sum_s9,
    output logic [NumPhases-1:0]                fine_falling_sum_s9,
    // capped base: the trim fraction alone
    output logic [NumPhases-1:0][ TapFineW-1:0] fine_taps_trim_s9,
    output logic [NumPhases-1:0]                fine_falling_trim_s9,
    // clip values with fraction 1 and 511
    output logic [ TapFineW-1:0]                fine_taps_one_s9,
    output logic                                fine_falling_one_s9,
    output logic [ TapFineW-1:0]                fine_taps_max_s9,
    // clip values with fraction 0 never carry taps
    output logic                                fine_falling_zero_s9
);

  localparam int unsigned ProdFineW = HighTimeW + ScaleW;  // 29
  localparam int unsigned SumW = ProdFineW + 2;  // signed, with room for the corrections
  localparam int unsigned RoundShift = 15 + HighFracW;

  typedef logic [ProdFineW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;

  // CLOCK 8: PRODUCTS AND FRACTION CASES
  // Both stages load in every clock and are read only in the clock after a
  // token, so the token valid drives none of their hundreds of flops.
  prod_t                 prod_frac;
  prod_t                 prod_high;
  prod_t [NumPhases-1:0] prod_trim;
  logic  [NumPhases-1:0] wrap_sum;
  logic  [NumPhases-1:0] falling_sum;
  logic  [NumPhases-1:0] falling_trim;

  assign prod_frac = prod_t'(fine_in_fraction) * prod_t'(fine_in_scale);
  assign prod_high = prod_t'(fine_in_high_time) * prod_t'(fine_in_scale);

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      logic [FineFracW:0] frac_sum;
      prod_trim[n] = prod_t'(fine_in_trim_frac[n]) * prod_t'(fine_in_scale);
      frac_sum = {1'b0, fine_in_fraction} + {1'b0, fine_in_trim_frac[n]};
      wrap_sum[n] = frac_sum[FineFracW];
      falling_sum[n] = {frac_sum[FineFracW-1:0], HighFracW'(0)} >= fine_in_high_time;
      falling_trim[n] = {fine_in_trim_frac[n], HighFracW'(0)} >= fine_in_high_time;
    end
  end

  prod_t                 prod_frac_s8;
  prod_t                 prod_high_s8;
  prod_t [NumPhases-1:0] prod_trim_s8;
  logic  [NumPhases-1:0] wrap_sum_s8;
  logic  [NumPhases-1:0] falling_sum_s8;
  logic  [NumPhases-1:0] falling_trim_s8;
  logic  [   ScaleW-1:0] scale_s8;
  logic                  falling_one_s8;  // fraction 1 on the falling edge
  logic                  high_zero_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_frac_s8    <= '0;
      prod_high_s8    <= '0;
      prod_trim_s8    <= '0;
      wrap_sum_s8     <= '0;
      falling_sum_s8  <= '0;
      falling_trim_s8 <= '0;
      scale_s8        <= '0;
      falling_one_s8  <= 1'b0;
      high_zero_s8    <= 1'b0;
    end else begin
      prod_frac_s8    <= prod_frac;
      prod_high_s8    <= prod_high;
      prod_trim_s8    <= prod_trim;
      wrap_sum_s8     <= wrap_sum;
      falling_sum_s8  <= falling_sum;
      falling_trim_s8 <= falling_trim;
      scale_s8        <= fine_in_scale;
      falling_one_s8  <= fine_in_high_time <= HighTimeW'(1 << HighFracW);
      high_zero_s8    <= fine_in_high_time == '0;
    end
  end

  // CLOCK 9: ROUND TO 1/16 TAP
  // x * scale is rebuilt from the registered products as
  // (16 * (frac + trim - 512 * wrap) - high * falling) * scale, so no
  // multiplier follows the trim clip.
  function automatic logic [TapFineW-1:0] round_taps(input sum_t product);
    sum_t rounded;
    rounded = (product + sum_t'(1 << (RoundShift - 1))) >>> RoundShift;
    round_taps = (rounded > sum_t'(2 ** TapFineW - 1)) ? '1 : rounded[TapFineW-1:0];
  endfunction

  sum_t                               scale_wrap;
  sum_t                               high_part;
  logic [NumPhases-1:0][TapFineW-1:0] taps_sum;
  logic [NumPhases-1:0][TapFineW-1:0] taps_trim;
  logic [ TapFineW-1:0]               taps_one;
  logic [ TapFineW-1:0]               taps_max;

  assign scale_wrap = sum_t'(scale_s8) <<< (FineFracW + HighFracW);
  assign high_part  = sum_t'(prod_high_s8);

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      taps_sum[n] = round_taps(((sum_t'(prod_frac_s8) + sum_t'(prod_trim_s8[n])) <<< HighFracW)
          - (wrap_sum_s8[n] ? scale_wrap : '0)
          - (falling_sum_s8[n] ? high_part : '0));
      taps_trim[n] = round_taps((sum_t'(prod_trim_s8[n]) <<< HighFracW) -
                                (falling_trim_s8[n] ? high_part : '0));
    end
  end

  // Fraction 511 launches on the falling edge in every case, because the high
  // time never exceeds 511 whole fine LSB.
  assign taps_one = round_taps(
      (sum_t'(scale_s8) <<< HighFracW) - (falling_one_s8 ? high_part : '0)
  );
  assign taps_max = round_taps(scale_wrap - (sum_t'(scale_s8) <<< HighFracW) - high_part);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_taps_sum_s9     <= '0;
      fine_falling_sum_s9  <= '0;
      fine_taps_trim_s9    <= '0;
      fine_falling_trim_s9 <= '0;
      fine_taps_one_s9     <= '0;
      fine_falling_one_s9  <= 1'b0;
      fine_taps_max_s9     <= '0;
      fine_falling_zero_s9 <= 1'b0;
    end else begin
      fine_taps_sum_s9     <= taps_sum;
      fine_falling_sum_s9  <= falling_sum_s8;
      fine_taps_trim_s9    <= taps_trim;
      fine_falling_trim_s9 <= falling_trim_s8;
      fine_taps_one_s9     <= taps_one;
      fine_falling_one_s9  <= falling_one_s8;
      fine_taps_max_s9     <= taps_max;
      fine_falling_zero_s9 <= high_zero_s8;
    end
  end

endmodule
