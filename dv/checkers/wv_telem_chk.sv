// Assertions on telemetry, bound to every wv_telem instance.
module wv_telem_chk
  import wv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         mult_req,
    input logic signed [          17:0] mult_a,
    input logic signed [          17:0] mult_b,
    input logic                         mult_done,
    input logic signed [TelemProdW-1:0] mult_product,
    input telem_read_t                  telem_read,
    input telem_cmd_t                   regs_telem_cmd,
    input logic                         ref_switching,
    input logic                         ref_soft_start,
    input logic                         prot_telem_fault,
    input logic                         power_good,
    input logic        [ TelemIrqW-1:0] telem_regs_irq
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // A reset pulse between two edges cuts every property in flight
  logic reset_pulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_pulse_q <= 1'b1;
    end else begin
      reset_pulse_q <= 1'b0;
    end
  end

  // MULTIPLIER HANDSHAKE
  logic signed [35:0] product_full;

  assign product_full = mult_a * mult_b;

  telem_mult_answers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    mult_req |=> mult_done);

  telem_mult_no_stray_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    !mult_req |=> !mult_done);

  telem_mult_product :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    mult_req |=> mult_product == TelemProdW'($past(
      product_full
  )));

  telem_mult_product_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    mult_req |-> product_full == 36'(signed'(TelemProdW'(product_full))));

  // PEAK AND MINIMUM
  telem_peak_above_minimum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    mult_done |=> telem_read.vout_peak >= telem_read.vout_min
               && telem_read.iout_peak >= telem_read.iout_min
               && telem_read.pout_peak >= telem_read.pout_min);

  // ENERGY WRAP
  telem_wrap_only_while_adding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    !telem_read.energy_wrap ##1 telem_read.energy_wrap
      |-> $past(
      ref_switching && !regs_telem_cmd.clear_energy
  ));

  telem_wrap_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    regs_telem_cmd.clear_energy |=> !telem_read.energy_wrap);

  telem_wrap_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    telem_regs_irq[TmEnergyWrap] |-> telem_read.energy_wrap && !$past(
      telem_read.energy_wrap
  ));

  // POWER-GOOD
  telem_pg_low_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    prot_telem_fault |-> !power_good);

  telem_pg_low_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    !ref_switching || ref_soft_start |=> !power_good);

  telem_pg_edges :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    telem_regs_irq[TmPgRise] == (power_good && !$past(
      power_good
  )) && telem_regs_irq[TmPgFall] == (!power_good && $past(
      power_good
  )));

endmodule

bind wv_telem wv_telem_chk u_telem_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .mult_req        (sample_valid_s1),
    .mult_a          (mult_a),
    .mult_b          (mult_b),
    .mult_done       (mult_done),
    .mult_product    (mult_product),
    .telem_read      (telem_read),
    .regs_telem_cmd  (regs_telem_cmd),
    .ref_switching   (ref_switching),
    .ref_soft_start  (ref_soft_start),
    .prot_telem_fault(prot_telem_fault),
    .power_good      (power_good),
    .telem_regs_irq  (telem_regs_irq)
);
