// Assertions on the reference, bound to every wv_ref instance.
module wv_ref_chk
  import wv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        rst_req,
    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic        tb_apply_done,
    input logic        target_written,
    input logic        loaded,
    input ref_t        target_req,
    input logic [23:0] ramp,
    input logic [23:0] ramp_target,
    input logic        ramp_moving,
    input logic        ref_comp_preset,
    input logic        ref_switching,
    input logic        ref_settled,
    input logic        ref_soft_start,
    input logic        state_switching,
    input logic        state_settled,
    input logic        state_soft_start
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // FAST PORT HANDSHAKE
  // A reset held low from time zero gives the flops no falling edge, so they
  // take it on the first clock. The check starts after that clock.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  assert property (@(posedge clk) armed && !rst_n |-> !cmd_ready);
  assert property (@(posedge clk) rst_req |-> !cmd_ready);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !loaded |-> !cmd_ready);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    loaded && !(cmd_valid && cmd_ready) && !(tb_apply_done && target_written) |=>
      $stable(
      target_req
  ));

  // RAMP NEVER OVERSHOOTS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ramp_moving && ramp <= ramp_target |=> ramp <= $past(
      ramp_target
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ramp_moving && ramp >= ramp_target |=> ramp >= $past(
      ramp_target
  ));

  // SOFT START ORDER
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ref_comp_preset |-> !ref_switching);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ref_settled |-> ref_switching);

  // MODE FLAGS
  // The registered flags must equal the decode of the present state.
  assert property (@(posedge clk) disable iff (!reset_seen)
    ref_switching == state_switching && ref_settled == state_settled
    && ref_soft_start == state_soft_start);

endmodule

bind wv_ref wv_ref_chk u_ref_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rst_req         (rst_req),
    .cmd_valid       (cmd_valid),
    .cmd_ready       (cmd_ready),
    .tb_apply_done   (tb_apply_done),
    .target_written  (cfg.target_written),
    .loaded          (loaded_q),
    .target_req      (target_req_q),
    .ramp            (ramp_q),
    .ramp_target     (ramp_target),
    .ramp_moving     (ramp_moving),
    .ref_comp_preset (ref_comp_preset),
    .ref_switching   (ref_switching),
    .ref_settled     (ref_settled),
    .ref_soft_start  (ref_soft_start),
    .state_switching (state_q == SsRamp || state_q == SsRegulate),
    .state_settled   (state_q == SsRegulate),
    .state_soft_start(state_q != SsIdle && state_q != SsRegulate)
);
