// Active balance: per-phase trim integrators and the cycle-by-cycle current limit.
module wv_bal
  import wv_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    switching,
    input  logic                    tb_period_start,
    input  count_t                  tb_count,
    input  cur_t    [NumPhases-1:0] sense_bal_current,
    input  logic                    iadc_strobe,
    input  logic                    iadc_valid,
    input  phase_t                  iadc_phase,
    input  utok_t                   comp_bal_utok,
    input  logic                    nlt_bal_hold,
    input  regbus_t                 regs_bal_bus,
    output regrsp_t                 bal_regs_rsp,
    output logic    [          1:0] bal_regs_irq,       // clip, limit
    output trim_t   [NumPhases-1:0] bal_dist_trim,
    output logic    [NumPhases-1:0] bal_dpwm_cut,
    output logic    [NumPhases-1:0] bal_prot_limit,
    output logic                    bal_comp_hold
);

  localparam int unsigned CorrW = BalClipW + 1;  // integer part of an integrator
  localparam int unsigned BalErrW = CurW + 2;  // current minus mean
  localparam int unsigned ProductW = BalErrW + BalGainW + 1;
  localparam int unsigned PropProductW = BalErrW + BalPropW + 1;
  localparam int unsigned StepW = BalIntW + 3;  // both products, aligned
  localparam int unsigned NextW = BalIntW + 4;
  localparam int unsigned QuadW = CurW + 2;
  localparam int unsigned EventW = 16;

  typedef logic signed [BalIntW-1:0] integ_t;
  typedef logic signed [BalErrW-1:0] err_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [PropProductW-1:0] prop_product_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [NextW-1:0] next_t;
  typedef logic signed [QuadW-1:0] quad_t;

  // CONFIGURATION IN FORCE
  bal_cfg_t cfg;
  logic running;
  logic [NumPhases-1:0] at_clip_q;
  integ_t [NumPhases-1:0] integ_q;
  trim_t [NumPhases-1:0] trim_q;
  logic [NumPhases-1:0][CorrW-1:0] correction;
  logic [NumPhases-1:0][EventW-1:0] limit_events;

  wv_regs_bal u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .switching       (switching),
      .regs_bal_bus    (regs_bal_bus),
      .bal_regs_rsp    (bal_regs_rsp),
      .bal_cfg         (cfg),
      .bal_at_clip     (at_clip_q),
      .bal_trim        (trim_q),
      .bal_correction  (correction),
      .bal_limit_events(limit_events)
  );

  assign running = switching && cfg.enable;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      correction[n] = CorrW'(integ_q[n] >>> BalIntFracW);
    end
  end

  // CURRENT LIMIT
  logic [NumPhases-1:0] arrived;
  logic [NumPhases-1:0] event_now;

  wv_bal_limit #(
      .EventW(EventW)
  ) u_limit (
      .clk              (clk),
      .rst_n            (rst_n),
      .switching        (switching),
      .tb_period_start  (tb_period_start),
      .tb_count         (tb_count),
      .cfg              (cfg),
      .comp_bal_utok    (comp_bal_utok),
      .sense_bal_current(sense_bal_current),
      .iadc_strobe      (iadc_strobe),
      .iadc_valid       (iadc_valid),
      .iadc_phase       (iadc_phase),
      .limit_arrived    (arrived),
      .limit_event      (event_now),
      .limit_events     (limit_events),
      .limit_cut        (bal_dpwm_cut),
      .limit_hold       (bal_comp_hold)
  );

  assign bal_prot_limit = bal_dpwm_cut;

  // PERIOD RECORD
  // What happened since the last boundary decides which phases may update.
  typedef struct packed {
    cur_t [NumPhases-1:0] current;
    logic [NumPhases-1:0] sampled;
    logic [NumPhases-1:0] limited;
    logic                 held;
    count_t               count;
    logic [BalGainW-1:0]  gain;
    logic [BalPropW-1:0]  prop;
    logic [BalClipW-1:0]  clip;
  } record_t;

  logic [NumPhases-1:0] sampled_q;
  logic [NumPhases-1:0] limited_q;
  logic held_q;
  record_t record_now;  // the period that ends in this clock

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_q <= '0;
      limited_q <= '0;
      held_q    <= 1'b0;
    end else if (tb_period_start) begin
      sampled_q <= '0;
      limited_q <= '0;
      held_q    <= 1'b0;
    end else begin
      sampled_q <= sampled_q | arrived;
      limited_q <= limited_q | event_now;
      held_q    <= held_q | nlt_bal_hold;
    end
  end

  always_comb begin
    record_now.current = sense_bal_current;
    record_now.sampled = sampled_q | arrived;
    record_now.limited = limited_q | event_now;
    record_now.held    = held_q | nlt_bal_hold;
    record_now.count   = tb_count;
    record_now.gain    = cfg.gain;
    record_now.prop    = cfg.prop;
    record_now.clip    = cfg.clip;
  end

  // UPDATE SEQUENCE
  typedef enum logic [3:0] {
    UpdIdle,
    UpdSum,
    UpdTotal,
    UpdMean,
    UpdMeanWait,
    UpdIntegrate,
    UpdDrain,
    UpdDither,
    UpdTrimSum,
    UpdTrimTotal,
    UpdTrimMean,
    UpdTrimMeanWait,
    UpdRemainder,
    UpdPrefix
  } update_state_e;

  update_state_e state_q;
  phase_t index_q;
  logic boundary;
  logic last_index;
  logic finishing;  // last clock of an update
  logic sequence_free;
  logic waiting_q;  // a boundary waits for its update
  logic start_now;
  logic start_waiting;
  logic start;

  assign boundary = running && tb_period_start;
  assign last_index = index_q == phase_t'(NumPhases - 1);
  assign finishing = state_q == UpdPrefix && last_index;
  assign sequence_free = state_q == UpdIdle || finishing;
  assign start_waiting = running && sequence_free && waiting_q;
  assign start_now = boundary && sequence_free && !waiting_q;
  assign start = start_now || start_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= UpdIdle;
      index_q <= '0;
    end else if (!running) begin
      state_q <= UpdIdle;
      index_q <= '0;
    end else begin
      unique case (state_q)
        UpdIdle: if (start) state_q <= UpdSum;
        UpdSum: state_q <= UpdTotal;
        UpdTotal: state_q <= UpdMean;
        UpdMean: state_q <= UpdMeanWait;
        UpdMeanWait: begin
          state_q <= UpdIntegrate;
          index_q <= '0;
        end
        UpdIntegrate: begin
          index_q <= index_q + phase_t'(1);
          if (last_index) state_q <= UpdDrain;
        end
        UpdDrain: begin
          index_q <= index_q + phase_t'(1);
          if (index_q == phase_t'(3)) state_q <= UpdDither;
        end
        UpdDither: state_q <= UpdTrimSum;
        UpdTrimSum: state_q <= UpdTrimTotal;
        UpdTrimTotal: state_q <= UpdTrimMean;
        UpdTrimMean: state_q <= UpdTrimMeanWait;
        UpdTrimMeanWait: state_q <= UpdRemainder;
        UpdRemainder: begin
          state_q <= UpdPrefix;
          index_q <= '0;
        end
        UpdPrefix: begin
          index_q <= index_q + phase_t'(1);
          if (last_index) state_q <= start ? UpdSum : UpdIdle;
        end
        default: state_q <= UpdIdle;
      endcase
    end
  end

  // WAITING RECORD
  // A grid restart can end a period while the update of the previous
  // boundary runs, so that period's record waits here and its update follows
  // the running one. A third boundary before then needs a second restart
  // after an apply that raised POPULATED, and its period is merged into the
  // waiting record to keep the sequence from falling behind.
  record_t waiting_record_q;
  record_t merged_record;
  logic    take_record;
  logic    merge_record;

  assign take_record  = boundary && !start_now;
  assign merge_record = waiting_q && !start_waiting;

  always_comb begin
    merged_record         = record_now;
    merged_record.sampled = waiting_record_q.sampled | record_now.sampled;
    merged_record.limited = waiting_record_q.limited | record_now.limited;
    merged_record.held    = waiting_record_q.held | record_now.held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (!running) begin
      waiting_q <= 1'b0;
    end else if (take_record) begin
      waiting_q <= 1'b1;
    end else if (start_waiting) begin
      waiting_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_record_q <= '0;
    end else if (take_record) begin
      waiting_record_q <= merge_record ? merged_record : record_now;
    end
  end

  // SNAPSHOT AT THE START
  record_t start_record;
  logic [NumPhases-1:0] fresh;
  cur_t [NumPhases-1:0] current_q;
  logic [NumPhases-1:0] fresh_q;
  logic [BalGainW-1:0] gain_q;  // values in force at the boundary
  logic [BalPropW-1:0] prop_q;
  logic [BalClipW-1:0] clip_q;
  count_t count_q;
  count_t count_before_q;  // N of the previous update, 0 after a stop
  logic [NumPhases-1:0] added;

  assign start_record = start_waiting ? waiting_record_q : record_now;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      fresh[n] = count_t'(n) < start_record.count && start_record.sampled[n]
                 && !start_record.limited[n] && !start_record.held;
      added[n] = count_t'(n) < start_record.count && count_t'(n) >= count_before_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q      <= '0;
      fresh_q        <= '0;
      gain_q         <= '0;
      prop_q         <= '0;
      clip_q         <= '0;
      count_q        <= '0;
      count_before_q <= '0;
    end else if (!running) begin
      count_before_q <= '0;
    end else if (start) begin
      current_q      <= start_record.current;
      fresh_q        <= fresh;
      gain_q         <= start_record.gain;
      prop_q         <= start_record.prop;
      clip_q         <= start_record.clip;
      count_q        <= start_record.count;
      count_before_q <= start_record.count;
    end
  end

  // FRACTION DITHER
  // One fine LSB of on-time moves a phase current by several percent at
  // P = 64, so the integer part alone would leave a slow limit cycle. A
  // first-order sigma-delta on the top fraction bits adds a carry to the
  // integer part, and the mean shift of each phase follows x exactly.
  localparam int unsigned DitherW = 8;

  typedef logic signed [CorrW:0] dithered_t;

  logic [NumPhases-1:0][DitherW-1:0] dither_q;
  dithered_t [NumPhases-1:0] dithered_q;
  logic [NumPhases-1:0][DitherW:0] dither_sum;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      dither_sum[n] = {1'b0, dither_q[n]} + {1'b0, integ_q[n][BalIntFracW-1-:DitherW]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dither_q   <= '0;
      dithered_q <= '0;
    end else if (!running) begin
      dither_q   <= '0;
      dithered_q <= '0;
    end else if (start) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (added[n]) begin
          dither_q[n] <= '0;
        end
      end
    end else if (state_q == UpdDither) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (count_t'(n) < count_q) begin
          dither_q[n] <= dither_sum[n][DitherW-1:0];
          dithered_q[n] <= dithered_t'($signed(
              correction[n]
          )) + dithered_t'({1'b0, dither_sum[n][DitherW]});
        end
      end
    end
  end

  // SUMS AND MEANS
  // One mean unit serves the current mean and the integrator mean in turn.
  quad_t [1:0] quad_q;
  cur_total_t total_q;
  count_t total_count_q;
  logic [CountW-1:0] fresh_count;
  logic mean_valid;
  logic signed [CurW:0] mean_value;

  always_comb begin
    fresh_count = '0;
    for (int n = 0; n < NumPhases; n++) begin
      fresh_count = fresh_count + CountW'(fresh_q[n]);
    end
  end

  quad_t [NumPhases-1:0] quad_operand;
  quad_t [1:0] quad_sum;

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      if (state_q == UpdSum) begin
        quad_operand[n] = fresh_q[n] ? quad_t'(current_q[n]) : '0;
      end else begin
        quad_operand[n] = (count_t'(n) < count_q) ? quad_t'(dithered_q[n]) : '0;
      end
    end
    for (int q = 0; q < 2; q++) begin
      quad_sum[q] = (quad_operand[4*q] + quad_operand[4*q+1])
                  + (quad_operand[4*q+2] + quad_operand[4*q+3]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_q <= '0;
    end else if (state_q == UpdSum || state_q == UpdTrimSum) begin
      quad_q <= quad_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q       <= '0;
      total_count_q <= '0;
    end else if (state_q == UpdTotal || state_q == UpdTrimTotal) begin
      total_q       <= cur_total_t'(quad_q[0]) + cur_total_t'(quad_q[1]);
      total_count_q <= (state_q == UpdTotal) ? fresh_count : count_q;
    end
  end

  wv_bal_mean u_mean (
      .clk          (clk),
      .rst_n        (rst_n),
      .mean_in_valid(state_q == UpdMean || state_q == UpdTrimMean),
      .mean_in_sum  (total_q),
      .mean_in_count(total_count_q),
      .mean_valid   (mean_valid),
      .mean_value   (mean_value)
  );

  // INTEGRATORS
  // Five stages per phase: error and its change, integral product,
  // proportional product, step, clamped sum. One phase enters per clock, so
  // each multiplier serves all eight. The proportional path acts through the
  // change of the error, so the integrator holds the whole trim and its clamp
  // bounds both paths.
  logic err_valid_q;
  phase_t err_phase_q;
  err_t err_q;
  err_t change_q;
  err_t [NumPhases-1:0] err_before_q;  // error of the latest fresh update
  err_t err_now;
  logic product_valid_q;
  phase_t product_phase_q;
  product_t product_q;
  err_t product_change_q;
  logic prop_valid_q;
  phase_t prop_phase_q;
  product_t prop_gain_product_q;
  prop_product_t prop_product_q;
  logic step_valid_q;
  phase_t step_phase_q;
  step_t step_q;

  assign err_now = err_t'(current_q[index_q]) - err_t'(mean_value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q     <= 1'b0;
      product_valid_q <= 1'b0;
      prop_valid_q    <= 1'b0;
      step_valid_q    <= 1'b0;
    end else begin
      err_valid_q     <= running && state_q == UpdIntegrate && fresh_q[index_q];
      product_valid_q <= running && err_valid_q;
      prop_valid_q    <= running && product_valid_q;
      step_valid_q    <= running && prop_valid_q;
    end
  end

  // Current and mean both lie within the current range, so the error needs
  // one bit less than err_t and its change cannot wrap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_phase_q <= '0;
      err_q       <= '0;
      change_q    <= '0;
    end else if (state_q == UpdIntegrate) begin
      err_phase_q <= index_q;
      err_q       <= err_now;
      change_q    <= err_now - err_before_q[index_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_before_q <= '0;
    end else if (!running) begin
      err_before_q <= '0;
    end else if (start) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (added[n]) begin
          err_before_q[n] <= '0;
        end
      end
    end else if (state_q == UpdIntegrate && fresh_q[index_q]) begin
      err_before_q[index_q] <= err_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_phase_q  <= '0;
      product_q        <= '0;
      product_change_q <= '0;
    end else if (err_valid_q) begin
      product_phase_q  <= err_phase_q;
      product_q        <= product_t'(err_q) * product_t'($signed({1'b0, gain_q}));
      product_change_q <= change_q;
    end
  end

  prop_product_t prop_operand;

  assign prop_operand = prop_product_t'($signed({1'b0, prop_q}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_phase_q        <= '0;
      prop_gain_product_q <= '0;
      prop_product_q      <= '0;
    end else if (product_valid_q) begin
      prop_phase_q        <= product_phase_q;
      prop_gain_product_q <= product_q;
      prop_product_q      <= prop_product_t'(product_change_q) * prop_operand;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_phase_q <= '0;
      step_q       <= '0;
    end else if (prop_valid_q) begin
      step_phase_q <= prop_phase_q;
      step_q       <= step_t'(prop_gain_product_q)
                    + (step_t'(prop_product_q) <<< (BalIntFracW - BalPropFracW));
    end
  end

  next_t integ_next;
  next_t bound;
  logic  clamp_high;
  logic  clamp_low;
  logic  clip_seen_q;

  assign integ_next = next_t'(integ_q[step_phase_q]) - next_t'(step_q);
  assign bound = next_t'({1'b0, clip_q, BalIntFracW'(0)});
  assign clamp_high = integ_next > bound;
  assign clamp_low = integ_next < -bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q   <= '0;
      at_clip_q <= '0;
    end else if (!running) begin
      integ_q   <= '0;
      at_clip_q <= '0;
    end else if (start) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (added[n]) begin
          integ_q[n]   <= '0;
          at_clip_q[n] <= 1'b0;
        end
      end
    end else if (step_valid_q) begin
      integ_q[step_phase_q] <= clamp_high ? integ_t'(bound) : clamp_low ? integ_t'(-bound)
                             : integ_t'(integ_next);
      at_clip_q[step_phase_q] <= integ_next >= bound || integ_next <= -bound;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_seen_q <= 1'b0;
    end else if (!running || start) begin
      clip_seen_q <= 1'b0;
    end else if (step_valid_q && (clamp_high || clamp_low)) begin
      clip_seen_q <= 1'b1;
    end
  end

  // TRIMS
  // Each trim is the running sum of the integer parts less the same share of
  // their sum, so the last active trim is zero and the residue that hands a
  // trim to the next phase leaves each phase its own. The remainder of the
  // rounded mean is at most 4 in magnitude for any sum, so its spread over
  // the phases comes from a table indexed by count and multiple.
  localparam int unsigned RemW = 5;
  localparam int unsigned MultipleW = 7;  // up to 8 times the remainder
  localparam int unsigned ShareW = 5;

  typedef logic signed [RemW-1:0] rem_t;
  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic signed [ShareW-1:0] share_t;
  typedef share_t [2**MultipleW-1:0] share_row_t;
  typedef share_row_t [NumPhases:0] share_table_t;

  // round(m / n) as floor((2m + n) / 2n), on constants only
  function automatic share_table_t share_table();
    share_table_t rows;
    rows = '0;
    for (int n = 1; n <= NumPhases; n++) begin
      for (int code = 0; code < 2 ** MultipleW; code++) begin
        int multiple;
        int numerator;
        int quotient;
        multiple  = int'(multiple_t'(code));
        numerator = 2 * multiple + n;
        quotient  = numerator / (2 * n);
        if (numerator < 0 && quotient * 2 * n != numerator) quotient = quotient - 1;
        rows[n][code] = share_t'(quotient);
      end
    end
    return rows;
  endfunction

  localparam share_table_t ShareTable = share_table();

  rem_t mean_times_count;
  rem_t remainder_q;

  // Only the low bits are kept, which is exact because the remainder is small
  always_comb begin
    mean_times_count = '0;
    for (int k = 0; k < CountW; k++) begin
      if (count_q[k]) mean_times_count = mean_times_count + (rem_t'(mean_value) <<< k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
    end else if (state_q == UpdRemainder) begin
      remainder_q <= rem_t'(total_q) - mean_times_count;
    end
  end

  trim_t run_q;
  trim_t run_next;
  multiple_t multiple_q;
  multiple_t multiple_next;
  logic [MultipleW-1:0] share_code;  // table row entry of the signed multiple
  share_t share_next;
  share_t share_q;
  logic prefix_write;
  logic trim_write_q;
  phase_t trim_index_q;

  assign run_next = run_q + trim_t'(dithered_q[index_q]) - trim_t'(mean_value);
  assign multiple_next = multiple_q + multiple_t'(remainder_q);
  assign share_code = multiple_next;
  assign share_next = (count_q > count_t'(NumPhases)) ? '0 : ShareTable[count_q][share_code];
  assign prefix_write = state_q == UpdPrefix && count_t'(index_q) < count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= '0;
      multiple_q <= '0;
      share_q    <= '0;
    end else if (state_q == UpdRemainder) begin
      run_q      <= '0;
      multiple_q <= '0;
    end else if (prefix_write) begin
      run_q      <= run_next;
      multiple_q <= multiple_next;
      share_q    <= share_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_write_q <= 1'b0;
    end else begin
      trim_write_q <= running && prefix_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_index_q <= '0;
    end else if (prefix_write) begin
      trim_index_q <= index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_q <= '0;
    end else if (!running) begin
      trim_q <= '0;
    end else if (trim_write_q) begin
      trim_q[trim_index_q] <= run_q - trim_t'(share_q);
    end
  end

  assign bal_dist_trim = trim_q;

  // INTERRUPTS
  logic clip_irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_irq_q <= 1'b0;
    end else begin
      clip_irq_q <= running && state_q == UpdPrefix && last_index && clip_seen_q;
    end
  end

  assign bal_regs_irq = {clip_irq_q, |bal_dpwm_cut};

  // The sequence reads the mean at a fixed clock and needs no strobe
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = mean_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
