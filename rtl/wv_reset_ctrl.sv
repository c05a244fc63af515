// Reset synchronizers and the clock-aligned core reset.
module wv_reset_ctrl (
    input  logic clk,
    input  logic rst_n,
    input  logic presetn,
    input  logic dpwm_rst_safe,
    output logic rst_req,
    output logic core_rst_n,
    output logic apb_rst_n
);

  localparam int unsigned HoldClocks = 64;  // longest wait, min_on plus min_off at most 62

  // RESET REQUEST
  // This synchronizer is never reset because it must follow rst_n while
  // rst_n is low. Two clocks of a running clk clear any power-up value.
  logic rst_seen_n;
  logic request_q;  // seen and not yet served by the core reset

  wv_sync_2ff #(
      .ResetValue(1'b1)
  ) u_rst_req_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(rst_n),
      .sync_out(rst_seen_n)
  );

  // The request is latched until the core reset is asserted, so a pulse
  // shorter than the output hold still ends in a full reset. Reading
  // core_rst_n as data is safe, as it changes only just after a clock edge.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    request_q <= core_rst_n & (request_q | ~rst_seen_n);
  end
  /* verilator lint_on SYNCASYNCNET */

  assign rst_req = ~rst_seen_n | request_q;

  // OUTPUT STAGE HOLD
  // A shift register rather than a counter, so the bound holds from any
  // power-up state, X included, without a reset.
  logic [HoldClocks-2:0] hold_timer_q;
  logic                  hold_expired;
  logic                  hold_set;
  logic                  hold_done_q;

  always_ff @(posedge clk) begin
    if (!rst_req) begin
      hold_timer_q <= '0;
    end else begin
      hold_timer_q <= {hold_timer_q[HoldClocks-3:0], 1'b1};
    end
  end

  assign hold_expired = hold_timer_q[HoldClocks-2];
  assign hold_set     = rst_req & (dpwm_rst_safe | hold_expired);

  // Once set, hold_done_q stays set until the core reset is released, so a
  // short high glitch on rst_n cannot end the core reset through rst_req.
  // Reading core_rst_n as data is safe, because it only changes just after a
  // rising clock edge.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge clk) begin
    hold_done_q <= (hold_done_q & ~core_rst_n) | hold_set;
  end
  /* verilator lint_on SYNCASYNCNET */

  // CORE RESET
  // The core reset is asserted through the synchronous hold on the edge
  // that sets hold_done_q, and held there until the request is served. The
  // clear comes from hold_done_q alone, with rst_n, and first acts on flops
  // the hold has already loaded with zero, so rst_n rising just after that
  // edge cannot leave them half cleared.
  logic core_clear_n;
  logic core_hold;

  assign core_clear_n = ~hold_done_q | rst_n;
  assign core_hold    = request_q & (hold_done_q | hold_set);

  wv_reset_sync u_core_rst_sync (
      .clk       (clk),
      .rst_in_n  (core_clear_n),
      .release_in(1'b1),
      .hold      (core_hold),
      .rst_out_n (core_rst_n)
  );

  // APB PORT RESET
  // presetn and rst_n pass the synchronizer, so the port reset is asserted
  // and released on clock edges and no write into the core registers is cut
  // inside their setup window. A request not yet served, and the clock
  // before request_q takes it, also hold the port. The clear acts only while
  // the core is in reset, so that a high glitch on rst_n cannot release the
  // port for a clock.
  logic apb_release;
  logic apb_hold;

  assign apb_release = presetn & rst_n & ~request_q;
  assign apb_hold    = ~rst_seen_n & core_rst_n;

  wv_reset_sync u_apb_rst_sync (
      .clk       (clk),
      .rst_in_n  (core_clear_n),
      .release_in(apb_release),
      .hold      (apb_hold),
      .rst_out_n (apb_rst_n)
  );

endmodule
