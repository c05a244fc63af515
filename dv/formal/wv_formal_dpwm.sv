// Proof harness of the output stage and the timebase, with the plan stream as a free input.
module wv_formal_dpwm
  import wv_pkg::*;
#(
    parameter int unsigned Period = 19
) (
    input phase_plan_t [         2:0] plan_in,         // content of the next plan
    input logic                       next_three_in,   // N of the next period is 3
    input logic                       count_three_in,  // manager N while stopped is 3
    input logic                       arm_full_in,
    input logic                       enable_in,
    input logic                       regulate_in,     // soft start ends
    input logic                       prot_stop_in,
    input logic                       prot_block_in,
    input logic                       force_on_in,
    input logic                       force_off_in,
    input logic                       restart_in,
    input logic        [         2:0] cut_in,
    input logic        [MinTimeW-1:0] min_on_in,
    input logic        [MinTimeW-1:0] min_off_in,
    input logic        [         3:0] lead_base_in,
    input logic                       clk
);

  localparam count_t Populated = count_t'(3);
  localparam int unsigned PlanDelay = 3;  // clocks from a token at the distributor to its plan

  `include "wv_grid.svh"

  // RESET
  // The output stage is reset in the first clock. The timebase starts
  // stopped with its start table built, as in the pin harness.
  logic first = 1'b1;
  logic second = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first  <= 1'b0;
    second <= first;
  end

  assign rst_n = !first;

  // CONFIGURATION
  localparam tick_t Shortest = shortest_subcycle(Period, 2, 3);

  logic [MinTimeW-1:0] min_on_q;
  logic [MinTimeW-1:0] min_off_q;
  logic [         3:0] lead_q;  // ticks from a token to its subcycle start

  always_ff @(posedge clk) begin
    min_on_q  <= min_on_in;
    min_off_q <= min_off_in;
    lead_q    <= lead_base_in;
  end

  always_comb begin
    assume (min_on_q >= MinTimeW'(3) && min_off_q >= MinTimeW'(3));
    assume (tick_t'(min_on_q) + tick_t'(min_off_q) <= Shortest);
    assume (lead_q >= 4'd4 && tick_t'(lead_q) <= Shortest + tick_t'(3));
    if (!first) begin
      assume (min_on_in == min_on_q && min_off_in == min_off_q && lead_base_in == lead_q);
    end
  end

  cfg_t cfg;

  always_comb begin
    cfg           = '0;
    cfg.enable    = 1'b1;
    cfg.populated = Populated;
    cfg.count     = count_t'(2);
    cfg.period    = tick_t'(Period);
    cfg.min_on    = min_on_q;
    cfg.min_off   = min_off_q;
  end

  // CONTROL INPUTS
  // The same interface rules as in the pin harness. Every input comes from
  // a rising-edge flop.
  logic                                    enable_q;
  logic                                    prot_stop_q;
  logic                                    prot_block_q;
  logic                                    switching_q;
  logic                                    force_on_q;
  logic                                    force_off_q;
  logic                                    force_on_before_q;
  logic                                    restart_q;
  logic   [  NumPhases-1:0]                cut_q;
  logic                                    run;
  logic                                    switch_enable;

  tick_t                                   tb_tick;
  phase_t                                  tb_subcycle;
  logic                                    tb_sub_start;
  logic                                    tb_period_start;
  count_t                                  tb_count;
  count_t [CountCopies-1:0]                tb_count_copy;
  count_t                                  tb_count_next;
  tick_t  [  NumPhases-1:0][NumPhases-1:0] tb_starts;
  logic                                    tb_ready;
  logic                                    tb_apply_done;
  tick_t                                   tb_period;
  logic                                    running;

  assign switch_enable = enable_q && !prot_stop_q;
  assign run = switch_enable && tb_ready;
  assign running = u_timebase.running_q;

  always_ff @(posedge clk) begin
    if (first) begin
      enable_q          <= 1'b0;
      prot_stop_q       <= 1'b0;
      prot_block_q      <= 1'b0;
      switching_q       <= 1'b0;
      force_on_q        <= 1'b0;
      force_off_q       <= 1'b0;
      force_on_before_q <= 1'b0;
      restart_q         <= 1'b0;
      cut_q             <= '0;
    end else begin
      enable_q <= enable_in && !second && tb_ready;
      prot_stop_q <= prot_stop_in;
      prot_block_q <= prot_stop_in && prot_block_in;
      switching_q <= run && (switching_q || regulate_in);
      force_on_q <= force_on_in && !force_off_in && switching_q;
      force_off_q <= force_off_in && !force_on_in && switching_q;
      force_on_before_q <= force_on_q;
      restart_q         <= restart_in && force_on_q && !force_on_before_q && switching_q && running
                           && tb_count < Populated;
      cut_q <= {5'd0, cut_in};
    end
  end

  // TIMEBASE
  logic   arm;
  count_t arm_count;
  count_t manager_count;

  assign manager_count = count_three_in ? count_t'(3) : count_t'(2);

  wv_timebase u_timebase (
      .clk                   (clk),
      .rst_n                 (1'b1),
      .enable                (switch_enable),
      .period                (tick_t'(Period)),
      .count                 (manager_count),
      .sense_tb_apply_arm    (arm),
      .sense_tb_apply_count  (arm_count),
      .sense_tb_apply_full   (arm_full_in),
      .phase_tb_restart      (restart_q),
      .phase_tb_restart_count(Populated),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count),
      .tb_count_copy         (tb_count_copy),
      .tb_count_next         (tb_count_next),
      .tb_row_next           (),
      .tb_starts             (tb_starts),
      .tb_ready              (tb_ready),
      .tb_apply_done         (tb_apply_done),
      .tb_period             (tb_period)
  );

  always_comb begin
    if (first) begin
      assume (!enable_q && !prot_stop_q && !switching_q && !restart_q);
      assume (!running && tb_tick == '0 && tb_subcycle == '0);
      assume (!tb_sub_start && !tb_period_start && !tb_apply_done);
      assume (u_timebase.table_valid_q && u_timebase.table_state_q == 2'd0);
      assume (u_timebase.table_period_q == tick_t'(Period));
      assume (start_table_exact(Period, tb_starts));
      assume (tb_count inside {2, 3} && tb_count_next == tb_count);
      for (int i = 0; i < CountCopies; i++) assume (tb_count_copy[i] == tb_count);
      assume (!u_timebase.armed_q);
    end
  end

  // TOKENS
  // Tokens are timed and tagged by the token model shared with the pin
  // harness (wv_formal_tokens). A token stands for the one in the
  // distributor's first stage, so its plan follows PlanDelay clocks later.
  logic       token;
  count_t     token_count;
  phase_t     token_subcycle;
  tick_t      token_sublen;
  period_id_t token_period;
  logic       epoch_q;

  wv_formal_tokens #(
      .Period   (Period),
      .Populated(Populated)
  ) u_tokens (
      .clk            (clk),
      .first          (first),
      .running        (running),
      .restart        (restart_q),
      .tb_tick        (tb_tick),
      .tb_count       (tb_count),
      .tb_period_start(tb_period_start),
      .lead           (lead_q),
      .next_three     (next_three_in),
      .token          (token),
      .token_count    (token_count),
      .token_subcycle (token_subcycle),
      .token_sublen   (token_sublen),
      .token_period   (token_period),
      .epoch          (epoch_q),
      .arm            (arm),
      .arm_count      (arm_count)
  );

  // DISTRIBUTOR PIPELINE
  // What the distributor knows of a token: its tag, the epoch, whether it
  // takes a restart, switching and the force levels in its first clock.
  // The first token of a new epoch restarts the distributor, and so does
  // every clock with switching low, as in wv_dist.
  typedef struct packed {
    logic valid;
    logic epoch;
    count_t count;
    phase_t subcycle;
    tick_t sublen;
    period_id_t period;
    logic restart;
    logic running;
    logic forced;
    logic force_on;
  } token_t;

  token_t                 entry_q;  // the token in the distributor's first stage
  token_t [PlanDelay-1:0] line_q;
  token_t                 planned;
  logic                   token_epoch_q;
  logic                   dist_restart_q;  // restart input of wv_dist, one clock before
  logic                   restart_pending_q;
  logic                   restart_now;

  assign restart_now = restart_pending_q || dist_restart_q || !switching_q;

  always_ff @(posedge clk) begin
    if (first) begin
      entry_q           <= '0;
      token_epoch_q     <= 1'b0;
      dist_restart_q    <= 1'b0;
      restart_pending_q <= 1'b0;
    end else begin
      if (token) token_epoch_q <= epoch_q;
      dist_restart_q    <= token && epoch_q != token_epoch_q;
      restart_pending_q <= entry_q.valid ? 1'b0 : restart_now;
      entry_q.valid     <= token;
      entry_q.epoch     <= epoch_q;
      entry_q.count     <= token_count;
      entry_q.subcycle  <= token_subcycle;
      entry_q.sublen    <= token_sublen;
      entry_q.period    <= token_period;
    end
  end

  token_t entry;

  always_comb begin
    entry          = entry_q;
    entry.restart  = restart_now;
    entry.running  = switching_q;
    entry.forced   = force_on_q || force_off_q;
    entry.force_on = force_on_q;
  end

  always_ff @(posedge clk) begin
    if (first) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[PlanDelay-2:0], entry};
    end
  end

  assign planned = line_q[PlanDelay-1];

  // PLAN
  // Tag and timing come from the token. Content is free, within the plan
  // properties below. Plans of tokens from before a restart never reach
  // the output stage.
  plan_t dist_dpwm_plan;
  plan_t dist_dpwm_plan_kept;
  logic  dist_dpwm_forced;

  always_comb begin
    dist_dpwm_plan               = '0;
    dist_dpwm_plan.valid         = planned.valid;
    dist_dpwm_plan.tag.sample_ok = 1'b1;
    dist_dpwm_plan.tag.count     = planned.count;
    dist_dpwm_plan.tag.bank      = phase_t'(planned.count - 1'b1);
    dist_dpwm_plan.tag.subcycle  = planned.subcycle;
    dist_dpwm_plan.tag.sublen    = planned.sublen;
    dist_dpwm_plan.tag.epoch     = planned.epoch;
    dist_dpwm_plan.tag.period    = planned.period;
    for (int n = 0; n < 3; n++) dist_dpwm_plan.phase[n] = plan_in[n];
    for (int n = 3; n < NumPhases; n++) dist_dpwm_plan.phase[n].state = PhTri;
    dist_dpwm_forced = planned.valid && planned.forced;
    dist_dpwm_plan_kept = dist_dpwm_plan;
    dist_dpwm_plan_kept.valid = planned.valid && planned.epoch == epoch_q;
  end

  // PLAN PROPERTIES
  // The assumptions are the plan properties that the distributor proof
  // asserts (wv_dist_edge_chk), restated in whole ticks. A Mod amount of
  // off_tick ticks and a fraction meets every bound in ticks that the amount
  // meets in fine LSB, so the tick form admits every plan the distributor
  // can send. A stopped token plans every phase Off or Tri.
  localparam int unsigned TimeW = 8;
  localparam logic [TimeW-1:0] TimeMax = '1;

  typedef logic [TimeW-1:0] time_t;

  function automatic time_t add_time(input time_t a, input time_t b);
    return (a > TimeMax - b) ? TimeMax : a + b;
  endfunction

  logic               plan_valid;
  logic               fresh;
  logic               loop_plan;
  time_t              sublen;
  count_t             count;
  logic               previous_valid_q;
  count_t             previous_count_q;
  phase_t             previous_subcycle_q;
  logic               grid_next;
  logic               count_change;
  phase_t             pointer_q;
  phase_t             newest;
  logic               newest_skipped;
  phase_state_e [2:0] state_q;
  phase_state_e [2:0] previous;

  assign plan_valid = planned.valid;
  assign fresh = planned.restart || !planned.running || planned.forced;
  assign loop_plan = plan_valid && planned.running && !planned.forced;
  assign sublen = time_t'(planned.sublen);
  assign count = planned.count;
  assign count_change = count != previous_count_q;
  assign grid_next = previous_valid_q
                   && (count_change
                       ? planned.subcycle == '0
                         && count_t'(previous_subcycle_q) + 1'b1 == previous_count_q
                       : count_t'(planned.subcycle)
                         == ((count_t'(previous_subcycle_q) + 1'b1 == count)
                             ? '0 : count_t'(previous_subcycle_q) + 1'b1));

  always_comb begin
    for (int n = 0; n < 3; n++) previous[n] = fresh ? PhOff : state_q[n];
  end

  assign newest = (planned.restart || count_t'(pointer_q) >= count) ? '0 : pointer_q;
  assign newest_skipped = previous[newest] != PhOn && plan_in[newest].state == PhOff;

  always_ff @(posedge clk) begin
    if (first) begin
      previous_valid_q    <= 1'b0;
      previous_count_q    <= '0;
      previous_subcycle_q <= '0;
      state_q             <= {3{PhOff}};
      pointer_q           <= '0;
    end else if (plan_valid) begin
      previous_valid_q    <= loop_plan;
      previous_count_q    <= count;
      previous_subcycle_q <= planned.subcycle;
      for (int n = 0; n < 3; n++) state_q[n] <= planned.running ? plan_in[n].state : PhOff;
      if (!planned.running) begin
        pointer_q <= '0;
      end else if (newest_skipped && !planned.forced) begin
        pointer_q <= newest;
      end else begin
        pointer_q <= (count_t'(newest) + 1'b1 == count) ? '0 : newest + 1'b1;
      end
    end
  end

  for (genvar n = 0; n < 3; n++) begin : g_plan
    time_t high_q;
    time_t low_q;
    logic low_known_q;
    time_t since_on_q;
    logic same_grid_q;

    phase_state_e state;
    logic high_before;
    logic high_now;
    logic on_edge;
    logic off_at_start;
    logic off_inside;
    time_t pulse;

    assign state = plan_in[n].state;
    assign high_before = previous[n] == PhOn;
    assign high_now = state inside {PhOn, PhMod};
    assign on_edge = high_now && !high_before;
    assign off_at_start = !high_now && high_before;
    assign off_inside = state == PhMod;
    assign pulse = off_inside ? add_time(
        high_before ? high_q : '0, time_t'(plan_in[n].off_tick)
    ) : high_q;

    always_comb begin
      if (plan_valid && !first) begin
        if (!planned.running) begin
          plan_stopped_low : assume (state inside {PhOff, PhTri});
        end
        if (loop_plan) begin
          plan_slot : assume (!on_edge || n == int'(newest));
          plan_min_on_time : assume (!(off_inside || off_at_start) || pulse >= time_t'(min_on_q));
          plan_min_off_time :
          assume (!on_edge || !low_known_q || fresh || low_q >= time_t'(min_off_q));
          plan_period :
          assume (!on_edge || !same_grid_q || fresh || !grid_next || since_on_q >= time_t'(Period));
          plan_off_edge_inside : assume (!off_inside || time_t'(plan_in[n].off_tick) < sublen);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (first) begin
        high_q      <= '0;
        low_q       <= '0;
        low_known_q <= 1'b0;
        since_on_q  <= '0;
        same_grid_q <= 1'b0;
      end else if (plan_valid) begin
        if (on_edge) begin
          high_q <= off_inside ? time_t'(plan_in[n].off_tick) : sublen;
        end else if (state == PhOn) begin
          high_q <= add_time(high_q, sublen);
        end

        if (off_inside) begin
          low_q <= sublen - time_t'(plan_in[n].off_tick);
        end else if (!high_now) begin
          low_q <= (off_at_start || fresh) ? sublen : add_time(low_q, sublen);
        end
        low_known_q <= !fresh && (low_known_q || off_inside || off_at_start);

        if (on_edge) begin
          since_on_q  <= sublen;
          same_grid_q <= !fresh;
        end else begin
          since_on_q  <= add_time(since_on_q, sublen);
          same_grid_q <= same_grid_q && !fresh && grid_next;
        end
      end
    end
  end

  // DPWM
  edge_t [NumPhases-1:0]           dpwm_sense_pending;
  edge_t [NumPhases-1:0]           dpwm_sense_active;
  tick_t [NumPhases-1:0]           dpwm_sense_last_ontime;
  logic                            dpwm_edge_write;
  logic  [NumPhases-1:0]           dpwm_sense_on_edge;
  logic                            dpwm_rst_safe;
  logic                            dpwm_prot_safe;
  logic  [         15:0]           dpwm_guard_corrections;
  logic  [         15:0]           dpwm_late_plans;
  logic  [NumPhases-1:0]           dpwm_dist_high;
  logic  [NumPhases-1:0]           pwm;
  logic  [NumPhases-1:0]           pwm_oe;
  logic  [NumPhases-1:0]           stage_en;
  logic  [NumPhases-1:0][TapW-1:0] fine_code;

  wv_dpwm u_dpwm (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .switching             (switching_q),
      .rst_req               (1'b0),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count_copy[CopyDpwm]),
      .tb_apply_done         (tb_apply_done),
      .dist_dpwm_plan        (dist_dpwm_plan_kept),
      .dist_dpwm_forced      (dist_dpwm_forced),
      .bal_dpwm_cut          (cut_q),
      .nlt_dpwm_force_on     (force_on_q),
      .nlt_dpwm_force_off    (force_off_q),
      .phase_dpwm_diode      (1'b0),
      .phase_dpwm_restart    (restart_q),
      .prot_dpwm_stop        (prot_stop_q),
      .prot_dpwm_low         (1'b0),
      .prot_dpwm_block       (prot_block_q),
      .dpwm_sense_pending    (dpwm_sense_pending),
      .dpwm_sense_active     (dpwm_sense_active),
      .dpwm_sense_last_ontime(dpwm_sense_last_ontime),
      .dpwm_sense_last_shaped(),
      .dpwm_edge_write       (dpwm_edge_write),
      .dpwm_sense_on_edge    (dpwm_sense_on_edge),
      .dpwm_rst_safe         (dpwm_rst_safe),
      .dpwm_prot_safe        (dpwm_prot_safe),
      .dpwm_guard_corrections(dpwm_guard_corrections),
      .dpwm_late_plans       (dpwm_late_plans),
      .dpwm_dist_high        (dpwm_dist_high),
      .pwm                   (pwm),
      .pwm_oe                (pwm_oe),
      .stage_en              (stage_en),
      .fine_code             (fine_code)
  );

  // PIN PROPERTIES
  wv_pins_chk u_pins_chk (
      .clk              (clk),
      .core_rst_n       (rst_n),
      .rst_req          (1'b0),
      .cfg_min_on       (cfg.min_on),
      .cfg_min_off      (cfg.min_off),
      .cfg_populated    (cfg.populated),
      .switching        (switching_q),
      .tb_period        (tb_period),
      .tb_count         (tb_count_copy[CopyDpwm]),
      .tb_sub_start     (tb_sub_start),
      .tb_period_start  (tb_period_start),
      .tb_apply_done    (tb_apply_done),
      .restart          (restart_q),
      .diode            (1'b0),
      .force_on         (force_on_q),
      .force_off        (force_off_q),
      .cut              (cut_q),
      .prot_stop        (prot_stop_q),
      .prot_low         (1'b0),
      .prot_block       (prot_block_q),
      .active           (dpwm_sense_active),
      .guard_corrections(dpwm_guard_corrections),
      .pwm              (pwm),
      .pwm_oe           (pwm_oe),
      .fine_code        (fine_code)
  );

  // The guard count saturates after 65,535 corrections, and the pin checker
  // then no longer sees a delayed edge excused. The proof stops short of it.
  always_comb assume (u_dpwm.guard_count_q != '1);

  // HELPER INVARIANTS
  // The grid of the timebase, the configuration copies and the reset
  // clocks, each proved like the pin properties.
  logic settled;  // past the reset clocks

  assign settled = !first && !second;

  always_comb begin
    if (!first) begin
      assert (u_pins_chk.started);
      assert (!second || !switching_q);
    end
    // the clock after reset
    if (!first && second) begin
      assert (u_pins_chk.line_q == '0 && u_pins_chk.guard_q == '0);
      assert (u_dpwm.dpwm_guard_corrections == '0);
      assert (!enable_q && !running && !restart_q && !force_on_q && !force_off_q);
      assert (!entry_q.valid && line_q == '0);
    end
    if (settled) begin
      assert (u_dpwm.min_on_q == min_on_q && u_dpwm.min_off_q == min_off_q);
      assert (u_dpwm.populated_q == Populated && u_dpwm.period_q == tick_t'(Period));
      assert (u_pins_chk.min_on_q == min_on_q && u_pins_chk.min_off_q == min_off_q);
      // a line entry is either the reset value or a decision clock
      for (int i = 0; i < 3; i++) begin
        if (u_pins_chk.line_q[i] != '0) begin
          assert (u_pins_chk.line_q[i].min_on == min_on_q);
          assert (u_pins_chk.line_q[i].min_off == min_off_q);
          assert (u_pins_chk.line_q[i].period == tick_t'(Period));
        end
      end
    end
    // grid of the timebase, as its own proof establishes it
    if (!first) begin
      assert (tb_count inside {2, 3} && u_tokens.next_count_q inside {2, 3});
      for (int i = 0; i < CountCopies; i++) assert (tb_count_copy[i] == tb_count);
      assert (!u_timebase.armed_q || u_timebase.armed_count_q inside {2, 3});
      assert (running || (tb_tick == '0 && tb_subcycle == '0 && !tb_sub_start && !tb_period_start));
      if (running) begin
        assert (tb_tick < tick_t'(Period) && count_t'(tb_subcycle) < tb_count);
        assert (tb_tick >= subcycle_start(Period, tb_count, tb_subcycle));
        assert (count_t'(tb_subcycle) + 1'b1 == tb_count || tb_tick < subcycle_start(
            Period, tb_count, tb_subcycle + 1
        ));
        assert (tb_sub_start == (tb_tick == subcycle_start(Period, tb_count, tb_subcycle)));
        assert (tb_period_start == (tb_tick == '0));
      end
      assert (running || !enable_q || !tb_ready || !u_timebase.running_q);
      assert (!switching_q || running);
      assert (u_pins_chk.guard_q == u_dpwm.guard_count_q);
      assert (u_tokens.period_count_q == u_dpwm.number_q);
    end

    // the start table stays built for the period
    assert (u_timebase.table_valid_q && u_timebase.table_state_q == 2'd0);
    assert (u_timebase.table_period_q == tick_t'(Period));
    assert (start_table_exact(Period, tb_starts));
    assert (tb_ready);
  end

  // STAGE HELPERS
  // Each populated stage against its launch flop and the pin checker. The
  // pin follows the stage state by two clocks, so every relation is stated
  // against the age of the latest edge decision. Only the induction of the
  // guard rules needs them, and they slow the bounded runs down.
  localparam logic [1:0] StageTri = 2'd0;
  localparam logic [1:0] StageLow = 2'd1;
  localparam logic [1:0] StageHigh = 2'd2;
  localparam tick_t AgeMax = '1;

`ifdef PINS_GUARDS
  for (genvar n = 0; n < 3; n++) begin : g_hold
    logic  [     1:0] state;
    tick_t            age;
    tick_t            since_on;
    tick_t            ontime;
    logic             fine_off;
    logic             on_late;
    logic  [TapW-1:0] code;
    logic  [     1:0] code_hold;
    logic             launch;
    logic  [TapW-1:0] on_code;
    logic             high_before;  // pin high in the clock before
    logic             tri_q;  // tri-stated in the clock before
    logic             tri_before_q;  // and in the clock before that
    tick_t            age_at_on_q;  // age when the latest on edge was decided
    tick_t            since_at_on_q;  // since_on at that decision

    assign state     = u_dpwm.g_stage[n].u_stage.state_q;
    assign age       = u_dpwm.g_stage[n].u_stage.age_q;
    assign since_on  = u_dpwm.g_stage[n].u_stage.since_on_q;
    assign ontime    = u_dpwm.g_stage[n].u_stage.last_ontime_q;
    assign fine_off  = u_dpwm.g_stage[n].u_stage.fine_off_q;
    assign on_late   = u_dpwm.g_stage[n].u_stage.on_late_q;
    assign code      = u_dpwm.g_stage[n].u_stage.code_q;
    assign code_hold = u_dpwm.g_stage[n].u_stage.code_hold_q;
    assign launch    = u_dpwm.g_stage[n].u_stage.u_edge_cell.launch_q;
    assign on_code   = on_late ? LateCode : '0;

    assign high_before = (state == StageHigh && age >= tick_t'(3))
                         || (state == StageLow && age <= tick_t'(2));

    always_ff @(posedge clk) begin
      if (first) begin
        tri_q         <= 1'b1;
        tri_before_q  <= 1'b1;
        age_at_on_q   <= AgeMax;
        since_at_on_q <= AgeMax;
      end else begin
        tri_q        <= state == StageTri;
        tri_before_q <= tri_q;
        if (u_dpwm.g_stage[n].u_stage.on_event) begin
          age_at_on_q   <= age;
          since_at_on_q <= since_on;
        end
      end
    end

    always_comb begin
      if (!first) begin
        // stage and launch flop
        assert (state != 2'd3 && age != '0);
        if (u_dpwm.g_stage[n].u_stage.on_request_q) assert (state != StageHigh);
        assert (launch == ((state == StageHigh && age != tick_t'(1))
                           || (state == StageLow && age == tick_t'(1))));
        if (state == StageTri) assert (age >= tick_t'(3));
        if (state == StageHigh) assert (since_on == age);
        if (state != StageHigh) assert (since_on >= tick_t'(3));

        // edge ages and codes at the decision
        if (state == StageHigh && age <= tick_t'(2)) begin
          assert (settled && 32'(age_at_on_q) >= 32'(min_off_q) + 32'(fine_off && !on_late));
          assert (since_at_on_q >= tick_t'(3));
          assert (code == on_code && 32'(code_hold) == 3 - 32'(age));
        end
        if (state == StageLow && age <= tick_t'(2)) begin
          assert (settled && 32'(ontime) >= 32'(min_on_q) + 32'(on_late && code != LateCode));
          assert ((code != '0) == fine_off && 32'(code_hold) == 3 - 32'(age));
        end

        // pin checker pulse counts
        assert (u_pins_chk.g_phase[n].last_q == high_before);
        if (state == StageHigh && age >= tick_t'(3)) begin
          if (age != AgeMax) assert (32'(u_pins_chk.g_phase[n].high_q) == 32'(age) - 2);
          else assert (32'(u_pins_chk.g_phase[n].high_q) >= 32'(AgeMax) - 2);
        end
        if (state == StageLow && age <= tick_t'(2)) begin
          if (ontime != AgeMax) begin
            assert (32'(u_pins_chk.g_phase[n].high_q) + 2 == 32'(ontime) + 32'(age));
          end else begin
            assert (32'(u_pins_chk.g_phase[n].high_q) + 2 >= 32'(ontime) + 32'(age));
          end
        end
        if (state != StageHigh && age >= tick_t'(3)) begin
          if (age != AgeMax) assert (32'(u_pins_chk.g_phase[n].low_q) == 32'(age) - 2);
          else assert (32'(u_pins_chk.g_phase[n].low_q) >= 32'(AgeMax) - 2);
          assert ((u_pins_chk.g_phase[n].off_code_q != '0) == fine_off);
        end
        if (state == StageHigh && age <= tick_t'(2)) begin
          if (age_at_on_q != AgeMax) begin
            assert (32'(u_pins_chk.g_phase[n].low_q) + 2 == 32'(age_at_on_q) + 32'(age));
          end else begin
            assert (32'(u_pins_chk.g_phase[n].low_q) + 2 >= 32'(age_at_on_q) + 32'(age));
          end
          assert ((u_pins_chk.g_phase[n].off_code_q != '0) == fine_off);
        end
        if (!(state == StageHigh && age <= tick_t'(2))) begin
          assert (u_pins_chk.g_phase[n].on_code_q == on_code);
        end
        if (since_on >= tick_t'(3) && since_on != AgeMax) begin
          assert (32'(u_pins_chk.g_phase[n].since_rise_q) + 3 == 32'(since_on));
        end
        if (since_on == AgeMax) begin
          assert (32'(u_pins_chk.g_phase[n].since_rise_q) + 3 >= 32'(AgeMax));
        end
        if (since_on < tick_t'(3) && since_at_on_q != AgeMax) begin
          assert (32'(u_pins_chk.g_phase[n].since_rise_q) + 3 == 32'(since_at_on_q) + 32'(since_on));
        end
        if (since_on < tick_t'(3) && since_at_on_q == AgeMax) begin
          assert (32'(u_pins_chk.g_phase[n].since_rise_q) + 3 >= 32'(AgeMax) + 32'(since_on));
        end

        // output enable
        assert (u_dpwm.g_stage[n].u_stage.oe_q == !tri_q);
        assert (u_pins_chk.g_phase[n].oe_q == !tri_before_q);
        if (state == StageLow) assert (!tri_q && !tri_before_q);
        if (state == StageHigh && age >= tick_t'(2)) assert (!tri_q);
        if (state == StageHigh && age >= tick_t'(3)) assert (!tri_before_q);
        if (state == StageTri && !tri_q) begin
          assert (32'(age) >= 32'(min_off_q) + 32'(fine_off) + 1);
          if (u_pins_chk.line_q[0].free_run) assert (32'(since_on) >= Period + 1);
        end
        if (state == StageTri && tri_q && !tri_before_q) begin
          assert (32'(age) >= 32'(min_off_q) + 32'(fine_off) + 2);
          if (u_pins_chk.line_q[1].free_run) assert (32'(since_on) >= Period + 2);
        end
        if (state == StageHigh && age == tick_t'(1) && tri_q && !tri_before_q) begin
          assert (32'(age_at_on_q) >= 32'(min_off_q) + 32'(fine_off) + 1);
          if (u_pins_chk.line_q[1].free_run) assert (32'(since_at_on_q) >= Period + 1);
        end

        // a decided on edge saw no stop
        if (state == StageHigh && age == tick_t'(1)) assert (!u_pins_chk.line_q[0].stopped);
        if (state == StageHigh && age == tick_t'(2)) assert (!u_pins_chk.line_q[1].stopped);
      end
    end
  end

`endif

  // Unpopulated phases stay tri-stated and low
  for (genvar n = 3; n < NumPhases; n++) begin : g_unpopulated
    always_comb begin
      if (!first) begin
        assert (u_dpwm.g_stage[n].u_stage.state_q == StageTri);
        assert (!u_dpwm.g_stage[n].u_stage.u_edge_cell.launch_q);
        assert (!u_dpwm.g_stage[n].u_stage.on_request_q);
        assert (!u_dpwm.g_stage[n].u_stage.oe_q && u_dpwm.g_stage[n].u_stage.code_q == '0);
        assert (!pwm_oe[n] && !pwm[n] && fine_code[n] == '0);
        assert (!u_pins_chk.g_phase[n].oe_q && !u_pins_chk.g_phase[n].last_q);
      end
    end
  end

`ifdef DPWM_COVER
  // REACH
  // The plan properties leave room for pulses at every phase, so the proof
  // is not won by an empty plan stream.
  always @(posedge clk) begin
    if (!first) begin
      cover (u_pins_chk.rise[0] && u_pins_chk.pin_d.quiet);
      cover (u_pins_chk.rise[1] && u_pins_chk.pin_d.quiet);
      cover (u_pins_chk.rise[2] && u_pins_chk.pin_d.quiet);
      cover (u_pins_chk.rise[0] && fine_code[0] == LateCode);
    end
  end
`endif

endmodule
