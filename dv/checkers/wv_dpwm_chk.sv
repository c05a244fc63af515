// Assertions on the DPWM pins and edge registers, bound to every wv_dpwm instance.
module wv_dpwm_chk
  import wv_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      rst_req,
    input logic                                      prot_dpwm_low,
    input logic                                      diode,
    input logic                                      tb_period_start,
    input count_t                                    tb_count,
    input tick_t                                     period_ticks,
    input logic                                      force_on,
    input logic                                      force_off,
    input logic                                      switching,
    input logic                                      prot_dpwm_stop,
    input logic                                      prot_dpwm_block,
    input count_t                                    populated,
    input logic                                      restart,
    input logic                                      plan_valid,
    input phase_t                                    plan_subcycle,
    input period_id_t                                plan_period,
    input logic       [          1:0]                pending_valid,
    input phase_t     [          1:0]                pending_subcycle,
    input period_id_t [          1:0]                pending_period,
    input edge_t      [          1:0][NumPhases-1:0] pending,
    input logic       [          1:0]                pending_forced,
    input edge_t      [NumPhases-1:0]                active,
    input logic                                      active_forced,
    input logic                                      tb_sub_start,
    input phase_t                                    tb_subcycle,
    input tick_t                                     min_on_ticks,
    input tick_t                                     min_off_ticks,
    input logic                                      dpwm_rst_safe,
    input logic       [         15:0]                late_plans,
    input logic       [NumPhases-1:0]                high,
    input logic       [NumPhases-1:0]                pwm,
    input logic       [NumPhases-1:0]                pwm_oe,
    input logic       [NumPhases-1:0][     TapW-1:0] fine_code
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  // The core reset can come up asserted and release within two edges, so a
  // reset counts once it has been seen low at three edges in a row, which
  // every reset from the reset control is.
  logic reset_seen = 1'b0;
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 2) reset_seen <= 1'b1;
  end

  localparam int unsigned PinDelay = 2;  // clocks from decision to pin

  // PIN SAMPLES
  // pwm_mid holds the pin in the first half of the clock and pwm is sampled
  // at the end of it. Every pin comes from a rising-edge flop, so the two
  // agree.
  logic [NumPhases-1:0] pwm_mid;
  logic [NumPhases-1:0] pwm_oe_mid;
  logic [PinDelay-1:0] period_delay;
  logic [PinDelay-1:0] force_delay;
  logic [PinDelay-1:0] switching_delay;
  count_t count_last;  // tb_count of the clock before
  tick_t [PinDelay-1:0] period_ticks_delay;
  tick_t [PinDelay-1:0] slot_age_delay;
  tick_t slot_age_q;  // clocks since the latest subcycle start
  tick_t slot_age;
  tick_t [PinDelay-1:0] min_on_delay;
  tick_t [PinDelay-1:0] min_off_delay;
  tick_t min_on_pin;  // limits of the decisions that reach the pins now
  tick_t min_off_pin;

  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwm_mid    <= '0;
      pwm_oe_mid <= '0;
    end else begin
      pwm_mid    <= pwm;
      pwm_oe_mid <= pwm_oe;
    end
  end

  assign slot_age = tb_sub_start ? '0 : slot_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_delay       <= '0;
      min_on_delay       <= '0;
      min_off_delay      <= '0;
      force_delay        <= '0;
      switching_delay    <= '0;
      count_last         <= '0;
      period_ticks_delay <= '0;
      slot_age_delay     <= '0;
      slot_age_q         <= '1;
    end else begin
      period_delay       <= {period_delay[PinDelay-2:0], tb_period_start};
      min_on_delay       <= {min_on_delay[PinDelay-2:0], min_on_ticks};
      min_off_delay      <= {min_off_delay[PinDelay-2:0], min_off_ticks};
      force_delay        <= {force_delay[PinDelay-2:0], force_on};
      switching_delay    <= {switching_delay[PinDelay-2:0], switching};
      count_last         <= tb_count;
      period_ticks_delay <= {period_ticks_delay[PinDelay-2:0], period_ticks};
      slot_age_delay     <= {slot_age_delay[PinDelay-2:0], slot_age};
      slot_age_q         <= slot_age == '1 ? slot_age : slot_age + 1'b1;
    end
  end

  assign min_on_pin  = min_on_delay[PinDelay-1];
  assign min_off_pin = min_off_delay[PinDelay-1];

  // no launch on the falling clock edge
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pwm == pwm_mid && pwm_oe == pwm_oe_mid)
  else $error("pwm or pwm_oe moved in the second half of a clock");

  // RESET HOLD
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dpwm_rst_safe |-> pwm_oe == '0 && pwm == '0);

  // PLAN IDENTITY
  // The checker numbers the periods on its own. A subcycle start may only
  // make active a queued plan named for that subcycle, or run it without a
  // plan, so a plan that missed its start never reaches the pins.
  period_id_t period_count;
  period_id_t period_now;
  logic plan_late;
  logic head_now;
  logic second_now;
  logic head_earlier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_count <= '0;
    end else if (tb_period_start) begin
      period_count <= period_count + 1'b1;
    end
  end

  assign period_now = period_count + period_id_t'(tb_period_start);
  assign plan_late = plan_valid && switching && ((plan_period == period_now - 1'b1)
                     || (plan_period == period_now && plan_subcycle <= tb_subcycle));
  assign head_now = pending_valid[0] && pending_period[0] == period_now
                    && pending_subcycle[0] == tb_subcycle;
  assign second_now = pending_valid[1] && pending_period[1] == period_now
                      && pending_subcycle[1] == tb_subcycle;
  assign head_earlier = pending_valid[0] && ((pending_period[0] == period_now - 1'b1)
                        || (pending_period[0] == period_now && pending_subcycle[0] < tb_subcycle));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_sub_start |=> active == '0 || ($past(
      head_now
  ) && active == $past(
      pending[0]
  )) || ($past(
      second_now
  ) && active == $past(
      pending[1]
  )));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_sub_start && head_now |=> active == $past(
      pending[0]
  ));

  // A plan for this subcycle behind an earlier head still becomes active
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_sub_start && head_earlier && second_now |=> active == $past(
      pending[1]
  ));

  // No write into a full queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_valid && !plan_late && (&pending_valid) |-> tb_sub_start);

  // A late plan never enters the queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_late && !tb_sub_start && !restart |=> pending_valid == $past(
      pending_valid
  ) && pending == $past(
      pending
  ));

  // LATE PLAN COUNT
  // Every late plan and every dropped earlier head adds one, saturating.
  int unsigned late_expected;

  assign late_expected = int'(late_plans) + int'(plan_late) + int'(tb_sub_start && head_earlier);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ##1 int'(late_plans) == ($past(
      late_expected
  ) > 65535 ? 65535 : $past(
      late_expected
  )));

  // DECISION SIDE
  // What the plans ask of each phase in the clock of a decision, delayed to
  // the clock in which that decision reaches the pins.
  logic stopped;
  logic start_forced;  // the plan made active at this start is a forced one

  assign stopped = !switching || rst_req || prot_dpwm_stop || prot_dpwm_block;
  assign start_forced = head_now ? pending_forced[0]
                      : (head_earlier && second_now) ? pending_forced[1] : 1'b0;

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    int unsigned high_clocks;
    int unsigned low_clocks;
    int unsigned period_rises;
    logic [TapW-1:0] on_code;  // tap code at the latest on edge at the pin
    logic [TapW-1:0] off_code;  // and at the latest off edge
    logic pwm_last;
    logic edge_last;  // a coarse edge at the pin in the clock before
    logic rose;
    logic fell;

    assign rose = pwm[n] && !pwm_last;
    assign fell = !pwm[n] && pwm_last;

    // Pulse widths in clocks between pin samples. The delay line moves each
    // edge later by its code, which is below one tick.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_clocks  <= 0;
        low_clocks   <= 1000;
        period_rises <= 0;
        on_code      <= '0;
        off_code     <= '0;
        pwm_last     <= 1'b0;
        edge_last    <= 1'b0;
      end else begin
        pwm_last  <= pwm[n];
        edge_last <= rose || fell;
        if (rose || fell) begin
          high_clocks <= 1;
          low_clocks  <= 1;
        end else begin
          if (high_clocks < 1000) high_clocks <= high_clocks + 1;
          if (low_clocks < 1000) low_clocks <= low_clocks + 1;
        end
        if (rose) on_code <= fine_code[n];
        if (fell) off_code <= fine_code[n];
        if (period_delay[PinDelay-1]) period_rises <= int'(rose);
        else if (rose) period_rises <= period_rises + 1;
      end
    end

    // two-edge rule, one on edge per period
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rose |-> (period_delay[PinDelay-1] || period_rises == 0));

    // On edges a period apart, counted from the subcycle start that asked
    // for each, or from the edge itself under force-on, across N changes
    // and restarts alike.
    int unsigned reference_age;  // clocks since the latest on edge's reference
    int unsigned reference_lag;  // this clock's edge after its reference
    logic reference_known;

    assign reference_lag = force_delay[PinDelay-1] ? 0 : int'(slot_age_delay[PinDelay-1]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reference_age   <= 0;
        reference_known <= 1'b0;
      end else if (!switching_delay[PinDelay-1]) begin
        reference_known <= 1'b0;
      end else if (rose) begin
        reference_age   <= reference_lag + 1;
        reference_known <= 1'b1;
      end else if (reference_age < 100000) begin
        reference_age <= reference_age + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rose && reference_known
      |-> reference_age >= reference_lag + int'(period_ticks_delay[PinDelay-1]))
    else
      $error(
          "phase %0d on again %0d clocks after the reference of its latest on edge",
          n,
          reference_age - reference_lag
      );

    // MINIMUM TIMES AT THE PIN
    // A pulse or gap whose first edge carries the larger code is one tick
    // longer, so its time at the pins, ticks and taps together, stays at
    // or above the minimum.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fell |-> high_clocks >= int'(min_on_pin) + int'(on_code > fine_code[n]))
    else $error("phase %0d high %0d clocks, codes %0d and %0d", n, high_clocks, on_code, fine_code[n]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rose && pwm_oe[n] && $past(pwm_oe[n])
      |-> low_clocks >= int'(min_off_pin) + int'(off_code > fine_code[n]))
    else $error("phase %0d low %0d clocks, codes %0d and %0d", n, low_clocks, off_code, fine_code[n]);

    // FINE CODE
    // The code is loaded one clock ahead of its coarse edge and is stable
    // from a tick before to a tick after every coarse edge.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rose || fell) |-> $stable(
        fine_code[n]
    ) ##1 $stable(
        fine_code[n]
    ));

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $changed(fine_code[n]) && fine_code[n] != '0 |=> rose || fell)
    else $error("phase %0d code %0d loaded without a coarse edge", n, $past(fine_code[n]));

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fine_code[n] != '0 && !(rose || fell) && !edge_last |=> rose || fell)
    else $error("phase %0d code %0d away from a coarse edge", n, $past(fine_code[n]));

    // on code
    // A late on edge of a plan that is not forced carries LateCode. Force-on
    // edges, forced plans and released forced Ons carry code 0. A held on
    // edge belongs to the plan that the start made active.
    edge_t start_plan;  // plan that this subcycle start makes active
    logic force_late;  // late bit of the plan in force
    logic plan_forced;
    logic on_late;
    logic [PinDelay-1:0] late_delay;

    always_comb begin
      if (head_now) begin
        start_plan = pending[0][n];
      end else if (head_earlier && second_now) begin
        start_plan = pending[1][n];
      end else begin
        start_plan = '0;
      end
    end

    assign force_late = tb_sub_start ? start_plan.late : active[n].late;
    assign plan_forced = tb_sub_start ? start_forced : active_forced;
    assign on_late = force_late && !plan_forced && !force_on;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_delay <= '0;
      end else begin
        late_delay <= {late_delay[PinDelay-2:0], on_late};
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rose |-> fine_code[n] == (late_delay[PinDelay-1] ? LateCode : '0))
    else $error("phase %0d on edge with code %0d", n, fine_code[n]);

    // off code
    // A due Mod plan that is not forced ends the pulse with its own code.
    // One with an off tick equal to the subcycle length is due at the next
    // start, ahead of the new plan. Every other off edge repeats the code of
    // the pulse's on edge, except a Mod off edge that min on held back.
    logic leave_due;
    logic start_due;
    logic active_due;
    logic mod_due;
    logic [TapW-1:0] mod_code;
    logic held_valid;
    logic [TapW-1:0] held_code;
    logic [PinDelay-1:0] mod_due_delay;
    logic [PinDelay-1:0][TapW-1:0] mod_code_delay;
    logic [PinDelay-1:0] held_delay;
    logic [PinDelay-1:0][TapW-1:0] held_code_delay;

    assign active_due = active[n].state == PhMod && !active_forced
                        && slot_age_q >= active[n].off_tick;
    assign leave_due = tb_sub_start && active_due;
    assign start_due = tb_sub_start && start_plan.state == PhMod && !start_forced
                       && start_plan.off_tick == '0;
    assign mod_due = !stopped && count_t'(n) < populated
                     && (leave_due || start_due || (!tb_sub_start && active_due));
    assign mod_code = (tb_sub_start && !leave_due) ? start_plan.code : active[n].code;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid      <= 1'b0;
        held_code       <= '0;
        mod_due_delay   <= '0;
        mod_code_delay  <= '0;
        held_delay      <= '0;
        held_code_delay <= '0;
      end else begin
        if (!high[n]) begin
          held_valid <= 1'b0;
        end else if (mod_due) begin
          held_valid <= 1'b1;
          held_code  <= mod_code;
        end
        mod_due_delay   <= {mod_due_delay[PinDelay-2:0], mod_due && high[n]};
        mod_code_delay  <= {mod_code_delay[PinDelay-2:0], mod_code};
        held_delay      <= {held_delay[PinDelay-2:0], held_valid};
        held_code_delay <= {held_code_delay[PinDelay-2:0], held_code};
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fell |-> (mod_due_delay[PinDelay-1] ? fine_code[n] == mod_code_delay[PinDelay-1]
                : (fine_code[n] == on_code
                   || (held_delay[PinDelay-1] && fine_code[n] == held_code_delay[PinDelay-1]))))
    else $error("phase %0d off edge with code %0d after an on code of %0d", n, fine_code[n], on_code);

    // Mod at the subcycle length
    // A high phase whose Mod off tick equals the subcycle length turns off
    // at the next start, with the plan's code, once min on allows.
    logic leave_ready;

    assign leave_ready = tb_sub_start && active_due && active[n].off_tick == slot_age_q
                         && high[n] && pwm[n] && !stopped && count_t'(n) < populated
                         && !force_on && !force_off
                         && high_clocks + PinDelay >= int'(min_on_ticks) + 2;

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      leave_ready |-> ##PinDelay fell && fine_code[n] == $past(
        active[n].code, PinDelay
    ))
    else $error("phase %0d missed the off edge of its Mod at the subcycle length", n);

    // N = 1 RELEASE
    // At N = 1 an On is a forced one, and with its late bit clear the loop
    // had ended that pulse inside its subcycle. The next start is the
    // phase's own slot, so a low phase whose new plan asks for an on edge
    // turns on there once a period has passed since its latest on edge and
    // its minimum off time is met. Both are read at the pins, which follow
    // the decisions by PinDelay clocks, and the off time takes the extra
    // tick of a coded off edge in every case.
    int unsigned since_rose;  // clocks since the latest on edge at the pin
    logic start_asks_on;
    logic single_release;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_rose <= 100000;
      end else if (rose) begin
        since_rose <= 1;
      end else if (since_rose < 100000) begin
        since_rose <= since_rose + 1;
      end
    end

    always_comb begin
      unique case (start_plan.state)
        PhMod: start_asks_on = start_plan.off_tick != '0;
        PhOn: start_asks_on = force_on || start_plan.late || start_plan.off_tick != '0;
        default: start_asks_on = 1'b0;
      endcase
    end

    assign single_release = tb_sub_start && tb_count == count_t'(1)
                            && count_last == count_t'(1) && active[n].state == PhOn
                            && !active[n].late;

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      single_release && start_asks_on && !high[n] && !pwm[n] && switching && !rst_req && !restart
      && !prot_dpwm_stop && !prot_dpwm_block && !force_off && count_t'(n) < populated
      && since_rose + PinDelay >= int'(period_ticks)
      && low_clocks + PinDelay >= int'(min_off_ticks) + 1
      |-> ##PinDelay rose)
    else $error("phase %0d held back at N = 1 after a released forced On", n);

    // tri-state
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !pwm_oe[n] |-> !pwm[n]);

    // After OVP a tri-stated phase is driven low without an on edge
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$past(
        pwm_oe[n]
    ) && pwm_oe[n] |-> rose || ($past(
        prot_dpwm_low
    ) && !pwm[n]));

    // RELEASE AFTER AN OFF EDGE
    // pwm_oe falls no earlier than the second clock after the clock that
    // launched the off edge, and exactly there in diode emulation.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
        pwm_oe[n]
    ) && !pwm_oe[n] |-> !$past(
        pwm[n]
    ) && !$past(
        pwm[n], 2
    ))
    else $error("phase %0d released less than two clocks after its off edge was launched", n);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fell && pwm_oe[n] && diode && !prot_dpwm_low |-> ##1 pwm_oe[n] ##1 !pwm_oe[n])
    else $error("phase %0d not released on the second clock after its off edge in diode emulation", n);

    // no on edge decided under the reset hold
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rose |-> !$past(
        rst_req, PinDelay
    ));
  end

