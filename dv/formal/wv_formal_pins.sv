// Proof harness of the distributor, the DPWM and the timebase at the phase pins.
module wv_formal_pins
  import wv_pkg::*;
#(
    parameter int unsigned Period = 19
) (
    input logic                   lead_in,         // lengthen the lead by one tick
    input ontime_t                command_in,      // comb output y of a token
    input trim_t   [         2:0] trim_in,
    input logic                   next_three_in,   // N of the next period is 3
    input logic                   count_three_in,  // manager N while stopped is 3
    input logic                   arm_full_in,
    input logic                   enable_in,
    input logic                   regulate_in,     // soft start ends
    input logic                   prot_stop_in,
    input logic                   prot_block_in,
    input logic                   force_on_in,
    input logic                   force_off_in,
    input logic                   restart_in,
    input logic    [         2:0] cut_in,
    input logic    [MinTimeW-1:0] min_on_in,
    input logic    [MinTimeW-1:0] min_off_in,
    input logic                   clk,
    input logic    [         3:0] lead_base_in
);

  localparam count_t Populated = count_t'(3);

  `include "wv_grid.svh"

  // START TABLE
  // Each solver step is one clock. The random run builds the start table
  // after reset.
`ifdef WV_PINS_RANDOM
  localparam logic TableBuilt = 1'b0;
