// Register window of the fault log.
module wv_regs_faultlog
  import wv_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Every field is direct, so the apply is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  regbus_t                      regs_ext_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prot_log_t [ProtLogDepth-1:0] log_entries,
    input  logic      [      ProtLogW:0] log_count,
    input  logic                         log_overflow,
    output regrsp_t                      regs_log_rsp,
    output logic                         regs_log_clear,
    output logic      [      StampW-1:0] log_stamp
);

  // WORDS OF THE WINDOW
  // Entry i takes words 2i and 2i + 1
  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordStatus = 6'h20;
  localparam word_t WordClear = 6'h21;
  localparam word_t WordStamp = 6'h22;

  // TIME STAMP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_stamp <= '0;
    end else begin
      log_stamp <= log_stamp + StampW'(1);
    end
  end

  // CLEAR
  assign regs_log_clear = regs_ext_bus.write && ext_hit(
      regs_ext_bus.addr, SlotFaultLog
  ) && (regs_ext_bus.addr[ExtWordW-1:0] == WordClear) && regs_ext_bus.wdata[0];

  // WAIT-STATE READ
  logic                     setup_hit;
  word_t                    setup_word;
  logic      [ProtLogW-1:0] index;
  prot_log_t                entry;
  logic                     entry_valid;

  assign setup_hit   = regs_ext_bus.setup_hit[SlotFaultLog];
  assign setup_word  = regs_ext_bus.setup_word[SlotFaultLog];
  assign index       = setup_word[ProtLogW:1];
  assign entry       = log_entries[index];
  assign entry_valid = {1'b0, index} < log_count;

  always_comb begin
    regs_log_rsp = '0;
    if (setup_hit) begin
      regs_log_rsp.mapped    = 1'b1;
      regs_log_rsp.read_only = 1'b1;
      if (!setup_word[ExtWordW-1]) begin
        if (entry_valid && !setup_word[0]) begin
          regs_log_rsp.rdata[3:0]   = entry.kind;
          regs_log_rsp.rdata[6:4]   = entry.phase;
          regs_log_rsp.rdata[7]     = 1'b1;
          regs_log_rsp.rdata[31:16] = entry.value;
        end else if (entry_valid) begin
          regs_log_rsp.rdata = entry.stamp;
        end
      end else begin
        unique case (setup_word)
          WordStatus: begin
            regs_log_rsp.rdata[ProtLogW:0] = log_count;
            regs_log_rsp.rdata[8]          = log_overflow;
          end
          WordClear: regs_log_rsp.read_only = 1'b0;
          WordStamp: regs_log_rsp.rdata = log_stamp;
          default:   regs_log_rsp = '0;
        endcase
      end
    end
  end

  // Only the clear bit of the write data is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wdata;
  assign unused_wdata = ^regs_ext_bus.wdata[31:1];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
