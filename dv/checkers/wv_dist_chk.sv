// Assertions on the distributor, bound to every wv_dist instance.
module wv_dist_chk
  import wv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   switching,
    input logic                   restart_in,      // restart input of the unit
    input ctok_t                  comb_dist_ctok,
    input residue_t               comb_residue,    // dist_comb_residue
    input plan_t                  dist_dpwm_plan,
    input logic                   running,
    input logic                   forced,          // plan set by a transient event
    input logic                   restart_used,    // stage 9, one clock before the plan
    input fine_t                  sublen,
    input fine_t  [NumPhases-1:0] amount,
    input phase_t                 pointer_used,    // stage 9, one clock before the plan
    input phase_t                 pointer,
    input logic   [ MinTimeW-1:0] min_on,          // as the token found them
    input logic   [ MinTimeW-1:0] min_off,
    input logic   [HighTimeW-1:0] high_time        // cal_dist_high_time
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic                       plan_valid;
  count_t                     count;
  phase_t                     newest;
  fine_t                      min_on_plan;
  fine_t                      min_off_plan;

  // Minimum times of the token, three clocks before its plan
  phase_t                     pointer_used_q;
  logic                       restart;
  logic   [2:0][MinTimeW-1:0] min_on_q;
  logic   [2:0][MinTimeW-1:0] min_off_q;

  always_ff @(posedge clk) begin
    pointer_used_q <= pointer_used;
    restart        <= restart_used;
    min_on_q       <= {min_on_q[1:0], min_on};
    min_off_q      <= {min_off_q[1:0], min_off};
  end

  assign plan_valid   = dist_dpwm_plan.valid;
  assign count        = dist_dpwm_plan.tag.count;
  assign newest       = pointer_used_q;
  assign min_on_plan  = fine_t'({min_on_q[2], FineFracW'(0)});
  assign min_off_plan = fine_t'({min_off_q[2], FineFracW'(0)});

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

  // A fraction of 511 launches on the falling edge only up to this high time
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    high_time <= HighTimeW'(((1 << FineFracW) - 1) << HighFracW));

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

  // PLAN SHAPE
  int unsigned mod_count;

  always_comb begin
    mod_count = 0;
    for (int n = 0; n < NumPhases; n++) begin
      mod_count += int'(dist_dpwm_plan.phase[n].state == PhMod);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) plan_valid |-> mod_count <= 1);

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    phase_plan_t plan;
    logic        on_now;
    logic        is_newest;
    logic        is_last;

    assign plan = dist_dpwm_plan.phase[n];
    assign on_now = plan.state inside {PhOn, PhMod};
    assign is_newest = n == int'(newest);
    assign is_last = position[n] == count - 1'b1;

    // shed and stopped phases
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid |-> (n >= int'(count)) == (plan.state == PhTri));

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && !running |-> plan.state inside {PhOff, PhTri});

    // off edge fields
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state != PhMod && !(forced && plan.state == PhOn)
      |-> plan.off_tick == '0 && !plan.falling && plan.taps == '0);

    // A forced On carries the loop's end as a whole tick, or the falling bit
    // for a full subcycle, never both.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && forced && plan.state == PhOn
      |-> plan.taps == '0 && !(plan.falling && plan.off_tick != '0)
          && fine_t'({plan.off_tick, FineFracW'(0)}) < sublen);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && plan.state == PhMod |->
        plan.off_tick == amount[n][FineW-1:FineFracW] && amount[n] > '0 && amount[n] < sublen);

    // Two-edge rule: a phase turns on only as the newest phase.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && on_now && !is_newest && !forced |-> previous[n] == PhOn);

    // newest pulse at least min on, or skipped
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && is_newest && plan.state == PhMod && previous[n] != PhOn |->
        amount[n] >= min_on_plan);

    // newest phase off long enough since its last off edge
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && is_newest && on_now && previous[n] == PhMod
        |-> previous_last[n]);

    // last position leaves min off before the next slot
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && is_last && plan.state == PhMod |->
        amount[n] <= sublen - min_off_plan);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && !forced && is_last |-> plan.state != PhOn);

    // forced plans have no off edge inside the subcycle
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      plan_valid && running && forced |-> plan.state != PhMod);
  end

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
    .high_time     (cal_dist_high_time)
);
