// Launch flop of one PWM output, stand-in for the hand-placed cell.
module wv_pwm_edge_cell (
    input  logic clk,
    input  logic rst_n,
    input  logic launch_d,
    output logic pwm_out
);

  logic launch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= launch_d;
    end
  end

  assign pwm_out = launch_q;

endmodule
