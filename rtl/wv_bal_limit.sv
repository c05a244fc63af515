// Cycle-by-cycle current limit of the balance unit.
module wv_bal_limit
  import wv_pkg::*;
#(
    parameter int unsigned EventW = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 switching,
    input  logic                                 tb_period_start,
    input  count_t                               tb_count,
    // Only the limit fields of the configuration and the whole half ticks of
    // u are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bal_cfg_t                             cfg,
    input  utok_t                                comp_bal_utok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cur_t     [NumPhases-1:0]             sense_bal_current,
    input  logic                                 iadc_strobe,
    input  logic                                 iadc_valid,
    input  phase_t                               iadc_phase,
    output logic     [NumPhases-1:0]             limit_arrived,
    output logic     [NumPhases-1:0]             limit_event,
    output logic     [NumPhases-1:0][EventW-1:0] limit_events,
    output logic     [NumPhases-1:0]             limit_cut,
    output logic                                 limit_hold
);

  localparam int unsigned EstimateW = BalLimitW;  // unsigned, saturated
  localparam int unsigned HalfW = OnTimeW - FineFracW - 1;  // half on-time in ticks

  // SAMPLE ARRIVALS
  // The sense unit's trimmed current of a phase changes two clocks after the
  // ADC strobe that carries it, so the strobe is delayed to match.
  logic arrive_valid_q1;
  logic arrive_valid_q2;
  phase_t arrive_phase_q1;
  phase_t arrive_phase_q2;
  logic [NumPhases-1:0] arrived;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q1 <= 1'b0;
      arrive_valid_q2 <= 1'b0;
    end else begin
      arrive_valid_q1 <= iadc_strobe && iadc_valid;
      arrive_valid_q2 <= arrive_valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_phase_q1 <= '0;
      arrive_phase_q2 <= '0;
    end else begin
      if (iadc_strobe && iadc_valid) begin
        arrive_phase_q1 <= iadc_phase;
      end
      if (arrive_valid_q1) begin
        arrive_phase_q2 <= arrive_phase_q1;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      arrived[n] = arrive_valid_q2 && (arrive_phase_q2 == phase_t'(n));
    end
  end

  // RIPPLE ESTIMATE
  logic [BalSlopeW+HalfW-1:0] ripple_product;
  logic [EstimateW-1:0] ripple_q;

  assign ripple_product = cfg.slope * comp_bal_utok.ontime[OnTimeW-1:FineFracW+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ripple_q <= '0;
    end else if (comp_bal_utok.valid) begin
      ripple_q <= (ripple_product > (BalSlopeW + HalfW)'(2 ** EstimateW - 1)) ? '1
                : EstimateW'(ripple_product);
    end
  end

  // LIMIT DECISION
  cur_t arrive_current;
  logic signed [CurW:0] peak;
  logic decide;
  logic [NumPhases-1:0] event_now;
  logic [NumPhases-1:0][EventW-1:0] events_q;

  assign arrive_current = sense_bal_current[arrive_phase_q2];
  assign peak = (CurW + 1)'(arrive_current) + $signed({1'b0, ripple_q});
  assign decide = arrive_valid_q2 && switching && cfg.limit_enable
                  && (count_t'(arrive_phase_q2) < tb_count)
                  && (peak > (CurW + 1)'($signed(
      {1'b0, cfg.limit}
  )));

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      event_now[n] = decide && (arrive_phase_q2 == phase_t'(n));
    end
  end

  logic [NumPhases-1:0] cut_q;
  logic [1:0] hold_periods_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else begin
      cut_q <= event_now;
    end
  end

  // Held to the second boundary, so a whole period without events passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_periods_q <= '0;
    end else if (!switching) begin
      hold_periods_q <= '0;
    end else if (decide) begin
      hold_periods_q <= 2'd2;
    end else if (tb_period_start && hold_periods_q != '0) begin
      hold_periods_q <= hold_periods_q - 2'd1;
    end
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_events
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        events_q[n] <= '0;
      end else if (cut_q[n] && events_q[n] != '1) begin
        events_q[n] <= events_q[n] + EventW'(1);
      end
    end
  end

  assign limit_arrived = arrived;
  assign limit_event   = event_now;
  assign limit_events  = events_q;
  assign limit_cut     = cut_q;
  assign limit_hold    = hold_periods_q != '0;

endmodule
