// Nonlinear transient path: undershoot and overshoot events with bounded force levels.
module wv_nlt
  import wv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  nlt_cfg_t                 regs_nlt_cfg,
    input  logic                     switching,
    input  logic                     soft_start,
    input  vtok_t                    sense_nlt_vtok,
    input  ref_t                     ref_nlt_reference,
    output logic                     nlt_token_hold,        // event level after this clock
    output logic                     nlt_active,
    output logic                     nlt_over,
    output logic                     nlt_lockout,
    output logic                     nlt_force_on,
    output logic                     nlt_force_off,
    output logic                     nlt_phase_undershoot,
    output logic                     nlt_bal_hold,
    output logic     [NltCountW-1:0] nlt_under_events,
    output logic     [NltCountW-1:0] nlt_over_events,
    output logic     [NltCountW-1:0] nlt_timeouts,
    output logic     [          1:0] nlt_irq_set            // {overshoot, undershoot} start
);

  localparam int unsigned DistW = VoltW + 1;
  localparam int unsigned RunW = 3;
  localparam logic [RunW-1:0] RunMax = RunW'(4);

  typedef logic signed [DistW-1:0] distance_t;
  typedef logic [RunW-1:0] run_t;

  // DISTANCE FROM THE REFERENCE
  logic armed;
  logic evaluate;
  distance_t distance;
  distance_t under_limit;
  distance_t under_release;
  distance_t over_limit;
  distance_t over_release;
  logic beyond_under;
  logic beyond_over;
  logic back_under;
  logic back_over;

  assign armed = switching && !soft_start;
  assign evaluate = sense_nlt_vtok.valid && sense_nlt_vtok.tag.sample_ok && armed;

  assign distance = $signed(
      {{(DistW - RefW) {1'b0}}, ref_nlt_reference}
  ) - $signed(
      {sense_nlt_vtok.volt[VoltW-1], sense_nlt_vtok.volt}
  );
  assign under_limit = level(regs_nlt_cfg.under.threshold);
  assign under_release = level(regs_nlt_cfg.under.release_level);
  assign over_limit = -level(regs_nlt_cfg.over.threshold);
  assign over_release = -level(regs_nlt_cfg.over.release_level);

  assign beyond_under = distance > under_limit;
  assign beyond_over = distance < over_limit;
  assign back_under = distance <= under_release;
  assign back_over = distance >= over_release;

  // CONSECUTIVE SAMPLES
  run_t under_run_q;
  run_t over_run_q;
  run_t under_run_next;
  run_t over_run_next;

  assign under_run_next = !beyond_under ? '0 : (under_run_q == RunMax) ? RunMax : under_run_q + 1'b1;
  assign over_run_next = !beyond_over ? '0 : (over_run_q == RunMax) ? RunMax : over_run_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      under_run_q <= '0;
      over_run_q  <= '0;
    end else if (!armed) begin
      under_run_q <= '0;
      over_run_q  <= '0;
    end else if (evaluate) begin
      under_run_q <= under_run_next;
      over_run_q  <= over_run_next;
    end
  end

  // EVENT START AND END
  logic event_q;
  logic over_q;
  logic lockout_q;
  logic [NltTimeW-1:0] length_q;
  logic [NltTimeW-1:0] lockout_count_q;
  logic qualify_under;
  logic qualify_over;
  logic start_under;
  logic start_over;
  logic start;
  logic side_enabled;
  logic stop;
  logic back;
  logic timeout;
  logic finish;
  logic event_next;

  assign qualify_under = evaluate && regs_nlt_cfg.under.enable
                         && (under_run_next > run_t'(regs_nlt_cfg.under.count));
  assign qualify_over = evaluate && regs_nlt_cfg.over.enable
                        && (over_run_next > run_t'(regs_nlt_cfg.over.count));
  assign start_under = qualify_under && !event_q && !lockout_q;
  assign start_over = qualify_over && !event_q && !lockout_q;
  assign start = start_under || start_over;

  assign side_enabled = over_q ? regs_nlt_cfg.over.enable : regs_nlt_cfg.under.enable;
  assign stop = !armed || !side_enabled;
  assign back = evaluate && (over_q ? back_over : back_under);
  assign timeout = length_q >= regs_nlt_cfg.max_ticks;
  assign finish = event_q && (stop || back || timeout);
  assign event_next = start || (event_q && !finish);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= 1'b0;
      over_q  <= 1'b0;
    end else begin
      event_q <= event_next;
      if (start) begin
        over_q <= start_over;
      end
    end
  end

  // A length of 1 in the first active clock makes MAX_TICKS of 0 act as 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q <= '0;
    end else if (start) begin
      length_q <= NltTimeW'(1);
    end else if (event_q) begin
      length_q <= length_q + 1'b1;
    end
  end

  // LOCKOUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lockout_q       <= 1'b0;
      lockout_count_q <= '0;
    end else if (finish) begin
      lockout_q       <= regs_nlt_cfg.lockout != '0;
      lockout_count_q <= NltTimeW'(1);
    end else if (lockout_q) begin
      lockout_q       <= lockout_count_q < regs_nlt_cfg.lockout;
      lockout_count_q <= lockout_count_q + 1'b1;
    end
  end

  // STATUS, COUNTERS, INTERRUPTS
  logic under_start_q;
  logic over_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      under_start_q <= 1'b0;
      over_start_q  <= 1'b0;
    end else begin
      under_start_q <= start_under;
      over_start_q  <= start_over;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_under_events <= '0;
    end else if (start_under && (nlt_under_events != '1)) begin
      nlt_under_events <= nlt_under_events + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_over_events <= '0;
    end else if (start_over && (nlt_over_events != '1)) begin
      nlt_over_events <= nlt_over_events + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nlt_timeouts <= '0;
    end else if (event_q && timeout && (nlt_timeouts != '1)) begin
      nlt_timeouts <= nlt_timeouts + 1'b1;
    end
  end

  // OUTPUTS
  assign nlt_token_hold = event_next;
  assign nlt_active = event_q;
  assign nlt_over = over_q;
  assign nlt_lockout = lockout_q;
  assign nlt_force_on = event_q && !over_q;
  assign nlt_force_off = event_q && over_q;
  assign nlt_bal_hold = event_q;
  assign nlt_phase_undershoot = under_start_q;
  assign nlt_irq_set = {over_start_q, under_start_q};

  // HELPERS
  function automatic distance_t level(input logic [NltLevelW-1:0] value);
    level = distance_t'({value, {VFracW{1'b0}}});
  endfunction

endmodule
