// Loop state at every start of switching and grid restart, bound to wv_top.
module wv_start_chk
  import wv_pkg::*;
(
    input logic     clk,
    input logic     core_rst_n,
    input logic     run,
    input logic     ref_switching,
    input logic     sense_epoch,
    input ctok_t    comb_dist_ctok,
    input residue_t dist_comb_residue,
    input plan_t    dist_dpwm_plan,
    input logic     dpwm_edge_write
);

  // Flops come up random, so nothing is checked before the first core reset.
  logic started;
  initial started = 1'b0;
  always @(posedge clk) if (!core_rst_n) started <= 1'b1;

  // RESTART DUE
  // A token restarts the distributor when switching was low in any clock
  // since the token before reached it, its own arrival clock included, or
  // when it is the first token of a new grid.
  logic low_seen_q;
  logic epoch_q;
  logic restart_due;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      low_seen_q <= 1'b0;
      epoch_q    <= 1'b0;
    end else if (comb_dist_ctok.valid) begin
      low_seen_q <= !ref_switching;
      epoch_q    <= comb_dist_ctok.tag.epoch;
    end else if (!ref_switching) begin
      low_seen_q <= 1'b1;
    end
  end

  assign restart_due = low_seen_q || !ref_switching || (comb_dist_ctok.tag.epoch != epoch_q);

  // RESIDUE
  // The comb adds the residue it reads in the clock before the token reaches
  // the distributor. A restarted token must carry none of the old one.
  comb_zero_residue_at_restart :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   comb_dist_ctok.valid && restart_due |-> $past(
      dist_comb_residue
  ) == '0);

  comb_zero_residue_while_stopped :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   !ref_switching || !run |-> dist_comb_residue == '0);

  // EPOCHS
  // Tokens reach the distributor in grid order, so a token that changes the
  // epoch there belongs to the present grid, and no plan of an earlier grid
  // is written to the pending edge registers.
  token_epoch_in_order :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   comb_dist_ctok.valid && comb_dist_ctok.tag.epoch != epoch_q
                   |-> comb_dist_ctok.tag.epoch == sense_epoch);

  plan_epoch_at_pins :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   dpwm_edge_write |-> dist_dpwm_plan.tag.epoch == sense_epoch);

endmodule

bind wv_top wv_start_chk u_wv_start_chk (
    .clk              (clk),
    .core_rst_n       (core_rst_n),
    .run              (run),
    .ref_switching    (ref_switching),
    .sense_epoch      (sense_epoch),
    .comb_dist_ctok   (comb_dist_ctok),
    .dist_comb_residue(dist_comb_residue),
    .dist_dpwm_plan   (dist_dpwm_plan),
    .dpwm_edge_write  (dpwm_edge_write)
);
