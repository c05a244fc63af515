// Assertions on the timebase, bound to every wv_timebase instance.
module wv_timebase_chk
  import wv_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    enable,
    input count_t                                  count,
    input tick_t                                   table_period,
    input logic                                    running,
    input tick_t                                   tb_tick,
    input phase_t                                  tb_subcycle,
    input logic                                    tb_sub_start,
    input logic                                    tb_period_start,
    input count_t                                  tb_count,
    input count_t [CountCopies-1:0]                tb_count_copy,
    input count_t                                  tb_count_next,
    input phase_t                                  tb_row_next,
    input tick_t  [  NumPhases-1:0][NumPhases-1:0] tb_starts,
    input logic                                    tb_ready,
    input logic                                    tb_apply_done
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // COUNTER SEQUENCE
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running |-> tb_tick < table_period);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_count inside {[1 : NumPhases]} && count_t'(tb_subcycle) < tb_count);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_period_start |-> tb_sub_start && tb_tick == '0 && tb_subcycle == '0);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_sub_start |-> tb_tick == tb_starts[phase_t'(tb_count-count_t'(1))][tb_subcycle]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running && $past(
      running
  ) && !tb_period_start |-> tb_tick == $past(
      tb_tick
  ) + tick_t'(1));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running && $past(
      running
  ) && tb_sub_start && !tb_period_start |-> tb_subcycle == $past(
      tb_subcycle
  ) + phase_t'(1));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !running |-> !tb_sub_start && !tb_period_start && tb_tick == '0);

  // N AND THE TABLE HOLD WHILE RUNNING
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running && $past(
      running
  ) && tb_count != $past(
      tb_count
  ) |-> tb_period_start);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running |-> tb_ready && $stable(
      tb_starts
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !enable |=> !running);

  // N WHILE STOPPED
  // A stopped timebase holds the manager's N, which the first period then
  // takes. An arm from before the stop or one taken while stopped never
  // shows its N.
  function automatic count_t legal_count(input count_t value);
    if (value == '0) return count_t'(1);
    if (value > count_t'(NumPhases)) return count_t'(NumPhases);
    return value;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !running |=> tb_count == legal_count(
      $past(count)
  ));

  // GRID
  // Subcycle j starts at floor(j*P/N) of the N in force, and the table
  // holds exactly those starts for every N once it is ready.
  `include "wv_grid.svh"

  int unsigned grid_at;
  logic        on_grid;
  phase_t      grid_index;
  logic        table_exact;

  always_comb begin
    grid_at = subcycle_at(int'(table_period), int'(tb_count), tb_tick);
    on_grid = grid_at < NumPhases;
    grid_index = on_grid ? phase_t'(grid_at) : '0;
    table_exact = start_table_exact(int'(table_period), tb_starts);
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running |-> tb_sub_start == on_grid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_sub_start |-> tb_subcycle == grid_index);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tb_ready |-> table_exact);

  // COUNT COPIES
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_count_copy == {CountCopies{tb_count}});

  // NEXT COUNT AND ROW
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tb_count_next inside {[1 : NumPhases]} && 32'(tb_row_next) + 1 == 32'(tb_count_next));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 1'b1 |=> tb_count == $past(
      tb_count_next
  ));

endmodule

bind wv_timebase wv_timebase_chk u_timebase_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (enable),
    .count          (count),
    .table_period   (table_period_q),
    .running        (running_q),
    .tb_tick        (tb_tick),
    .tb_subcycle    (tb_subcycle),
    .tb_sub_start   (tb_sub_start),
    .tb_period_start(tb_period_start),
    .tb_count       (tb_count),
    .tb_count_copy  (tb_count_copy),
    .tb_count_next  (tb_count_next),
    .tb_row_next    (tb_row_next),
    .tb_starts      (tb_starts),
    .tb_ready       (tb_ready),
    .tb_apply_done  (tb_apply_done)
);