endmodule

bind wv_dpwm wv_dpwm_chk u_dpwm_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rst_req         (rst_req),
    .prot_dpwm_low   (prot_dpwm_low),
    .diode           (phase_dpwm_diode),
    .tb_period_start (tb_period_start),
    .tb_count        (tb_count),
    .period_ticks    (cfg_take ? cfg.period : period_q),
    .force_on        (nlt_dpwm_force_on),
    .force_off       (nlt_dpwm_force_off),
    .switching       (switching),
    .prot_dpwm_stop  (prot_dpwm_stop),
    .prot_dpwm_block (prot_dpwm_block),
    .populated       (cfg_take ? cfg.populated : populated_q),
    .restart         (phase_dpwm_restart),
    .plan_valid      (dist_dpwm_plan.valid),
    .plan_subcycle   (dist_dpwm_plan.tag.subcycle),
    .plan_period     (dist_dpwm_plan.tag.period),
    .pending_valid   (pending_valid_q),
    .pending_subcycle(pending_subcycle_q),
    .pending_period  (pending_period_q),
    .pending         (pending_q),
    .pending_forced  (pending_forced_q),
    .active          (active_q),
    .active_forced   (active_forced_q),
    .tb_sub_start    (tb_sub_start),
    .tb_subcycle     (tb_subcycle),
    .min_on_ticks    (cfg_take ? min_on_cfg : min_on_kept),
    .min_off_ticks   (cfg_take ? min_off_cfg : min_off_kept),
    .dpwm_rst_safe   (dpwm_rst_safe),
    .late_plans      (dpwm_late_plans),
    .high            (dpwm_dist_high),
    .pwm             (pwm),
    .pwm_oe          (pwm_oe),
    .fine_code       (fine_code)
);
