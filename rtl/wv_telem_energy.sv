// Energy accumulator of telemetry with its wrap flag and snapshot.
module wv_telem_energy
  import wv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       switching,
    input  logic                       sample_valid,
    input  tpower_t                    sample_power,
    input  logic                       clear,
    input  logic                       snapshot,
    output logic    [TelemEnergyW-1:0] energy_snapshot,
    output logic                       energy_wrap,
    output logic                       irq_wrap
);

  // LATEST POWER
  // Only delivered power counts, so the accumulator never falls.
  logic [TelemPowerW-2:0] power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= '0;
    end else if (sample_valid) begin
      power_q <= sample_power[TelemPowerW-1] ? '0 : sample_power[TelemPowerW-2:0];
    end
  end

  // ACCUMULATOR
  logic [TelemEnergyW-1:0] energy_q;
  logic [  TelemEnergyW:0] energy_sum;
  logic                    wrap;

  assign energy_sum = {1'b0, energy_q} + (TelemEnergyW + 1)'(power_q);
  assign wrap       = switching && !clear && energy_sum[TelemEnergyW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q <= '0;
    end else if (clear || switching) begin
      energy_q <= clear ? '0 : energy_sum[TelemEnergyW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_wrap <= 1'b0;
    end else if (clear || wrap) begin
      energy_wrap <= !clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_wrap <= 1'b0;
    end else begin
      irq_wrap <= wrap;
    end
  end

  // Taken before the addition of the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_snapshot <= '0;
    end else if (snapshot) begin
      energy_snapshot <= energy_q;
    end
  end

endmodule