`else
  localparam logic TableBuilt = 1'b1;
`endif

  // RESET
  // The core reset is low in the first clock. The timebase is not reset:
  // it starts stopped with its start table built (the timebase proof shows
  // the table exact once ready), because the build takes about 340 clocks.
  logic first = 1'b1;
  logic second = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first  <= 1'b0;
    second <= first;
  end

  assign rst_n = !first;

  // CONFIGURATION
  // min on and min off are constants of at least 3 ticks that fit in every
  // subcycle, and the lead keeps every plan inside the queue bounds.
  localparam tick_t Shortest = shortest_subcycle(Period, 2, 3);

  logic [MinTimeW-1:0] min_on_q;
  logic [MinTimeW-1:0] min_off_q;
  logic [         3:0] lead_q;  // ticks from a token at the distributor to its subcycle start

  always_ff @(posedge clk) begin
    min_on_q  <= min_on_in;
    min_off_q <= min_off_in;
    lead_q    <= lead_base_in;
  end

  always_comb begin
    if (!first || TableBuilt) begin
      assume (min_on_q >= MinTimeW'(3) && min_off_q >= MinTimeW'(3));
      assume (tick_t'(min_on_q) + tick_t'(min_off_q) <= Shortest);
      assume (lead_q >= 4'd4 && tick_t'(lead_q) <= Shortest + tick_t'(3));
    end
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
    cfg.scale     = ScaleW'(42 << 10);
  end

  // CONTROL INPUTS
  // Every input that other units drive comes from a rising-edge flop.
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

  // An event starts and lasts only while switching, and the immediate add
  // restarts the grid in the clock after the first clock of an undershoot
  // event, while N is below the populated count.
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
      .rst_n                 (TableBuilt || rst_n),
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

  // Stopped with the table of this period built, as after reset and the build
  always_comb begin
    if (first && TableBuilt) begin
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

  // COMB STAGE
  // The comb adds the residue it reads in the clock before the token reaches
  // the distributor, or zero with run low, and the first token of a new
  // epoch restarts it.
  ctok_t    comb_dist_ctok;
  residue_t dist_comb_residue;
  residue_t comb_residue;  // the residue the comb adds
  logic     token_epoch_q;
  logic     dist_restart;

  assign dist_restart = token && epoch_q != token_epoch_q;
  assign comb_residue = run ? dist_comb_residue : '0;

  always_ff @(posedge clk) begin
    if (first) begin
      comb_dist_ctok <= '0;
      token_epoch_q  <= 1'b0;
    end else begin
      if (token) token_epoch_q <= epoch_q;
      comb_dist_ctok.valid <= token;
      comb_dist_ctok.tag <= '0;
      comb_dist_ctok.tag.sample_ok <= 1'b1;
      comb_dist_ctok.tag.count <= token_count;
      comb_dist_ctok.tag.bank <= phase_t'(token_count - 1'b1);
      comb_dist_ctok.tag.subcycle <= token_subcycle;
      comb_dist_ctok.tag.sublen <= token_sublen;
      comb_dist_ctok.tag.epoch <= epoch_q;
      comb_dist_ctok.tag.period <= token_period;
      comb_dist_ctok.command <= cmd_t'(command_in) + cmd_t'(comb_residue);
    end
  end

  always_comb begin
    if (token)
      assume (command_in <= ontime_t'({tick_t'(Period) - tick_t'(min_off_q), FineFracW'(0)}));
  end

  // DISTRIBUTOR
  trim_t [NumPhases-1:0] trim;
  plan_t                 dist_dpwm_plan;
  plan_t                 dist_dpwm_plan_kept;
  logic                  dist_dpwm_forced;
  logic                  dist_comp_saturated;
  logic                  dist_residue_error;
  logic  [         15:0] dist_residue_errors;
  logic  [NumPhases-1:0] dpwm_dist_high;

  assign trim = {{5{trim_t'(0)}}, trim_in};

  wv_dist u_dist (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .switching          (switching_q),
      .restart            (dist_restart),
      .comb_dist_ctok     (comb_dist_ctok),
      .bal_dist_trim      (trim),
      .nlt_dist_force_on  (force_on_q),
      .nlt_dist_force_off (force_off_q),
      .dpwm_dist_high     (dpwm_dist_high),
      .cal_dist_scale     (ScaleW'(42 << 10)),
      .cal_dist_track     (1'b0),
      .dist_dpwm_plan     (dist_dpwm_plan),
      .dist_dpwm_forced   (dist_dpwm_forced),
      .dist_comb_residue  (dist_comb_residue),
      .dist_comp_saturated(dist_comp_saturated),
      .dist_residue_error (dist_residue_error),
      .dist_residue_errors(dist_residue_errors)
  );

  // Plans of tokens requested before a restart never reach the output stage
  always_comb begin
    dist_dpwm_plan_kept       = dist_dpwm_plan;
    dist_dpwm_plan_kept.valid = dist_dpwm_plan.valid && dist_dpwm_plan.tag.epoch == epoch_q;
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

  // RESIDUE CONSERVATION
  // For every unforced token that finds switching on, delivered + r(k) -
  // r(k-1) = y, with r(k-1) the residue the comb added and r(k) the one
  // stored one clock after the plan. A forced token keeps the residue, a token that
  // takes a restart adds none and a token that finds switching off stores
  // none.
  localparam int unsigned WideW = CmdW + 4;

  typedef logic signed [WideW-1:0] wide_t;

  typedef struct packed {
    logic  valid;
    wide_t command;
    wide_t added;
    logic  restart;
    logic  stopped;
  } flight_t;

  flight_t [4:0] flight_q;  // index i: token i + 1 clocks ago
  logic          low_seen_q;
  logic          restart_due;
  wide_t         delivered;
  wide_t         delivered_q;
  logic          forced_q;
  wide_t         stored_before_q;

  assign restart_due = token && (dist_restart || low_seen_q || !switching_q);

  always_ff @(posedge clk) begin
    if (first) begin
      low_seen_q <= 1'b0;
    end else if (token) begin
      low_seen_q <= 1'b0;
    end else if (!switching_q) begin
      low_seen_q <= 1'b1;
    end
  end

  always_comb begin
    delivered = '0;
    for (int n = 0; n < NumPhases; n++) begin
      if (dist_dpwm_plan.phase[n].state == PhOn) begin
        delivered += wide_t'({dist_dpwm_plan.tag.sublen, FineFracW'(0)});
      end
      if (dist_dpwm_plan.phase[n].state == PhMod) begin
        delivered += wide_t'(u_dist.phase_amount_s10[n]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first) begin
      flight_q <= '0;
    end else begin
      flight_q[0].valid   <= token;
      flight_q[0].command <= wide_t'(command_in);
      flight_q[0].added   <= wide_t'(comb_residue);
      flight_q[0].restart <= restart_due;
      flight_q[0].stopped <= 1'b0;
      for (int i = 1; i < 5; i++) flight_q[i] <= flight_q[i-1];
      flight_q[1].stopped <= flight_q[0].valid && !switching_q;
      delivered_q         <= delivered;
      forced_q            <= dist_dpwm_forced;
      stored_before_q     <= wide_t'(u_dist.residue_q);
    end
  end

  always_comb begin
    if (!first) begin
      assert (!dist_dpwm_plan.valid || flight_q[3].valid);
      if (flight_q[4].valid && !dist_residue_error) begin
        if (flight_q[4].stopped) begin
          assert (u_dist.residue_q == '0);
        end else if (forced_q) begin
          assert (wide_t'(u_dist.residue_q) == (flight_q[4].restart ? wide_t'(0) : stored_before_q));
        end else begin
          assert (delivered_q + wide_t'(u_dist.residue_q) - flight_q[4].added == flight_q[4].command);
        end
      end
      if (flight_q[0].valid && flight_q[0].restart) assert (flight_q[0].added == '0);
    end
  end

`ifdef PINS_COVER
  // REACH
  // Every case the pin properties speak of must show at the pins within the
  // bound, or the bound says nothing about it.
  logic [2:0] pin_q;  // pins at the rising edge before
  logic [2:0] fall;
  logic [1:0] force_off_line_q;
  logic       new_grid_q;  // an N change reached the pins in this period
  logic       restarted_q;
  logic       stopping_q;
  logic [1:0] periods_q;  // periods begun at the pins since switching started
  logic [2:0] cut_fall;

  assign fall = pin_q & ~pwm[2:0];

  for (genvar n = 0; n < 3; n++) begin : g_cut
    assign cut_fall[n] = u_pins_chk.g_phase[n].cut_armed_q && fall[n];
  end

  always_ff @(posedge clk) begin
    if (first) begin
      pin_q            <= '0;
      force_off_line_q <= '0;
      new_grid_q       <= 1'b0;
      restarted_q      <= 1'b0;
      stopping_q       <= 1'b0;
      periods_q        <= '0;
    end else begin
      pin_q            <= pwm[2:0];
      force_off_line_q <= {force_off_line_q[0], force_off_q};
      if (u_pins_chk.n_change && u_pins_chk.pin_d.free_run && u_pins_chk.line_q[2].free_run
          && periods_q != '0) begin
        new_grid_q <= 1'b1;
      end else if (u_pins_chk.pin_d.period_start) begin
        new_grid_q <= 1'b0;
      end
      restarted_q <= restarted_q || u_pins_chk.pin_d.restart;
      stopping_q  <= stopping_q || (prot_stop_q && pwm_oe[2:0] != '0);
      if (!u_pins_chk.pin_d.free_run) begin
        periods_q <= '0;
      end else if (u_pins_chk.pin_d.period_start && !u_pins_chk.pin_d.restart && !u_pins_chk.line_q[2].restart
                   && periods_q != 2'd3) begin
        periods_q <= periods_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!first) begin
      // two whole periods after a start
      cover (periods_q == 2'd3);

      // realignment after N changes up and down
      cover (new_grid_q && u_pins_chk.pin_d.free_run && u_pins_chk.pin_d.quiet
             && u_pins_chk.pin_d.count == count_t'(3) && u_pins_chk.rise[2]);
      cover (new_grid_q && u_pins_chk.pin_d.free_run && u_pins_chk.pin_d.quiet
             && u_pins_chk.pin_d.count == count_t'(2) && u_pins_chk.rise[1]);

      // shed phase tri-stated
      cover (u_pins_chk.g_phase[2].oe_q && !pwm_oe[2] && u_pins_chk.pin_d.free_run
             && u_pins_chk.pin_d.quiet && u_pins_chk.pin_d.count == count_t'(2) && periods_q >= 2'd2);

      // force levels, cuts, restarts and stops
      cover (u_pins_chk.pin_d.force_on && u_pins_chk.rises != 0);
      cover (force_off_line_q[1] && fall != '0);
      cover (cut_fall != '0);
      cover (restarted_q && u_pins_chk.rises != 0 && switching_q);
      cover (stopping_q && pwm_oe[2:0] == '0);
    end
  end
`endif

endmodule
