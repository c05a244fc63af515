// Rounded mean of a sum of up to eight values, using the shared 1/N constants.
module wv_bal_mean
  import wv_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 mean_in_valid,
    input  cur_total_t           mean_in_sum,
    input  count_t               mean_in_count,
    output logic                 mean_valid,     // two clocks after the input
    output logic signed [CurW:0] mean_value
);

  localparam int unsigned Terms = 11;  // set bits of recip(n), at most 10, and the rounding
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupSize = 3;
  localparam int unsigned TermShiftW = 5;
  localparam int unsigned MeanProdW = CurTotW + RecipW + 4;

  typedef logic signed [MeanProdW-1:0] prod_t;

  // SHIFT TABLE
  // One row per count, listing the positions of the set bits of recip(n).
  // sum * recip(n) is then the sum of the shifted copies, with no multiplier.
  typedef struct packed {
    logic used;
    logic [TermShiftW-1:0] shift;
  } term_t;

  typedef term_t [Terms-2:0] row_t;
  typedef row_t [NumPhases:0] table_t;

  function automatic table_t shift_table();
    table_t rows;
    rows = '0;
    for (int n = 1; n <= NumPhases; n++) begin
      logic [RecipW-1:0] value;
      int slot;
      value = recip(count_t'(n));
      slot  = 0;
      for (int k = 0; k < RecipW; k++) begin
        if (value[k] && slot < Terms - 1) begin
          rows[n][slot].used  = 1'b1;
          rows[n][slot].shift = TermShiftW'(k);
          slot                = slot + 1;
        end
      end
    end
    return rows;
  endfunction

  localparam table_t Table = shift_table();

  // STAGE 1: FOUR PARTIAL SUMS
  row_t row;
  prod_t [Groups*GroupSize-1:0] operand;
  prod_t [Groups-1:0] partial;

  assign row = (mean_in_count > count_t'(NumPhases)) ? '0 : Table[mean_in_count];

  always_comb begin
    operand = '0;
    for (int s = 0; s < Terms - 1; s++) begin
      if (row[s].used) begin
        operand[s] = prod_t'(mean_in_sum) <<< row[s].shift;
      end
    end
    operand[Terms-1] = prod_t'(1) <<< (RecipFracW - 1);
    for (int g = 0; g < Groups; g++) begin
      partial[g] = (operand[GroupSize*g] + operand[GroupSize*g+1]) + operand[GroupSize*g+2];
    end
  end

  logic valid_s1;
  prod_t [Groups-1:0] partial_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= mean_in_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_s1 <= '0;
    end else if (mean_in_valid) begin
      partial_s1 <= partial;
    end
  end

  // STAGE 2: TOTAL AND SHIFT
  prod_t total;

  assign total = (partial_s1[0] + partial_s1[1]) + (partial_s1[2] + partial_s1[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_valid <= 1'b0;
    end else begin
      mean_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_value <= '0;
    end else if (valid_s1) begin
      mean_value <= (CurW + 1)'(total >>> RecipFracW);
    end
  end

  // The rounded mean of values of CurW bits fits CurW + 1 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_total;
  assign unused_total = ^total[RecipFracW-1:0] ^ ^total[MeanProdW-1:RecipFracW+CurW+1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
