// Assertions on the transient path, bound to every wv_nlt instance.
module wv_nlt_chk
  import wv_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input nlt_cfg_t regs_nlt_cfg,
    input logic     switching,
    input logic     soft_start,
    input logic     nlt_token_hold,
    input logic     nlt_active,
    input logic     nlt_over,
    input logic     nlt_lockout,
    input logic     nlt_force_on,
    input logic     nlt_force_off,
    input logic     nlt_phase_undershoot,
    input logic     nlt_bal_hold,
    input logic     [1:0] nlt_irq_set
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

  // EVENT LENGTH
  // Counted here from the event level alone, against the limit in force.
  int unsigned active_clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_clocks <= 0;
    end else if (nlt_active) begin
      active_clocks <= active_clocks + 1;
    end else begin
      active_clocks <= 0;
    end
  end

  nlt_event_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_active && (active_clocks + 1 >= int'(regs_nlt_cfg.max_ticks)) |=> !nlt_active);

  nlt_stops_with_switching :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_active && (!switching || soft_start) |=> !nlt_active);

  // START AND LOCKOUT
  nlt_no_start_in_lockout :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_lockout |=> !$rose(nlt_active));

  nlt_lockout_outside_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q) !(nlt_lockout && nlt_active));

  nlt_hold_leads_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q) nlt_token_hold |=> nlt_active);

  nlt_no_hold_no_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q) !nlt_token_hold |=> !nlt_active);

  nlt_direction_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_active && $past(nlt_active) |-> $stable(nlt_over));

  // LEVELS AND PULSES
  nlt_force_levels :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_force_on == (nlt_active && !nlt_over) && nlt_force_off == (nlt_active && nlt_over));

  nlt_balance_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q) nlt_bal_hold == nlt_active);

  nlt_undershoot_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_phase_undershoot == (nlt_force_on && !$past(nlt_active)));

  nlt_interrupts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || reset_pulse_q)
    nlt_irq_set == {nlt_force_off && !$past(nlt_active), nlt_force_on && !$past(nlt_active)});

endmodule

bind wv_nlt wv_nlt_chk u_nlt_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_nlt_cfg        (regs_nlt_cfg),
    .switching           (switching),
    .soft_start          (soft_start),
    .nlt_token_hold      (nlt_token_hold),
    .nlt_active          (nlt_active),
    .nlt_over            (nlt_over),
    .nlt_lockout         (nlt_lockout),
    .nlt_force_on        (nlt_force_on),
    .nlt_force_off       (nlt_force_off),
    .nlt_phase_undershoot(nlt_phase_undershoot),
    .nlt_bal_hold        (nlt_bal_hold),
    .nlt_irq_set         (nlt_irq_set)
);
