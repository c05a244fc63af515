// Assertions on the compensator, bound to every wv_comp instance.
module wv_comp_chk
  import wv_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input vtok_t   sense_comp_vtok,
    input utok_t   comp_comb_utok,
    input ontime_t umax,
    input logic    preset_pending,
    input logic    preset_go,
    input logic    phase_comp_light,
    input ontime_t phase_comp_resume,
    input logic signed [ProdW+ShiftMax+1:0] int_lo,  // integrator plus P and D
    input logic signed [ProdW+ShiftMax+1:0] int_hi,
    input logic signed [IntW-1:0] integrator
);

  // POWER-UP
  // State is random until the first reset, so nothing is checked before it.
  logic reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // CLOCKS SINCE RESET AND SINCE THE LAST TOKEN
  logic [2:0] age_q;
  logic [2:0] since_token_q;
  logic [2:0] preset_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_token_q <= '1;
    end else if (sense_comp_vtok.valid) begin
      since_token_q <= 3'd1;
    end else if (since_token_q != '1) begin
      since_token_q <= since_token_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_wait_q <= '0;
    end else if (preset_pending) begin
      preset_wait_q <= preset_wait_q + 1'b1;
    end else begin
      preset_wait_q <= '0;
    end
  end

  // INPUT SPACING
  // The integrator and the saturation flags of one token are read by the
  // next, so tokens must be at least four clocks apart.
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sense_comp_vtok.valid |-> since_token_q >= 3'd4);

  // FIXED LATENCY, ONE OUTPUT PER INPUT
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    age_q >= 3'd4 |-> comp_comb_utok.valid == $past(
      sense_comp_vtok.valid, 4
  ));

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    age_q >= 3'd4 && comp_comb_utok.valid |-> comp_comb_utok.tag == $past(
      sense_comp_vtok.tag, 4
  ));

  // OUTPUT CLAMP
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    comp_comb_utok.valid && comp_comb_utok.tag.sample_ok |-> comp_comb_utok.ontime <= umax);

  // A PRESET IS NEVER STARVED
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) preset_wait_q <= 3'd4);

  // RESUME AFTER DIODE EMULATION
  localparam int unsigned AccW = ProdW + ShiftMax + 2;

  // The first sampled token outside diode emulation after one inside it
  // leaves the integrator at the resume on-time of its entry clock, within
  // the limits of its bank, three clocks after it entered.
  logic token_light;
  logic light_last_q;  // mode of the latest sampled token

  assign token_light = phase_comp_light && (sense_comp_vtok.tag.count == count_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      light_last_q <= 1'b0;
    end else if (preset_go) begin
      light_last_q <= 1'b0;
    end else if (sense_comp_vtok.valid && sense_comp_vtok.tag.sample_ok) begin
      light_last_q <= token_light;
    end
  end

  function automatic logic signed [AccW-1:0] resume_clamped(
      input ontime_t resume, input logic signed [AccW-1:0] low, input logic signed [AccW-1:0] high);
    logic signed [AccW-1:0] value;
    value = AccW'({resume, {IntFracW{1'b0}}});
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    sense_comp_vtok.valid && sense_comp_vtok.tag.sample_ok && !token_light && light_last_q
    |-> ##3 AccW'(integrator) == resume_clamped(
      $past(phase_comp_resume, 3), $past(int_lo), $past(int_hi)
  ));

endmodule

bind wv_comp wv_comp_chk u_comp_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sense_comp_vtok  (sense_comp_vtok),
    .comp_comb_utok   (comp_comb_utok),
    .umax             (umax_q),
    .preset_pending   (preset_pending_q),
    .preset_go        (preset_go),
    .phase_comp_light (phase_comp_light),
    .phase_comp_resume(phase_comp_resume),
    .int_lo           (int_lo),
    .int_hi           (int_hi),
    .integrator       (integ_q)
);
