// Assertions on protection: fault sequence, OVP low, fault log and output gating.
module wv_prot_chk
  import wv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input prot_status_t                 seq_status,
    input logic                         dpwm_prot_safe,
    input logic                         prot_dpwm_low,
    input logic                         prot_dpwm_block,
    input logic                         fault,
    input logic         [ProtKinds-1:0] log_write_q,
    input logic                         regs_log_clear,
    input logic         [   ProtLogW:0] log_count,
    input logic                         log_overflow
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  // The first clock out of reset is skipped as well, because $past there
  // reads the random state sampled on the edge that applied the reset.
  logic reset_seen = 1'b0;
  logic rst_n_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    rst_n_q <= rst_n;
  end

  logic live;

  assign live = rst_n && rst_n_q && reset_seen;

  // SEQUENCE
  prot_state_e state;
  logic reasons;

  assign state   = seq_status.state;
  assign reasons = seq_status.latch || seq_status.shutdown || seq_status.hiccup;

  a_stop_from_run :
  assert property (@(posedge clk) disable iff (!live) (state == ProtStop) && ($past(
      state
  ) != ProtStop) |-> $past(
      state
  ) == ProtRun)
  else $error("Stop entered from %0d", $past(state));

  a_stop_left_when_safe :
  assert property (@(posedge clk) disable iff (!live) ($past(
      state
  ) == ProtStop) && (state != ProtStop) |-> $past(
      dpwm_prot_safe
  ))
  else $error("Stop left without a safe report");

  a_wait_from_stop :
  assert property (@(posedge clk) disable iff (!live) (state == ProtWait) && ($past(
      state
  ) != ProtWait) |-> $past(
      state
  ) == ProtStop)
  else $error("Wait entered from %0d", $past(state));

  a_hold_from_held :
  assert property (@(posedge clk) disable iff (!live) (state == ProtHold) && ($past(
      state
  ) != ProtHold) |-> ($past(
      state
  ) == ProtStop) || ($past(
      state
  ) == ProtWait))
  else $error("Hold entered from Run");

  a_hold_release :
  assert property (@(posedge clk) disable iff (!live) ($past(
      state
  ) == ProtHold) && (state == ProtRun) |-> !reasons && !$past(
      seq_status.uvlo
  ))
  else $error("Hold left with a reason or UVLO set");

  a_block_when_held :
  assert property (@(posedge clk) disable iff (!live)
                   prot_dpwm_block == ((state == ProtWait) || (state == ProtHold)))
  else $error("block does not follow the held states");

  a_fault_pin :
  assert property (@(posedge clk) disable iff (!live) fault == (state != ProtRun))
  else $error("fault pin differs from the sequence state");

  // OVP LOW
  a_low_kept :
  assert property (@(posedge clk) disable iff (!live) $fell(prot_dpwm_low) |-> !reasons)
  else $error("OVP low released while a reason is set");

  a_low_stops :
  assert property (@(posedge clk) disable iff (!live) prot_dpwm_low |-> state != ProtRun)
  else $error("OVP low in Run");

  // FAULT LOG
  int unsigned written;
  int unsigned expected;

  always_comb begin
    written = 0;
    for (int k = 0; k < ProtKinds; k++) written += int'(log_write_q[k]);
  end

  logic [ProtLogW:0] count_q;
  logic dropped_q;
  logic clear_q;
  int unsigned written_q;

  always_ff @(posedge clk) begin
    count_q   <= log_count;
    clear_q   <= regs_log_clear;
    written_q <= written;
  end

  always_comb begin
    expected  = (clear_q ? 0 : int'(count_q)) + written_q;
    dropped_q = expected > ProtLogDepth;
    if (dropped_q) expected = ProtLogDepth;
  end

  a_log_bound :
  assert property (@(posedge clk) disable iff (!live) log_count <= (ProtLogW + 1)'(ProtLogDepth))
  else $error("log count %0d above the depth", log_count);

  a_log_count :
  assert property (@(posedge clk) disable iff (!live || !$past(live)) int'(log_count) == expected)
  else $error("log count %0d, expected %0d", log_count, expected);

  a_log_overflow :
  assert property (@(posedge clk) disable iff (!live || !$past(
      live
  )) log_overflow == (dropped_q || ($past(
      log_overflow
  ) && !clear_q)))
  else $error("overflow flag wrong");

endmodule

// Output pins against the protection levels, seen from the top level
module wv_prot_pin_chk
  import wv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rst_req,
    input count_t                 populated,
    input logic                   prot_dpwm_block,
    input logic                   prot_dpwm_low,
    input logic   [NumPhases-1:0] pwm,
    input logic   [NumPhases-1:0] pwm_oe
);

  // The longest minimum on time, the decision and the pin flop
  localparam int unsigned LowSettle = 34;

  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  int unsigned low_clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_clocks <= 0;
    end else if (prot_dpwm_low && !rst_req) begin
      if (low_clocks < LowSettle) low_clocks <= low_clocks + 1;
    end else begin
      low_clocks <= 0;
    end
  end

  a_no_high_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   prot_dpwm_block |-> !(|(pwm & pwm_oe)))
  else $error("pwm high while protection blocks it: pwm %b oe %b", pwm, pwm_oe);

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    a_low_driven :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     (low_clocks >= LowSettle) && (count_t'(n) < populated)
                     |-> pwm_oe[n] && !pwm[n])
    else $error("phase %0d not driven low under OVP", n);
  end

endmodule

bind wv_prot wv_prot_chk u_prot_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_status     (seq_status),
    .dpwm_prot_safe (dpwm_prot_safe),
    .prot_dpwm_low  (prot_dpwm_low),
    .prot_dpwm_block(prot_dpwm_block),
    .fault          (fault),
    .log_write_q    (log_write_q),
    .regs_log_clear (regs_log_clear),
    .log_count      (log_count),
    .log_overflow   (log_overflow)
);

bind wv_top wv_prot_pin_chk u_prot_pin_chk (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .rst_req        (rst_req),
    .populated      (regs_cfg.populated),
    .prot_dpwm_block(prot_dpwm_block),
    .prot_dpwm_low  (prot_dpwm_low),
    .pwm            (pwm),
    .pwm_oe         (pwm_oe)
);
