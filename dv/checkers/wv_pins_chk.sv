// Invariants of the phase pins against the grid, the plans and the force levels, bound to wv_top.
module wv_pins_chk
  import wv_pkg::*;
(
    input logic                             clk,
    input logic                             core_rst_n,
    input logic                             rst_req,
    input logic   [ MinTimeW-1:0]           cfg_min_on,
    input logic   [ MinTimeW-1:0]           cfg_min_off,
    input count_t                           cfg_populated,
    input logic                             switching,
    input tick_t                            tb_period,
    input count_t                           tb_count,
    input logic                             tb_sub_start,
    input logic                             tb_period_start,
    input logic                             tb_apply_done,
    input logic                             restart,            // phase_restart
    input logic                             diode,
    input logic                             force_on,
    input logic                             force_off,
    input logic   [NumPhases-1:0]           cut,
    input logic                             prot_stop,
    input logic                             prot_low,
    input logic                             prot_block,
    input edge_t  [NumPhases-1:0]           active,             // dpwm_sense_active
    input logic   [         15:0]           guard_corrections,
    input logic   [NumPhases-1:0]           pwm,
    input logic   [NumPhases-1:0]           pwm_oe,
    input logic   [NumPhases-1:0][TapW-1:0] fine_code
);

  localparam int unsigned SpanW = 11;  // saturating, past three periods at P = 256
  localparam logic [SpanW-1:0] CountMax = '1;
  localparam int unsigned Delay = 3;  // decision clocks kept, the pin follows by two

  typedef logic [SpanW-1:0] span_t;

  function automatic span_t step(input span_t value);
    return value == CountMax ? value : value + 1'b1;
  endfunction

  // POWER-UP
  // Flops come up random, so nothing is checked before the first core reset.
  logic started;
  initial started = 1'b0;
  always @(posedge clk) if (!core_rst_n) started <= 1'b1;

  logic checking;

  assign checking = core_rst_n && started;

  // ACTIVE LIMITS
  // The output stage copies min on and min off at an apply and while
  // switching is low, and takes values below 3 as 3.
  logic [MinTimeW-1:0] min_on_q;
  logic [MinTimeW-1:0] min_off_q;
  logic [MinTimeW-1:0] min_on_now;
  logic [MinTimeW-1:0] min_off_now;
  logic                copy;

  assign copy        = tb_apply_done || !switching;
  assign min_on_now  = copy ? cfg_min_on : min_on_q;
  assign min_off_now = copy ? cfg_min_off : min_off_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      min_on_q  <= '0;
      min_off_q <= '0;
    end else if (copy) begin
      min_on_q  <= cfg_min_on;
      min_off_q <= cfg_min_off;
    end
  end

  // DECISION CLOCKS
  // The pins of clock X follow the decisions of clock X - 2, so index 1 of
  // each line is the decision clock of the pins sampled now.
  typedef struct packed {
    logic                  sub_start;
    logic                  period_start;
    count_t                count;
    tick_t                 period;
    logic                  restart;
    logic                  force_on;
    logic                  quiet;         // loop plans alone drive the pins
    logic                  free_run;      // switching, no stop, block, low or reset hold
    logic                  stopped;       // switching low, stop, block or reset hold
    logic                  diode;
    logic                  guard;         // guard correction counted
    logic [NumPhases-1:0]  cut;
    logic [MinTimeW-1:0]   min_on;
    logic [MinTimeW-1:0]   min_off;
    logic [NumPhases-1:0]  tri_plan;
    edge_t [NumPhases-1:0] active;
  } decision_t;

  decision_t             now_d;
  decision_t [Delay-1:0] line_q;
  decision_t             pin_d;  // decisions behind the pins sampled now
  logic      [     15:0] guard_q;

  always_comb begin
    now_d              = '0;
    now_d.sub_start    = tb_sub_start;
    now_d.period_start = tb_period_start;
    now_d.count        = tb_count;
    now_d.period       = tb_period;
    now_d.restart      = restart;
    now_d.force_on     = force_on;
    now_d.quiet        = !(force_on || force_off || restart || prot_low);
    now_d.free_run     = switching && !prot_stop && !prot_block && !prot_low && !rst_req;
    now_d.stopped      = !switching || prot_stop || prot_block || rst_req;
    now_d.diode        = diode;
    now_d.guard        = guard_corrections != guard_q;
    now_d.cut          = cut;
    now_d.min_on       = min_on_now < MinTimeW'(3) ? MinTimeW'(3) : min_on_now;
    now_d.min_off      = min_off_now < MinTimeW'(3) ? MinTimeW'(3) : min_off_now;
    now_d.active       = active;
    for (int n = 0; n < NumPhases; n++) begin
      now_d.tri_plan[n] = active[n].state == PhTri || n >= int'(cfg_populated);
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      line_q  <= '0;
      guard_q <= '0;
    end else begin
      line_q  <= {line_q[Delay-2:0], now_d};
      guard_q <= guard_corrections;
    end
  end

  assign pin_d = line_q[1];

  // GRID EVENTS AT THE PINS
  // On edges of one phase stay P apart across N changes and restarts. An on
  // edge that the min-off guard held back keeps its slot, so the next one is
  // P from that slot.
  logic  n_change;  // read by the cover run of the pin harness
  span_t since_start_q;  // clocks since the latest subcycle start at the pins
  logic  guard_since_start_q;
  logic  guard_now;
  span_t disturbed_q;  // decision clocks since the pins last left the plans
  span_t forced_q;  // decision clocks since the latest force level or restart

  assign n_change = pin_d.period_start && pin_d.count != line_q[2].count
                    && !(pin_d.restart || line_q[2].restart);
  assign guard_now = pin_d.guard || (guard_since_start_q && !pin_d.sub_start);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      guard_since_start_q <= 1'b0;
      disturbed_q         <= '0;
      since_start_q       <= '0;
      forced_q            <= '0;
    end else begin
      forced_q            <= pin_d.quiet ? step(forced_q) : '0;
      since_start_q       <= pin_d.sub_start ? '0 : step(since_start_q);
      guard_since_start_q <= guard_now;
      if (!pin_d.quiet || !pin_d.free_run || pin_d.guard) begin
        disturbed_q <= '0;
      end else if (disturbed_q != CountMax) begin
        disturbed_q <= disturbed_q + 1'b1;
      end
    end
  end

  // PIN SAMPLES
  // Every pin comes from a rising-edge flop, so one sample per clock is
  // enough. Simulation also samples the first half of the clock and checks
  // that the pin never moves on the falling edge. The solver runs whole
  // clocks and leaves that check out.
  logic [NumPhases-1:0] pwm_mid;

