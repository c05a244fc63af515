// Fault log: 16 entries, filled in order, oldest kept on overflow.
module wv_prot_log
  import wv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [   ProtKinds-1:0] prot_log_write,
    input  prot_log_t [   ProtKinds-1:0] prot_log_entry,
    input  logic                         regs_log_clear,
    output prot_log_t [ProtLogDepth-1:0] log_entries,
    output logic      [      ProtLogW:0] log_count,
    output logic                         log_overflow,
    output logic                         log_irq_overflow
);

  localparam int unsigned SlotW = ProtLogW + 2;  // base plus up to 11 entries

  // PLACE OF EACH ENTRY
  // Entries of one clock go in ascending kind order from the base
  logic [ProtLogW:0] base;
  logic [ProtKinds-1:0][SlotW-1:0] slot;
  logic [SlotW-1:0] total;

  assign base = regs_log_clear ? '0 : log_count;

  always_comb begin
    total = SlotW'(base);
    for (int k = 0; k < ProtKinds; k++) begin
      slot[k] = total;
      total   = total + SlotW'(prot_log_write[k]);
    end
  end

  // STORE
  prot_log_t [ProtLogDepth-1:0] entries_q;

  for (genvar i = 0; i < ProtLogDepth; i++) begin : g_entry
    logic write;
    prot_log_t data;

    always_comb begin
      write = 1'b0;
      data  = '0;
      for (int k = 0; k < ProtKinds; k++) begin
        if (prot_log_write[k] && (slot[k] == SlotW'(i))) begin
          write = 1'b1;
          data  = prot_log_entry[k];
        end
      end
    end

    // Entries hold no control state, so they are reset only for clean reads
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entries_q[i] <= '0;
      end else if (write) begin
        entries_q[i] <= data;
      end
    end
  end

  // COUNT AND OVERFLOW
  logic dropped;

  assign dropped = total > SlotW'(ProtLogDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count        <= '0;
      log_overflow     <= 1'b0;
      log_irq_overflow <= 1'b0;
    end else begin
      log_count        <= dropped ? (ProtLogW + 1)'(ProtLogDepth) : total[ProtLogW:0];
      log_overflow     <= dropped || (log_overflow && !regs_log_clear);
      log_irq_overflow <= dropped;
    end
  end

  assign log_entries = entries_q;

endmodule
