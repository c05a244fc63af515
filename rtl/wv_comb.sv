// Current-sharing comb: moving sum of the last N commands, scaled by 1/N.
module wv_comb
  import wv_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     run,                   // low: switching is low next clock
    input  utok_t    comp_comb_utok,
    input  logic     ref_comb_start,
    input  ontime_t  ref_comb_start_value,
    input  residue_t dist_comb_residue,
    output ctok_t    comb_dist_ctok
);

  // WIDTHS
  // The sum and the output carry one bit more than a command needs, because y
  // can round up past the largest u at N = 6 or 7 and a refill at N = 8 then
  // holds eight copies of it.
  localparam int unsigned SumW = CombSumW + 1;
  localparam int unsigned OutW = OnTimeW + 1;
  localparam int unsigned TreeW = RecipFracW + CmdW;  // c is exact modulo 2^TreeW
  localparam int unsigned Digits = 10;  // tree slots for the digits of recip(N)
  localparam int unsigned DigitShiftW = 5;

  // CANONICAL SIGNED-DIGIT TABLE
  typedef struct packed {
    logic used;
    logic negative;
    logic [DigitShiftW-1:0] shift;
  } digit_t;

  typedef struct packed {
    logic [3:0] count;  // nonzero digits, checked against Digits
    logic [3:0] negatives;  // one +1 each in the rounding operand
    digit_t [Digits-1:0] digit;
  } recip_csd_t;

  typedef recip_csd_t [NumPhases-1:0] csd_table_t;

  function automatic csd_table_t csd_table();
    csd_table = '0;
    for (int n = 1; n <= NumPhases; n++) begin
      int value;
      int digit;
      int slot;
      value = int'(recip(count_t'(n)));
      slot  = 0;
      for (int k = 0; k <= RecipW; k++) begin
        if ((value & 1) != 0) begin
          digit = 2 - (value & 3);
          if (slot < Digits) begin
            csd_table[n-1].digit[slot].used = 1'b1;
            csd_table[n-1].digit[slot].negative = digit < 0;
            csd_table[n-1].digit[slot].shift = DigitShiftW'(k);
          end
          if (digit < 0) csd_table[n-1].negatives = csd_table[n-1].negatives + 4'd1;
          value = value - digit;
          slot  = slot + 1;
        end
        value = value >>> 1;
      end
      csd_table[n-1].count = 4'(slot);
    end
  endfunction

  localparam csd_table_t Csd = csd_table();

  for (genvar n = 0; n < NumPhases; n++) begin : g_csd_check
    if (32'(Csd[n].count) > Digits) begin : g_too_many_digits
      $fatal(1, "recip(%0d) needs more carry-save slots than Digits", n + 1);
    end
  end

  // CLOCK 6: RUNNING SUM
  logic   [OutW-1:0] history_q           [NumPhases];
  logic   [SumW-1:0] sum_s6;
  logic              valid_s6;
  tag_t              tag_s6;
  count_t            last_count_q;
  logic   [OutW-1:0] last_output_q;

  logic              refill;
  logic   [OutW-1:0] refill_output;
  logic   [     2:0] count_minus_one;
  logic   [OutW-1:0] oldest;
  logic   [SumW-1:0] last_output_wide;
  logic   [SumW-1:0] ontime_wide;
  logic   [SumW-1:0] sum_operand_a;
  logic   [SumW-1:0] sum_operand_b;
  logic   [SumW-1:0] sum_operand_c;
  logic   [SumW-1:0] sum_operand_d;
  logic              sum_carry_in;
  logic   [SumW-1:0] sum_partial;
  logic   [SumW-1:0] sum_partial_carry;
  logic   [SumW-1:0] sum_redundant;
  logic   [SumW-1:0] sum_redundant_carry;
  logic   [SumW-1:0] sum_next;

  // A start refills the comb from the integrator preset, and a token in the
  // start clock already takes the refill. Without a token the last count is
  // cleared, so the next token refills from the start value.
  assign refill = ref_comb_start || comp_comb_utok.tag.count != last_count_q;
  assign refill_output = ref_comb_start ? OutW'(ref_comb_start_value) : last_output_q;
  assign count_minus_one = 3'(comp_comb_utok.tag.count - count_t'(1));
  assign oldest = history_q[count_minus_one];
  assign last_output_wide = SumW'(refill_output);
  assign ontime_wide = SumW'(comp_comb_utok.ontime);

  // Operands of sum + u - h[N-1], or of N * y_last + u - y_last after a refill
  always_comb begin
    if (refill) begin
      sum_operand_a = count_minus_one[2] ? last_output_wide << 2 : '0;
      sum_operand_b = count_minus_one[1] ? last_output_wide << 1 : '0;
      sum_operand_c = count_minus_one[0] ? last_output_wide : '0;
      sum_operand_d = ontime_wide;
      sum_carry_in  = 1'b0;
    end else begin
      sum_operand_a = sum_s6;
      sum_operand_b = ~SumW'(oldest);
      sum_operand_c = '0;
      sum_operand_d = ontime_wide;
      sum_carry_in  = 1'b1;
    end
  end

  // Two carry-save levels, one add. A shifted carry vector has a zero LSB, so
  // the +1 that completes ~h[N-1] is placed there instead of a third add.
  always_comb begin
    sum_partial = sum_operand_a ^ sum_operand_b ^ sum_operand_c;
    sum_partial_carry = ((sum_operand_a & sum_operand_b) |
                         (sum_operand_a & sum_operand_c) |
                         (sum_operand_b & sum_operand_c)) << 1;
    sum_redundant = sum_partial ^ sum_partial_carry ^ sum_operand_d;
    sum_redundant_carry = ((sum_partial & sum_partial_carry) |
                           (sum_partial & sum_operand_d) |
                           (sum_partial_carry & sum_operand_d)) << 1;
    sum_next = sum_redundant + (sum_redundant_carry | SumW'(sum_carry_in));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s6 <= '0;
      last_count_q <= '0;
      tag_s6 <= '0;
    end else if (comp_comb_utok.valid) begin
      sum_s6 <= sum_next;
      last_count_q <= comp_comb_utok.tag.count;
      tag_s6 <= comp_comb_utok.tag;
    end else if (ref_comb_start) begin
      last_count_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= comp_comb_utok.valid;
    end
  end

  // History shift
  // A token of a transient event enters like any other, because its u
  // carries the proportional and derivative response the hand-back needs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumPhases; i++) history_q[i] <= '0;
    end else if (comp_comb_utok.valid) begin
      for (int i = 1; i < NumPhases; i++) begin
        history_q[i] <= refill ? refill_output : history_q[i-1];
      end
      history_q[0] <= OutW'(comp_comb_utok.ontime);
    end
  end

  // CLOCK 7: 1/N CARRY-SAVE TREE
  typedef struct packed {
    logic [TreeW-1:0] sum;
    logic [TreeW-1:0] carry;
  } redundant_t;

  function automatic redundant_t compress(input logic [TreeW-1:0] a, input logic [TreeW-1:0] b,
                                          input logic [TreeW-1:0] c);
    compress.sum   = a ^ b ^ c;
    compress.carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic       [NumPhases-1:0] count_select;
  logic       [    TreeW-1:0] sum_wide;
  logic       [    TreeW-1:0] operand       [Digits+1];
  redundant_t                 level1_a;
  redundant_t                 level1_b;
  redundant_t                 level1_c;
  redundant_t                 level2_a;
  redundant_t                 level2_b;
  redundant_t                 level3_a;
  redundant_t                 level3_b;
  redundant_t                 level4;
  redundant_t                 level5;
  redundant_t                 level6;
  residue_t                   residue_added;
  logic       [    TreeW-1:0] residue_wide;

  // The fraction bits below 2^20 only produce the carry into y and c.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    TreeW-1:0] output_total;
  logic       [    TreeW-1:0] command_total;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_wide = TreeW'(sum_s6);

  // A command formed in the clock before a stop reaches the distributor
  // while stopped, so it must carry no residue. The mask sits here, because
  // at the distributor output it would join run to this input through gates
  // of that unit.
  assign residue_added = run ? dist_comb_residue : '0;
  assign residue_wide = {
    {(CmdW - ResidueW) {residue_added[ResidueW-1]}}, residue_added, {RecipFracW{1'b0}}
  };

  always_comb begin
    for (int n = 0; n < NumPhases; n++) begin
      count_select[n] = tag_s6.count == count_t'(n + 1);
    end
  end

  // Shifted copies of the sum, one per digit, and the rounding operand. A
  // negative digit adds the inverted copy, and its +1 goes into the rounding
  // operand.
  always_comb begin
    for (int j = 0; j < Digits; j++) begin
      operand[j] = '0;
      for (int n = 0; n < NumPhases; n++) begin
        if (count_select[n] && Csd[n].digit[j].used) begin
          operand[j] = operand[j] | (Csd[n].digit[j].negative ?
                                     ~(sum_wide << Csd[n].digit[j].shift) :
                                     (sum_wide << Csd[n].digit[j].shift));
        end
      end
    end
    operand[Digits] = '0;
    for (int n = 0; n < NumPhases; n++) begin
      if (count_select[n]) begin
        operand[Digits] = operand[Digits] | (TreeW'(1) << (RecipFracW - 1)) |
                          TreeW'(Csd[n].negatives);
      end
    end
  end

  always_comb begin
    level1_a = compress(operand[0], operand[1], operand[2]);
    level1_b = compress(operand[3], operand[4], operand[5]);
    level1_c = compress(operand[6], operand[7], operand[8]);

    level2_a = compress(level1_a.sum, level1_a.carry, level1_b.sum);
    level2_b = compress(level1_b.carry, level1_c.sum, level1_c.carry);

    level3_a = compress(level2_a.sum, level2_a.carry, level2_b.sum);
    level3_b = compress(level2_b.carry, operand[9], operand[10]);

    level4   = compress(level3_a.sum, level3_a.carry, level3_b.sum);

    level5   = compress(level4.sum, level4.carry, level3_b.carry);

    level6   = compress(level5.sum, level5.carry, residue_wide);
  end

  // y and c in parallel, one add each
  assign output_total  = level5.sum + level5.carry;
  assign command_total = level6.sum + level6.carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_output_q <= '0;
    end else if (ref_comb_start) begin
      last_output_q <= OutW'(ref_comb_start_value);
    end else if (valid_s6) begin
      last_output_q <= output_total[RecipFracW+:OutW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_dist_ctok <= '0;
    end else begin
      comb_dist_ctok.valid <= valid_s6;
      if (valid_s6) begin
        comb_dist_ctok.tag <= tag_s6;
        comb_dist_ctok.command <= command_total[RecipFracW+:CmdW];
      end
    end
  end

endmodule
