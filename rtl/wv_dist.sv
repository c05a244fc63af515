// Duty distributor: division, per-phase plan, residue and flags.
module wv_dist
  import wv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg,
    input  logic                     switching,
    input  logic                     restart,
    input  ctok_t                    comb_dist_ctok,
    input  trim_t    [NumPhases-1:0] bal_dist_trim,
    input  logic                     nlt_dist_force_on,
    input  logic                     nlt_dist_force_off,
    input  logic     [NumPhases-1:0] dpwm_dist_high,
    input  logic     [   ScaleW-1:0] cal_dist_scale,
    input  logic                     cal_dist_track,
    output plan_t                    dist_dpwm_plan,
    output logic                     dist_dpwm_forced,     // plan from a forced token
    output residue_t                 dist_comb_residue,
    output logic                     dist_comp_saturated,
    output logic                     dist_residue_error,
    output logic     [         15:0] dist_residue_errors
);

  localparam int unsigned DiffW = CmdW + 1;  // c minus delivered
  localparam int unsigned BoundShift = FineFracW + 2;  // four periods

  typedef logic signed [DiffW-1:0] diff_t;

  // ACTIVE CONFIGURATION
  logic                 load_config;
  logic                 load_cal;
  logic                 token_config;
  logic                 token_cal;
  logic  [MinTimeW-1:0] min_on_q;
  logic  [MinTimeW-1:0] min_off_q;
  tick_t                period_q;
  logic  [  ScaleW-1:0] scale_q;

  // The apply token itself plans with the values it brings. The values a
  // token plans with are selected without its valid bit, which reaches only
  // the enables of the active copies and stays off the products.
  assign token_config = !switching || comb_dist_ctok.tag.apply;
  assign load_config = !switching || (comb_dist_ctok.valid && comb_dist_ctok.tag.apply);

  // The measured scale moves in at every period boundary. Its select leaves
  // out switching, to keep that wide net off the path into the fine
  // products. A token that arrives while stopped plans every phase Off and
  // reads no tap count, so no plan changes.
  assign token_cal = comb_dist_ctok.tag.apply
                   || (cal_dist_track && comb_dist_ctok.tag.subcycle == '0);
  assign load_cal = load_config
                  || (cal_dist_track && comb_dist_ctok.valid && comb_dist_ctok.tag.subcycle == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_on_q  <= '0;
      min_off_q <= '0;
      period_q  <= '0;
    end else if (load_config) begin
      min_on_q  <= cfg.min_on;
      min_off_q <= cfg.min_off;
      period_q  <= cfg.period;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (load_cal) begin
      scale_q <= cal_dist_scale;
    end
  end

  logic  [MinTimeW-1:0] min_on_now;
  logic  [MinTimeW-1:0] min_off_now;
  tick_t                period_now;
  logic  [  ScaleW-1:0] scale_now;

  assign min_on_now  = token_config ? cfg.min_on : min_on_q;
  assign min_off_now = token_config ? cfg.min_off : min_off_q;
  assign period_now  = token_config ? cfg.period : period_q;
  assign scale_now   = token_cal ? cal_dist_scale : scale_q;

  // RESTART
  logic restart_event;
  logic restart_pending_q;
  logic restart_now;

  assign restart_event = restart || !switching;
  assign restart_now   = restart_pending_q || restart_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
    end else begin
      restart_pending_q <= comb_dist_ctok.valid ? 1'b0 : restart_now;
    end
  end

  // CLOCK 8: TAKE THE TOKEN
  // The data registers of clocks 8 and 9 load in every clock and are read
  // only under valid_s8 and valid_s9. With enables the two valid bits would
  // each drive well over a thousand flops.
  logic [NumPhases-1:0][FineFracW-1:0] trim_frac;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      trim_frac[n] = bal_dist_trim[n][FineFracW-1:0];
    end
  end

  logic                  valid_s8;
  tag_t                  tag_s8;
  cmd_t                  command_s8;
  logic                  running_s8;
  logic                  restart_s8;
  fine_t                 sublen_s8;
  fine_t                 min_on_s8;
  fine_t                 last_cap_s8;
  tick_t                 period_s8;
  trim_t [NumPhases-1:0] trim_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= comb_dist_ctok.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s8      <= '0;
      command_s8  <= '0;
      running_s8  <= 1'b0;
      restart_s8  <= 1'b0;
      sublen_s8   <= '0;
      min_on_s8   <= '0;
      last_cap_s8 <= '0;
      period_s8   <= '0;
      trim_s8     <= '0;
    end else begin
      tag_s8      <= comb_dist_ctok.tag;
      command_s8  <= comb_dist_ctok.command;
      running_s8  <= switching;
      restart_s8  <= restart_now;
      sublen_s8   <= {comb_dist_ctok.tag.sublen, FineFracW'(0)};
      min_on_s8   <= fine_t'({min_on_now, FineFracW'(0)});
      last_cap_s8 <= {comb_dist_ctok.tag.sublen - tick_t'(min_off_now), FineFracW'(0)};
      period_s8   <= period_now;
      trim_s8     <= bal_dist_trim;
    end
  end

  // CLOCKS 8 AND 9: DIVISION AND FINE PRODUCTS
  count_t                               quotient_s9;
  fine_t                                remainder_s9;
  logic   [NumPhases-1:0][TapFineW-1:0] sum_early_taps_s9;
  logic   [NumPhases-1:0]               sum_early_next_s9;
  logic   [NumPhases-1:0][TapFineW-1:0] sum_late_taps_s9;
  logic   [NumPhases-1:0]               sum_late_next_s9;
  logic   [NumPhases-1:0]               sum_late_round_s9;
  logic   [NumPhases-1:0]               sum_upper_s9;
  logic   [NumPhases-1:0][TapFineW-1:0] trim_early_taps_s9;
  logic   [NumPhases-1:0]               trim_early_next_s9;
  logic   [NumPhases-1:0][TapFineW-1:0] trim_late_taps_s9;
  logic   [NumPhases-1:0]               trim_late_next_s9;
  logic   [NumPhases-1:0]               trim_late_round_s9;
  logic   [NumPhases-1:0]               trim_upper_s9;
  logic   [ TapFineW-1:0]               one_taps_s9;
  logic   [ TapFineW-1:0]               max_early_taps_s9;
  logic                                 max_early_next_s9;
  logic   [ TapFineW-1:0]               max_late_taps_s9;
  logic                                 max_late_next_s9;
  logic                                 max_late_round_s9;

  wv_dist_div u_div (
      .clk             (clk),
      .rst_n           (rst_n),
      .div_in_command  (comb_dist_ctok.command),
      .div_in_sublen   (comb_dist_ctok.tag.sublen),
      .div_in_count    (comb_dist_ctok.tag.count),
      .div_quotient_s9 (quotient_s9),
      .div_remainder_s9(remainder_s9)
  );

  wv_dist_fine u_fine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fine_in_fraction       (comb_dist_ctok.command[FineFracW-1:0]),
      .fine_in_trim_frac      (trim_frac),
      .fine_in_scale          (scale_now),
      .fine_sum_early_taps_s9 (sum_early_taps_s9),
      .fine_sum_early_next_s9 (sum_early_next_s9),
      .fine_sum_late_taps_s9  (sum_late_taps_s9),
      .fine_sum_late_next_s9  (sum_late_next_s9),
      .fine_sum_late_round_s9 (sum_late_round_s9),
      .fine_sum_upper_s9      (sum_upper_s9),
      .fine_trim_early_taps_s9(trim_early_taps_s9),
      .fine_trim_early_next_s9(trim_early_next_s9),
      .fine_trim_late_taps_s9 (trim_late_taps_s9),
      .fine_trim_late_next_s9 (trim_late_next_s9),
      .fine_trim_late_round_s9(trim_late_round_s9),
      .fine_trim_upper_s9     (trim_upper_s9),
      .fine_one_taps_s9       (one_taps_s9),
      .fine_max_early_taps_s9 (max_early_taps_s9),
      .fine_max_early_next_s9 (max_early_next_s9),
      .fine_max_late_taps_s9  (max_late_taps_s9),
      .fine_max_late_next_s9  (max_late_next_s9),
      .fine_max_late_round_s9 (max_late_round_s9)
  );

  // CLOCK 9: FIRING POINTER IN USE
  phase_t pointer_q;
  phase_t pointer_s8;

  // A pointer at or above a smaller N names a shed phase, and the next
  // remaining phase in firing order is phase 0.
  assign pointer_s8 = (restart_s8 || count_t'(pointer_q) >= tag_s8.count) ? '0 : pointer_q;

  logic   valid_s9;
  tag_t   tag_s9;
  cmd_t   command_s9;
  logic   running_s9;
  logic   restart_s9;
  fine_t  sublen_s9;
  tick_t  period_s9;
  phase_t pointer_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s9     <= '0;
      command_s9 <= '0;
      running_s9 <= 1'b0;
      restart_s9 <= 1'b0;
      sublen_s9  <= '0;
      period_s9  <= '0;
      pointer_s9 <= '0;
    end else begin
      tag_s9     <= tag_s8;
      command_s9 <= command_s8;
      running_s9 <= running_s8;
      restart_s9 <= restart_s8;
      sublen_s9  <= sublen_s8;
      period_s9  <= period_s8;
      pointer_s9 <= pointer_s8;
    end
  end

  // FORCED PLANS
  // The force levels and the stage states are taken with the token, so one
  // token is either forced all the way through or not at all.
  logic                 force_on_s8;
  logic                 force_off_s8;
  logic [NumPhases-1:0] high_s8;
  logic                 force_on_s9;
  logic                 force_off_s9;
  logic [NumPhases-1:0] high_s9;
  logic                 forced_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_on_s8  <= 1'b0;
      force_off_s8 <= 1'b0;
      high_s8      <= '0;
    end else begin
      force_on_s8  <= nlt_dist_force_on;
      force_off_s8 <= nlt_dist_force_off;
      high_s8      <= dpwm_dist_high;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_on_s9  <= 1'b0;
      force_off_s9 <= 1'b0;
      high_s9      <= '0;
    end else begin
      force_on_s9  <= force_on_s8;
      force_off_s9 <= force_off_s8;
      high_s9      <= high_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_s10 <= 1'b0;
    end else if (valid_s9) begin
      forced_s10 <= force_on_s9 || force_off_s9;
    end
  end

  // ON-EDGE AGE
  // Ticks from the start of the subcycle in which each phase last turned on
  // to the start of the next subcycle to be planned. A newest phase whose age
  // is below P is passed over like a short pulse, so on edges stay a period
  // apart across an N change, where the new grid can bring a phase's slot
  // closer than P to its latest on edge.
  localparam tick_t AgeMax = '1;

  tick_t [NumPhases-1:0] age_q;
  logic  [NumPhases-1:0] young_s8;
  logic  [NumPhases-1:0] phase_edge;
  tick_t                 sublen_ticks_s9;

  assign sublen_ticks_s9 = sublen_s9[FineW-1:FineFracW];

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      young_s8[n] = !restart_s8 && (age_q[n] < period_s8);
    end
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_age
    logic [TickW:0] age_sum;

    assign age_sum = {1'b0, restart_s9 ? AgeMax : age_q[n]} + {1'b0, sublen_ticks_s9};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[n] <= AgeMax;
      end else if (valid_s9) begin
        if (!running_s9) begin
          age_q[n] <= AgeMax;
        end else if (phase_edge[n]) begin
          age_q[n] <= sublen_ticks_s9;
        end else begin
          age_q[n] <= age_sum[TickW] ? AgeMax : age_sum[TickW-1:0];
        end
      end
    end
  end

  // PHASE MACHINES
  logic [NumPhases-1:0] phase_skip;
  logic [NumPhases-1:0] phase_full;
  phase_plan_t [NumPhases-1:0] phase_plan_s10;
  fine_t [NumPhases-1:0] phase_amount_s10;

  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    wv_dist_phase #(
        .Index(n)
    ) u_phase (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .phase_in_restart_s8        (restart_s8),
        .phase_in_count_s8          (tag_s8.count),
        .phase_in_pointer_s8        (pointer_s8),
        .phase_in_sublen_s8         (sublen_s8),
        .phase_in_min_on_s8         (min_on_s8),
        .phase_in_last_cap_s8       (last_cap_s8),
        .phase_in_trim_s8           (trim_s8[n]),
        .phase_in_young_s8          (young_s8[n]),
        .phase_in_valid_s9          (valid_s9),
        .phase_in_running_s9        (running_s9),
        .phase_in_quotient_s9       (quotient_s9),
        .phase_in_remainder_s9      (remainder_s9),
        .phase_in_sum_early_taps_s9 (sum_early_taps_s9[n]),
        .phase_in_sum_early_next_s9 (sum_early_next_s9[n]),
        .phase_in_sum_late_taps_s9  (sum_late_taps_s9[n]),
        .phase_in_sum_late_next_s9  (sum_late_next_s9[n]),
        .phase_in_sum_late_round_s9 (sum_late_round_s9[n]),
        .phase_in_sum_upper_s9      (sum_upper_s9[n]),
        .phase_in_trim_early_taps_s9(trim_early_taps_s9[n]),
        .phase_in_trim_early_next_s9(trim_early_next_s9[n]),
        .phase_in_trim_late_taps_s9 (trim_late_taps_s9[n]),
        .phase_in_trim_late_next_s9 (trim_late_next_s9[n]),
        .phase_in_trim_late_round_s9(trim_late_round_s9[n]),
        .phase_in_trim_upper_s9     (trim_upper_s9[n]),
        .phase_in_one_taps_s9       (one_taps_s9),
        .phase_in_max_early_taps_s9 (max_early_taps_s9),
        .phase_in_max_early_next_s9 (max_early_next_s9),
        .phase_in_max_late_taps_s9  (max_late_taps_s9),
        .phase_in_max_late_next_s9  (max_late_next_s9),
        .phase_in_max_late_round_s9 (max_late_round_s9),
        .phase_in_force_on_s9       (force_on_s9),
        .phase_in_force_off_s9      (force_off_s9),
        .phase_in_high_s9           (high_s9[n]),
        .phase_skip                 (phase_skip[n]),
        .phase_full                 (phase_full[n]),
        .phase_edge                 (phase_edge[n]),
        .phase_plan_s10             (phase_plan_s10[n]),
        .phase_amount_s10           (phase_amount_s10[n])
    );
  end

  // CLOCK 10: POINTER, ON COUNT, PLAN
  logic skip;
  count_t full_count;
  phase_t pointer_next;
  logic [CountW+TickW-1:0] full_ticks;

  assign skip = |phase_skip;

  always_comb begin
    full_count = '0;
    for (int n = 0; n < NumPhases; n++) begin
      full_count = full_count + count_t'(phase_full[n]);
    end
  end

  assign full_ticks = full_count * sublen_s9[FineW-1:FineFracW];

  always_comb begin
    if (!running_s9) begin
      pointer_next = '0;
    end else if (skip) begin
      pointer_next = pointer_s9;
    end else if (count_t'(pointer_s9) + 1'b1 >= tag_s9.count) begin
      pointer_next = '0;
    end else begin
      pointer_next = pointer_s9 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (valid_s9) begin
      pointer_q <= pointer_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_dpwm_plan.valid <= 1'b0;
    end else begin
      dist_dpwm_plan.valid <= valid_s9;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_dpwm_plan.tag <= '0;
    end else if (valid_s9) begin
      dist_dpwm_plan.tag <= tag_s9;
    end
  end

  assign dist_dpwm_plan.phase = phase_plan_s10;
  assign dist_dpwm_forced = forced_s10;

  logic                     valid_s10;
  cmd_t                     command_s10;
  logic                     running_s10;
  logic                     restart_s10;
  fine_t                    sublen_s10;
  tick_t                    period_s10;
  logic  [CountW+TickW-1:0] full_ticks_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_s10    <= '0;
      running_s10    <= 1'b0;
      restart_s10    <= 1'b0;
      sublen_s10     <= '0;
      period_s10     <= '0;
      full_ticks_s10 <= '0;
    end else if (valid_s9) begin
      command_s10    <= command_s9;
      running_s10    <= running_s9;
      restart_s10    <= restart_s9;
      sublen_s10     <= sublen_s9;
      period_s10     <= period_s9;
      full_ticks_s10 <= full_ticks;
    end
  end

  // CLOCK 11: RESIDUE AND FLAGS
  // At most one phase is Mod, so the OR of the amounts is their sum. The
  // bound is always above Sf, so the saturation compare can skip the clamp.
  fine_t    modulated;
  diff_t    difference;
  diff_t    bound;
  logic     reached_high;
  logic     reached_low;
  residue_t residue;

  always_comb begin
    modulated = '0;
    for (int n = 0; n < NumPhases; n++) begin
      modulated = modulated | phase_amount_s10[n];
    end
  end

  assign difference = diff_t'(command_s10) - diff_t'({full_ticks_s10, FineFracW'(0)})
      - diff_t'(modulated);
  assign bound = diff_t'({period_s10, BoundShift'(0)});
  assign reached_high = difference >= bound;
  assign reached_low = difference <= -bound;
  assign residue = reached_high ? residue_t'(bound) : reached_low ? residue_t'(-bound)
                 : residue_t'(difference);

  // A forced token holds the residue, except after a restart, where the
  // residue it holds is the zero it was planned with.
  residue_t residue_q;
  logic     saturated_q;
  logic     residue_load;
  logic     residue_keep;

  assign residue_keep = running_s10 && forced_s10 && !restart_s10;
  assign residue_load = running_s10 && !forced_s10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_q   <= '0;
      saturated_q <= 1'b0;
    end else if (valid_s10 && !residue_keep) begin
      residue_q   <= residue_load ? residue : '0;
      saturated_q <= residue_load && difference > diff_t'(sublen_s10);
    end
  end

  logic reached;

  assign reached = valid_s10 && running_s10 && !forced_s10 && (reached_high || reached_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_residue_error  <= 1'b0;
      dist_residue_errors <= '0;
    end else if (reached) begin
      dist_residue_error  <= 1'b1;
      dist_residue_errors <= dist_residue_errors + {15'd0, dist_residue_errors != '1};
    end
  end

  // OUTPUTS
  // The comb must not add the old residue once a restart is on its way, that
  // is while a restart is pending or a restarted token is in clocks 8 to 10.
  // The mask is registered from the next state of those stages, so no
  // valid bit of the pipeline reaches the comb, the compensator or the
  // register file.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= restart_now || (valid_s8 && restart_s8) || (valid_s9 && restart_s9);
    end
  end

  // The registered mask is one clock late for the clock of the event itself,
  // where the comb can be forming the command of the token that will take
  // the restart, so the event also masks the residue directly. The clock
  // before a stop is masked in the comb, which reads run itself.
  assign dist_comb_residue   = (clear_q || restart_event) ? '0 : residue_q;
  assign dist_comp_saturated = !clear_q && saturated_q;

  // Only the timing fields of the configuration are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cfg;
  assign unused_cfg = ^cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
