// Proof harness of the timebase at a fixed period.
module wv_formal_timebase
  import wv_pkg::*;
#(
    parameter int unsigned Period = 25
) (
    input logic   clk,
    input logic   rst_n,
    input logic   enable,
    input count_t count,
    input logic   arm,
    input count_t arm_count,
    input logic   arm_full,
    input logic   restart,
    input count_t restart_count
);

  // INPUTS
  // The first clock is in reset, and every later clock may reset again.
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    assume (count inside {[1 : NumPhases]});
    assume (arm_count inside {[1 : NumPhases]});
    assume (restart_count inside {[1 : NumPhases]});
  end

  tick_t                                   tb_tick;
  phase_t                                  tb_subcycle;
  logic                                    tb_sub_start;
  logic                                    tb_period_start;
  count_t                                  tb_count;
  count_t [CountCopies-1:0]                tb_count_copy;
  tick_t  [  NumPhases-1:0][NumPhases-1:0] tb_starts;
  logic                                    tb_ready;
  logic                                    tb_apply_done;
  tick_t                                   tb_period;

  wv_timebase u_timebase (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enable                (enable),
      .period                (tick_t'(Period)),
      .count                 (count),
      .sense_tb_apply_arm    (arm),
      .sense_tb_apply_count  (arm_count),
      .sense_tb_apply_full   (arm_full),
      .phase_tb_restart      (restart),
      .phase_tb_restart_count(restart_count),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count),
      .tb_count_copy         (tb_count_copy),
      .tb_count_next         (),
      .tb_row_next           (),
      .tb_starts             (tb_starts),
      .tb_ready              (tb_ready),
      .tb_apply_done         (tb_apply_done),
      .tb_period             (tb_period)
  );

  // EXPECTED GRID
  `include "wv_grid.svh"

  function automatic tick_t start_of(input int unsigned n, input int unsigned j);
    return subcycle_start(Period, n, j);
  endfunction

  int unsigned grid_at;
  logic        grid_start;
  phase_t      grid_index;
  logic        table_right;

  always_comb begin
    grid_at = subcycle_at(Period, int'(tb_count), tb_tick);
    grid_start = grid_at < NumPhases;
    grid_index = grid_start ? phase_t'(grid_at) : '0;
    table_right = start_table_exact(Period, tb_starts);
  end

  // HISTORY
  logic   running_q;
  tick_t  tick_q;
  count_t count_q;
  count_t manager_count_q;
  logic   restart_q;
  count_t restart_count_q;

  always_ff @(posedge clk) begin
    running_q       <= u_timebase.running_q;
    tick_q          <= tb_tick;
    count_q         <= tb_count;
    manager_count_q <= count;
    restart_q       <= restart;
    restart_count_q <= restart_count;
  end

  // BUILD STATE
  // Helper invariants of the restoring divider, so that the proof closes by
  // induction instead of by a run through the whole build.
  localparam int unsigned NumerW = TickW + PhaseW - 1;

  int unsigned build_count;
  int unsigned build_index;
  int unsigned build_step;
  int unsigned numerator;
  int unsigned done_bits;
  logic        dividing;
  logic        writing;
  logic        divider_right;
  logic        table_partial;

  assign build_count = int'(u_timebase.div_count_q);
  assign build_index = int'(u_timebase.div_index_q);
  assign build_step  = int'(u_timebase.div_step_q);
  assign numerator   = build_index * Period;
  assign dividing    = u_timebase.table_state_q == 2'd1;
  assign writing     = u_timebase.table_state_q == 2'd2;
  assign done_bits   = numerator >> (NumerW - build_step);

  always_comb begin
    divider_right = build_count inside {[2 : NumPhases]} && build_index inside {[1 : NumPhases - 1]}
                  && build_index < build_count
                  && int'(u_timebase.div_product_q) == numerator;
    if (dividing) begin
      divider_right = divider_right && build_step < NumerW
                    && u_timebase.div_shift_q == NumerW'(numerator << build_step)
                    && int'(u_timebase.div_remainder_q) == done_bits % build_count
                    && int'(u_timebase.div_quotient_q) == done_bits / build_count;
    end
    if (writing) begin
      divider_right = divider_right && build_step == NumerW
                    && int'(u_timebase.div_quotient_q) == numerator / build_count;
    end
  end

  // Entries before the one being built are final. Every other entry is zero
  // from reset or final from an earlier build at the same period.
  always_comb begin
    table_partial = 1'b1;
    for (int unsigned n = 1; n <= NumPhases; n++) begin
      for (int unsigned j = 0; j < NumPhases; j++) begin
        logic [TickW-1:0] expected;
        logic             built;
        expected = (n >= 2 && j >= 1 && j < n) ? start_of(n, j) : '0;
        built = !(dividing || writing) ? u_timebase.table_valid_q
              : (n < build_count || (n == build_count && j < build_index));
        if (tb_starts[n-1][j] != expected && (built || tb_starts[n-1][j] != '0)) begin
          table_partial = 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  logic running;

  assign running = u_timebase.running_q;

  always_comb begin
    if (rst_n && !first) begin
      // subcycle j starts at floor(j*P/N) of the N in force, and nowhere else
      assert (!running || tb_sub_start == grid_start);
      assert (!tb_sub_start || tb_subcycle == grid_index);
      assert (!running || tb_tick < tick_t'(Period));
      assert (tb_count inside {[1 : NumPhases]});

      // the start table is exact once ready, and the counter never runs without it
      assert (!tb_ready || table_right);
      assert (!running || tb_ready);

      // helpers
      assert (!(dividing || writing) || divider_right);
      assert (table_partial);
      assert (u_timebase.table_state_q != 2'd3);
      assert (!(dividing || writing) || (!u_timebase.table_valid_q && !running));
      assert (u_timebase.table_period_q == tick_t'(Period) || (u_timebase.table_period_q == '0
              && u_timebase.table_state_q == 2'd0 && !u_timebase.table_valid_q));
      assert (!u_timebase.table_valid_q || u_timebase.table_state_q == 2'd0);
      assert (running || (tb_tick == '0 && tb_subcycle == '0 && !tb_sub_start));
      assert (!running || (tb_tick >= start_of(
          int'(tb_count), int'(tb_subcycle)
      ) && tb_tick < start_of(
          int'(tb_count), int'(tb_subcycle) + 1
      )));
      assert (!running || count_t'(tb_subcycle) < tb_count);
      assert (!u_timebase.armed_q || u_timebase.armed_count_q inside {[1 : NumPhases]});
      assert (!tb_period_start || (tb_sub_start && tb_tick == '0));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first && !$past(first) && $past(rst_n)) begin
      // ticks count up and wrap at P, or restart the grid
      assert (!(running && running_q) || tb_period_start || tb_tick == tick_q + tick_t'(1));
      assert (!(running && running_q && tb_period_start)
              || tick_q == tick_t'(Period - 1) || restart_q);

      // N changes only at a period start, and a restart takes its own count
      assert (!(running && running_q) || tb_count == count_q || tb_period_start);
      assert (!(running && running_q && restart_q) || tb_count == restart_count_q);

      // a stopped timebase holds the manager's N, whatever is armed
      assert (running_q || tb_count == manager_count_q);
    end
  end

endmodule
