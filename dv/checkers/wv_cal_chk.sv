// Assertions on the calibration engine, bound to every wv_cal instance.
module wv_cal_chk
  import wv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input cal_cfg_t               cfg,
    input logic                   ring_en,
    input logic        [TapW-1:0] ring_code,
    input cal_status_t            cal_status,
    input logic                   cal_reject_event,
    input logic                   cal_stop_event,
    input logic                   reject_now,        // a check rejected in this clock
    input logic                   stop_now,          // the ring stopped in this clock
    input logic                   counting,          // window open
    input logic                   div_start,
    input logic                   div_busy,
    input logic        [TapW-1:0] code_lo,           // codes of the block
    input logic        [TapW-1:0] code_hi,
    input logic                   phase_lo
);

  // POWER-UP
  // Checks start one clock after the first reset ends, because a flop reset
  // on a clock edge from a random power-up value leaves a random $past.
  logic reset_seen = 1'b0;
  logic checking = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  always @(posedge clk) checking <= reset_seen && rst_n;

  // RING CONTROL
  // The code never moves inside a window, and it is the one of its phase.
  window_code_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) counting && $past(
      counting
  ) |-> $stable(
      ring_code
  ));

  window_code :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
    counting |-> ring_en && ring_code == (phase_lo ? code_lo : code_hi));

  ring_off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) !$past(
      cfg.enable
  ) |-> !ring_en && !counting);

  ring_off_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $past(
      stop_now
  ) |-> !ring_en);

  // DIVIDER HANDSHAKE
  divider_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) div_start |-> !div_busy);

  // RESULTS
  // A published value always lies inside the limits in force when it moved.
  scale_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $changed(
      cal_status.scale
  ) |-> cal_status.scale >= $past(
      cfg.scale_min
  ) && cal_status.scale <= $past(
      cfg.scale_max
  ));

  high_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $changed(
      cal_status.high_time
  ) |-> cal_status.high_time >= {$past(
      cfg.high_min
  ), HighFracW'(0)} && cal_status.high_time <= {$past(
      cfg.high_max
  ), HighFracW'(0)});

  valid_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) $past(
      cal_status.valid
  ) |-> cal_status.valid);

  // EVENTS AND COUNTERS
  fault_on_event :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
    reject_now || stop_now |=> cal_status.fault);

  ring_stopped_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
    stop_now |=> cal_status.ring_stopped);

  rejected_counts_events :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
    (reject_now || stop_now) && cal_status.rejected != '1
    |=> cal_status.rejected > $past(
      cal_status.rejected
  ));

  rejected_only_on_event :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
    !reject_now && !stop_now |=> $stable(
      cal_status.rejected
  ));

  accepted_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) cal_status.accepted == $past(
      cal_status.accepted
  ) || cal_status.accepted == $past(
      cal_status.accepted
  ) + CalCountW'(1));

  // EVENT OUTPUTS
  // The event outputs are the engine's events one clock later, so they come
  // with the counter and flag changes checked above.
  events_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
    cal_reject_event == $past(reject_now) && cal_stop_event == $past(stop_now));

  // Covers
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cal_status.valid));
  cover property (@(posedge clk) disable iff (!rst_n) cal_reject_event);
  cover property (@(posedge clk) disable iff (!rst_n) cal_stop_event);
  cover property (@(posedge clk) disable iff (!rst_n) $fell(cal_status.fault));

endmodule

bind wv_cal wv_cal_chk u_cal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg),
    .ring_en         (ring_en),
    .ring_code       (ring_code),
    .cal_status      (cal_status),
    .cal_reject_event(cal_reject_event),
    .cal_stop_event  (cal_stop_event),
    .reject_now      (scale_reject || high_reject),
    .stop_now        (ring_stop && cfg.enable),
    .counting        (state_q == CalCount),
    .div_start       (div_start),
    .div_busy        (div_busy),
    .code_lo         (code_lo_q),
    .code_hi         (code_hi_q),
    .phase_lo        (phase_lo_q)
);
