// Off/On/Mod machine and on-time of one phase.
module wv_dist_phase
  import wv_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk,
    input logic rst_n,
    // clock 9, token of stage 8
    input logic phase_in_restart_s8,
    input count_t phase_in_count_s8,
    input phase_t phase_in_pointer_s8,  // firing pointer in use
    input fine_t phase_in_sublen_s8,  // Sf
    input fine_t phase_in_min_on_s8,  // on_f
    input fine_t phase_in_last_cap_s8,  // Sf - off_f
    input trim_t phase_in_trim_s8,
    input logic phase_in_young_s8,  // latest on edge less than P ago
    // clock 10, token of stage 9
    input logic phase_in_valid_s9,
    input logic phase_in_running_s9,
    input count_t phase_in_quotient_s9,
    input fine_t phase_in_remainder_s9,
    input logic [TapFineW-1:0] phase_in_sum_early_taps_s9,
    input logic phase_in_sum_early_next_s9,
    input logic [TapFineW-1:0] phase_in_sum_late_taps_s9,
    input logic phase_in_sum_late_next_s9,
    input logic phase_in_sum_late_round_s9,
    input logic phase_in_sum_upper_s9,
    input logic [TapFineW-1:0] phase_in_trim_early_taps_s9,
    input logic phase_in_trim_early_next_s9,
    input logic [TapFineW-1:0] phase_in_trim_late_taps_s9,
    input logic phase_in_trim_late_next_s9,
    input logic phase_in_trim_late_round_s9,
    input logic phase_in_trim_upper_s9,
    input logic [TapFineW-1:0] phase_in_one_taps_s9,
    input logic [TapFineW-1:0] phase_in_max_early_taps_s9,
    input logic phase_in_max_early_next_s9,
    input logic [TapFineW-1:0] phase_in_max_late_taps_s9,
    input logic phase_in_max_late_next_s9,
    input logic phase_in_max_late_round_s9,
    input logic phase_in_force_on_s9,
    input logic phase_in_force_off_s9,
    input logic phase_in_high_s9,  // output stage high
    // clock 10 results, not registered
    output logic phase_skip,  // newest and skipped
    output logic phase_full,  // On in this plan
    output logic phase_edge,  // on edge at the subcycle start
    // plan, end of clock 10
    output phase_plan_t phase_plan_s10,
    output fine_t phase_amount_s10  // delivered on-time when Mod, else 0
);

  localparam int unsigned AmountW = FineW + 2;  // signed, amount plus trim
  localparam logic [TapFineW-1:0] LateTaps = {LateCode, TapFracW'(0)};

  typedef logic signed [AmountW-1:0] amount_t;

  // Off edge of one fraction row. next moves the off edge to the tick after
  // the amount's own, and an amount the delay line cannot reach is delivered
  // as the whole tick above (round_up) or below (round_down) it.
  typedef struct packed {
    logic                late;
    logic                next;
    logic                round_up;
    logic                round_down;
    logic [TapFineW-1:0] taps;
  } row_t;


  // MACHINE STATE
  phase_state_e            state_q;
  logic                    last_q;  // held the last position in the plan before
  logic                    record_q;  // latest planned on edge was late
  logic                    next_late_q;  // ended late at S - min_off in the plan before
  logic                    hint_q;  // fraction of the latest chain end 256 or more
  logic                    hint_valid_q;  // a chain has ended since the latest restart

  // CLOCK 9: POSITION, CAP AND TRIM LIMITS
  phase_state_e            state_now;
  logic                    last_now;
  logic                    active;
  logic signed  [CountW:0] offset;
  count_t                  position;
  logic                    newest;
  logic                    last_position;
  logic                    was_on;
  logic                    guard;
  fine_t                   cap;
  fine_t                   lower;
  fine_t                   upper;
  amount_t                 cap_trimmed;
  logic                    cap_clip_low;
  logic                    cap_clip_high;
  fine_t                   cap_amount;
  tick_t                   lower_next;
  tick_t                   upper_next;
  tick_t                   cap_next;

  // A restarted token plans from a cleared machine.
  assign state_now = phase_in_restart_s8 ? PhOff : state_q;
  assign last_now = phase_in_restart_s8 ? 1'b0 : last_q;

  assign active = Index < int'(phase_in_count_s8);
  assign offset = $signed({1'b0, count_t'(phase_in_pointer_s8)}) - $signed((CountW + 1)'(Index));
  assign position = offset < 0 ? count_t'(offset + $signed(
      {1'b0, phase_in_count_s8}
  )) : count_t'(offset);
  assign newest = position == '0;
  assign last_position = position == phase_in_count_s8 - 1'b1;
  assign was_on = state_now == PhOn;
  assign guard = newest && ((state_now == PhMod && !last_now) || phase_in_young_s8);

  assign cap = last_position ? phase_in_last_cap_s8 : phase_in_sublen_s8;
  assign lower = (newest && !was_on) ? phase_in_min_on_s8 : fine_t'(1);
  assign upper = last_position ? cap : phase_in_sublen_s8 - 1'b1;

  assign cap_trimmed = amount_t'(cap) + amount_t'(phase_in_trim_s8);
  assign cap_clip_low = cap_trimmed < amount_t'(lower);
  assign cap_clip_high = cap_trimmed > amount_t'(upper);
  assign cap_amount = cap_clip_low ? lower : cap_clip_high ? upper : fine_t'(cap_trimmed);

  // whole tick above each amount, for an off edge in the next tick
  assign lower_next = lower[FineW-1:FineFracW] + 1'b1;
  assign upper_next = upper[FineW-1:FineFracW] + 1'b1;
  assign cap_next = cap_clip_low ? lower_next : cap_clip_high ? upper_next
                  : cap_trimmed[FineW-1:FineFracW] + 1'b1;

  // This stage loads in every clock and is read only in the clock after a
  // token, which keeps the token valid off its 160 enables.
  logic    active_s9;
  count_t  position_s9;
  logic    newest_s9;
  logic    last_position_s9;
  logic    was_on_s9;
  logic    was_low_s9;  // Off or Tri in the plan before
  logic    ready_s9;
  logic    guard_s9;
  fine_t   cap_s9;
  logic    cap_zero_s9;
  logic    cap_short_s9;  // cap below min on
  fine_t   min_on_s9;
  fine_t   lower_s9;
  fine_t   upper_s9;
  amount_t below_lower_s9;  // m below this is clipped low
  amount_t above_upper_s9;  // m above this is clipped high
  trim_t   trim_s9;
  amount_t trim_next_s9;  // trim plus one tick
  fine_t   cap_amount_s9;
  logic    cap_clip_low_s9;
  logic    cap_clip_high_s9;
  tick_t   lower_next_s9;
  tick_t   upper_next_s9;
  tick_t   cap_next_s9;
  logic    force_late_s9;  // ended late just before the cap in the plan before
  logic    hint_known_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s9        <= 1'b0;
      position_s9      <= '0;
      newest_s9        <= 1'b0;
      last_position_s9 <= 1'b0;
      was_on_s9        <= 1'b0;
      was_low_s9       <= 1'b0;
      ready_s9         <= 1'b0;
      guard_s9         <= 1'b0;
      cap_s9           <= '0;
      cap_zero_s9      <= 1'b0;
      cap_short_s9     <= 1'b0;
      min_on_s9        <= '0;
      lower_s9         <= '0;
      upper_s9         <= '0;
      below_lower_s9   <= '0;
      above_upper_s9   <= '0;
      trim_s9          <= '0;
      trim_next_s9     <= '0;
      cap_amount_s9    <= '0;
      cap_clip_low_s9  <= 1'b0;
      cap_clip_high_s9 <= 1'b0;
      lower_next_s9    <= '0;
      upper_next_s9    <= '0;
      cap_next_s9      <= '0;
      force_late_s9    <= 1'b0;
      hint_known_s9    <= 1'b0;
    end else begin
      active_s9        <= active;
      position_s9      <= position;
      newest_s9        <= newest;
      last_position_s9 <= last_position;
      was_on_s9        <= was_on;
      was_low_s9       <= (state_now == PhOff) || (state_now == PhTri);
      ready_s9         <= newest || was_on;
      guard_s9         <= guard;
      cap_s9           <= cap;
      cap_zero_s9      <= cap == '0;
      cap_short_s9     <= cap < phase_in_min_on_s8;
      min_on_s9        <= phase_in_min_on_s8;
      lower_s9         <= lower;
      upper_s9         <= upper;
      below_lower_s9   <= amount_t'(lower) - amount_t'(phase_in_trim_s8);
      above_upper_s9   <= amount_t'(upper) - amount_t'(phase_in_trim_s8);
      trim_s9          <= phase_in_trim_s8;
      trim_next_s9     <= amount_t'(phase_in_trim_s8) + amount_t'(1 << FineFracW);
      cap_amount_s9    <= cap_amount;
      cap_clip_low_s9  <= cap_clip_low;
      cap_clip_high_s9 <= cap_clip_high;
      lower_next_s9    <= lower_next;
      upper_next_s9    <= upper_next;
      cap_next_s9      <= cap_next;
      force_late_s9    <= !phase_in_restart_s8 && next_late_q;
      hint_known_s9    <= !phase_in_restart_s8 && hint_valid_q;
    end
  end

  // CLOCK 10: BASE AMOUNT
  logic below;
  logic at;
  logic use_cap;
  logic use_remainder;
  logic remainder_zero;
  logic short;
  logic skip;
  logic full;
  logic off;
  logic forced;  // a transient event sets the plan

  assign forced = phase_in_force_on_s9 || phase_in_force_off_s9;
  assign below = position_s9 < phase_in_quotient_s9;
  assign at = position_s9 == phase_in_quotient_s9;
  assign use_cap = ready_s9 && (below || (at && last_position_s9 && phase_in_remainder_s9 > cap_s9));
  assign use_remainder = ready_s9 && at && !use_cap;
  assign remainder_zero = phase_in_remainder_s9 == '0;

  // base < min on, with base = cap when q > 0 and min(m, cap) when q = 0
  assign short = cap_short_s9 || (at && phase_in_remainder_s9 < min_on_s9);
  assign skip = newest_s9 && !was_on_s9 && (short || guard_s9);

  assign full = use_cap && !last_position_s9 && !skip;
  assign off = skip || !(use_cap || use_remainder) || (use_remainder && remainder_zero) ||
      (use_cap && cap_zero_s9);

  assign phase_skip = active_s9 && phase_in_running_s9 && skip && !forced;
  assign phase_full = active_s9 && phase_in_running_s9 && full;

  // CLOCK 10: TRIM CLIP
  amount_t remainder_trimmed;
  amount_t remainder_next;
  logic    clip_low;
  logic    clip_high;
  fine_t   amount;
  tick_t   amount_next;

  assign remainder_trimmed = amount_t'(phase_in_remainder_s9) + amount_t'(trim_s9);
  assign remainder_next = amount_t'(phase_in_remainder_s9) + trim_next_s9;

  // The sign and carry bits are zero whenever the sums are used unclipped,
  // and only the whole ticks of the second sum are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_trimmed;
  assign unused_trimmed = ^{remainder_trimmed[AmountW-1:FineW], remainder_next[AmountW-1:FineW],
                            remainder_next[FineFracW-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (use_cap) begin
      clip_low    = cap_clip_low_s9;
      clip_high   = cap_clip_high_s9;
      amount      = cap_amount_s9;
      amount_next = cap_next_s9;
    end else begin
      clip_low = amount_t'(phase_in_remainder_s9) < below_lower_s9;
      clip_high = amount_t'(phase_in_remainder_s9) > above_upper_s9;
      amount = clip_low ? lower_s9 : clip_high ? upper_s9 : fine_t'(remainder_trimmed);
      amount_next = clip_low ? lower_next_s9 : clip_high ? upper_next_s9
                  : remainder_next[FineW-1:FineFracW];
    end
  end

  // CLOCK 10: FINE FRACTION
  // The row of every candidate fraction is chosen from the late bit before
  // the clip is known, so the clip selects only. A phase that was On ends
  // from the on edge its chain began with, and a newest one starts late for
  // a fraction of 256 or more, or whenever it ended late just before the cap
  // in the plan before. The clip values have fraction 0 (min on, capped last
  // position), 1 (low clip of a chained phase) or 511 (one LSB below a full
  // subcycle).
  row_t early_sum;
  row_t late_sum;
  row_t early_trim;
  row_t late_trim;
  row_t early_one;
  row_t late_one;
  row_t early_max;
  row_t late_max;
  row_t early_zero;
  row_t late_zero;
  row_t row;
  logic chained;
  logic start_late;  // late bit of a newest phase whatever its fraction
  logic fixed_late;  // late bit that does not depend on the fraction

  function automatic row_t early_row(input logic [TapFineW-1:0] taps, input logic next);
    early_row = '{late: 1'b0, next: next, round_up: next, round_down: 1'b0, taps: taps};
  endfunction

  function automatic row_t late_row(input logic [TapFineW-1:0] taps, input logic next,
                                    input logic round);
    late_row = '{late: 1'b1, next: next, round_up: 1'b0, round_down: round, taps: taps};
  endfunction

  assign early_sum = early_row(phase_in_sum_early_taps_s9, phase_in_sum_early_next_s9);
  assign late_sum = late_row(
      phase_in_sum_late_taps_s9, phase_in_sum_late_next_s9, phase_in_sum_late_round_s9
  );
  assign early_trim = early_row(phase_in_trim_early_taps_s9, phase_in_trim_early_next_s9);
  assign late_trim = late_row(
      phase_in_trim_late_taps_s9, phase_in_trim_late_next_s9, phase_in_trim_late_round_s9
  );
  assign early_one = early_row(phase_in_one_taps_s9, 1'b0);
  assign late_one = late_row(LateTaps, 1'b0, 1'b1);
  assign early_max = early_row(phase_in_max_early_taps_s9, phase_in_max_early_next_s9);
  assign late_max = late_row(
      phase_in_max_late_taps_s9, phase_in_max_late_next_s9, phase_in_max_late_round_s9
  );
  assign early_zero = early_row('0, 1'b0);
  assign late_zero = late_row(LateTaps, 1'b0, 1'b0);

  assign chained = was_on_s9;
  assign start_late = !was_on_s9 && force_late_s9;
  assign fixed_late = chained ? record_q : start_late;

  always_comb begin
    if (clip_low && newest_s9 && !was_on_s9) begin
      row = fixed_late ? late_zero : early_zero;
    end else if (clip_low) begin
      row = fixed_late ? late_one : early_one;
    end else if (clip_high && last_position_s9) begin
      row = fixed_late ? late_zero : early_zero;
    end else if (clip_high) begin
      row = (!chained || record_q) ? late_max : early_max;
    end else if (use_cap) begin
      row = (fixed_late || (!chained && phase_in_trim_upper_s9)) ? late_trim : early_trim;
    end else begin
      row = (fixed_late || (!chained && phase_in_sum_upper_s9)) ? late_sum : early_sum;
    end
  end

  tick_t amount_tick;
  tick_t mod_tick;
  fine_t delivered;

  assign amount_tick = amount[FineW-1:FineFracW];
  assign mod_tick = row.next ? amount_next : amount_tick;
  assign delivered = row.round_up ? {amount_next, FineFracW'(0)}
                   : row.round_down ? {amount_tick, FineFracW'(0)} : amount;

  // CLOCK 10: PLAN AND MACHINE UPDATE
  phase_state_e forced_state;
  phase_state_e state_next;
  phase_state_e loop_state;  // the plan without the event
  logic         on_late;  // late bit of an On that is not forced

  assign forced_state = (phase_in_force_on_s9 && (newest_s9 || phase_in_high_s9)) ? PhOn : PhOff;
  assign loop_state = off ? PhOff : full ? PhOn : PhMod;
  // A newest On that turns on guesses the late bit of its chain end from the
  // phase's latest chain end, or from the command before its first one. One
  // that was On already continues its chain.
  assign on_late = chained ? record_q
                 : (start_late || (hint_known_s9 ? hint_q : phase_in_sum_upper_s9));

  always_comb begin
    if (!phase_in_running_s9) begin
      state_next = active_s9 ? PhOff : PhTri;
    end else if (!active_s9) begin
      state_next = PhTri;
    end else if (forced) begin
      state_next = forced_state;
    end else begin
      state_next = loop_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_plan_s10   <= '0;
      phase_amount_s10 <= '0;
    end else if (phase_in_valid_s9) begin
      phase_plan_s10.state <= state_next;
      if (state_next == PhMod) begin
        phase_plan_s10.off_tick <= mod_tick;
        phase_plan_s10.late     <= row.late;
        phase_plan_s10.taps     <= row.taps;
        phase_amount_s10        <= delivered;
      end else if (forced && (state_next == PhOn)) begin
        // A forced On carries the end the loop gives it, which the output
        // stage uses once force-on has fallen: the whole tick of a Mod
        // edge, tick 0 for Off, and the late bit for On.
        phase_plan_s10.off_tick <= (loop_state == PhMod) ? amount_tick : '0;
        phase_plan_s10.late     <= loop_state == PhOn;
        phase_plan_s10.taps     <= '0;
        phase_amount_s10        <= '0;
      end else begin
        phase_plan_s10.off_tick <= '0;
        phase_plan_s10.late     <= (state_next == PhOn) && on_late;
        phase_plan_s10.taps     <= '0;
        phase_amount_s10        <= '0;
      end
    end
  end

  // A stopped token leaves every machine Off, shed ones included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PhOff;
      last_q  <= 1'b0;
    end else if (phase_in_valid_s9) begin
      state_q <= phase_in_running_s9 ? state_next : PhOff;
      last_q  <= phase_in_running_s9 && active_s9 && last_position_s9;
    end
  end

  // on edge of the newest phase as planned, forced ones included
  assign phase_edge = phase_in_valid_s9 && phase_in_running_s9 && newest_s9 && !was_on_s9
                    && (state_next == PhOn || state_next == PhMod);

  // A late end of the last position at S - min_off with taps leaves less than
  // min off before an on edge with code 0, so the phase, newest in the next
  // plan, starts late there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_late_q <= 1'b0;
    end else if (phase_in_valid_s9) begin
      next_late_q <= phase_in_running_s9 && active_s9 && !forced && last_position_s9
                     && (state_next == PhMod) && (row.taps != '0)
                     && (mod_tick == cap_s9[FineW-1:FineFracW]);
    end
  end

  // Late bit that the fraction of a chain end calls for, before any rounding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_q       <= 1'b0;
      hint_valid_q <= 1'b0;
    end else if (phase_in_valid_s9) begin
      if (!phase_in_running_s9 || !hint_known_s9) begin
        hint_valid_q <= 1'b0;
      end
      if (phase_in_running_s9 && !forced && was_on_s9 && (state_next == PhMod)) begin
        hint_q       <= amount[FineFracW-1];
        hint_valid_q <= 1'b1;
      end
    end
  end

  // The output stage launches a forced on edge with code 0. A forced On of
  // a phase that was low in the plan before marks such an edge too, because
  // only force-on can have turned that phase on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= 1'b0;
    end else if (phase_edge) begin
      record_q <= !forced && ((state_next == PhMod) ? row.late : on_late);
    end else if (phase_in_valid_s9 && phase_in_running_s9 && forced && (state_next == PhOn)
                 && was_low_s9) begin
      record_q <= 1'b0;
    end
  end

endmodule
