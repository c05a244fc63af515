// Proof harness of the distributor at N of 2 or 3 and a small period.
module wv_formal_dist
  import wv_pkg::*;
#(
    parameter int unsigned Period = 19
) (
    input logic                    clk,
    input logic                    token_go,     // send a token in this clock
    input ontime_t                 command,      // comb output y of the token
    input logic                    next_three,   // N after the last subcycle is 3
    input logic                    first_three,
    input trim_t   [NumPhases-1:0] trim,
    input logic    [ MinTimeW-1:0] min_on_in,
    input logic    [ MinTimeW-1:0] min_off_in
);

  // RESET AND CONFIGURATION
  // Reset in the first clock, switching from the third, so the distributor
  // takes its configuration while stopped as it does after a start.
  logic first = 1'b1;
  logic second = 1'b1;
  logic rst_n;
  logic switching;

  always_ff @(posedge clk) begin
    first  <= 1'b0;
    second <= first;
  end

  assign rst_n = !first;
  assign switching = !first && !second;

  // min on and min off are constants that fit in every subcycle
  logic [MinTimeW-1:0] min_on;
  logic [MinTimeW-1:0] min_off;
  logic [MinTimeW-1:0] min_on_q;
  logic [MinTimeW-1:0] min_off_q;

  assign min_on  = min_on_in;
  assign min_off = min_off_in;

  always_ff @(posedge clk) begin
    min_on_q  <= min_on_in;
    min_off_q <= min_off_in;
  end

  `include "wv_grid.svh"

  function automatic tick_t start_of(input count_t n, input int unsigned j);
    return subcycle_start(Period, n, j);
  endfunction

  always_comb begin
    assume (min_on >= MinTimeW'(3) && min_off >= MinTimeW'(3));
    assume (tick_t'(min_on) + tick_t'(min_off) <= shortest_subcycle(Period, 2, 3));
    if (!first) assume (min_on == min_on_q && min_off == min_off_q);
  end

  cfg_t cfg;

  always_comb begin
    cfg         = '0;
    cfg.enable  = 1'b1;
    cfg.period  = tick_t'(Period);
    cfg.min_on  = min_on;
    cfg.min_off = min_off;
  end

  // TOKENS
  // Tags follow the grid of the timebase: subcycle k+1 of the same N, or
  // subcycle 0 of a new N after the last one, with length
  // floor((k+1)*P/N) - floor(k*P/N). N is 2 or 3 by construction, so the
  // logic of the phases above N folds away. Tokens are at least five clocks
  // apart.
  phase_t       subcycle_q;  // subcycle of the next token
  logic         three_q;  // its N is 3
  count_t       count;
  logic         last;
  logic   [3:0] spacing_q;  // clocks since the latest token, saturating
  logic         token;

  assign count = {3'b001, three_q};
  assign last  = count_t'(subcycle_q) + 1'b1 == count;
  assign token = switching && token_go && spacing_q >= 4'd5;

  always_ff @(posedge clk) begin
    if (first) begin
      subcycle_q <= '0;
      three_q    <= first_three;
      spacing_q  <= '1;
    end else begin
      if (token) begin
        subcycle_q <= last ? '0 : subcycle_q + 1'b1;
        if (last) three_q <= next_three;
      end
      if (token) begin
        spacing_q <= 4'd1;
      end else if (spacing_q != '1) begin
        spacing_q <= spacing_q + 4'd1;
      end
    end
  end

  always_comb begin
    if (token) assume (command <= ontime_t'({tick_t'(Period) - tick_t'(min_off), FineFracW'(0)}));
  end

  // COMB STAGE
  // The comb adds the residue it reads in the clock before the token.
  ctok_t    comb_dist_ctok;
  residue_t dist_comb_residue;

  always_ff @(posedge clk) begin
    if (first) begin
      comb_dist_ctok <= '0;
    end else begin
      comb_dist_ctok.valid <= token;
      comb_dist_ctok.tag <= '0;
      comb_dist_ctok.tag.sample_ok <= 1'b1;
      comb_dist_ctok.tag.count <= count;
      comb_dist_ctok.tag.bank <= phase_t'(count - 1'b1);
      comb_dist_ctok.tag.subcycle <= subcycle_q;
      comb_dist_ctok.tag.sublen <= subcycle_length(Period, count, subcycle_q);
      comb_dist_ctok.command <= cmd_t'(command) + cmd_t'(dist_comb_residue);
    end
  end

  // DISTRIBUTOR
  // The scale is fixed at 42 taps per tick, so the tap products have a
  // constant operand once the active copy has taken it.
  localparam logic [ScaleW-1:0] Scale = ScaleW'(42 << 10);

  plan_t        dist_dpwm_plan;
  logic         dist_dpwm_forced;
  logic         dist_comp_saturated;
  logic         dist_residue_error;
  logic  [15:0] dist_residue_errors;

  wv_dist u_dist (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .switching          (switching),
      .restart            (1'b0),
      .comb_dist_ctok     (comb_dist_ctok),
      .bal_dist_trim      (trim),
      .nlt_dist_force_on  (1'b0),
      .nlt_dist_force_off (1'b0),
      .dpwm_dist_high     ('0),
      .cal_dist_scale     (Scale),
      .cal_dist_track     (1'b0),
      .dist_dpwm_plan     (dist_dpwm_plan),
      .dist_dpwm_forced   (dist_dpwm_forced),
      .dist_comb_residue  (dist_comb_residue),
      .dist_comp_saturated(dist_comp_saturated),
      .dist_residue_error (dist_residue_error),
      .dist_residue_errors(dist_residue_errors)
  );

  // RESIDUE CONSERVATION
  // For every token k, delivered(k) + r(k) - r(k-1) = y(k), where r(k-1) is
  // the residue the comb added to token k and r(k) the one it adds to token
  // k+1. Only a residue clamped at its bound may break it, and that raises
  // the residue error.
  localparam int unsigned WideW = CmdW + 4;

  typedef logic signed [WideW-1:0] wide_t;

  wide_t delivered;
  wide_t delivered_q;
  wide_t command_q;  // y of the latest planned token
  wide_t residue_added_q;
  wide_t command_in_flight_q;
  wide_t residue_in_flight_q;
  logic  plan_seen_q;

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
      plan_seen_q <= 1'b0;
    end else begin
      if (token) begin
        command_in_flight_q <= wide_t'(command);
        residue_in_flight_q <= wide_t'(dist_comb_residue);
      end
      if (dist_dpwm_plan.valid) begin
        plan_seen_q     <= 1'b1;
        delivered_q     <= delivered;
        command_q       <= command_in_flight_q;
        residue_added_q <= residue_in_flight_q;
      end
    end
  end

  logic conserved;

  assign conserved = delivered_q + wide_t'(dist_comb_residue) - residue_added_q == command_q;

  always_comb begin
    if (!first && token && plan_seen_q && !dist_residue_error) assert (conserved);
  end

  // INDUCTION HELPERS
  // Invariants that tie the checker's own model to the design state, so the
  // proof closes by k-induction. Each one is proved like the properties.
  always_comb begin
    assert (!first || second);
    if (!first) begin
      // the token pipeline
      assert (comb_dist_ctok.valid == (spacing_q == 4'd1));
      assert (u_dist.valid_s8 == (spacing_q == 4'd2));
      assert (u_dist.valid_s9 == (spacing_q == 4'd3));
      assert (dist_dpwm_plan.valid == (spacing_q == 4'd4));
      assert (u_dist.valid_s10 == dist_dpwm_plan.valid);
      if (spacing_q == 4'd1) begin
        assert (u_dist.u_dist_edge_chk.spacing_q >= 6'd4);
      end else if (spacing_q == '1) begin
        assert (u_dist.u_dist_edge_chk.spacing_q >= 6'd14);
      end else begin
        assert (u_dist.u_dist_edge_chk.spacing_q == 6'(spacing_q - 1'b1));
      end
      assert (u_dist.restart_pending_q == u_dist.u_dist_edge_chk.restart_pending_q);
      assert (!switching || !u_dist.restart_pending_q || !plan_seen_q);

      // configuration copies
      if (switching) begin
        assert (u_dist.min_on_q == min_on && u_dist.min_off_q == min_off);
        assert (u_dist.period_q == tick_t'(Period));
        assert (u_dist.u_dist_edge_chk.scale_q == Scale);
        assert (u_dist.scale_now == Scale);
      end
      for (int i = 0; i < 3; i++) begin
        if (spacing_q == 4'(i + 2)) begin
          assert (u_dist.u_dist_edge_chk.token_q[i].min_on == min_on);
          assert (u_dist.u_dist_edge_chk.token_q[i].min_off == min_off);
          assert (u_dist.u_dist_edge_chk.token_q[i].period == tick_t'(Period));
          assert (u_dist.u_dist_edge_chk.token_q[i].scale == Scale);
        end
      end

      // the checker's machine copies
      if (!dist_dpwm_plan.valid) assert (u_dist.u_dist_edge_chk.pointer_q == u_dist.pointer_q);
      assert (u_dist.u_dist_edge_chk.stored_q == u_dist.residue_q);
      assert (dist_comb_residue == u_dist.residue_q || u_dist.residue_q == '0);
    end
  end

`ifdef FORMAL_PERIOD
  // The design's on-edge age is the checker's time since the on edge in
  // whole ticks, saturating at 511, so a newest phase that the age lets fire
  // is a period from its latest on edge, across N changes too.
  for (genvar n = 0; n < NumPhases; n++) begin : g_period
    logic [23:0] since_on;

    assign since_on = u_dist.u_dist_edge_chk.g_phase[n].since_on_q;

    always_comb begin
      if (!first && !dist_dpwm_plan.valid && u_dist.u_dist_edge_chk.g_phase[n].same_grid_q) begin
        if (u_dist.age_q[n] == '1) begin
          assert (since_on >= 24'(511) << FineFracW);
        end else begin
          assert (since_on == 24'({u_dist.age_q[n], FineFracW'(0)}));
        end
      end
    end
  end
