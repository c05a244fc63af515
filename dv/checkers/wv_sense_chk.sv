// Assertions on the sense front end, bound to every wv_sense instance.
module wv_sense_chk
  import wv_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  run,
    input tick_t                                 period,
    input tick_t  [NumPhases-1:0][NumPhases-1:0] tb_starts,
    input logic                                  vadc_req,
    input tag_t                                  sched_tag,
    input logic                                  launch,
    input logic                                  hold_overrun,
    input vtok_t                                 sense_comp_vtok,
    input logic                                  sense_tb_apply_arm,
    input count_t                                sense_tb_apply_count,
    input logic                                  iadc_req,
    input logic   [NumPhases-1:0]                request_due,
    input logic   [NumPhases-1:0]                request_waiting
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // V REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) vadc_req |-> $past(run));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) vadc_req |-> !$past(
      vadc_req, 1
  ) && !$past(
      vadc_req, 2
  ) && !$past(
      vadc_req, 3
  ) && !$past(
      vadc_req, 4
  ));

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

  // REQUEST TAG
  tick_t  expected_sublen;
  phase_t row;

  assign row = sched_tag.bank;

  always_comb begin
    if (CountW'(sched_tag.subcycle) + CountW'(1) >= sched_tag.count) begin
      expected_sublen = period - tb_starts[row][sched_tag.subcycle];
    end else begin
      expected_sublen = tb_starts[row][sched_tag.subcycle+phase_t'(1)]
                      - tb_starts[row][sched_tag.subcycle];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    vadc_req |-> sched_tag.count inside {[1 : NumPhases]}
                 && CountW'(sched_tag.bank) == sched_tag.count - count_t'(1)
                 && CountW'(sched_tag.subcycle) < sched_tag.count
                 && sched_tag.sublen == expected_sublen);

  // TOKENS
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sense_comp_vtok.valid |-> !$past(
      sense_comp_vtok.valid, 1
  ) && !$past(
      sense_comp_vtok.valid, 2
  ) && !$past(
      sense_comp_vtok.valid, 3
  ) && !$past(
      sense_comp_vtok.valid, 4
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

endmodule

bind wv_sense wv_sense_chk u_sense_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .run                 (run),
    .period              (tb_period),
    .tb_starts           (tb_starts),
    .vadc_req            (vadc_req),
    .sched_tag           (sched_tag),
    .launch              (launch),
    .hold_overrun        (hold_overrun),
    .sense_comp_vtok     (sense_comp_vtok),
    .sense_tb_apply_arm  (sense_tb_apply_arm),
    .sense_tb_apply_count(sense_tb_apply_count),
    .iadc_req            (iadc_req),
    .request_due         (request_due),
    .request_waiting     (request_waiting)
);
