// Assertions on the sense front end, bound to every wv_sense instance.
module wv_sense_chk
  import wv_pkg::*;
#(
    parameter int unsigned CorrectionW = 30
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       run,
    input tick_t                                      period,
    input tick_t                                      tb_tick,
    input logic                                       tb_period_start,
    input logic                                       vadc_req,
    input logic                                       vadc_strobe,
    input logic                                       cfg_copy,
    input logic   [             2:0]                  cfg_v_latency,
    input logic   [             2:0]                  cfg_v_timeout,
    input tag_t                                       sched_tag,
    input logic   [       LeadW-1:0]                  sched_lead,
    input logic   [RippleStepsW-1:0]                  sched_steps,
    input logic   [       LeadW-1:0]                  cfg_v_lead,
    input logic                                       launch,
    input logic                                       hold_overrun,
    input vtok_t                                      sense_comp_vtok,
    input logic                                       sense_tb_apply_arm,
    input count_t                                     sense_tb_apply_count,
    input logic                                       iadc_req,
    input logic   [   NumPhases-1:0]                  dpwm_sense_on_edge,
    input logic   [   NumPhases-1:0]                  request_due,
    input logic   [   NumPhases-1:0]                  request_waiting,
    input logic                                       trim_valid,
    input phase_t                                     trim_phase,
    input logic   [ CorrectionW-1:0]                  trim_correction,
    input logic   [   NumPhases-1:0][CorrectionW-1:0] phase_correction
);

  `include "wv_grid.svh"

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // V REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) vadc_req |-> $past(run));

  // Every request closes exactly once, so launches trail requests by at most
  // the one in flight and the one in the hold.
  logic [15:0] requests_q;
  logic [15:0] launches_q;
  logic [15:0] in_flight;

  assign in_flight = requests_q - launches_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests_q <= '0;
      launches_q <= '0;
    end else begin
      requests_q <= requests_q + 16'(vadc_req);
      launches_q <= launches_q + 16'(launch);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_flight <= 16'd2);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !hold_overrun);

  // PAIRING
  // Own copy of the pairing fields, taken on the same copy strobe
  logic [2:0] latency;
  logic [2:0] latency_q;
  logic [2:0] timeout_q;
  logic [1:0] settled_q;  // requests issued under the present fields, up to 2

  assign latency = (cfg_v_latency == 3'd0 || cfg_v_latency == 3'd7) ? 3'd6 : cfg_v_latency;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_q <= 3'd6;
      timeout_q <= '0;
      settled_q <= '0;
    end else begin
      if (cfg_copy) begin
        latency_q <= latency;
        timeout_q <= cfg_v_timeout;
      end
      if (cfg_copy && (latency != latency_q || cfg_v_timeout != timeout_q)) begin
        settled_q <= '0;
      end else if (vadc_req && settled_q != 2'd2) begin
        settled_q <= settled_q + 2'd1;
      end
    end
  end

  // REQUEST LEAD
  // Ticks from the request to the start of its subcycle, from the period
  // number of its tag, and the ticks the spacing rule held it past its
  // nominal instant
  int unsigned tag_count;  // N of the request tag, 0 taken as 1
  period_id_t period_number_q;
  period_id_t present_period;
  int request_lead;
  int nominal_lead;
  int request_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_number_q <= '0;
    end else if (tb_period_start) begin
      period_number_q <= period_number_q + period_id_t'(1);
    end
  end

  assign present_period = tb_period_start ? period_number_q + period_id_t'(1) : period_number_q;

  always_comb begin
    request_lead = int'(period_id_t'(sched_tag.period - present_period)) * int'(period)
                 + int'(subcycle_start(32'(period), tag_count, 32'(sched_tag.subcycle)))
                 - int'(tb_tick);
    nominal_lead = int'(sched_lead)
                 + ((int'(sched_tag.ripple_offset) * int'(sched_tag.sublen)) >> steps_delay[0]);
    request_wait = (nominal_lead > request_lead) ? nominal_lead - request_lead : 0;
  end

  // A miss closes at v_latency + v_timeout, or 14 ticks before the subcycle
  // start, or two clocks before the spacing bound D_bound of its N, whichever
  // is sooner, never before v_latency. The lead is the one the request was
  // placed with, or its own where the spacing rule held it.
  int close_age;
  int shortest;
  int spacing;
  int limit;
  logic [4:0] close_age_q;
  logic [1:0][RippleStepsW-1:0] steps_delay;  // steps of the clock before the decision

  always_ff @(posedge clk) steps_delay <= {steps_delay[0], sched_steps};

  assign tag_count = (sched_tag.count == '0) ? 1 : int'(sched_tag.count);

  always_comb begin
    shortest = int'(shortest_subcycle(32'(period), tag_count, tag_count));
    spacing = request_spacing_bound(shortest, int'(steps_delay[1]));
    limit = (spacing - 2 > 15) ? 15 : spacing - 2;
    if (sched_tag.apply && cfg_v_lead > sched_lead) limit = limit - int'(cfg_v_lead - sched_lead);
    close_age = int'(latency_q) + int'(timeout_q);
    if (int'(sched_lead) - 14 < close_age) close_age = int'(sched_lead) - 14;
    if (request_lead - 14 < close_age) close_age = request_lead - 14;
    if (limit < close_age) close_age = limit;
    if (close_age < int'(latency_q)) close_age = int'(latency_q);
  end

  logic outstanding_q;
  logic [4:0] age_q;
  logic [4:0] since_request_q;
  logic [4:0] request_gap_q;  // spacing of the latest request from the one before
  logic [2:0] since_launch_q;
  logic expect_hold_q;
  logic waited_q;  // the latest closing event waited
  logic close_open;
  logic strobe_paired;
  logic timed_out;
  logic cut_short;
  logic close;
  logic expect_launch;
  logic enter_hold;

  // Nothing but the next request closes a request in the two clocks after a
  // token starts or while one waits
  assign close_open = !expect_hold_q && (since_launch_q >= 3'd3);
  assign strobe_paired = vadc_strobe && outstanding_q && close_open;
  assign timed_out = outstanding_q && !vadc_strobe && close_open && (age_q >= close_age_q);
  assign cut_short = outstanding_q && !strobe_paired && !timed_out && vadc_req;
  assign close = strobe_paired || timed_out || cut_short;
  assign expect_launch = (since_launch_q >= 3'd4) && (expect_hold_q || close);
  assign enter_hold = close && (expect_hold_q || since_launch_q < 3'd4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q   <= 1'b0;
      age_q           <= '0;
      close_age_q     <= '0;
      since_request_q <= '1;
      request_gap_q   <= '1;
      since_launch_q  <= '1;
      expect_hold_q   <= 1'b0;
      waited_q        <= 1'b0;
    end else begin
      outstanding_q <= vadc_req || (outstanding_q && !close);
      if (vadc_req) begin
        age_q           <= 5'd1;
        close_age_q     <= 5'(close_age);
        since_request_q <= 5'd1;
        request_gap_q   <= since_request_q;
      end else begin
        if (age_q != '1) age_q <= age_q + 5'd1;
        if (since_request_q != '1) since_request_q <= since_request_q + 5'd1;
      end
      if (expect_launch) begin
        since_launch_q <= 3'd1;
      end else if (since_launch_q != '1) begin
        since_launch_q <= since_launch_q + 3'd1;
      end
      if (enter_hold) begin
        expect_hold_q <= 1'b1;
      end else if (expect_launch) begin
        expect_hold_q <= 1'b0;
      end
      if (close) waited_q <= enter_hold;
    end
  end

  // REQUEST SPACING
  // A request follows the previous one by D_min at that request's N and the
  // M it is placed with, less a raise of the lead at an apply and less the
  // ticks the spacing rule held the previous request, unless the previous
  // request closed 4 or more clocks before. The first request after run rises
  // or after a grid restart is not spaced.
  logic spacing_armed_q;
  logic [9:0] request_age_q;  // clocks since the previous request
  logic [9:0] close_gap_q;  // clocks since the latest close
  count_t previous_count_q;
  logic previous_epoch_q;
  logic [LeadW-1:0] previous_lead_q;
  int previous_wait_q;
  int spacing_rule;

  always_comb begin
    spacing_rule = 0;
    if (vadc_req) begin
      spacing_rule = request_spacing_min(32'(period), int'(previous_count_q), int'(steps_delay[0]));
      if (sched_lead > previous_lead_q) spacing_rule -= int'(sched_lead) - int'(previous_lead_q);
      spacing_rule -= previous_wait_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_armed_q  <= 1'b0;
      request_age_q    <= '1;
      close_gap_q      <= '1;
      previous_count_q <= count_t'(1);
      previous_epoch_q <= 1'b0;
      previous_lead_q  <= '0;
      previous_wait_q  <= 0;
    end else begin
      if (vadc_req) begin
        spacing_armed_q  <= 1'b1;
        request_age_q    <= 10'd1;
        previous_count_q <= (sched_tag.count == '0) ? count_t'(1) : sched_tag.count;
        previous_epoch_q <= sched_tag.epoch;
        previous_lead_q  <= sched_lead;
        previous_wait_q  <= request_wait;
      end else begin
        if (!run) spacing_armed_q <= 1'b0;
        if (request_age_q != '1) request_age_q <= request_age_q + 10'd1;
      end
      if (close) begin
        close_gap_q <= 10'd1;
      end else if (close_gap_q != '1) begin
        close_gap_q <= close_gap_q + 10'd1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    vadc_req && spacing_armed_q && sched_tag.epoch == previous_epoch_q
    |-> int'(request_age_q) >= spacing_rule || (!outstanding_q && close_gap_q >= 10'd4));

  // A request follows the previous one by v_latency + 1 ticks or more, and
  // by 5 at least, with the v_latency of its decision clock. The marked
  // request therefore keeps the value from before the apply.
  logic [2:0] hold_latency_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_latency_q <= 3'd6;
    end else begin
      hold_latency_q <= latency_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    vadc_req |-> int'(request_age_q) >= ((hold_latency_q > 3'd4) ? int'(hold_latency_q) + 1 : 5));

  // A token leaves in every clock where a request closes or one waits, once
  // the previous token is four clocks back
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) launch == expect_launch);

  // No token waits more than one clock, at any setting
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) expect_hold_q |-> expect_launch);

  // With v_latency at the ADC latency and v_timeout + 4 within the request
  // spacing, a miss closes early enough that the next token never waits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    enter_hold && settled_q == 2'd2 |->
      waited_q || (strobe_paired && age_q < 5'(latency_q))
      || request_gap_q < 5'(timeout_q) + 5'd4);

  // REQUEST TAG
  tick_t expected_sublen;

  assign expected_sublen = subcycle_length(32'(period), tag_count, 32'(sched_tag.subcycle));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    vadc_req |-> sched_tag.count inside {[1 : NumPhases]}
                 && CountW'(sched_tag.bank) == sched_tag.count - count_t'(1)
                 && CountW'(sched_tag.subcycle) < sched_tag.count
                 && sched_tag.sublen == expected_sublen);

  // TRIM STAGE
  // A result is corrected with the value its phase keeps in the clock after
  // the strobe, which a correction written in the strobe clock already is.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    trim_valid |-> trim_correction == phase_correction[trim_phase]);

  // TOKENS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sense_comp_vtok.valid |-> !$past(
      sense_comp_vtok.valid, 1
  ) && !$past(
      sense_comp_vtok.valid, 2
  ) && !$past(
      sense_comp_vtok.valid, 3
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sense_comp_vtok.valid && !sense_comp_vtok.tag.sample_ok |-> sense_comp_vtok.volt == '0);

  // One token per subcycle while run stays high
  logic   seen_q;
  tag_t   last_tag_q;
  phase_t expected_subcycle;

  assign expected_subcycle = (CountW'(last_tag_q.subcycle) + CountW'(1) >= last_tag_q.count)
                           ? '0 : last_tag_q.subcycle + phase_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q     <= 1'b0;
      last_tag_q <= '0;
    end else if (!run) begin
      seen_q <= 1'b0;
    end else if (sense_comp_vtok.valid) begin
      seen_q     <= 1'b1;
      last_tag_q <= sense_comp_vtok.tag;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    run && seen_q && sense_comp_vtok.valid && sense_comp_vtok.tag.epoch == last_tag_q.epoch
    |-> sense_comp_vtok.tag.subcycle == expected_subcycle);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    run && seen_q && sense_comp_vtok.valid && sense_comp_vtok.tag.subcycle != '0
    && sense_comp_vtok.tag.epoch == last_tag_q.epoch
    |-> sense_comp_vtok.tag.count == last_tag_q.count);

  // TIMEBASE ARM
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sense_tb_apply_arm |-> !$past(
      sense_tb_apply_arm
  ) && sense_tb_apply_count inside {[1 : NumPhases]});

  // CURRENT REQUESTS
  // A phase that falls due while still waiting would lose a request.
  logic [NumPhases-1:0][3:0] wait_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_age_q <= '0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        wait_age_q[n] <= request_waiting[n] ? wait_age_q[n] + 4'd1 : '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (request_due & request_waiting) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) iadc_req |-> $past(run));

  for (genvar n = 0; n < NumPhases; n++) begin : g_wait
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wait_age_q[n] < 4'd8);
  end

  // One request per on edge, due within half a period of it and so before
  // the phase's next on edge, and none for a phase that has not turned on.
  // The age counts clocks since the on edge, so the sample of a request due
  // now falls age + 1 ticks after the on edge at the pin.
  logic [NumPhases-1:0] pulse_open_q;
  tick_t [NumPhases-1:0] pulse_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_open_q <= '0;
      pulse_age_q  <= '0;
    end else begin
      for (int n = 0; n < NumPhases; n++) begin
        if (!run) begin
          pulse_open_q[n] <= 1'b0;
        end else if (dpwm_sense_on_edge[n]) begin
          pulse_open_q[n] <= 1'b1;
        end else if (request_due[n]) begin
          pulse_open_q[n] <= 1'b0;
        end
        if (dpwm_sense_on_edge[n]) begin
          pulse_age_q[n] <= tick_t'(1);
        end else if (pulse_age_q[n] != '1) begin
          pulse_age_q[n] <= pulse_age_q[n] + tick_t'(1);
        end
      end
    end
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_pulse
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      request_due[n] |-> pulse_open_q[n]);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      run && dpwm_sense_on_edge[n] |-> !pulse_open_q[n] || request_due[n]);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      request_due[n] |-> 2 * (int'(pulse_age_q[n]) + 1) <= int'(period));
  end

endmodule

bind wv_sense wv_sense_chk u_sense_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .run                 (run),
    .period              (tb_period),
    .tb_tick             (tb_tick),
    .tb_period_start     (tb_period_start),
    .vadc_req            (vadc_req),
    .vadc_strobe         (vadc_strobe),
    .cfg_copy            (sched_copy),
    .cfg_v_latency       (cfg.v_latency),
    .cfg_v_timeout       (cfg.v_timeout),
    .sched_tag           (sched_tag),
    .sched_lead          (sched_lead),
    .sched_steps         (u_vsched.steps_q),
    .cfg_v_lead          (cfg.v_lead),
    .launch              (launch),
    .hold_overrun        (hold_overrun),
    .sense_comp_vtok     (sense_comp_vtok),
    .sense_tb_apply_arm  (sense_tb_apply_arm),
    .sense_tb_apply_count(sense_tb_apply_count),
    .iadc_req            (iadc_req),
    .dpwm_sense_on_edge  (dpwm_sense_on_edge),
    .request_due         (request_due),
    .request_waiting     (request_waiting),
    .trim_valid          (u_isample.s1_valid_q),
    .trim_phase          (u_isample.s1_phase_q),
    .trim_correction     (u_isample.s1_corr_q),
    .phase_correction    (u_isample.corr_q)
);
