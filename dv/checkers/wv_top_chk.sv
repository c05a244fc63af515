// Invariants of the top level at its pins, bound to wv_top.
module wv_top_chk
  import wv_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             core_rst_n,
    input logic                             apb_rst_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic   [         31:0]           prdata,
    input logic                             pready,
    input logic                             pslverr,
    input logic                             vadc_req,
    input logic                             iadc_req,
    input logic                             cmd_ready,
    input logic   [NumPhases-1:0]           pwm,
    input logic   [NumPhases-1:0]           pwm_oe,
    input logic   [NumPhases-1:0]           stage_en,
    input logic   [NumPhases-1:0][TapW-1:0] fine_code,
    input logic                             ring_en,
    input logic                             fault,
    input logic                             alert_n,
    input vtok_t                            sense_comp_vtok,
    input utok_t                            comp_comb_utok,
    input plan_t                            dist_dpwm_plan,
    input logic                             sense_epoch,
    input logic                             dpwm_edge_write,
    input logic                             run,
    input logic                             ref_switching,
    input logic                             prot_stop,
    input logic                             prot_ref_rest,
    input logic                             tb_sub_start,
    input count_t                           tb_count,
    input tick_t                            tb_period,
    input logic   [    LeadW-1:0]           v_lead
);

  function automatic int mod_phases(input plan_t plan);
    int count;
    count = 0;
    for (int n = 0; n < NumPhases; n++) if (plan.phase[n].state == PhMod) count++;
    return count;
  endfunction

  // Flops come up random, so nothing is checked before the first core reset.
  logic started;
  initial started = 1'b0;
  always @(posedge clk) if (!core_rst_n) started <= 1'b1;

  // APB
  apb_one_wait_state :
  assert property (@(posedge clk) disable iff (!started) psel && penable && !pready |=> pready);
  apb_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!started) !(psel && penable) |-> !pready);
  apb_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!started) pslverr |-> pready);
  apb_read_data_zero :
  assert property (@(posedge clk) disable iff (!started) !(psel && penable && !pwrite && !pslverr) |-> prdata == '0);

  // OUTPUT STAGE
  // pwm never high without its output enable, on either clock edge
  for (genvar n = 0; n < NumPhases; n++) begin : g_phase
    pwm_high_needs_enable_rise :
    assert property (@(posedge clk) disable iff (!started) pwm[n] |-> pwm_oe[n]);
    pwm_high_needs_enable_fall :
    assert property (@(negedge clk) disable iff (!started) pwm[n] |-> pwm_oe[n]);
  end

  reset_outputs_safe :
  assert property (@(posedge clk) disable iff (!started) !core_rst_n |-> (pwm_oe == '0 && stage_en == '0 && pwm == '0
                                                   && fine_code == '0));

  // RESET WINDOW
  // rst_n reaches the port through the two-flop request synchronizer
  command_port_closed_in_reset :
  assert property (@(posedge clk) disable iff (!started) !rst_n && $past(
      !rst_n
  ) && $past(
      !rst_n, 2
  ) |-> !cmd_ready);
  command_port_closed_in_core_reset :
  assert property (@(posedge clk) disable iff (!started) !core_rst_n |-> !cmd_ready);

  // SENSE REQUESTS
  vadc_request_one_clock :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started) vadc_req |=> !vadc_req);
  no_requests_in_reset :
  assert property (@(posedge clk) disable iff (!started) !core_rst_n |-> !vadc_req && !iadc_req);

  // LOOP TOKENS
  vtok_reaches_comb_in_four :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   sense_comp_vtok.valid |-> ##4 comp_comb_utok.valid);
  // A plan requested before a grid restart is dropped
  edge_write_with_plan :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   dpwm_edge_write == (dist_dpwm_plan.valid && dist_dpwm_plan.tag.epoch == sense_epoch));
  one_mod_phase_per_plan :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   dist_dpwm_plan.valid |-> mod_phases(
      dist_dpwm_plan
  ) <= 1);

  // PROTECTION PINS IN RESET
  protection_pins_in_reset :
  assert property (@(posedge clk) disable iff (!started) !core_rst_n |-> !fault && alert_n);

  // SUBCYCLE STARTS
  // The longest subcycle of a grid is ceil(P/N) clocks, with P and N as the
  // timebase holds them at each start.
  int sub_clocks;  // clocks since the latest start, less one
  int sub_longest;

  always @(posedge clk) begin
    if (!core_rst_n) begin
      sub_clocks  <= 0;
      sub_longest <= 256;
    end else if (tb_sub_start) begin
      sub_clocks <= 0;
      sub_longest <= (int'(tb_period) + int'(tb_count) - 1) / (tb_count == '0 ? 1 : int'(tb_count));
    end else if (sub_clocks < 1 << 20) begin
      sub_clocks <= sub_clocks + 1;
    end
  end

  subcycle_start_while_switching :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   ref_switching |-> sub_clocks < sub_longest);

  // RESTART AFTER A FAULT
  // Armed when the fault sequence returns to Run and counted while run is
  // high, until switching rises or a new stop comes. The bound is the one
  // of the protection notes.
  logic prot_stop_q;
  logic restart_armed;
  int   restart_clocks;
  int   restart_bound;

  assign restart_bound = int'(tb_period) + int'(v_lead) + 48 +
      (prot_ref_rest ? 16 * (256 + 2 * int'(tb_period)) : 0);

  always @(posedge clk) begin
    if (!core_rst_n) begin
      prot_stop_q    <= 1'b0;
      restart_armed  <= 1'b0;
      restart_clocks <= 0;
    end else begin
      prot_stop_q <= prot_stop;
      if (prot_stop || ref_switching) begin
        restart_armed <= 1'b0;
      end else if (prot_stop_q) begin
        restart_armed <= 1'b1;
      end
      if (!run || !restart_armed || ref_switching) begin
        restart_clocks <= 0;
      end else if (restart_clocks < 1 << 20) begin
        restart_clocks <= restart_clocks + 1;
      end
    end
  end

  switching_after_release :
  assert property (@(posedge clk) disable iff (!core_rst_n || !started)
                   restart_armed && run |-> restart_clocks <= restart_bound);

endmodule

bind wv_top wv_top_chk u_wv_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .core_rst_n     (core_rst_n),
    .apb_rst_n      (apb_rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .vadc_req       (vadc_req),
    .iadc_req       (iadc_req),
    .cmd_ready      (cmd_ready),
    .pwm            (pwm),
    .pwm_oe         (pwm_oe),
    .stage_en       (stage_en),
    .fine_code      (fine_code),
    .ring_en        (ring_en),
    .fault          (fault),
    .alert_n        (alert_n),
    .sense_comp_vtok(sense_comp_vtok),
    .comp_comb_utok (comp_comb_utok),
    .dist_dpwm_plan (dist_dpwm_plan),
    .sense_epoch    (sense_epoch),
    .dpwm_edge_write(dpwm_edge_write),
    .run            (run),
    .ref_switching  (ref_switching),
    .prot_stop      (prot_stop),
    .prot_ref_rest  (prot_ref_rest),
    .tb_sub_start   (tb_sub_start),
    .tb_count       (tb_count),
    .tb_period      (tb_period),
    .v_lead         (regs_cfg.v_lead)
);
