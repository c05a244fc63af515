// Assertions on the distributor, bound to every wv_dist instance.
module wv_dist_chk
  import wv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   switching,
    input logic                   restart_in,      // restart input of the unit
    input ctok_t                  comb_dist_ctok,
    input trim_t  [NumPhases-1:0] trim,            // bal_dist_trim
    input residue_t               comb_residue,    // dist_comb_residue
    input plan_t                  dist_dpwm_plan,
    input logic                   running,
    input logic                   forced,          // plan set by a transient event
    input logic                   restart_used,    // stage 9, one clock before the plan
    input fine_t                  sublen,
    input fine_t  [NumPhases-1:0] amount,          // delivered on-time of the Mod phase
    input phase_t                 pointer_used,    // stage 9, one clock before the plan
    input phase_t                 pointer,
    input logic   [ MinTimeW-1:0] min_on,          // as the token found them
    input logic   [ MinTimeW-1:0] min_off,
    input logic   [   ScaleW-1:0] scale,
    input tick_t                  period,
    input residue_t               residue,         // stored residue, clock 11
    input logic                   saturated
);

  localparam int LateTaps = int'(LateCode) << TapFracW;

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic                       plan_valid;
  count_t                     count;
  phase_t                     newest;
  fine_t                      min_on_plan;
  fine_t                      min_off_plan;
  int                         scale_plan;

  // Token values, three clocks before its plan
  phase_t                     pointer_used_q;
  logic                       restart;
  logic   [2:0][MinTimeW-1:0] min_on_q;
  logic   [2:0][MinTimeW-1:0] min_off_q;
  logic   [2:0][  ScaleW-1:0] scale_q;
  tick_t  [2:0]               period_q;
  cmd_t   [2:0]               command_q;
  trim_t  [2:0][NumPhases-1:0] trim_q;

  always_ff @(posedge clk) begin
    pointer_used_q <= pointer_used;
    restart        <= restart_used;
    min_on_q       <= {min_on_q[1:0], min_on};
    min_off_q      <= {min_off_q[1:0], min_off};
    scale_q        <= {scale_q[1:0], scale};
    period_q       <= {period_q[1:0], period};
    command_q      <= {command_q[1:0], comb_dist_ctok.command};
    trim_q         <= {trim_q[1:0], trim};
  end

  assign plan_valid   = dist_dpwm_plan.valid;
  assign count        = dist_dpwm_plan.tag.count;
  assign newest       = pointer_used_q;
  assign min_on_plan  = fine_t'({min_on_q[2], FineFracW'(0)});
  assign min_off_plan = fine_t'({min_off_q[2], FineFracW'(0)});
  assign scale_plan   = int'(scale_q[2]);

  // Tap counts of a fraction f in 1/16 tap, from an on edge with code 0 (x)
  // and with LateCode taps (w)
  function automatic int early_taps(input int f, input int scale_taps);
    return (f * scale_taps + (1 << 14)) >>> 15;
  endfunction

  function automatic int late_taps(input int f, input int scale_taps);
    return (((f - 512) * scale_taps + (1 << 14)) >>> 15) + LateTaps;
  endfunction

  // ONE PLAN PER TOKEN, FIXED LATENCY
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comb_dist_ctok.valid |=> !comb_dist_ctok.valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comb_dist_ctok.valid |-> ##3 dist_dpwm_plan.valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) dist_dpwm_plan.valid |-> $past(
      comb_dist_ctok.valid, 3
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comb_dist_ctok.valid |-> ##3 dist_dpwm_plan.tag == $past(
      comb_dist_ctok.tag, 3
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comb_dist_ctok.valid |-> comb_dist_ctok.tag.count inside {[1 : NumPhases]});

  // PREVIOUS PLAN
  phase_state_e [NumPhases-1:0] previous_q;
  logic         [NumPhases-1:0] previous_last_q;
  phase_state_e [NumPhases-1:0] previous;
  logic         [NumPhases-1:0] previous_last;
  count_t       [NumPhases-1:0] position;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      previous[n] = restart ? PhOff : previous_q[n];
      previous_last[n] = restart ? 1'b0 : previous_last_q[n];
      position[n] = count_t'((int'(newest) - n + int'(count)) % (count == 0 ? 1 : int'(count)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_q      <= {NumPhases{PhOff}};
      previous_last_q <= '0;
    end else if (plan_valid) begin
      for (int n = 0; n < NumPhases; n++) begin
        previous_q[n] <= running ? dist_dpwm_plan.phase[n].state : PhOff;
        previous_last_q[n] <= running && n < int'(count) && position[n] == count - 1'b1;
      end
    end
  end

  // LATE BIT OF THE LATEST ON EDGE
  // Taken from the plan of every on edge of the newest phase, and 0 for a
  // forced one, which the output stage launches with code 0.
  logic [NumPhases-1:0] record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (plan_valid && running) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (n == int'(newest) && dist_dpwm_plan.phase[n].state inside {PhOn, PhMod}
            && previous[n] != PhOn) begin
          record_q[n] <= !forced && dist_dpwm_plan.phase[n].late;
        end else if (forced && dist_dpwm_plan.phase[n].state == PhOn
                     && previous[n] inside {PhOff, PhTri}) begin
          record_q[n] <= 1'b0;
        end
      end
    end
  end

  // PLAN SHAPE
  int unsigned mod_count;

  always_comb begin
    mod_count = 0;
    for (int n = 0; n < NumPhases; n++) begin
      mod_count += int'(dist_dpwm_plan.phase[n].state == PhMod);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) plan_valid |-> mod_count <= 1);

  // A late end of the last position at S - min_off with taps makes the
  // phase's on edge in the next plan late.
  logic [NumPhases-1:0] ends_late;
  logic [NumPhases-1:0] ends_late_q;
  logic [NumPhases-1:0] start_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_late_q <= '0;
    end else if (plan_valid) begin
      ends_late_q <= running && !forced ? ends_late : '0;
    end
  end

  assign start_late = restart ? '0 : ends_late_q;

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    phase_plan_t plan;
    logic        on_now;
    logic        is_newest;
    logic        is_last;
    logic        chained;
    int          tick;
    int          fraction;
    int          x;
    int          w;

    assign plan = dist_dpwm_plan.phase[n];
    assign on_now = plan.state inside {PhOn, PhMod};
    assign is_newest = n == int'(newest);
    assign is_last = position[n] == count - 1'b1;
    assign chained = previous[n] == PhOn;

    // Row of the delivered amount. A rounded amount is a whole tick and
    // carries the row of fraction 0.
    assign tick = int'(amount[n][FineW-1:FineFracW]);
    assign fraction = int'(amount[n][FineFracW-1:0]);
    assign x = early_taps(fraction, scale_plan);
    assign w = late_taps(fraction, scale_plan);
    assign ends_late[n] = is_last && plan.state == PhMod && plan.taps != '0
                        && fine_t'({plan.off_tick, FineFracW'(0)}) == sublen - min_off_plan;


    // shed and stopped phases
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid |-> (n >= int'(count)) == (plan.state == PhTri));

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && !running |-> plan.state inside {PhOff, PhTri});

    // off edge fields
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state != PhMod && !(forced && plan.state == PhOn)
      |-> plan.off_tick == '0 && plan.taps == '0);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state inside {PhOff, PhTri} |-> !plan.late);

    // A forced On carries the loop's end as a whole tick, or the late bit
    // for a full subcycle, never both.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && forced && plan.state == PhOn
      |-> plan.taps == '0 && !(plan.late && plan.off_tick != '0)
          && fine_t'({plan.off_tick, FineFracW'(0)}) < sublen);

    // A Mod ends at most one tick after the amount's own, at the latest at
    // the next subcycle start.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state == PhMod |->
        amount[n] <= sublen && fine_t'({plan.off_tick, FineFracW'(0)}) <= sublen
        && (int'(plan.off_tick) == tick || int'(plan.off_tick) == tick + 1));

    // Fine fraction rows, from an on edge with code 0
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state == PhMod && !plan.late |->
        int'(plan.off_tick) == tick && int'(plan.taps) == x);

    // and from an on edge with LateCode taps
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state == PhMod && plan.late |->
        (int'(plan.off_tick) == tick + 1 && w >= 0 && int'(plan.taps) == w)
        || (int'(plan.off_tick) == tick && w < 0 && fraction == 0 && plan.taps == LateTaps));

    // No Mod carries more than 31 taps, so the dither carry is never lost.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state == PhMod |-> plan.taps <= LateTaps);

    // Late bits: a chain ends from the on edge it began with, a newest phase
    // starts late after a late end at S - min_off, and a newest Mod otherwise
    // for a fraction of 256 or more. A newest On guesses from the phase's
    // latest chain end, which the unit test compares with the model.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && on_now && chained |-> plan.late == record_q[n]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && is_newest && !chained && on_now && start_late[n]
      |-> plan.late);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && is_newest && !chained && plan.state == PhMod
        && !start_late[n] && fraction != 0 |-> plan.late == amount[n][FineFracW-1]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && on_now && !is_newest && !forced |-> chained);

    // newest pulse at least min on, or skipped
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && is_newest && plan.state == PhMod && !chained |->
        amount[n] >= min_on_plan);

    // newest phase off long enough since its last off edge
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && is_newest && on_now && previous[n] == PhMod
        |-> previous_last[n]);

    // The last position leaves min off before the next slot, and one tick
    // more for an off edge with taps unless it ended late, after which the
    // next on edge is late as well (above).
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && is_last && plan.state == PhMod |->
        amount[n] <= sublen - min_off_plan
        && fine_t'({plan.off_tick, FineFracW'(0)}) <= sublen - min_off_plan
        && (plan.taps == '0 || fine_t'({plan.off_tick, FineFracW'(0)}) < sublen - min_off_plan
            || plan.late))
    else
      $error(
          "last Mod: off tick %0d taps %0d late %0d amount %0d, S %0d min off %0d",
          plan.off_tick,
          plan.taps,
          plan.late,
          amount[n],
          sublen >> FineFracW,
          min_off_plan >> FineFracW
      );

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && is_last |-> plan.state != PhOn);

    // forced plans have no off edge inside the subcycle
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && forced |-> plan.state != PhMod);
  end

  // RESIDUE
  // A loop plan stores c - delivered within four periods, a forced one keeps
  // the residue, zero after a restart, and a stopped one clears it.
  longint delivered;
  longint difference;
  longint bound;
  longint expected;

  always_comb begin
    delivered = 0;
    for (int n = 0; n < NumPhases; n++) begin
      if (dist_dpwm_plan.phase[n].state == PhOn) delivered += longint'(sublen);
      if (dist_dpwm_plan.phase[n].state == PhMod) delivered += longint'(amount[n]);
    end
    difference = longint'(command_q[2]) - delivered;
    bound = longint'(period_q[2]) << (FineFracW + 2);
    expected = difference > bound ? bound : difference < -bound ? -bound : difference;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_valid && running && !forced |=>
      longint'(residue) == $past(expected) && saturated == ($past(expected) > $past(longint'(sublen))));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_valid && running && forced && !restart |=> $stable(residue) && $stable(saturated));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_valid && (!running || (forced && restart)) |=> residue == '0 && !saturated);

  // RESTART
  // A restart is pending from a clock with the restart input high or
  // switching low until the next token takes it. In every such clock the
  // residue output is zero, the event clock included.
  logic pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= !comb_dist_ctok.valid && (pending_q || restart_in || !switching);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    pending_q || restart_in || !switching |-> comb_residue == '0);

  // ROTATION
  // A skipped newest phase keeps the pointer, any other plan advances it.
  logic newest_fired;

  assign newest_fired = dist_dpwm_plan.phase[newest].state != PhOff;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_valid && running && !forced && !newest_fired && previous[newest] != PhOn
      |-> pointer == newest);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    plan_valid && running && (newest_fired || forced) |->
      count_t'(pointer) == ((count_t'(newest) + 1'b1 == count) ? '0 : count_t'(newest) + 1'b1));

endmodule

bind wv_dist wv_dist_chk u_dist_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .switching     (switching),
    .restart_in    (restart),
    .comb_dist_ctok(comb_dist_ctok),
    .trim          (bal_dist_trim),
    .comb_residue  (dist_comb_residue),
    .dist_dpwm_plan(dist_dpwm_plan),
    .running       (running_s10),
    .forced        (forced_s10),
    .restart_used  (restart_s9),
    .sublen        (sublen_s10),
    .amount        (phase_amount_s10),
    .pointer_used  (pointer_s9),
    .pointer       (pointer_q),
    .min_on        (min_on_now),
    .min_off       (min_off_now),
    .scale         (scale_now),
    .period        (period_now),
    .residue       (residue_q),
    .saturated     (saturated_q)
);
