// Pairs V requests with ADC strobes and spaces the tokens.
module wv_sense_vpair
  import wv_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cfg_copy,
    input  logic [      2:0] cfg_v_latency,
    input  logic [      2:0] cfg_v_timeout,
    input  logic [      7:0] cfg_v_miss_limit,
    input  logic             vadc_req,
    input  tag_t             sched_tag,
    input  logic [LeadW-1:0] sched_lead,
    input  logic [      3:0] sched_close_limit,
    input  logic             vadc_strobe,
    input  logic             vadc_valid,
    input  logic [VAdcW-1:0] vadc_data,
    output logic             pair_idle_next,
    output logic             launch,             // clock 0 of a token
    output tag_t             launch_tag,
    output logic [VAdcW-1:0] launch_data,
    output logic             hold_overrun,
    output logic [     15:0] v_unexpected,
    output logic [     15:0] v_missed,
    output logic             sense_fault
);

  localparam int unsigned LatencyMax = 6;
  localparam int unsigned TokenGap = 4;  // residue written at clock 10, read at clock 7
  localparam int unsigned CloseGap = 3;  // in the clock before the request
  // A miss closes by 14 ticks before the start of its subcycle. Its plan is
  // then written with a clock to spare, and a late strobe of the same request
  // that pairs with the next one waits at most one clock.
  localparam int unsigned DeadlineLead = 14;

  // FIELDS
  logic [2:0] latency;
  logic [2:0] latency_q;
  logic [3:0] timeout_age_q;  // v_latency plus v_timeout
  logic [7:0] miss_limit_q;

  assign latency = (cfg_v_latency == 3'd0 || cfg_v_latency > 3'(LatencyMax))
                 ? 3'(LatencyMax) : cfg_v_latency;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latency_q     <= 3'(LatencyMax);
      timeout_age_q <= 4'(LatencyMax);
      miss_limit_q  <= '0;
    end else if (cfg_copy) begin
      latency_q     <= latency;
      timeout_age_q <= 4'(latency) + 4'(cfg_v_timeout);
      miss_limit_q  <= cfg_v_miss_limit;
    end
  end

  // TIME-OUT AGE OF A NEW REQUEST
  logic [LeadW-1:0] deadline_age;
  logic [3:0] close_age;

  assign deadline_age = (sched_lead > LeadW'(DeadlineLead)) ? sched_lead - LeadW'(DeadlineLead) : '0;

  // The scheduler's limit keeps every wait to one clock, whatever the
  // programmed time-out and lead.
  always_comb begin
    close_age = timeout_age_q;
    if (deadline_age < LeadW'(timeout_age_q)) begin
      close_age = 4'(deadline_age);
    end
    if (sched_close_limit < close_age) begin
      close_age = sched_close_limit;
    end
    if (close_age < 4'(latency_q)) begin
      close_age = 4'(latency_q);
    end
  end

  // TOKEN SPACING STATE
  logic hold_valid_q;
  logic [2:0] since_launch_q;

  // OUTSTANDING REQUEST
  logic outstanding_q;
  logic [3:0] age_q;
  logic [3:0] close_age_q;  // age at which this request closes as a miss
  tag_t request_tag_q;
  logic [2:0] since_close_q;

  logic paired;
  logic unexpected;
  logic timed_out;
  logic cut_short;
  logic close;
  logic close_ok;
  logic outstanding_next;
  logic close_open;

  // No strobe or time-out closes a request in the two clocks after a token
  // starts or while one waits, so that no token waits more than one clock.
  // Where D_min is below v_latency + 2 the time-out age alone cannot ensure
  // this. Such a strobe is ignored, and a time-out waits for the third clock.
  assign close_open = !hold_valid_q && (since_launch_q >= 3'(TokenGap - 1));
  assign paired = vadc_strobe && outstanding_q && close_open;
  assign unexpected = vadc_strobe && !paired;
  assign timed_out = outstanding_q && !vadc_strobe && close_open && (age_q >= close_age_q);
  assign cut_short = outstanding_q && !vadc_strobe && !timed_out && vadc_req;
  assign close = paired || timed_out || cut_short;
  assign close_ok = paired && vadc_valid;
  assign outstanding_next = vadc_req || (outstanding_q && !close);
  assign pair_idle_next = !outstanding_next && !close && (since_close_q >= 3'(CloseGap));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      age_q         <= '0;
      close_age_q   <= 4'(LatencyMax);
      request_tag_q <= '0;
      since_close_q <= '1;
    end else begin
      outstanding_q <= outstanding_next;
      if (vadc_req) begin
        age_q         <= 4'd1;
        close_age_q   <= close_age;
        request_tag_q <= sched_tag;
      end else if (age_q != '1) begin
        age_q <= age_q + 4'd1;
      end
      if (close) begin
        since_close_q <= 3'd1;
      end else if (since_close_q != '1) begin
        since_close_q <= since_close_q + 3'd1;
      end
    end
  end

  // TOKEN SPACING
  // A closing event less than four clocks after the previous token waits in
  // a one-entry hold for one clock.
  tag_t event_tag;
  logic [VAdcW-1:0] event_data;
  tag_t hold_tag_q;
  logic [VAdcW-1:0] hold_data_q;
  logic gap_ok;

  always_comb begin
    event_tag = request_tag_q;
    event_tag.sample_ok = close_ok;
  end

  assign event_data = close_ok ? vadc_data : '0;
  assign gap_ok = since_launch_q >= 3'(TokenGap);
  assign launch = gap_ok && (hold_valid_q || close);
  assign launch_tag = hold_valid_q ? hold_tag_q : event_tag;
  assign launch_data = hold_valid_q ? hold_data_q : event_data;
  assign hold_overrun = hold_valid_q && close && !gap_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q   <= 1'b0;
      hold_tag_q     <= '0;
      hold_data_q    <= '0;
      since_launch_q <= '1;
    end else begin
      if (close && (hold_valid_q || !gap_ok)) begin
        hold_valid_q <= 1'b1;
        hold_tag_q   <= event_tag;
        hold_data_q  <= event_data;
      end else if (launch) begin
        hold_valid_q <= 1'b0;
      end
      if (launch) begin
        since_launch_q <= 3'd1;
      end else if (since_launch_q != '1) begin
        since_launch_q <= since_launch_q + 3'd1;
      end
    end
  end

  // MISSES AND FAULT
  logic [8:0] miss_run_q;  // consecutive misses, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_unexpected <= '0;
      v_missed     <= '0;
      miss_run_q   <= '0;
      sense_fault  <= 1'b0;
    end else begin
      if (unexpected && v_unexpected != '1) begin
        v_unexpected <= v_unexpected + 16'd1;
      end
      if (close && !close_ok && v_missed != '1) begin
        v_missed <= v_missed + 16'd1;
      end
      if (close_ok) begin
        miss_run_q <= '0;
      end else if (close) begin
        if (miss_run_q != '1) begin
          miss_run_q <= miss_run_q + 9'd1;
        end
        if (miss_run_q >= {1'b0, miss_limit_q}) begin
          sense_fault <= 1'b1;
        end
      end
    end
  end

endmodule
