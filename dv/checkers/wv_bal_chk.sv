// Assertions on the active balance unit, bound to every wv_bal instance.
module wv_bal_chk
  import wv_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 running,
    input logic                                 switching,
    input logic                                 limit_enable,
    input logic                                 tb_period_start,
    input count_t                               tb_count,
    input logic                                 iadc_strobe,
    input logic                                 iadc_valid,
    input phase_t                               iadc_phase,
    input logic                                 update_idle,
    input logic                                 update_free,
    input logic                                 update_start,
    input logic                                 update_waiting,
    input count_t                               update_count,
    input logic   [NumPhases-1:0][  BalClipW:0] correction,
    input logic   [NumPhases-1:0][BalClipW+1:0] dithered,
    input logic   [NumPhases-1:0][ BalIntW-1:0] integ,
    input logic   [NumPhases-1:0][    CurW+1:0] err_before,
    input trim_t  [NumPhases-1:0]               bal_dist_trim,
    input logic   [NumPhases-1:0]               bal_dpwm_cut,
    input logic   [NumPhases-1:0]               bal_prot_limit,
    input logic                                 bal_comp_hold
);

  localparam int unsigned UpdateLength = 30;  // start to the last clock of the sequence
  localparam int unsigned TrimWindow = 32;  // clocks after an update starts
  localparam int unsigned PeriodMin = 64;

  // Flops come up random, so nothing is checked before the first reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // CLOCKS SINCE THE BOUNDARY AND THE START
  int unsigned since_boundary;
  int unsigned since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_boundary <= 1000;
    end else if (tb_period_start) begin
      since_boundary <= 1;
    end else if (since_boundary < 1000) begin
      since_boundary <= since_boundary + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 1000;
    end else if (update_start) begin
      since_start <= 1;
    end else if (since_start < 1000) begin
      since_start <= since_start + 1;
    end
  end

  // TRIMS AGAINST THE INTEGRATORS
  // With the update idle, t[n] = S[n] - round((n + 1) S[N-1] / N) for every
  // active phase, with S the running sum of the dithered xd and the rounding
  // taken here on the exact quotient, and every xd is xi or xi + 1.
  function automatic longint floor_quotient(input longint numerator, input longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if (numerator < 0 && quotient * denominator != numerator) quotient = quotient - 1;
    return quotient;
  endfunction

  function automatic logic trims_consistent(input count_t count,
                                            input logic [NumPhases-1:0][BalClipW+1:0] corr,
                                            input trim_t [NumPhases-1:0] trim);
    longint total;
    longint running_sum;
    longint share;
    total = 0;
    for (int n = 0; n < NumPhases; n++) begin
      if (n < int'(count)) total += longint'($signed(corr[n]));
    end
    running_sum = 0;
    for (int n = 0; n < NumPhases; n++) begin
      if (n < int'(count)) begin
        running_sum += longint'($signed(corr[n]));
        share = floor_quotient(2 * longint'(n + 1) * total + longint'(count), 2 * longint'(count));
        if (running_sum - share != longint'(trim[n])) return 1'b0;
      end
    end
    return count == '0 || trim[count-1] == '0;
  endfunction

  trims_zero_when_off :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   !running |=> bal_dist_trim == '0);

  trims_follow_integrators :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running && update_idle && $past(
      running
  ) && $past(
      update_idle
  ) |-> trims_consistent(
      update_count, dithered, bal_dist_trim
  ));

  for (genvar n = 0; n < NumPhases; n++) begin : g_dither
    dither_adds_zero_or_one :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                     running && update_idle && n < update_count
                     |-> $signed(
        dithered[n]
    ) - $signed(
        correction[n]
    ) inside {0, 1});
  end

  trims_change_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running && $past(
      running
  ) && bal_dist_trim != $past(
      bal_dist_trim
  ) |-> since_start <= TrimWindow);

  // UPDATE FOR EVERY BOUNDARY
  // A boundary starts its update at once if the sequence is free and nothing
  // waits, and otherwise waits. A waiting update starts in the first free
  // clock. A boundary that finds one waiting merges into it.
  update_at_free_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running && tb_period_start && update_free && !update_waiting |-> update_start);

  busy_boundary_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running && tb_period_start && !(update_free && !update_waiting)
                   |=> update_waiting || !running);

  waiting_update_starts_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running && update_waiting && update_free |-> update_start);

  update_only_for_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   update_start |-> running && update_free && (tb_period_start || update_waiting));

  update_length_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running && !update_free |-> since_start < UpdateLength);

  // Two updates back to back end within 62 clocks of the first boundary, so
  // every period of the shortest length finds the unit idle.
  idle_after_shortest_period :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   running && tb_period_start && since_boundary >= PeriodMin
                   |-> update_idle && !update_waiting);

  // SHED PHASES
  // A phase at or above both the N in force and the N of the update keeps
  // its integrator and its previous error.
  logic [NumPhases-1:0] shed;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      shed[n] = count_t'(n) >= tb_count && count_t'(n) >= update_count;
    end
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_shed
    shed_phase_frozen :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running && $past(
        running
    ) && shed[n] && $past(
        shed[n]
    ) |-> $stable(
        integ[n]
    ) && $stable(
        err_before[n]
    ));
  end

  // LIMIT EVENTS
  at_most_one_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(bal_dpwm_cut));

  protection_sees_every_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bal_prot_limit == bal_dpwm_cut);

  compensator_held_with_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) |bal_dpwm_cut |-> bal_comp_hold);

  no_hold_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !switching |=> !bal_comp_hold);

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    event_follows_sample :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bal_dpwm_cut[n] |-> $past(
        iadc_strobe && iadc_valid && iadc_phase == phase_t'(n), 3
    ));

    event_only_active_and_enabled :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bal_dpwm_cut[n] |-> $past(
        limit_enable && switching && count_t'(n) < tb_count
    ));
  end

endmodule

bind wv_bal wv_bal_chk u_bal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .running        (running),
    .switching      (switching),
    .limit_enable   (cfg.limit_enable),
    .tb_period_start(tb_period_start),
    .tb_count       (tb_count),
    .iadc_strobe    (iadc_strobe),
    .iadc_valid     (iadc_valid),
    .iadc_phase     (iadc_phase),
    .update_idle    (state_q == UpdIdle && !trim_write_q),
    .update_free    (sequence_free),
    .update_start   (start),
    .update_waiting (waiting_q),
    .update_count   (count_q),
    .correction     (correction),
    .dithered       (dithered_q),
    .integ          (integ_q),
    .err_before     (err_before_q),
    .bal_dist_trim  (bal_dist_trim),
    .bal_dpwm_cut   (bal_dpwm_cut),
    .bal_prot_limit (bal_prot_limit),
    .bal_comp_hold  (bal_comp_hold)
);
