// Edge, slot and residue rules of the plan stream, bound to every wv_dist instance.
module wv_dist_edge_chk
  import wv_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     switching,
    input logic                     restart,
    input ctok_t                    comb_dist_ctok,
    input plan_t                    dist_dpwm_plan,
    input logic                     dist_dpwm_forced,
    input fine_t    [NumPhases-1:0] amount,              // delivered on-time of the Mod phase
    input logic     [   ScaleW-1:0] cal_dist_scale,
    input logic                     cal_dist_track,
    input residue_t                 dist_comb_residue,
    input residue_t                 residue,             // stored residue, before the restart mask
    input logic                     saturated,
    input logic                     dist_residue_error,
    input logic     [ MinTimeW-1:0] min_on,              // values the token plans with
    input logic     [ MinTimeW-1:0] min_off,
    input tick_t                    period
);

  // A plan is read as the pin waveform of its subcycle. An on edge is at the
  // subcycle start, LateCode taps later when the plan's late bit is set. A
  // Mod off edge is off_tick ticks and its taps after the start, and the off
  // edge of a pulse that ends at a start carries the code of its own on edge.
  // Tri is not driven, which counts as low. Consecutive plans are consecutive
  // subcycles, so times are sums of whole ticks in fine LSB plus a tap part
  // in 1/16 tap, which the scale of the plan converts.

  localparam int unsigned TimeW = 24;
  localparam int unsigned WideW = CmdW + 4;
  localparam logic [TimeW-1:0] TimeMax = '1;
  localparam int unsigned TapsW = TapFineW + 2;
  localparam logic [TapFineW-1:0] LateTaps = TapFineW'({LateCode, TapFracW'(0)});

  typedef logic [TimeW-1:0] time_t;
  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [TapsW-1:0] taps_t;  // difference of two codes, 1/16 tap

  // POWER-UP
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // TOKEN HISTORY
  // The distributor takes a restart with the next token, so the pending
  // flag is mirrored here.
  logic restart_pending_q;
  logic token_restart;
  logic [5:0] spacing_q;  // clocks since the latest token, saturating
  residue_t residue_read_q;  // what the comb added, one clock before the token

  assign token_restart = restart_pending_q || restart || !switching;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
      spacing_q         <= '1;
    end else begin
      restart_pending_q <= comb_dist_ctok.valid ? 1'b0 : token_restart;
      if (comb_dist_ctok.valid) begin
        spacing_q <= 6'd1;
      end else if (spacing_q != '1) begin
        spacing_q <= spacing_q + 6'd1;
      end
    end
  end

  always_ff @(posedge clk) residue_read_q <= dist_comb_residue;

  // Active scale. A token takes the scale input with an apply or as a
  // tracked token of subcycle 0, and the copy also follows it while stopped.
  logic [ScaleW-1:0] scale_q;
  logic [ScaleW-1:0] token_scale;
  logic              scale_take;

  assign scale_take = comb_dist_ctok.valid
                    && (comb_dist_ctok.tag.apply || (cal_dist_track && comb_dist_ctok.tag.subcycle == '0));
  assign token_scale = scale_take ? cal_dist_scale : scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (scale_take || !switching) begin
      scale_q <= cal_dist_scale;
    end
  end

  typedef struct packed {
    logic restart;
    logic running;
    logic [MinTimeW-1:0] min_on;
    logic [MinTimeW-1:0] min_off;
    tick_t period;
    logic [ScaleW-1:0] scale;
    cmd_t command;
  } token_t;

  token_t token_now;
  token_t [2:0] token_q;
  token_t planned;  // the token of the plan in this clock

  assign token_now = '{
          restart: token_restart,
          running: switching,
          min_on: min_on,
          min_off: min_off,
          period: period,
          scale: token_scale,
          command: comb_dist_ctok.command
      };

  always_ff @(posedge clk) token_q <= {token_q[1:0], token_now};

  assign planned = token_q[2];

  // PLAN AS A WAVEFORM
  logic   plan_valid;
  count_t count;
  fine_t  sublen;
  logic   fresh;  // history starts again at this plan
  logic   loop_plan;  // a switching plan set by the loop, not by an event

  assign plan_valid = dist_dpwm_plan.valid;
  assign count = dist_dpwm_plan.tag.count;
  assign sublen = {dist_dpwm_plan.tag.sublen, FineFracW'(0)};
  assign fresh = planned.restart || !planned.running || dist_dpwm_forced;
  assign loop_plan = plan_valid && planned.running && !dist_dpwm_forced;

  // Grid continuity: the same P and the next subcycle of the same N, or
  // subcycle 0 of a new N after the last subcycle of the old one.
  logic   previous_valid_q;
  count_t previous_count_q;
  phase_t previous_subcycle_q;
  tick_t  previous_period_q;
  logic   grid_next;
  logic   count_change;

  assign count_change = count != previous_count_q;
  assign grid_next = previous_valid_q && planned.period == previous_period_q
                   && (count_change
                       ? dist_dpwm_plan.tag.subcycle == '0
                         && count_t'(previous_subcycle_q) + 1'b1 == previous_count_q
                       : count_t'(dist_dpwm_plan.tag.subcycle)
                         == ((count_t'(previous_subcycle_q) + 1'b1 == count)
                             ? '0 : count_t'(previous_subcycle_q) + 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q    <= 1'b0;
      previous_count_q    <= '0;
      previous_subcycle_q <= '0;
      previous_period_q   <= '0;
    end else if (plan_valid) begin
      previous_valid_q    <= loop_plan;
      previous_count_q    <= count;
      previous_subcycle_q <= dist_dpwm_plan.tag.subcycle;
      previous_period_q   <= planned.period;
    end
  end

  // FIRING ORDER
  // Phase n owns a slot when it is the newest phase of a plan. The order
  // advances by one per plan, except that a newest phase that was low and
  // stays Off keeps its slot for the next subcycle.
  phase_t pointer_q;
  phase_t newest;
  logic newest_skipped;

  phase_state_e [NumPhases-1:0] state_q;  // state in the plan before
  phase_state_e [NumPhases-1:0] previous;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) previous[n] = fresh ? PhOff : state_q[n];
  end

  assign newest = (planned.restart || count_t'(pointer_q) >= count) ? '0 : pointer_q;
  assign newest_skipped = previous[newest] != PhOn && dist_dpwm_plan.phase[newest].state == PhOff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {NumPhases{PhOff}};
    end else if (plan_valid) begin
      for (int n = 0; n < NumPhases; n++) begin
        state_q[n] <= planned.running ? dist_dpwm_plan.phase[n].state : PhOff;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (plan_valid) begin
      if (!planned.running) begin
        pointer_q <= '0;
      end else if (newest_skipped && !dist_dpwm_forced) begin
        pointer_q <= newest;
      end else begin
        pointer_q <= (count_t'(newest) + 1'b1 == count) ? '0 : newest + 1'b1;
      end
    end
  end

  // PER-PHASE EDGES AND TIMES
  logic [NumPhases-1:0] slot_ok;  // turns on only in its own slot
  logic [NumPhases-1:0] on_time_ok;
  logic [NumPhases-1:0] off_time_ok;
  logic [NumPhases-1:0] period_ok;  // on edges a period apart, across N changes too
  logic [NumPhases-1:0] off_tick_ok;  // a Mod off edge at the next start at the latest
  logic [NumPhases-1:0] placed_ok;  // a Mod off edge where its amount ends

  function automatic time_t add_time(input time_t a, input time_t b);
    return (a > TimeMax - b) ? TimeMax : a + b;
  endfunction

  // Whole ticks in fine LSB plus taps in 1/16 tap against a minimum in whole
  // ticks, ticks * 512 + taps * 2^15 / scale >= minimum * 512, multiplied by
  // the scale and divided by 512. No tap part reaches two ticks above 16 taps
  // per tick, so the tick difference is clamped to 2 either way and never
  // multiplies.
  typedef logic signed [ScaleW+4:0] scaled_t;

  function automatic logic at_least(input time_t ticks_fine, input taps_t taps,
                                    input fine_t minimum, input logic [ScaleW-1:0] scale);
    logic signed [TimeW+1:0] difference;
    scaled_t scale_part;
    difference = (signed'({2'b00, ticks_fine}) - signed'({2'b00, time_t'(minimum)})) >>> FineFracW;
    if (difference >= 2) scale_part = scaled_t'({scale, 1'b0});
    else if (difference == 1) scale_part = scaled_t'(scale);
    else if (difference == 0) scale_part = '0;
    else if (difference == -1) scale_part = -scaled_t'(scale);
    else scale_part = -scaled_t'({scale, 1'b0});
    return scale_part + (scaled_t'(taps) <<< 6) >= 0;
  endfunction

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    time_t                       high_q;  // whole ticks since the on edge's subcycle start
    logic         [TapFineW-1:0] on_taps_q;  // code of that on edge
    logic                        on_known_q;  // and the distributor's record of it
    time_t                       low_q;  // whole ticks since the off edge's tick
    taps_t                       low_taps_q;  // minus the code of the off edge
    logic                        low_known_q;  // an off edge since the history began
    time_t                       since_on_q;  // time from the latest on edge to this subcycle
    logic                        same_grid_q;  // no grid jump since that edge
    logic         [MinTimeW-1:0] edge_min_on_q;  // min on at the on edge
    logic         [MinTimeW-1:0] edge_min_off_q;  // min off at the off edge

    phase_state_e                state;
    logic                        high_before;
    logic                        high_now;
    logic                        on_edge;
    logic                        off_at_start;
    logic                        off_inside;
    logic         [TapFineW-1:0] on_taps;  // code of the pulse's on edge
    logic         [TapFineW-1:0] off_taps;
    time_t                       off_fine;  // off tick in fine LSB
    time_t                       pulse;
    taps_t                       pulse_taps;
    fine_t                       pulse_min;
    fine_t                       gap_min;

    assign state = dist_dpwm_plan.phase[n].state;
    assign high_before = previous[n] == PhOn;
    assign high_now = state inside {PhOn, PhMod};
    assign on_edge = high_now && !high_before;
    assign off_at_start = !high_now && high_before;
    assign off_inside = state == PhMod;
    // A forced on edge has code 0, and its late bit tells about the loop plan.
    assign on_taps = !on_edge ? on_taps_q
                   : (dist_dpwm_plan.phase[n].late && !dist_dpwm_forced) ? LateTaps : '0;
    assign off_taps = dist_dpwm_plan.phase[n].taps;
    assign off_fine = time_t'({dist_dpwm_plan.phase[n].off_tick, FineFracW'(0)});

    // A pulse that ends at a subcycle start ends with its own on code.
    assign pulse = off_inside ? add_time(high_before ? high_q : '0, off_fine) : high_q;
    assign pulse_taps = off_inside ? taps_t'(off_taps) - taps_t'(on_taps) : '0;
    assign pulse_min = fine_t'({
      (edge_min_on_q < planned.min_on && high_before) ? edge_min_on_q : planned.min_on,
      FineFracW'(0)
    });

    // A new minimum applied in between is met in its smaller form
    assign gap_min = fine_t'({
      (edge_min_off_q < planned.min_off) ? edge_min_off_q : planned.min_off, FineFracW'(0)
    });

    assign slot_ok[n] = !on_edge || n == int'(newest);
    assign on_time_ok[n] = !(off_inside || off_at_start)
                         || at_least(pulse, pulse_taps, pulse_min, planned.scale);
    assign off_time_ok[n] = !on_edge || !low_known_q || fresh
                          || at_least(low_q, low_taps_q + taps_t'(on_taps), gap_min, planned.scale);
    assign period_ok[n] = !on_edge || !same_grid_q || fresh || !grid_next
                        || since_on_q >= time_t'({planned.period, FineFracW'(0)});
    assign off_tick_ok[n] = !off_inside || off_fine <= time_t'(sublen);

    // The off edge lies the delivered amount after the start, counted from
    // the on code, to half a 1/16 tap, both sides times the scale. A forced
    // On of a phase that was On keeps the pulse and code it had, which the
    // checker does not see.
    always_comb begin
      logic signed [FineW+1:0] early;
      logic signed [FineW+ScaleW+TapsW:0] error;
      early = signed'({2'b00, off_fine[FineW-1:0]}) - signed'({2'b00, amount[n]});
      error = early * signed'({1'b0, planned.scale}) + ($bits(error))'(pulse_taps) * 32768;
      placed_ok[n] = !off_inside || !(on_edge || on_known_q) || (error <= 16384 && error >= -16384);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_q         <= '0;
        on_taps_q      <= '0;
        on_known_q     <= 1'b0;
        low_q          <= '0;
        low_taps_q     <= '0;
        low_known_q    <= 1'b0;
        since_on_q     <= '0;
        same_grid_q    <= 1'b0;
        edge_min_on_q  <= '0;
        edge_min_off_q <= '0;
      end else if (plan_valid) begin
        if (on_edge) begin
          high_q        <= off_inside ? off_fine : time_t'(sublen);
          on_taps_q     <= on_taps;
          on_known_q    <= !dist_dpwm_forced || state_q[n] != PhOn;
          edge_min_on_q <= planned.min_on;
        end else if (state == PhOn) begin
          high_q <= add_time(high_q, time_t'(sublen));
        end

        if (off_inside) begin
          low_q      <= time_t'(sublen) - off_fine;
          low_taps_q <= -taps_t'(off_taps);
        end else if (!high_now) begin
          low_q <= (off_at_start || fresh) ? time_t'(sublen) : add_time(low_q, time_t'(sublen));
          if (off_at_start || fresh) low_taps_q <= fresh ? '0 : -taps_t'(on_taps_q);
        end
        if (off_inside || off_at_start) begin
          edge_min_off_q <= planned.min_off;
        end
        low_known_q <= !fresh && (low_known_q || off_inside || off_at_start);

        if (on_edge) begin
          since_on_q  <= time_t'(sublen);
          same_grid_q <= !fresh;
        end else begin
          since_on_q  <= add_time(since_on_q, time_t'(sublen));
          same_grid_q <= same_grid_q && !fresh && grid_next;
        end
      end
    end
  end

  // DELIVERED ON-TIME AND RESIDUE
  wide_t delivered;
  wide_t difference;
  wide_t bound;
  logic  clamped;
  wide_t residue_expected;

  always_comb begin
    delivered = '0;
    for (int n = 0; n < NumPhases; n++) begin
      if (dist_dpwm_plan.phase[n].state == PhOn) delivered += wide_t'(sublen);
      if (dist_dpwm_plan.phase[n].state == PhMod) delivered += wide_t'(amount[n]);
    end
    difference = wide_t'(planned.command) - delivered;
    bound = wide_t'(planned.period) <<< (FineFracW + 2);
    clamped = difference >= bound || difference <= -bound;
  end

  // The residue that the next token must read
  residue_t stored_q;
  logic     clamped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamped_q <= 1'b0;
    end else begin
      clamped_q <= loop_plan && clamped;
    end
  end

  assign residue_expected = difference >= bound ? bound : difference <= -bound ? -bound
                          : difference;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (plan_valid) begin
      // a forced token that took a restart keeps the zero it was planned with
      if (!planned.running || (dist_dpwm_forced && planned.restart)) begin
        stored_q <= '0;
      end else if (!dist_dpwm_forced) begin
        stored_q <= residue_t'(residue_expected);
      end
    end
  end

  // PROPERTIES
  logic checking;

  assign checking = rst_n && reset_seen;

`ifdef FORMAL
  always_comb begin
    if (checking && loop_plan) begin
      for (int n = 0; n < NumPhases; n++) begin
        assert (slot_ok[n]);
        assert (on_time_ok[n]);
        assert (off_time_ok[n]);
        assert (off_tick_ok[n]);
`ifdef FORMAL_PERIOD
        assert (period_ok[n]);
`endif
      end
    end
    if (checking && clamped_q) assert (dist_residue_error);
    if (checking && comb_dist_ctok.valid && !token_restart && spacing_q >= 6'd5) begin
      assert (residue_read_q == stored_q);
    end
  end
`else
  for (genvar n = 0; n < NumPhases; n++) begin : g_assert
    // Two-edge rule: on edges only in the phase's own slot, a period apart
    assert property (@(posedge clk) disable iff (!checking) loop_plan |-> slot_ok[n]);

    assert property (@(posedge clk) disable iff (!checking) loop_plan |-> period_ok[n]);

    // minimum times at the pins, across subcycles
    assert property (@(posedge clk) disable iff (!checking) loop_plan |-> on_time_ok[n])
    else
      $error(
          "phase %0d pulse of %0d fine LSB and %0d/16 taps, min on %0d",
          n,
          $sampled(g_phase[n].pulse),
          $sampled(g_phase[n].pulse_taps),
          $sampled(g_phase[n].pulse_min) >> FineFracW
      );

    assert property (@(posedge clk) disable iff (!checking) loop_plan |-> off_time_ok[n])
    else
      $error(
          "phase %0d on edge with code %0d after %0d fine LSB and %0d/16 taps low, min off %0d",
          n,
          $sampled(g_phase[n].on_taps),
          $sampled(g_phase[n].low_q),
          $sampled(g_phase[n].low_taps_q),
          $sampled(g_phase[n].gap_min) >> FineFracW
      );

    // Mod off edges
    assert property (@(posedge clk) disable iff (!checking) loop_plan |-> off_tick_ok[n]);

    assert property (@(posedge clk) disable iff (!checking) loop_plan |-> placed_ok[n])
    else
      $error(
          "phase %0d Mod ends at tick %0d and %0d/16 taps from on code %0d, amount %0d, scale %0d",
          n,
          $sampled(dist_dpwm_plan.phase[n].off_tick),
          $sampled(dist_dpwm_plan.phase[n].taps),
          $sampled(g_phase[n].on_taps),
          $sampled(amount[n]),
          $sampled(planned.scale)
      );
  end

  // Residue conservation: the stored residue is c - delivered of the plan,
  // and the next token reads it
  assert property (@(posedge clk) disable iff (!checking) loop_plan |=> wide_t'(residue) == $past(
      residue_expected
  ));

  assert property (@(posedge clk) disable iff (!checking)
    comb_dist_ctok.valid && !token_restart && spacing_q >= 6'd5 |-> $past(
      dist_comb_residue
  ) == stored_q)
  else $error("residue read %0d, stored %0d", $past(dist_comb_residue), stored_q);

  // Forced plans hold the residue, and stopped plans clear it
  assert property (@(posedge clk) disable iff (!checking)
    plan_valid && planned.running && dist_dpwm_forced && !planned.restart |=> $stable(
      residue
  ) && $stable(
      saturated
  ));

  assert property (@(posedge clk) disable iff (!checking)
    plan_valid && !planned.running |=> residue == '0 && !saturated);

  // A forced token that took a restart keeps the zero it was planned with
  assert property (@(posedge clk) disable iff (!checking)
    plan_valid && planned.running && dist_dpwm_forced && planned.restart |=> residue == '0 && !saturated);

  assert property (@(posedge clk) disable iff (!checking)
    loop_plan |=> saturated == (wide_t'(residue) > wide_t'($past(
      sublen
  ))));

  // A clamped residue raises the error
  assert property (@(posedge clk) disable iff (!checking) loop_plan && clamped |=> dist_residue_error);
`endif

endmodule

bind wv_dist wv_dist_edge_chk u_dist_edge_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .switching         (switching),
    .restart           (restart),
    .comb_dist_ctok    (comb_dist_ctok),
    .dist_dpwm_plan    (dist_dpwm_plan),
    .dist_dpwm_forced  (dist_dpwm_forced),
    .amount            (phase_amount_s10),
    .cal_dist_scale    (cal_dist_scale),
    .cal_dist_track    (cal_dist_track),
    .dist_comb_residue (dist_comb_residue),
    .residue           (residue_q),
    .saturated         (saturated_q),
    .dist_residue_error(dist_residue_error),
    .min_on            (min_on_now),
    .min_off           (min_off_now),
    .period            (period_now)
);
