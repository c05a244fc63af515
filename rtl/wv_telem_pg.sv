// Power-good window, delay and fault drop.
module wv_telem_pg
  import wv_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  switching,
    input  logic                  soft_start,
    input  logic                  prot_telem_fault,
    input  logic                  sample_valid,
    input  volt_t                 sample_volt,
    input  ref_t                  reference,
    input  logic  [PgWindowW-1:0] window_low,
    input  logic  [PgWindowW-1:0] window_high,
    input  logic  [ PgDelayW-1:0] delay,
    output logic                  in_window,
    output logic                  power_good,
    output logic                  irq_rise,
    output logic                  irq_fall
);

  localparam int unsigned BoundW = RefW + 3;  // signed, reference plus window
  localparam int unsigned DelayCountW = PgDelayW + PgDelayUnitLog2;

  // WINDOW (edge 1)
  logic signed [BoundW-1:0] bound_low;
  logic signed [BoundW-1:0] bound_high;
  logic                     within_bounds;

  assign bound_low = BoundW'(reference) - BoundW'({window_low, 4'b0000});
  assign bound_high = BoundW'(reference) + BoundW'({window_high, 4'b0000});
  assign within_bounds = (BoundW'(sample_volt) >= bound_low)
                      && (BoundW'(sample_volt) <= bound_high);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window <= 1'b0;
    end else if (!switching || sample_valid) begin
      in_window <= switching && within_bounds;
    end
  end

  // DELAY
  logic                   qualify;
  logic [DelayCountW-1:0] count_q;
  logic [DelayCountW-1:0] count_limit;
  logic                   good_q;

  assign qualify     = switching && !soft_start && in_window && !prot_telem_fault;
  assign count_limit = {delay, PgDelayUnitLog2'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!qualify) begin
      count_q <= '0;
    end else if (count_q < count_limit) begin
      count_q <= count_q + DelayCountW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_q <= 1'b0;
    end else begin
      good_q <= qualify && (count_q >= count_limit);
    end
  end

  // A fault drops the pin in its own clock, ahead of the registered level
  assign power_good = good_q && !prot_telem_fault;

  // PIN EDGES
  logic pin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_q <= 1'b0;
    end else begin
      pin_q <= power_good;
    end
  end

  assign irq_rise = power_good && !pin_q;
  assign irq_fall = !power_good && pin_q;

endmodule
