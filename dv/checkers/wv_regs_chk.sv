// Assertions on the register file and the reset controller.
module wv_regs_chk
  import wv_pkg::*;
(
    input logic        clk,
    input logic        core_rst_n,
    input logic        apb_rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic        write_en,
    input logic        tb_regs_apply_done,
    input logic        apply_pending_q,
    input cfg_t        cfg_q,
    input logic [ 4:0] irq_enable_q
);

  logic apply_done;

  assign apply_done = tb_regs_apply_done & apply_pending_q;

  // Clocks since time zero. The register file runs from an unknown state
  // until the first core reset, which comes at most 66 clocks after power-up.
  int unsigned clocks = 0;
  logic        settled;

  always @(posedge clk) begin
    if (clocks < 64) clocks <= clocks + 1;
  end

  assign settled = clocks >= 40;

  // APB RESPONSE
  a_pready_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_pslverr_access :
  assert property (@(posedge clk) pslverr |-> psel && penable)
  else $error("pslverr outside an access phase");

  // The requester holds psel and penable until pready, so a transfer taken
  // in its setup phase has exactly one wait state.
  a_wait_after_setup :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
    psel && !penable ##1 psel && penable |-> !pready)
  else $error("no wait state after a setup phase");

  a_one_wait_state :
  assert property (@(posedge clk) psel && penable && !pready |=> !(psel && penable) || pready)
  else $error("more than one wait state");

  a_prdata_quiet :
  assert property (@(posedge clk) prdata != '0 |-> psel && penable && !pwrite && !pslverr)
  else $error("prdata driven outside a good read");

  a_error_no_effect :
  assert property (@(posedge clk) disable iff (!core_rst_n || !settled)
    psel && penable && pslverr && !apply_done |=> $stable(
      cfg_q
  ) && $stable(
      irq_enable_q
  ))
  else $error("a transfer with pslverr changed a register");

  a_error_in_reset :
  assert property (@(posedge clk) pready && (!core_rst_n || !apb_rst_n) |-> pslverr)
  else $error("transfer accepted in reset");

  a_no_wait_in_reset :
  assert property (@(posedge clk) psel && penable && !apb_rst_n |-> pready)
  else $error("wait state in APB reset");

  // CONFIGURATION CHANGES ONLY BY A WRITE OR AN APPLY
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!core_rst_n || !settled) !write_en && !apply_done |=> $stable(
      cfg_q
  ))
  else $error("configuration changed without a write");

  // APPLY HANDSHAKE
  a_pending_clears_on_done :
  assert property (@(posedge clk) disable iff (!core_rst_n || !settled) $fell(
      apply_pending_q
  ) |-> $past(
      tb_regs_apply_done
  ))
  else $error("apply pending cleared without apply done");

  a_done_needs_request :
  assert property (@(posedge clk) disable iff (!core_rst_n || !settled) tb_regs_apply_done |-> apply_pending_q)
  else $error("apply done with no apply pending");

  a_target_written_clears :
  assert property (@(posedge clk) disable iff (!core_rst_n || !settled) apply_done |=> !cfg_q.target_written)
  else $error("target_written survived an apply");

endmodule

module wv_reset_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic rst_req,
    input logic core_rst_n,
    input logic apb_rst_n,
    input logic hold_done_q,
    input logic hold_expired,
    input logic core_clear_n,
    input logic apb_clear_n
);

  // Clocks since time zero. The reset flops start in an unknown state, so
  // the sequence is only checked once the power-up bound has passed.
  int unsigned clocks = 0;
  logic        settled;

  always @(posedge clk) begin
    if (clocks < 64) clocks <= clocks + 1;
  end

  assign settled = clocks >= 40;

  // CORE RESET SEQUENCE
  a_core_held_after_hold :
  assert property (@(posedge clk) disable iff (!settled) rst_req && hold_done_q |-> !core_rst_n)
  else $error("core reset released while the reset request is still high");

  a_core_only_on_request :
  assert property (@(posedge clk) disable iff (!settled) $fell(core_rst_n) |-> rst_req)
  else $error("core reset asserted without a request");

  a_hold_bound :
  assert property (@(posedge clk) rst_req && hold_expired && !rst_n |=> !core_rst_n)
  else $error("core reset not asserted at the hold bound");

  // At power-up the core reset synchronizer is not held until the hold ends,
  // and the request synchronizer shows its unknown state for two edges. A
  // core reset that comes up asserted can therefore release on one of the
  // first three edges whatever rst_n does, which is no release of a reset the
  // sequence asserted.
  a_core_release_with_request :
  assert property (@(posedge clk) disable iff (!rst_n || clocks < 4) $rose(core_rst_n) |-> !rst_req)
  else $error("core reset released before the request");

  // CLEAR PINS AND EDGE TIMING
  // Flops switch just after an edge, so these are timed against the
  // simulation clock rather than sampled by it. A low pulse on a clear pin
  // shorter than a clock breaks the minimum pulse width of the cell, unless
  // a reset pin moved during it, which the pin width rules cover.
  realtime edge_time = 0.0;
  realtime clock_period = 0.0;
  realtime pin_time = 0.0;
  realtime core_clear_fell = 0.0;
  realtime apb_clear_fell = 0.0;

  always @(posedge clk) begin
    if (edge_time > 0.0) clock_period = $realtime - edge_time;
    edge_time = $realtime;
  end

  always @(posedge rst_n or negedge rst_n or posedge presetn or negedge presetn) pin_time = $realtime;

  always @(negedge core_clear_n) core_clear_fell = $realtime;
  always @(negedge apb_clear_n) apb_clear_fell = $realtime;

  always @(posedge core_clear_n) begin
    if (settled && pin_time <= core_clear_fell) begin
      a_core_clear_width :
      assert ($realtime - core_clear_fell >= clock_period)
      else $error("core reset clear low for %0t only", $realtime - core_clear_fell);
    end
  end

  always @(posedge apb_clear_n) begin
    if (settled && pin_time <= apb_clear_fell) begin
      a_apb_clear_width :
      assert ($realtime - apb_clear_fell >= clock_period)
      else $error("APB reset clear low for %0t only", $realtime - apb_clear_fell);
    end
  end

  // The APB port reset is asserted on a clock edge, or with the core reset
  // from rst_n in the clock after a release, so a write the port completes
  // is never cut inside the setup window of running core flops
  always @(negedge apb_rst_n) begin
    if (settled) begin
      a_apb_reset_on_edge :
      assert ($realtime == edge_time || hold_done_q)
      else $error("APB reset asserted %0t after a clock edge", $realtime - edge_time);
    end
  end

endmodule

bind wv_regs wv_regs_chk u_regs_chk (
    .clk               (clk),
    .core_rst_n        (core_rst_n),
    .apb_rst_n         (apb_rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pready            (pready),
    .pslverr           (pslverr),
    .prdata            (prdata),
    .write_en          (write_en),
    .tb_regs_apply_done(tb_regs_apply_done),
    .apply_pending_q   (apply_pending_q),
    .cfg_q             (cfg_q),
    .irq_enable_q      (irq_enable_q)
);

bind wv_reset_ctrl wv_reset_ctrl_chk u_reset_ctrl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .presetn     (presetn),
    .rst_req     (rst_req),
    .core_rst_n  (core_rst_n),
    .apb_rst_n   (apb_rst_n),
    .hold_done_q (hold_done_q),
    .hold_expired(hold_expired),
    .core_clear_n(u_core_rst_sync.rst_in_n),
    .apb_clear_n (u_apb_rst_sync.rst_in_n)
);
