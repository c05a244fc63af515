// Two-flop synchronizer for one asynchronous level.
module wv_sync_2ff #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  // Stand-in for the library synchronizer cell, which is swapped in at synthesis
  logic meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q   <= ResetValue;
      sync_out <= ResetValue;
    end else begin
      meta_q   <= async_in;
      sync_out <= meta_q;
    end
  end

endmodule
