// Telemetry: averages, extremes, energy, power-good and their registers.
module wv_telem
  import wv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // register file
    input  regbus_t                    regs_ext_bus,
    output regrsp_t                    regs_telem_rsp,
    output logic       [TelemIrqW-1:0] telem_regs_irq,
    // loop
    input  vtok_t                      sense_telem_vtok,
    input  cur_total_t                 sense_telem_current,
    input  logic                       sense_telem_current_update,
    input  ref_t                       ref_telem_reference,
    input  logic                       ref_switching,
    input  logic                       ref_soft_start,
    input  logic                       prot_telem_fault,
    // pin
    output logic                       power_good
);

  localparam int unsigned OperandW = 18;

  // REGISTERS
  telem_cfg_t  regs_telem_cfg;
  telem_cmd_t  regs_telem_cmd;
  telem_read_t telem_read;

  wv_regs_telem u_regs_telem (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_ext_bus  (regs_ext_bus),
      .telem_read    (telem_read),
      .regs_telem_cfg(regs_telem_cfg),
      .regs_telem_cmd(regs_telem_cmd),
      .regs_telem_rsp(regs_telem_rsp)
  );

  // CURRENT IN FORCE
  cur_total_t current_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
    end else if (sense_telem_current_update) begin
      current_q <= sense_telem_current;
    end
  end

  // SAMPLE (edge 1)
  logic       sample_in;
  logic       sample_valid_s1;
  tvolt_t     sample_volt_s1;
  cur_total_t sample_current_s1;
  tvolt_t     volt_clamped;

  assign sample_in = sense_telem_vtok.valid && sense_telem_vtok.tag.sample_ok;

  always_comb begin
    if (sense_telem_vtok.volt < 0) begin
      volt_clamped = '0;
    end else if (sense_telem_vtok.volt > volt_t'({TelemVoltW{1'b1}})) begin
      volt_clamped = '1;
    end else begin
      volt_clamped = tvolt_t'(sense_telem_vtok.volt);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_s1 <= 1'b0;
    end else begin
      sample_valid_s1 <= sample_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_volt_s1    <= '0;
      sample_current_s1 <= '0;
    end else if (sample_in) begin
      sample_volt_s1    <= volt_clamped;
      sample_current_s1 <= current_q;
    end
  end

  // PRODUCT (edge 2)
  logic                         mult_done;
  logic signed [  OperandW-1:0] mult_a;
  logic signed [  OperandW-1:0] mult_b;
  logic signed [TelemProdW-1:0] mult_product;

  assign mult_a = OperandW'(sample_volt_s1);
  assign mult_b = OperandW'(sample_current_s1 >>> 1);

  wv_telem_mult #(
      .OperandW(OperandW),
      .ProductW(TelemProdW)
  ) u_mult (
      .clk         (clk),
      .rst_n       (rst_n),
      .mult_req    (sample_valid_s1),
      .mult_a      (mult_a),
      .mult_b      (mult_b),
      .mult_done   (mult_done),
      .mult_product(mult_product)
  );

  tvolt_t     sample_volt_s2;
  cur_total_t sample_current_s2;
  tpower_t    sample_power_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_volt_s2    <= '0;
      sample_current_s2 <= '0;
    end else if (sample_valid_s1) begin
      sample_volt_s2    <= sample_volt_s1;
      sample_current_s2 <= sample_current_s1;
    end
  end

  assign sample_power_s2 = tpower_t'(mult_product >>> TelemPowerShift);

  // AVERAGES (edges 3 and 4)
  logic irq_avg_ready;

  wv_telem_avg u_avg (
      .clk           (clk),
      .rst_n         (rst_n),
      .avg_log2      (regs_telem_cfg.avg_log2),
      .avg_restart   (regs_telem_cmd.avg_restart),
      .sample_valid  (mult_done),
      .sample_volt   (sample_volt_s2),
      .sample_current(sample_current_s2),
      .sample_product(mult_product),
      .avg_volt      (telem_read.vout_avg),
      .avg_current   (telem_read.iout_avg),
      .avg_power     (telem_read.pout_avg),
      .avg_blocks    (telem_read.avg_blocks),
      .avg_valid     (telem_read.avg_valid),
      .avg_ready     (irq_avg_ready)
  );

  // PEAK AND MINIMUM (edge 3)
  // Vout is unsigned, so it is tracked one bit wider with a zero sign bit
  localparam int unsigned VoltExtW = TelemVoltW + 1;

  logic signed [VoltExtW-1:0] volt_peak;
  logic signed [VoltExtW-1:0] volt_min;
  logic                       irq_vout_high;
  logic                       irq_vout_low;
  logic                       irq_iout_high;
  logic                       irq_pout_high;

  wv_telem_extreme #(
      .ValueW (VoltExtW),
      .Lowest (VoltExtW'(0)),
      .Highest({1'b0, {TelemVoltW{1'b1}}})
  ) u_volt_extreme (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(mult_done),
      .sample_value({1'b0, sample_volt_s2}),
      .clear       (regs_telem_cmd.clear_peaks),
      .level_high  ({1'b0, regs_telem_cfg.vout_high}),
      .level_low   ({1'b0, regs_telem_cfg.vout_low}),
      .peak        (volt_peak),
      .minimum     (volt_min),
      .irq_high    (irq_vout_high),
      .irq_low     (irq_vout_low)
  );

  assign telem_read.vout_peak = tvolt_t'(volt_peak);
  assign telem_read.vout_min  = tvolt_t'(volt_min);

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the Vout minimum has a level
  wv_telem_extreme #(
      .ValueW (CurTotW),
      .Lowest ({1'b1, {(CurTotW - 1) {1'b0}}}),
      .Highest({1'b0, {(CurTotW - 1) {1'b1}}})
  ) u_current_extreme (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(mult_done),
      .sample_value(sample_current_s2),
      .clear       (regs_telem_cmd.clear_peaks),
      .level_high  (regs_telem_cfg.iout_high),
      .level_low   ({1'b1, {(CurTotW - 1) {1'b0}}}),
      .peak        (telem_read.iout_peak),
      .minimum     (telem_read.iout_min),
      .irq_high    (irq_iout_high),
      .irq_low     ()
  );

  wv_telem_extreme #(
      .ValueW (TelemPowerW),
      .Lowest ({1'b1, {(TelemPowerW - 1) {1'b0}}}),
      .Highest({1'b0, {(TelemPowerW - 1) {1'b1}}})
  ) u_power_extreme (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(mult_done),
      .sample_value(sample_power_s2),
      .clear       (regs_telem_cmd.clear_peaks),
      .level_high  (regs_telem_cfg.pout_high),
      .level_low   ({1'b1, {(TelemPowerW - 1) {1'b0}}}),
      .peak        (telem_read.pout_peak),
      .minimum     (telem_read.pout_min),
      .irq_high    (irq_pout_high),
      .irq_low     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENERGY
  logic irq_energy_wrap;

  wv_telem_energy u_energy (
      .clk            (clk),
      .rst_n          (rst_n),
      .switching      (ref_switching),
      .sample_valid   (mult_done),
      .sample_power   (sample_power_s2),
      .clear          (regs_telem_cmd.clear_energy),
      .snapshot       (regs_telem_cmd.snapshot),
      .energy_snapshot(telem_read.energy),
      .energy_wrap    (telem_read.energy_wrap),
      .irq_wrap       (irq_energy_wrap)
  );

  // POWER-GOOD
  logic irq_pg_rise;
  logic irq_pg_fall;

  wv_telem_pg u_pg (
      .clk             (clk),
      .rst_n           (rst_n),
      .switching       (ref_switching),
      .soft_start      (ref_soft_start),
      .prot_telem_fault(prot_telem_fault),
      .sample_valid    (sample_in),
      .sample_volt     (sense_telem_vtok.volt),
      .reference       (ref_telem_reference),
      .window_low      (regs_telem_cfg.pg_low),
      .window_high     (regs_telem_cfg.pg_high),
      .delay           (regs_telem_cfg.pg_delay),
      .in_window       (telem_read.in_window),
      .power_good      (power_good),
      .irq_rise        (irq_pg_rise),
      .irq_fall        (irq_pg_fall)
  );

  assign telem_read.power_good = power_good;

  // INTERRUPT SOURCES
  always_comb begin
    telem_regs_irq               = '0;
    telem_regs_irq[TmAvgReady]   = irq_avg_ready;
    telem_regs_irq[TmVoutHigh]   = irq_vout_high;
    telem_regs_irq[TmVoutLow]    = irq_vout_low;
    telem_regs_irq[TmIoutHigh]   = irq_iout_high;
    telem_regs_irq[TmPoutHigh]   = irq_pout_high;
    telem_regs_irq[TmEnergyWrap] = irq_energy_wrap;
    telem_regs_irq[TmPgRise]     = irq_pg_rise;
    telem_regs_irq[TmPgFall]     = irq_pg_fall;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag's sample_ok is read, and the upper volt bits of the wide trackers are zero
  logic unused_inputs;
  assign unused_inputs = ^{sense_telem_vtok.tag, volt_peak[VoltExtW-1], volt_min[VoltExtW-1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
