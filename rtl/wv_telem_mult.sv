// Signed 18 by 18 multiplier of telemetry, one registered stage.
module wv_telem_mult #(
    parameter int unsigned OperandW = 18,
    parameter int unsigned ProductW = 2 * OperandW
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       mult_req,
    input  logic signed [OperandW-1:0] mult_a,
    input  logic signed [OperandW-1:0] mult_b,
    output logic                       mult_done,
    output logic signed [ProductW-1:0] mult_product
);

  logic signed [2*OperandW-1:0] product;

  assign product = mult_a * mult_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_done <= 1'b0;
    end else begin
      mult_done <= mult_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_product <= '0;
    end else if (mult_req) begin
      mult_product <= product[ProductW-1:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The caller sizes ProductW to hold every product its operands can form
  logic unused_product;
  assign unused_product = ^product;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
