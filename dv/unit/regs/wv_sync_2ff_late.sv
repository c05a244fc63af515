// Two-flop synchronizer model whose output switches 1 ns after the clock edge.
`timescale 1ns / 100ps
module wv_sync_2ff #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  // Replaces the synchronizer in the skew build only. Every other flop of the
  // bench switches on the edge itself, so a reset gate that combines this
  // output with another flop sees the two move 1 ns apart.
  logic meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q   <= ResetValue;
      sync_out <= ResetValue;
    end else begin
      meta_q   <= async_in;
      sync_out <= #1 meta_q;
    end
  end

endmodule
