// Token timing and tags of the loop as the formal harnesses see them at the distributor.
module wv_formal_tokens
  import wv_pkg::*;
#(
    parameter int unsigned Period = 19,
    parameter count_t Populated = count_t'(3)
) (
    input  logic             clk,
    input  logic             first,            // reset clock of the harness
    input  logic             running,          // timebase running
    input  logic             restart,          // grid restart in this clock
    input  tick_t            tb_tick,
    input  count_t           tb_count,
    input  logic             tb_period_start,
    input  logic       [3:0] lead,             // ticks from a token to its subcycle start
    input  logic             next_three,       // N of the next period is 3
    output logic             token,
    output count_t           token_count,
    output phase_t           token_subcycle,
    output tick_t            token_sublen,
    output period_id_t       token_period,
    output logic             epoch,
    output logic             arm,
    output count_t           arm_count
);

  `include "wv_grid.svh"

  // TOKENS
  // A token reaches the distributor lead ticks before the start of its
  // subcycle, on the grid in force or, past the period end, on the grid of
  // the next period, whose N is chosen and armed with its first token.
  // After a restart the first tokens are those of the second period of the
  // new grid, and the epoch toggles.
  period_id_t        period_count_q;
  period_id_t        period_now;
  count_t            next_count_q;
  count_t            next_count;
  logic              epoch_q;
  logic              hold_q;  // the restart's own period gets no tokens
  logic              restart_seen_q;
  int unsigned       target;
  logic              target_next;
  tick_t             target_tick;
  logic              target_start;
  logic              decide;  // N of the next period chosen now
  logic        [3:0] spacing_q;  // clocks since the latest token, saturating

  // Starts and lengths of the two grids are constants, so the token logic
  // holds no divider.
  typedef tick_t [2:0] grid_t;

  function automatic grid_t grid_starts(input int unsigned n);
    for (int unsigned j = 0; j < 3; j++)
    grid_starts[j] = j < n ? subcycle_start(Period, n, j) : tick_t'(Period);
  endfunction

  function automatic grid_t grid_lengths(input int unsigned n);
    for (int unsigned j = 0; j < 3; j++)
    grid_lengths[j] = j < n ? subcycle_length(Period, n, j) : '0;
  endfunction

  localparam grid_t StartsTwo = grid_starts(2);
  localparam grid_t StartsThree = grid_starts(3);
  localparam grid_t LengthsTwo = grid_lengths(2);
  localparam grid_t LengthsThree = grid_lengths(3);

  assign period_now = period_count_q + period_id_t'(tb_period_start);
  assign next_count = next_three ? count_t'(3) : count_t'(2);
  assign epoch = epoch_q;

  // Tokens come at least five clocks apart. Only a stop and start within a
  // few clocks makes two closer, and the later one is then left out.
  always_comb begin
    grid_t starts;
    grid_t lengths;
    target         = int'(tb_tick) + int'(lead);
    target_next    = target >= Period;
    token_count    = target_next ? (target == Period ? next_count : next_count_q) : tb_count;
    target_tick    = tick_t'(target_next ? target - Period : target);
    starts         = token_count == count_t'(3) ? StartsThree : StartsTwo;
    lengths        = token_count == count_t'(3) ? LengthsThree : LengthsTwo;
    target_start   = 1'b0;
    token_subcycle = '0;
    token_sublen   = '0;
    for (int j = 0; j < 3; j++) begin
      if (starts[j] == target_tick && starts[j] != tick_t'(Period)) begin
        target_start   = 1'b1;
        token_subcycle = phase_t'(j);
        token_sublen   = lengths[j];
      end
    end
    token = running && !first && !restart && target_start && (target_next || !hold_q)
            && spacing_q >= 4'd5;
    token_period = period_now + period_id_t'(target_next);
    decide = running && !first && !restart && target == Period;
    arm = decide && next_count != tb_count;
    arm_count = next_count;
  end

  always_ff @(posedge clk) begin
    if (first) begin
      period_count_q <= '0;
      next_count_q   <= count_t'(2);
      epoch_q        <= 1'b0;
      hold_q         <= 1'b0;
      restart_seen_q <= 1'b0;
      spacing_q      <= '1;
    end else begin
      period_count_q <= period_now;
      restart_seen_q <= restart;
      if (restart) begin
        epoch_q      <= !epoch_q;
        hold_q       <= 1'b1;
        next_count_q <= Populated;
      end else begin
        if (tb_period_start && !restart_seen_q) hold_q <= 1'b0;
        if (decide) next_count_q <= next_count;
      end
      if (token) begin
        spacing_q <= 4'd1;
      end else if (spacing_q != '1) begin
        spacing_q <= spacing_q + 4'd1;
      end
    end
  end

endmodule