`ifdef FORMAL
`ifndef WV_PINS_RANDOM
`define WV_PINS_WHOLE_CLOCKS
`endif
`endif
`ifdef WV_PINS_WHOLE_CLOCKS
  assign pwm_mid = pwm;
`undef WV_PINS_WHOLE_CLOCKS
`else
  always_ff @(negedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pwm_mid <= '0;
    end else begin
      pwm_mid <= pwm;
    end
  end
`endif

  logic        [NumPhases-1:0] rise;
  logic        [NumPhases-1:0] spacing_ok;
  logic        [NumPhases-1:0] period_ok;
  logic        [NumPhases-1:0] slot_ok;
  logic        [NumPhases-1:0] on_time_ok;
  logic        [NumPhases-1:0] off_time_ok;
  logic        [NumPhases-1:0] rise_edge_ok;
  logic        [NumPhases-1:0] on_code_ok;
  logic        [NumPhases-1:0] off_code_ok;
  logic        [NumPhases-1:0] tri_time_ok;
  logic        [NumPhases-1:0] tri_due;
  logic        [NumPhases-1:0] planned_ok;
  int unsigned                 rises;
  span_t                       decision_tick;  // ticks of the decision clock since its start
  logic                        quiet_long;  // loop plans alone for three periods

  always_comb begin
    rises = 0;
    for (int n = 0; n < NumPhases; n++) rises += int'(rise[n]);
  end

  assign decision_tick = pin_d.sub_start ? '0 : step(since_start_q);
  assign quiet_long = pin_d.free_run && 32'(disturbed_q) >= 3 * 32'(pin_d.period);

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    logic last_q;  // pin in the clock before
    logic oe_q;
    span_t high_q;  // clocks of the present or latest pulse
    span_t low_q;  // clocks low since the latest off edge
    logic [TapW-1:0] on_code_q;  // tap code of the latest on edge
    logic [TapW-1:0] off_code_q;  // and of the latest off edge
    logic held_mod_q;  // a Mod off edge of this pulse was due and held back
    logic [TapW-1:0] held_code_q;  // its code
    span_t since_rise_q;  // clocks since the latest on edge
    span_t delay_q;  // clocks the guard held that edge after its subcycle start
    logic exempt_q;  // a stop since the latest on edge
    logic rose_in_period_q;
    logic cut_armed_q;
    span_t cut_age_q;  // clocks since a cut last acted on the phase
    span_t window_high_q;  // clocks high in the present subcycle
    span_t window_length_q;  // its decision clocks
    logic window_valid_q;

    logic fall;
    span_t high_next;
    span_t low_next;
    span_t low_needed;  // before an on edge with this code
    span_t high_needed;  // before an off edge with this code
    span_t tri_needed;
    span_t expected;
    edge_t plan;  // plan in force at the decision clock
    logic leaving;  // the leaving plan's Mod off edge, due in a start clock
    logic mod_due;
    logic plan_quiet;

    assign rise[n] = pwm[n] && !last_q;
    assign fall    = !pwm[n] && last_q;

    always_comb begin
      high_next   = pwm[n] ? (last_q ? step(high_q) : span_t'(1)) : high_q;
      low_next    = pwm[n] ? low_q : (last_q ? span_t'(1) : step(low_q));
      low_needed  = span_t'(pin_d.min_off) + span_t'(off_code_q > fine_code[n]);
      high_needed = span_t'(pin_d.min_on) + span_t'(on_code_q > fine_code[n]);
      tri_needed  = span_t'(pin_d.min_off) + span_t'(off_code_q != '0);
    end

    // The active register takes a new plan at the end of its start clock.
    // In that clock the leaving plan's Mod off edge at the subcycle length
    // comes first.
    assign plan = pin_d.sub_start ? line_q[0].active[n] : pin_d.active[n];
    assign leaving = pin_d.sub_start && pin_d.active[n].state == PhMod
                     && span_t'(pin_d.active[n].off_tick) <= step(since_start_q);
    assign mod_due = leaving || (plan.state == PhMod && span_t'(plan.off_tick) <= decision_tick);
    assign plan_quiet = quiet_long && 32'(cut_age_q) >= 3 * 32'(pin_d.period);

    // the pin moves only on the rising clock edge
    assign rise_edge_ok[n] = pwm_mid[n] == pwm[n];
    assign period_ok[n] = pin_d.period_start || !rose_in_period_q;
    assign spacing_ok[n]   = exempt_q || 32'(since_rise_q) + 1 + 32'(delay_q) >= 32'(pin_d.period);

    // An on edge away from a subcycle start, or beside another, needs
    // force-on, a guard delay, or a forced plan or pass-over still in reach.
    assign slot_ok[n] = pin_d.force_on || guard_now || 32'(forced_q) < 3 * 32'(pin_d.period)
                        || (pin_d.sub_start && rises == 1);

    // minimum times in clocks, one more where the earlier edge has the larger code
    assign on_time_ok[n] = !fall || high_q >= high_needed;
    assign off_time_ok[n] = !rise[n] || low_q >= low_needed;

    // An on edge carries 0 or LateCode, as its plan's late bit says. An off
    // edge other than a Mod plan's carries the code of its own on edge, and
    // a loop Mod's off edge carries the plan's code.
    assign on_code_ok[n] = !rise[n] || fine_code[n] == (pin_d.force_on ? '0
                                                        : plan_quiet ? (plan.late ? LateCode : '0)
                                                        : (fine_code[n] != '0 ? LateCode : '0));
    assign off_code_ok[n] = !fall || (mod_due ? !plan_quiet
                                      || fine_code[n] == (leaving ? pin_d.active[n].code : plan.code)
                                      : fine_code[n] == on_code_q
                                        || (held_mod_q && fine_code[n] == held_code_q));

    // tri-state only where the next slot would have begun, with min off passed
    assign tri_time_ok[n] = !pin_d.free_run || pin_d.diode
                            || (32'(since_rise_q) + 1 >= 32'(pin_d.period) && !last_q && low_q >= tri_needed);
    assign tri_due[n] = pin_d.free_run && pin_d.quiet && !pin_d.diode && pin_d.tri_plan[n] && line_q[2].tri_plan[n]
                        && line_q[2].free_run && oe_q && pwm_oe[n] && !last_q && !pwm[n]
                        && 32'(since_rise_q) >= 32'(pin_d.period) + 1
                        && 32'(low_q) >= 32'(tri_needed) + 1;

    // pin on-time of a quiet subcycle against its active plan
    always_comb begin
      unique case (pin_d.active[n].state)
        PhOn: expected = window_length_q;
        PhMod: expected = span_t'(pin_d.active[n].off_tick);
        default: expected = '0;
      endcase
    end

    // A forced plan or a pass-over can reach the pins up to two periods after
    // the force level, so the check waits three.
    assign planned_ok[n] = !(pin_d.sub_start && window_valid_q && 32'(disturbed_q) >= 3 * 32'(pin_d.period)
                             && 32'(cut_age_q) >= 3 * 32'(pin_d.period)) || window_high_q == expected;

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        last_q           <= 1'b0;
        oe_q             <= 1'b0;
        high_q           <= '0;
        low_q            <= CountMax;
        on_code_q        <= '0;
        off_code_q       <= '0;
        held_mod_q       <= 1'b0;
        held_code_q      <= '0;
        since_rise_q     <= CountMax;
        delay_q          <= '0;
        exempt_q         <= 1'b1;
        rose_in_period_q <= 1'b0;
        cut_armed_q      <= 1'b0;
        cut_age_q        <= '0;
        window_high_q    <= '0;
        window_length_q  <= '0;
        window_valid_q   <= 1'b0;
      end else begin
        last_q  <= pwm[n];
        oe_q    <= pwm_oe[n];
        high_q  <= high_next;
        low_q   <= low_next;
        if (rise[n]) on_code_q <= fine_code[n];
        if (fall) off_code_q <= fine_code[n];

        // A Mod off edge that the guard holds back keeps its code until it
        // launches, across a subcycle start too.
        if (rise[n] || fall) begin
          held_mod_q <= 1'b0;
        end else if (mod_due && pwm[n]) begin
          held_mod_q  <= 1'b1;
          held_code_q <= leaving ? pin_d.active[n].code : plan.code;
        end

        // on edges
        since_rise_q <= rise[n] ? '0 : step(since_rise_q);
        if (rise[n]) delay_q <= pin_d.sub_start || pin_d.force_on ? '0 : step(since_start_q);
        if (rise[n]) begin
          exempt_q <= 1'b0;
        end else if (!pin_d.free_run) begin
          exempt_q <= 1'b1;
        end
        rose_in_period_q <= rise[n] || (rose_in_period_q && !pin_d.period_start);

        // A cut acts on the present or the next pulse of its phase and is
        // disarmed by the phase's next off edge.
        cut_armed_q <= pin_d.free_run && (pin_d.cut[n] || (cut_armed_q && !fall));
        cut_age_q <= pin_d.cut[n] || cut_armed_q ? '0 : step(cut_age_q);

        // subcycle windows at the pins
        if (pin_d.sub_start) begin
          window_valid_q  <= 1'b1;
          window_high_q   <= span_t'(pwm[n]);
          window_length_q <= span_t'(1);
        end else begin
          window_high_q   <= window_high_q + span_t'(pwm[n]);
          window_length_q <= step(window_length_q);
        end
      end
    end

`ifdef FORMAL
    always @(posedge clk) begin
      if (checking) begin
        if (rise[n]) begin
          // edge rules, left out where only the guard rules are proved
`ifndef PINS_GUARDS
          assert (period_ok[n]);
          assert (spacing_ok[n]);
          assert (slot_ok[n]);
`endif
          assert (off_time_ok[n]);
          assert (!pin_d.stopped);
        end
`ifdef WV_PINS_RANDOM
        assert (rise_edge_ok[n]);
`endif
        assert (on_time_ok[n]);
        if (oe_q && !pwm_oe[n]) assert (tri_time_ok[n]);
        // plan checks, left out where the plans are a free input
`ifndef PINS_EDGE_RULES
        assert (!tri_due[n]);
        assert (planned_ok[n]);
        assert (on_code_ok[n]);
        assert (off_code_ok[n]);
`endif
      end
    end
`else
    pin_moves_on_rising_clock :
    assert property (@(posedge clk) disable iff (!checking) rise_edge_ok[n]);
    pin_one_on_edge_per_period :
    assert property (@(posedge clk) disable iff (!checking) rise[n] |-> period_ok[n]);
    pin_on_edges_a_period_apart :
    assert property (@(posedge clk) disable iff (!checking) rise[n] |-> spacing_ok[n]);
    pin_on_edge_in_own_slot :
    assert property (@(posedge clk) disable iff (!checking) rise[n] |-> slot_ok[n]);
    pin_no_on_edge_when_stopped :
    assert property (@(posedge clk) disable iff (!checking) rise[n] |-> !pin_d.stopped);
    pin_min_on_time :
    assert property (@(posedge clk) disable iff (!checking) on_time_ok[n]);
    pin_min_off_time :
    assert property (@(posedge clk) disable iff (!checking) rise[n] |-> off_time_ok[n]);
    pin_tri_state_at_slot :
    assert property (@(posedge clk) disable iff (!checking) oe_q && !pwm_oe[n] |-> tri_time_ok[n]);
    pin_shed_phase_tri_stated :
    assert property (@(posedge clk) disable iff (!checking) !tri_due[n]);
    pin_on_time_as_planned :
    assert property (@(posedge clk) disable iff (!checking) planned_ok[n]);
    pin_on_edge_code :
    assert property (@(posedge clk) disable iff (!checking) on_code_ok[n]);
    pin_off_edge_code :
    assert property (@(posedge clk) disable iff (!checking) off_code_ok[n]);
`endif
  end

  // GUARD COUNT SATURATION
  // A guard correction is seen only as a change of the count, so from 65,535
  // on a delayed or dropped edge would lose its excuse unseen. The run fails
  // there instead of judging later edges without it. The proofs stop short
  // of saturation and leave this out.
`ifdef FORMAL
`ifdef WV_PINS_RANDOM
  always @(posedge clk) begin
    if (checking) assert (guard_corrections != '1);
  end
`endif
`else
  pin_guard_count_below_saturation :
  assert property (@(posedge clk) disable iff (!checking) guard_corrections != '1);
`endif

endmodule

`ifndef FORMAL
bind wv_top wv_pins_chk u_wv_pins_chk (
    .clk              (clk),
    .core_rst_n       (core_rst_n),
    .rst_req          (rst_req),
    .cfg_min_on       (regs_cfg.min_on),
    .cfg_min_off      (regs_cfg.min_off),
    .cfg_populated    (regs_cfg.populated),
    .switching        (ref_switching),
    .tb_period        (tb_period),
    .tb_count         (tb_count_copy[CopyDpwm]),
    .tb_sub_start     (tb_sub_start),
    .tb_period_start  (tb_period_start),
    .tb_apply_done    (tb_apply_done),
    .restart          (phase_restart),
    .diode            (phase_diode),
    .force_on         (nlt_force_on),
    .force_off        (nlt_force_off),
    .cut              (bal_dpwm_cut),
    .prot_stop        (prot_dpwm_stop),
    .prot_low         (prot_dpwm_low),
    .prot_block       (prot_dpwm_block),
    .active           (dpwm_sense_active),
    .guard_corrections(status.guard_corrections),
    .pwm              (pwm),
    .pwm_oe           (pwm_oe),
    .fine_code        (fine_code)
);
`endif
