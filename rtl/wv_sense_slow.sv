// Slow-channel requests and boxcar averages of Vin and temperature.
module wv_sense_slow
  import wv_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                cfg_copy,
    input  logic [AvgLog2W-1:0] cfg_slow_avg_log2,
    output logic                sadc_req,
    output logic                sadc_req_channel,
    input  logic                sadc_strobe,
    input  logic                sadc_valid,
    input  logic                sadc_channel,
    input  logic [   SAdcW-1:0] sadc_data,
    output logic [   SAdcW-1:0] sense_vin,
    output logic [   SAdcW-1:0] sense_temp
);

  localparam int unsigned AccW = SAdcW + (1 << AvgLog2W) - 1;
  localparam int unsigned SamplesW = 1 << AvgLog2W;
  localparam int unsigned TimeoutTicks = 64;

  typedef enum logic {
    SlowIssue,
    SlowWait
  } slow_state_e;

  logic [AvgLog2W-1:0] avg_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_log2_q <= '0;
    end else if (cfg_copy) begin
      avg_log2_q <= cfg_slow_avg_log2;
    end
  end

  // REQUESTS
  slow_state_e state_q;
  logic channel_q;
  logic [5:0] wait_q;
  logic accept;

  assign accept = (state_q == SlowWait) && sadc_strobe && sadc_valid && (sadc_channel == channel_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= SlowIssue;
      channel_q        <= 1'b0;
      wait_q           <= '0;
      sadc_req         <= 1'b0;
      sadc_req_channel <= 1'b0;
    end else begin
      sadc_req <= 1'b0;
      unique case (state_q)
        SlowIssue: begin
          sadc_req         <= 1'b1;
          sadc_req_channel <= channel_q;
          wait_q           <= '0;
          state_q          <= SlowWait;
        end
        SlowWait: begin
          wait_q <= wait_q + 6'd1;
          if (sadc_strobe || wait_q == 6'(TimeoutTicks - 1)) begin
            channel_q <= !channel_q;
            state_q   <= SlowIssue;
          end
        end
        default: state_q <= SlowIssue;
      endcase
    end
  end

  // AVERAGES
  logic [1:0][AccW-1:0] sum_q;
  logic [1:0][SamplesW-1:0] samples_q;
  logic [AccW-1:0] sum_next;
  logic [SamplesW-1:0] samples_next;
  logic [SamplesW:0] needed;

  assign sum_next = sum_q[channel_q] + AccW'(sadc_data);
  assign samples_next = samples_q[channel_q] + SamplesW'(1);
  assign needed = (SamplesW + 1)'(1) << avg_log2_q;

  // A new sample count restarts both sums, so no average mixes two counts
  logic restart;

  assign restart = cfg_copy && (cfg_slow_avg_log2 != avg_log2_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q      <= '0;
      samples_q  <= '0;
      sense_vin  <= '0;
      sense_temp <= '0;
    end else if (restart) begin
      sum_q     <= '0;
      samples_q <= '0;
    end else if (accept) begin
      if ({1'b0, samples_next} >= needed) begin
        sum_q[channel_q]     <= '0;
        samples_q[channel_q] <= '0;
        if (channel_q) begin
          sense_temp <= SAdcW'(sum_next >> avg_log2_q);
        end else begin
          sense_vin <= SAdcW'(sum_next >> avg_log2_q);
        end
      end else begin
        sum_q[channel_q]     <= sum_next;
        samples_q[channel_q] <= samples_next;
      end
    end
  end

endmodule
