// Serial division of the command by the subcycle length, two quotient bits a clock.
module wv_dist_div
  import wv_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  cmd_t   div_in_command,   // clock 8, straight from the comb
    input  tick_t  div_in_sublen,
    input  count_t div_in_count,
    output count_t div_quotient_s9,  // clamped to [0, N]
    output fine_t  div_remainder_s9  // m, with the fraction of the command
);

  localparam int unsigned DividendW = CmdW - 1 - FineFracW;  // 12, whole ticks of max(c, 0)
  localparam int unsigned QuotW = 4;

  typedef logic [DividendW:0] part_t;  // one spare bit for the shifted divisor

  // CLOCK 8: BITS 3 AND 2
  // A quotient above 15 needs no separate check, because every restoring
  // step then succeeds and the bits saturate at 15 by themselves. Both
  // stages load in every clock and are read only in the clock after a token,
  // so the token valid drives no enable here.
  logic                  positive;
  part_t                 dividend;
  logic  [FineFracW-1:0] fraction;
  part_t                 divisor;
  logic                  bit3;
  logic                  bit2;
  part_t                 part3;
  part_t                 part2;

  assign positive = !div_in_command[CmdW-1];
  assign dividend = positive ? part_t'(div_in_command[CmdW-2:FineFracW]) : '0;
  assign fraction = positive ? div_in_command[FineFracW-1:0] : '0;
  assign divisor  = part_t'(div_in_sublen);

  assign bit3     = dividend >= (divisor << 3);
  assign part3    = bit3 ? dividend - (divisor << 3) : dividend;
  assign bit2     = part3 >= (divisor << 2);
  assign part2    = bit2 ? part3 - (divisor << 2) : part3;

  part_t                  part_s8;
  part_t                  divisor_s8;
  logic   [          1:0] quot_high_s8;
  logic   [FineFracW-1:0] fraction_s8;
  count_t                 count_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_s8      <= '0;
      divisor_s8   <= '0;
      quot_high_s8 <= '0;
      fraction_s8  <= '0;
      count_s8     <= '0;
    end else begin
      part_s8      <= part2;
      divisor_s8   <= divisor;
      quot_high_s8 <= {bit3, bit2};
      fraction_s8  <= fraction;
      count_s8     <= div_in_count;
    end
  end

  // CLOCK 9: BITS 1 AND 0
  logic               bit1;
  logic               bit0;
  part_t              part1;
  part_t              part0;
  logic   [QuotW-1:0] quot_raw;
  count_t             quot_clamped;

  assign bit1 = part_s8 >= (divisor_s8 << 1);
  assign part1 = bit1 ? part_s8 - (divisor_s8 << 1) : part_s8;
  assign bit0 = part1 >= divisor_s8;
  assign part0 = bit0 ? part1 - divisor_s8 : part1;

  assign quot_raw = {quot_high_s8, bit1, bit0};
  assign quot_clamped = (count_t'(quot_raw) > count_s8) ? count_s8 : count_t'(quot_raw);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_quotient_s9  <= '0;
      div_remainder_s9 <= '0;
    end else begin
      div_quotient_s9  <= quot_clamped;
      div_remainder_s9 <= {part0[TickW-1:0], fraction_s8};
    end
  end

  // The remainder fits the tick width whenever the quotient stays below N,
  // and it is unused otherwise.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_part;
  assign unused_part = ^part0[DividendW:TickW];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
