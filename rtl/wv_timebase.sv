// Tick and subcycle counters, subcycle start table and apply boundary.
module wv_timebase
  import wv_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    enable,
    input  tick_t                                   period,
    input  count_t                                  count,
    input  logic                                    sense_tb_apply_arm,
    input  count_t                                  sense_tb_apply_count,
    input  logic                                    sense_tb_apply_full,
    input  logic                                    phase_tb_restart,
    input  count_t                                  phase_tb_restart_count,
    output tick_t                                   tb_tick,
    output phase_t                                  tb_subcycle,
    output logic                                    tb_sub_start,
    output logic                                    tb_period_start,
    output count_t                                  tb_count,
    output count_t [CountCopies-1:0]                tb_count_copy,
    output count_t                                  tb_count_next,
    output phase_t                                  tb_row_next,
    output tick_t  [  NumPhases-1:0][NumPhases-1:0] tb_starts,
    output logic                                    tb_ready,
    output logic                                    tb_apply_done,
    output tick_t                                   tb_period
);

  // j*P for j up to 7 and P up to 256
  localparam int unsigned NumerW = TickW + PhaseW - 1;
  localparam int unsigned StepW = $clog2(NumerW + 1);

  typedef enum logic [1:0] {
    TableIdle,
    TableDivide,
    TableWrite
  } table_state_e;

  function automatic count_t saturate_count(input count_t value);
    if (value == '0) begin
      saturate_count = count_t'(1);
    end else if (value > count_t'(NumPhases)) begin
      saturate_count = count_t'(NumPhases);
    end else begin
      saturate_count = value;
    end
  endfunction

  // STATE
  table_state_e table_state_q;
  tick_t table_period_q;
  logic table_valid_q;
  count_t div_count_q;  // divisor N
  phase_t div_index_q;  // numerator index j
  logic [NumerW-1:0] div_product_q;  // j*P, built by adding P
  logic [NumerW-1:0] div_shift_q;
  logic [CountW-1:0] div_remainder_q;
  tick_t div_quotient_q;  // floor(j*P/N) is below P
  logic [StepW-1:0] div_step_q;

  logic running_q;
  logic armed_q;
  logic armed_full_q;  // an apply, not only an N change
  count_t armed_count_q;

  // START TABLE
  logic table_start;
  logic [CountW:0] div_trial;
  logic div_fits;
  logic div_last_step;
  logic div_last_index;

  // A period change while stopped restarts a build in progress. The table
  // is not cleared at the start, because every entry a count can read is
  // written again before the table is valid, and a clear would hang the 576
  // table flops on this compare.
  assign table_start = !running_q && (period != table_period_q
                                      || (table_state_q == TableIdle && !table_valid_q));
  assign div_trial = {div_remainder_q, div_shift_q[NumerW-1]};
  assign div_fits = div_trial >= {1'b0, div_count_q};
  assign div_last_step = div_step_q == StepW'(NumerW - 1);
  assign div_last_index = div_index_q == phase_t'(div_count_q - count_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state_q   <= TableIdle;
      table_period_q  <= '0;
      table_valid_q   <= 1'b0;
      div_count_q     <= '0;
      div_index_q     <= '0;
      div_product_q   <= '0;
      div_shift_q     <= '0;
      div_remainder_q <= '0;
      div_quotient_q  <= '0;
      div_step_q      <= '0;
      tb_starts       <= '0;
    end else begin
      if (table_start) begin
        table_state_q   <= TableDivide;
        table_period_q  <= period;
        table_valid_q   <= 1'b0;
        div_count_q     <= count_t'(2);
        div_index_q     <= phase_t'(1);
        div_product_q   <= NumerW'(period);
        div_shift_q     <= NumerW'(period);
        div_remainder_q <= '0;
        div_quotient_q  <= '0;
        div_step_q      <= '0;
      end else begin
        unique case (table_state_q)
          // one restoring step per clock
          TableDivide: begin
            div_shift_q    <= div_shift_q << 1;
            div_quotient_q <= {div_quotient_q[TickW-2:0], div_fits};
            if (div_fits) begin
              div_remainder_q <= CountW'(div_trial - {1'b0, div_count_q});
            end else begin
              div_remainder_q <= div_trial[CountW-1:0];
            end
            div_step_q <= div_step_q + StepW'(1);
            if (div_last_step) begin
              table_state_q <= TableWrite;
            end
          end

          // store floor(j*P/N), then move to the next j or N
          TableWrite: begin
            tb_starts[phase_t'(div_count_q-count_t'(1))][div_index_q] <= div_quotient_q;
            div_remainder_q <= '0;
            div_quotient_q <= '0;
            div_step_q <= '0;
            if (!div_last_index) begin
              div_index_q   <= div_index_q + phase_t'(1);
              div_product_q <= div_product_q + NumerW'(table_period_q);
              div_shift_q   <= div_product_q + NumerW'(table_period_q);
              table_state_q <= TableDivide;
            end else if (div_count_q != count_t'(NumPhases)) begin
              div_count_q   <= div_count_q + count_t'(1);
              div_index_q   <= phase_t'(1);
              div_product_q <= NumerW'(table_period_q);
              div_shift_q   <= NumerW'(table_period_q);
              table_state_q <= TableDivide;
            end else begin
              table_valid_q <= 1'b1;
              table_state_q <= TableIdle;
            end
          end

          default: table_state_q <= TableIdle;
        endcase
      end
    end
  end

  // The table is only rebuilt while stopped, so ready never falls under a
  // running counter.
  assign tb_ready = table_valid_q && (running_q || (period == table_period_q));

  // COUNTERS
  logic   wrap;
  logic   restart;
  logic   apply_now;
  tick_t  tick_next;
  phase_t subcycle_next;
  logic   sub_next;

  // Period in force, for units that must not follow a staged change
  assign tb_period = table_period_q;

  assign wrap = running_q && (tb_tick == table_period_q - tick_t'(1));
  assign restart = running_q && phase_tb_restart;
  assign apply_now = armed_q && (!running_q || wrap || restart);
  assign tick_next = tb_tick + tick_t'(1);
  assign subcycle_next = tb_subcycle + phase_t'(1);
  assign sub_next = (count_t'(subcycle_next) < tb_count) && (subcycle_next != '0)
                    && (tick_next == tb_starts[phase_t'(tb_count-count_t'(1))][subcycle_next]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      tb_tick         <= '0;
      tb_subcycle     <= '0;
      tb_sub_start    <= 1'b0;
      tb_period_start <= 1'b0;
    end else if (!enable) begin
      running_q       <= 1'b0;
      tb_tick         <= '0;
      tb_subcycle     <= '0;
      tb_sub_start    <= 1'b0;
      tb_period_start <= 1'b0;
    end else if (!running_q) begin
      running_q       <= tb_ready;
      tb_tick         <= '0;
      tb_subcycle     <= '0;
      tb_sub_start    <= tb_ready;
      tb_period_start <= tb_ready;
    end else if (wrap || restart) begin
      tb_tick         <= '0;
      tb_subcycle     <= '0;
      tb_sub_start    <= 1'b1;
      tb_period_start <= 1'b1;
    end else begin
      tb_tick         <= tick_next;
      tb_sub_start    <= sub_next;
      tb_period_start <= 1'b0;
      if (sub_next) begin
        tb_subcycle <= subcycle_next;
      end
    end
  end

  // APPLY BOUNDARY
  // A stopped timebase keeps the manager's N. An arm it takes there may come
  // from a request made before the stop, so only its apply-done is passed on.
  count_t count_next;

  always_comb begin
    if (!running_q) begin
      count_next = saturate_count(count);
    end else if (restart) begin
      count_next = saturate_count(phase_tb_restart_count);
    end else if (apply_now) begin
      count_next = armed_count_q;
    end else begin
      count_next = tb_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q       <= 1'b0;
      armed_full_q  <= 1'b0;
      armed_count_q <= '0;
      tb_count      <= count_t'(1);
      tb_apply_done <= 1'b0;
    end else begin
      // An arm that meets a restart came from a request before it, and the
      // V scheduler marks that apply again on the new grid.
      armed_q       <= !restart && (sense_tb_apply_arm || (armed_q && !apply_now));
      tb_apply_done <= apply_now && armed_full_q;
      if (sense_tb_apply_arm) begin
        armed_count_q <= saturate_count(sense_tb_apply_count);
        armed_full_q  <= sense_tb_apply_full;
      end
      tb_count <= count_next;
    end
  end

  // COUNT COPIES
  // The sense unit (three, for its scheduler, current sampler and light-load
  // select), the phase manager (two, for its tables and its single-phase
  // modes) and the DPWM take their own copies of N, because each decodes it
  // into hundreds of table and queue selects. The edge map registers copies
  // of its own from tb_count_next, and its start table row from tb_row_next,
  // so that both ports end in flops there.
  assign tb_count_next = count_next;
  assign tb_row_next   = phase_t'(count_next - count_t'(1));

  // The copies are kept through synthesis, which would merge them back into
  // tb_count otherwise.
  for (genvar copy = 0; copy < CountCopies; copy++) begin : g_count_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tb_count_copy[copy] <= count_t'(1);
      end else begin
        tb_count_copy[copy] <= count_next;
      end
    end
  end

endmodule
