// Restoring division of a proper fraction, one quotient bit a clock.
module wv_cal_div #(
    parameter int unsigned DivisorW = 20,
    parameter int unsigned QuotW    = 17
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                div_start,
    input  logic [DivisorW-1:0] div_numerator,  // below the divisor
    input  logic [DivisorW-1:0] div_divisor,
    output logic                div_busy,
    output logic                div_done,
    output logic [   QuotW-1:0] div_quotient    // floor(numerator * 2^QuotW / divisor)
);

  localparam int unsigned StepW = $clog2(QuotW + 1);

  typedef logic [DivisorW:0] part_t;

  logic                 busy_q;
  logic  [   StepW-1:0] step_q;
  part_t                remainder_q;
  logic  [DivisorW-1:0] divisor_q;

  // ONE STEP
  // The remainder stays below the divisor, so its double fits one extra bit.
  part_t                trial;
  logic                 fits;

  assign trial = remainder_q << 1;
  assign fits  = trial >= part_t'(divisor_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      step_q       <= '0;
      remainder_q  <= '0;
      divisor_q    <= '0;
      div_quotient <= '0;
    end else if (div_start) begin
      busy_q       <= 1'b1;
      step_q       <= '0;
      remainder_q  <= part_t'(div_numerator);
      divisor_q    <= div_divisor;
      div_quotient <= '0;
    end else if (busy_q) begin
      remainder_q  <= fits ? trial - part_t'(divisor_q) : trial;
      div_quotient <= {div_quotient[QuotW-2:0], fits};
      step_q       <= step_q + StepW'(1);
      if (step_q == StepW'(QuotW - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_done <= 1'b0;
    end else begin
      div_done <= busy_q && !div_start && step_q == StepW'(QuotW - 1);
    end
  end

  assign div_busy = busy_q;

endmodule
