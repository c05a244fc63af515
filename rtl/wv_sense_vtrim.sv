// V offset, ripple and gain trim, with the learned ripple table.
module wv_sense_vtrim
  import wv_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           run,
    input  logic signed [    VOffsetW-1:0] cfg_v_offset,
    input  logic        [       GainW-1:0] cfg_v_gain,
    input  logic        [RippleStepsW-1:0] cfg_ripple_steps,
    input  logic        [             3:0] cfg_ripple_shift,
    input  logic                           cfg_ripple_enable,
    input  logic                           learn_freeze,
    input  logic                           launch,
    input  tag_t                           launch_tag,
    input  logic        [       VAdcW-1:0] launch_data,
    output vtok_t                          sense_comp_vtok
);

  localparam int unsigned Entries = 8;
  localparam int unsigned RawW = VoltW;
  localparam int unsigned SumW = RawW + 3;
  localparam int unsigned DeltaW = RawW + 2;
  localparam int unsigned ProductW = VoltW + GainW + 1;
  localparam int Round = 1 << (GainFracW - 1);

  typedef logic signed [RawW-1:0] raw_t;
  typedef logic signed [RippleW-1:0] ripple_t;

  // TRIM FIELDS
  // The marked token is trimmed with the new fields, so clock 0 reads them
  // straight from cfg while the copy is taken. The pick leaves out launch,
  // which comes late from the ADC strobe and is only needed by the copy.
  // It also leaves out run, which comes late from the other units, and a
  // stopped loop takes the cfg fields in the last select of clock 0.
  logic copy;
  logic copy_pick;
  logic signed [VOffsetW-1:0] offset_q;
  logic [GainW-1:0] gain_q;
  logic [RippleStepsW-1:0] steps_q;
  logic [3:0] shift_q;
  logic enable_q;
  logic signed [VOffsetW-1:0] offset_now;
  logic [RippleStepsW-1:0] steps_now;
  logic [RippleStepsW-1:0] steps_kept;
  logic enable_now;

  logic loaded_q;

  assign copy = !run || !loaded_q || (launch && launch_tag.apply);
  assign copy_pick = !loaded_q || launch_tag.apply;
  assign offset_now = copy_pick ? cfg_v_offset : offset_q;
  assign steps_kept = copy_pick ? cfg_ripple_steps : steps_q;
  assign steps_now = run ? steps_kept : cfg_ripple_steps;
  assign enable_now = (copy_pick || !run) ? cfg_ripple_enable : enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      gain_q   <= '0;
      steps_q  <= '0;
      shift_q  <= '0;
      enable_q <= 1'b0;
    end else if (copy) begin
      offset_q <= cfg_v_offset;
      gain_q   <= cfg_v_gain;
      steps_q  <= cfg_ripple_steps;
      shift_q  <= cfg_ripple_shift;
      enable_q <= cfg_ripple_enable;
    end
  end

  // RIPPLE TABLE STATE
  ripple_t [Entries-1:0] ripple_q;
  raw_t [Entries-1:0] raw_q;
  logic signed [SumW-1:0] raw_sum_q;

  // CLOCK 0: OFFSET AND RIPPLE SUBTRACT
  // A stop clears have_last_q, so the first token after switching starts
  // again (soft start, protection restart) finds the table restarted.
  logic have_last_q;
  count_t last_count_q;
  logic [RippleStepsW-1:0] last_steps_q;
  logic last_epoch_q;
  logic restart;
  logic restart_kept;  // restart of a running loop without launch
  logic restart_pick;  // restart without launch, for the subtract
  raw_t raw;
  raw_t d0_kept;
  raw_t d0_stopped;
  raw_t d_kept;
  raw_t d0;
  raw_t d;

  assign restart_kept = !have_last_q
                      || (launch_tag.count != last_count_q) || (steps_kept != last_steps_q)
                      || (launch_tag.epoch != last_epoch_q);
  assign restart_pick = !run || restart_kept;
  assign restart = launch && restart_pick;

  // A stopped loop subtracts the cfg offset and no ripple
  assign raw = raw_t'({2'b00, launch_data, 4'b0000});
  assign d0_kept = raw - raw_t'(offset_now);
  assign d0_stopped = raw - raw_t'(cfg_v_offset);
  assign d_kept = d0_kept - (restart_kept ? raw_t'(0) : raw_t'(ripple_q[launch_tag.ripple_offset]));
  assign d0 = run ? d0_kept : d0_stopped;
  assign d = run ? d_kept : d0_stopped;

  logic s1_valid_q;
  tag_t s1_tag_q;
  raw_t s1_d_q;
  raw_t s1_d0_q;
  logic s1_learn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last_q  <= 1'b0;
      last_count_q <= '0;
      last_steps_q <= '0;
      last_epoch_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s1_tag_q     <= '0;
      s1_d_q       <= '0;
      s1_d0_q      <= '0;
      s1_learn_q   <= 1'b0;
    end else begin
      s1_valid_q <= launch;
      if (!run) begin
        have_last_q <= 1'b0;
      end else if (launch) begin
        have_last_q <= 1'b1;
      end
      if (launch) begin
        last_count_q <= launch_tag.count;
        last_steps_q <= steps_now;
        last_epoch_q <= launch_tag.epoch;
        s1_tag_q     <= launch_tag;
        s1_d_q       <= d;
        s1_d0_q      <= d0;
        s1_learn_q   <= launch_tag.sample_ok && enable_now && !learn_freeze;
      end
    end
  end

  // CLOCK 1: GAIN
  logic signed [ProductW-1:0] product;
  logic signed [ProductW-1:0] rounded;
  volt_t volt;

  assign product = ProductW'(s1_d_q) * ProductW'($signed({1'b0, gain_q}));
  assign rounded = (product + ProductW'(Round)) >>> GainFracW;
  assign volt = (rounded > ProductW'(2 ** (VoltW - 1) - 1)) ? volt_t'(2 ** (VoltW - 1) - 1)
              : (rounded < -ProductW'(2 ** (VoltW - 1))) ? volt_t'(-(2 ** (VoltW - 1)))
              : volt_t'(rounded);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sense_comp_vtok <= '0;
    end else begin
      sense_comp_vtok.valid <= s1_valid_q;
      if (s1_valid_q) begin
        sense_comp_vtok.tag  <= s1_tag_q;
        sense_comp_vtok.volt <= s1_tag_q.sample_ok ? volt : '0;
      end
    end
  end

  // LEARNING
  // Clock 1 writes the raw value and the running sum of the M entries,
  // clock 2 forms the step and clock 3 writes the entry. Tokens are four
  // clocks apart, so the table is settled before the next token reads it.
  // No entry moves until every offset has a raw value, because an average
  // over missing (zero) values would drive the first steps to saturation.
  function automatic ripple_t saturate(input logic signed [DeltaW-1:0] value);
    if (value > DeltaW'(2 ** (RippleW - 1) - 1)) begin
      return ripple_t'(2 ** (RippleW - 1) - 1);
    end else if (value < -DeltaW'(2 ** (RippleW - 1))) begin
      return ripple_t'(-(2 ** (RippleW - 1)));
    end
    return ripple_t'(value);
  endfunction

  logic [2:0] s1_index;
  logic s1_in_table;
  logic [Entries-1:0] known_q;  // offsets with a raw value since the restart
  logic [Entries-1:0] known_next;
  logic [Entries-1:0] outside_table;
  logic s1_full;
  logic s2_valid_q;
  logic [2:0] s2_index_q;
  raw_t s2_d0_q;
  logic s3_valid_q;
  logic [2:0] s3_index_q;
  logic signed [DeltaW-1:0] s3_delta_q;
  raw_t average;
  logic signed [DeltaW-1:0] delta;
  logic signed [DeltaW-1:0] half_step;
  logic signed [DeltaW-1:0] step;
  logic signed [DeltaW-1:0] entry_next;

  assign s1_index = s1_tag_q.ripple_offset;
  assign s1_in_table = (4'(s1_index) >> steps_q) == 4'd0;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      outside_table[e] = (4'(e) >> steps_q) != 4'd0;
    end
  end

  assign known_next = known_q | (Entries'(s1_in_table) << s1_index);
  assign s1_full = &(known_next | outside_table);
  assign average = raw_t'(raw_sum_q >>> steps_q);
  assign delta = DeltaW'(s2_d0_q) - DeltaW'(average) - DeltaW'(ripple_q[s2_index_q]);
  // The step is rounded, because a truncated step leaves every entry up to
  // 2^shift - 1 below its value and the loop then regulates the mean low.
  assign half_step = (shift_q == '0) ? '0 : DeltaW'(1) <<< (shift_q - 4'd1);
  assign step = (s3_delta_q + half_step) >>> shift_q;
  assign entry_next = DeltaW'(ripple_q[s3_index_q]) + step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ripple_q   <= '0;
      raw_q      <= '0;
      raw_sum_q  <= '0;
      known_q    <= '0;
      s2_valid_q <= 1'b0;
      s2_index_q <= '0;
      s2_d0_q    <= '0;
      s3_valid_q <= 1'b0;
      s3_index_q <= '0;
      s3_delta_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && s1_learn_q && s1_full;
      s3_valid_q <= s2_valid_q;
      if (restart) begin
        ripple_q  <= '0;
        raw_q     <= '0;
        raw_sum_q <= '0;
        known_q   <= '0;
      end else begin
        if (s1_valid_q && s1_learn_q) begin
          raw_q[s1_index] <= s1_d0_q;
          known_q         <= known_next;
          if (s1_in_table) begin
            raw_sum_q <= raw_sum_q + SumW'(s1_d0_q) - SumW'(raw_q[s1_index]);
          end
        end
        if (s3_valid_q) begin
          ripple_q[s3_index_q] <= saturate(entry_next);
        end
      end
      if (s1_valid_q && s1_learn_q) begin
        s2_index_q <= s1_index;
        s2_d0_q    <= s1_d0_q;
      end
      if (s2_valid_q) begin
        s3_index_q <= s2_index_q;
        s3_delta_q <= delta;
      end
    end
  end

endmodule
