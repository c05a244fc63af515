// Reset synchronizer with a synchronous hold and two-flop release.
module wv_reset_sync (
    input  logic clk,
    input  logic rst_in_n,    // asserts at once
    input  logic release_in,  // asynchronous level, sampled by the first flop
    input  logic hold,        // synchronous, loads zero into both flops
    output logic rst_out_n
);

  // Stand-in for the library reset-synchronizer cell. The hold also gates
  // the second flop, so a release already taken by the first flop is
  // stopped on the same edge.
  logic meta_q;

  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      meta_q    <= 1'b0;
      rst_out_n <= 1'b0;
    end else begin
      meta_q    <= release_in & ~hold;
      rst_out_n <= meta_q & ~hold;
    end
  end

endmodule
