// Loop state at every start of switching and grid restart, bound to wv_top.
module wv_start_chk
  import wv_pkg::*;
(
    input logic     clk,
    input logic     core_rst_n,
    input logic     run,
    input logic     ref_switching,
    input logic     sense_epoch,
    input logic     ref_comb_start,
    input ontime_t  ref_comb_start_value,
    input utok_t    comp_comb_utok,
    input ctok_t    comb_dist_ctok,
    input residue_t comb_residue,          // residue the comb adds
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
  // The comb adds the residue of the clock before the token reaches the
  // distributor. A restarted token must carry none of the old one.
  comb_zero_residue_at_restart :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   comb_dist_ctok.valid && restart_due |-> $past(
      comb_residue
  ) == '0);

  comb_zero_residue_while_stopped :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   !ref_switching || !run |-> comb_residue == '0);

  // COMB AT A START
  // The first u token after a start sees a comb that holds the integrator
  // preset in every place, so its command is ((N-1) * preset + u) / N
  // rounded, or the preset alone for a held token. The c token follows two
  // clocks after the u token.
  logic                  first_due_q;
  logic                  first_token;
  logic     [      23:0] first_sum;
  logic     [RecipW-1:0] first_recip;
  logic     [      44:0] first_product;
  logic     [      24:0] first_output;
  logic     [       1:0] expect_q;
  logic     [      24:0] expect_output_q;
  logic     [      24:0] expect_output_next_q;
  residue_t              residue_q;  // the residue the comb read in the clock before
  cmd_t                  expect_command;

  assign first_token = comp_comb_utok.valid && (ref_comb_start || first_due_q);
  assign first_sum = 24'(comp_comb_utok.tag.count - 1'b1) * 24'(ref_comb_start_value) +
      (comp_comb_utok.tag.hold ? 24'(ref_comb_start_value) : 24'(comp_comb_utok.ontime));
  assign first_recip = recip(comp_comb_utok.tag.count);
  assign first_product = 45'(first_sum) * 45'(first_recip) + 45'(1 << (RecipFracW - 1));
  assign first_output = first_product[RecipFracW+:25];

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_due_q          <= 1'b0;
      expect_q             <= '0;
      expect_output_q      <= '0;
      expect_output_next_q <= '0;
      residue_q            <= '0;
    end else begin
      first_due_q          <= (first_due_q || ref_comb_start) && !comp_comb_utok.valid;
      expect_q             <= {expect_q[0], first_token};
      expect_output_next_q <= first_output;
      expect_output_q      <= expect_output_next_q;
      residue_q            <= comb_residue;
    end
  end

  assign expect_command = cmd_t'(expect_output_q) + cmd_t'(residue_q);

  comb_refilled_at_start :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   comb_dist_ctok.valid && expect_q[1] |-> comb_dist_ctok.command == expect_command);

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
    .clk                 (clk),
    .core_rst_n          (core_rst_n),
    .run                 (run),
    .ref_switching       (ref_switching),
    .sense_epoch         (sense_epoch),
    .ref_comb_start      (ref_comb_start),
    .ref_comb_start_value(ref_comb_start_value),
    .comp_comb_utok      (comp_comb_utok),
    .comb_dist_ctok      (comb_dist_ctok),
    .comb_residue        (observe.residue),
    .dist_dpwm_plan      (dist_dpwm_plan),
    .dpwm_edge_write     (dpwm_edge_write)
);
