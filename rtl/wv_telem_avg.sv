// Block averages of the telemetry samples over a power of two.
module wv_telem_avg
  import wv_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [TelemAvgLog2W-1:0] avg_log2,
    input  logic                            avg_restart,
    input  logic                            sample_valid,
    input  tvolt_t                          sample_volt,
    input  cur_total_t                      sample_current,
    input  logic signed [   TelemProdW-1:0] sample_product,
    output tvolt_t                          avg_volt,
    output cur_total_t                      avg_current,
    output tpower_t                         avg_power,
    output logic        [  TelemCountW-1:0] avg_blocks,
    output logic                            avg_valid,
    output logic                            avg_ready
);

  localparam int unsigned BlockW = TelemAvgLog2Max + 1;
  localparam int unsigned VoltSumW = TelemVoltW + TelemAvgLog2Max;
  localparam int unsigned CurSumW = CurTotW + TelemAvgLog2Max;
  localparam int unsigned ProdSumW = TelemProdW + TelemAvgLog2Max;

  // BLOCK LENGTH
  logic [TelemAvgLog2W-1:0] log2_used;
  logic [       BlockW-1:0] block_last;

  assign log2_used  = (avg_log2 > TelemAvgLog2W'(TelemAvgLog2Max))
                    ? TelemAvgLog2W'(TelemAvgLog2Max) : avg_log2;
  assign block_last = (BlockW'(1) << log2_used) - BlockW'(1);

  // SUMS (edge 3)
  logic        [  BlockW-1:0] count_q;
  logic        [VoltSumW-1:0] volt_sum_q;
  logic signed [ CurSumW-1:0] cur_sum_q;
  logic signed [ProdSumW-1:0] prod_sum_q;
  logic        [VoltSumW-1:0] volt_sum;
  logic signed [ CurSumW-1:0] cur_sum;
  logic signed [ProdSumW-1:0] prod_sum;
  logic                       block_done;

  assign volt_sum   = volt_sum_q + VoltSumW'(sample_volt);
  assign cur_sum    = cur_sum_q + CurSumW'(sample_current);
  assign prod_sum   = prod_sum_q + ProdSumW'(sample_product);
  assign block_done = sample_valid && !avg_restart && (count_q == block_last);

  // A restart drops the block and a sample of the same clock with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      volt_sum_q <= '0;
      cur_sum_q  <= '0;
      prod_sum_q <= '0;
    end else if (avg_restart || block_done) begin
      count_q    <= '0;
      volt_sum_q <= '0;
      cur_sum_q  <= '0;
      prod_sum_q <= '0;
    end else if (sample_valid) begin
      count_q    <= count_q + BlockW'(1);
      volt_sum_q <= volt_sum;
      cur_sum_q  <= cur_sum;
      prod_sum_q <= prod_sum;
    end
  end

  // Completed block, held for the shift
  logic                            done_q;
  logic        [TelemAvgLog2W-1:0] done_log2_q;
  logic        [     VoltSumW-1:0] volt_total_q;
  logic signed [      CurSumW-1:0] cur_total_q;
  logic signed [     ProdSumW-1:0] prod_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= block_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_log2_q  <= '0;
      volt_total_q <= '0;
      cur_total_q  <= '0;
      prod_total_q <= '0;
    end else if (block_done) begin
      done_log2_q  <= log2_used;
      volt_total_q <= volt_sum;
      cur_total_q  <= cur_sum;
      prod_total_q <= prod_sum;
    end
  end

  // PUBLISH (edge 4)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_volt    <= '0;
      avg_current <= '0;
      avg_power   <= '0;
    end else if (done_q) begin
      avg_volt    <= tvolt_t'(volt_total_q >> done_log2_q);
      avg_current <= cur_total_t'(cur_total_q >>> done_log2_q);
      avg_power   <= tpower_t'(prod_total_q >>> (done_log2_q + TelemAvgLog2W'(TelemPowerShift)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_blocks <= '0;
      avg_valid  <= 1'b0;
      avg_ready  <= 1'b0;
    end else begin
      avg_ready <= done_q;
      if (done_q) begin
        avg_valid <= 1'b1;
        if (avg_blocks != '1) begin
          avg_blocks <= avg_blocks + TelemCountW'(1);
        end
      end
    end
  end

endmodule
