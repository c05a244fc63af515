// Stage-fault pins: synchronizer and deglitch counter per pin.
module wv_prot_pins
  import wv_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [    NumPhases-1:0] stage_fault_n,
    input  logic [ProtDeglitchW-1:0] cfg_deglitch,
    output logic [    NumPhases-1:0] pins_detect_fault
);

  logic [ProtDeglitchW:0] deglitch;

  assign deglitch = (cfg_deglitch == '0) ? (ProtDeglitchW + 1)'(1) : {1'b0, cfg_deglitch};

  for (genvar n = 0; n < NumPhases; n++) begin : g_pin
    logic pin_sync_n;
    logic [ProtDeglitchW-1:0] low_count_q;
    logic [ProtDeglitchW:0] low_count_next;

    // Reset to the inactive level, so no fault is seen while the flops fill
    wv_sync_2ff #(
        .ResetValue(1'b1)
    ) u_sync (
        .clk     (clk),
        .rst_n   (rst_n),
        .async_in(stage_fault_n[n]),
        .sync_out(pin_sync_n)
    );

    assign low_count_next = {1'b0, low_count_q} + (ProtDeglitchW + 1)'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_count_q          <= '0;
        pins_detect_fault[n] <= 1'b0;
      end else if (pin_sync_n) begin
        low_count_q          <= '0;
        pins_detect_fault[n] <= 1'b0;
      end else begin
        if (low_count_q != '1) begin
          low_count_q <= low_count_next[ProtDeglitchW-1:0];
        end
        pins_detect_fault[n] <= low_count_next >= deglitch;
      end
    end
  end

endmodule
