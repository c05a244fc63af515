// Edge-combining cell of one PWM output, stand-in for the hand-placed cell.
module wv_pwm_edge_cell (
    input  logic clk,
    input  logic rst_n,
    input  logic rise_d,
    input  logic fall_d,
    output logic pwm_out
);

  logic rise_q;
  logic fall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_q <= 1'b0;
    end else begin
      rise_q <= rise_d;
    end
  end

  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_q <= 1'b0;
    end else begin
      fall_q <= fall_d;
    end
  end

  // The hand-placed cell matches the two clock-to-output paths into the AND,
  // so a falling launch sees no skew against a rising one.
  assign pwm_out = rise_q & fall_q;

endmodule
