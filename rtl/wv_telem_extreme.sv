// Peak and minimum of one telemetry quantity since the last clear.
module wv_telem_extreme #(
    parameter int unsigned ValueW = 16,
    parameter logic signed [ValueW-1:0] Lowest = '0,
    parameter logic signed [ValueW-1:0] Highest = '1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     sample_valid,
    input  logic signed [ValueW-1:0] sample_value,
    input  logic                     clear,
    input  logic signed [ValueW-1:0] level_high,
    input  logic signed [ValueW-1:0] level_low,
    output logic signed [ValueW-1:0] peak,
    output logic signed [ValueW-1:0] minimum,
    output logic                     irq_high,
    output logic                     irq_low
);

  // A clear on the clock of a sample restarts tracking with that sample
  logic signed [ValueW-1:0] peak_base;
  logic signed [ValueW-1:0] minimum_base;
  logic                     new_peak;
  logic                     new_minimum;

  assign peak_base    = clear ? Lowest : peak;
  assign minimum_base = clear ? Highest : minimum;
  assign new_peak     = sample_valid && (sample_value > peak_base);
  assign new_minimum  = sample_valid && (sample_value < minimum_base);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak    <= Lowest;
      minimum <= Highest;
    end else if (clear || sample_valid) begin
      peak    <= new_peak ? sample_value : peak_base;
      minimum <= new_minimum ? sample_value : minimum_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_high <= 1'b0;
      irq_low  <= 1'b0;
    end else begin
      irq_high <= new_peak && (sample_value > level_high);
      irq_low  <= new_minimum && (sample_value < level_low);
    end
  end

endmodule
