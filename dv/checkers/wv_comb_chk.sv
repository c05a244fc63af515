// Assertions on the comb, bound to every wv_comb instance.
module wv_comb_chk
  import wv_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input utok_t               comp_comb_utok,
    input ctok_t               comb_dist_ctok,
    input logic   [CombSumW:0] sum,
    input logic   [ OnTimeW:0] history       [NumPhases],
    input count_t              last_count
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // TOKEN SPACING AND RANGE
  // The refill of one token reads y_last, which the token before writes at
  // clock 7, so two tokens may never arrive on consecutive clocks.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comp_comb_utok.valid |=> !comp_comb_utok.valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comp_comb_utok.valid |-> comp_comb_utok.tag.count inside {[1 : NumPhases]});

  // LATENCY AND ONE OUTPUT PER INPUT
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comp_comb_utok.valid |-> ##2 comb_dist_ctok.valid);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) comb_dist_ctok.valid |-> $past(
      comp_comb_utok.valid, 2
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comp_comb_utok.valid |-> ##2 comb_dist_ctok.tag == $past(
      comp_comb_utok.tag, 2
  ));

  // RUNNING SUM INVARIANT
  logic [CombSumW:0] history_total;

  always_comb begin
    history_total = '0;
    for (int i = 0; i < NumPhases; i++) begin
      if (i < int'(last_count)) history_total = history_total + (CombSumW + 1)'(history[i]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    last_count inside {[1 : NumPhases]} |-> sum == history_total);

endmodule

bind wv_comb wv_comb_chk u_comb_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .comp_comb_utok(comp_comb_utok),
    .comb_dist_ctok(comb_dist_ctok),
    .sum           (sum_s6),
    .history       (history_q),
    .last_count    (last_count_q)
);