`endif

  for (genvar n = 0; n < NumPhases; n++) begin : g_helper
    logic ok;

    always_comb begin
      ok = u_dist.u_dist_edge_chk.state_q[n] == u_dist.g_phase[n].u_phase.state_q;
      ok &= u_dist.u_dist_edge_chk.g_phase[n].on_taps_q inside {'0, TapFineW'(496)};
      ok &= $signed(u_dist.u_dist_edge_chk.g_phase[n].low_taps_q) <= 0;
      ok &= $signed(u_dist.u_dist_edge_chk.g_phase[n].low_taps_q) >= -496;
      if (n >= 3) ok &= u_dist.g_phase[n].u_phase.state_q inside {PhOff, PhTri};
      ok &= !(u_dist.g_phase[n].u_phase.state_q == PhOn && u_dist.g_phase[n].u_phase.last_q);
      if (switching) begin
        ok &= u_dist.u_dist_edge_chk.g_phase[n].edge_min_on_q == min_on
              || u_dist.g_phase[n].u_phase.state_q != PhOn;
        ok &= u_dist.u_dist_edge_chk.g_phase[n].edge_min_off_q == min_off
              || !u_dist.u_dist_edge_chk.g_phase[n].low_known_q;
      end
      if (u_dist.g_phase[n].u_phase.state_q == PhOn) begin
        // A whole subcycle, so a chain end clears min on whatever its taps
        ok &= u_dist.u_dist_edge_chk.g_phase[n].high_q
              >= 24'({tick_t'(min_on) + tick_t'(min_off), FineFracW'(0)});
      end
      if (u_dist.u_dist_edge_chk.g_phase[n].low_known_q
          && (u_dist.g_phase[n].u_phase.state_q inside {PhOff, PhTri}
              || (u_dist.g_phase[n].u_phase.state_q == PhMod && u_dist.g_phase[n].u_phase.last_q))) begin
        // A late end at S - min_off keeps only min off, and the phase then
        // starts late
        ok &= u_dist.u_dist_edge_chk.g_phase[n].low_q
              >= 24'({min_off, FineFracW'(0)})
                 + ((u_dist.u_dist_edge_chk.g_phase[n].low_taps_q != '0
                     && !u_dist.g_phase[n].u_phase.next_late_q) ? 24'(512) : 24'(0));
        // and a low time short of min off and a tick sets the late start
        if (u_dist.u_dist_edge_chk.g_phase[n].low_taps_q != '0
            && u_dist.u_dist_edge_chk.g_phase[n].low_q < 24'({min_off, FineFracW'(0)}) + 24'(512))
          ok &= u_dist.g_phase[n].u_phase.next_late_q;
      end
      if (u_dist.g_phase[n].u_phase.next_late_q) begin
        ok &= u_dist.g_phase[n].u_phase.state_q == PhMod && u_dist.g_phase[n].u_phase.last_q
              && u_dist.u_dist_edge_chk.g_phase[n].low_known_q
              && u_dist.u_dist_edge_chk.g_phase[n].low_taps_q != '0;
      end
    end

    // The design's machines move one clock before the checker's copies.
    always_comb if (!first && !dist_dpwm_plan.valid) assert (ok);
  end

  always_comb begin
    if (!first) begin
      if (plan_seen_q && spacing_q >= 4'd5 && !dist_residue_error) begin
        assert (delivered_q + wide_t'(u_dist.residue_q) - residue_added_q == command_q);
      end
    end
  end

endmodule
