// Register window of telemetry.
module wv_regs_telem
  import wv_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  regbus_t     regs_ext_bus,
    input  telem_read_t telem_read,
    output telem_cfg_t  regs_telem_cfg,
    output telem_cmd_t  regs_telem_cmd,
    output regrsp_t     regs_telem_rsp
);

  // WORDS OF THE WINDOW
  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordCtrl = 6'h00;
  localparam word_t WordCmd = 6'h01;
  localparam word_t WordStatus = 6'h02;
  localparam word_t WordVoutLevel = 6'h04;
  localparam word_t WordIoutLevel = 6'h05;
  localparam word_t WordPoutLevel = 6'h06;
  localparam word_t WordPgWindow = 6'h08;
  localparam word_t WordPgDelay = 6'h09;
  localparam word_t WordVoutAvg = 6'h10;
  localparam word_t WordIoutAvg = 6'h11;
  localparam word_t WordPoutAvg = 6'h12;
  localparam word_t WordAvgBlocks = 6'h13;
  localparam word_t WordVoutPeak = 6'h14;
  localparam word_t WordVoutMin = 6'h15;
  localparam word_t WordIoutPeak = 6'h16;
  localparam word_t WordIoutMin = 6'h17;
  localparam word_t WordPoutPeak = 6'h18;
  localparam word_t WordPoutMin = 6'h19;
  localparam word_t WordEnergyLo = 6'h1a;
  localparam word_t WordEnergyHi = 6'h1b;

  localparam logic [PgWindowW-1:0] PgWindowReset = PgWindowW'(100);  // 50 mV

  function automatic telem_cfg_t cfg_default();
    telem_cfg_t cfg;
    cfg           = '0;
    cfg.avg_log2  = TelemAvgLog2W'(8);
    cfg.vout_high = '1;
    cfg.iout_high = {1'b0, {(CurTotW - 1) {1'b1}}};
    cfg.pout_high = {1'b0, {(TelemPowerW - 1) {1'b1}}};
    cfg.pg_low    = PgWindowReset;
    cfg.pg_high   = PgWindowReset;
    return cfg;
  endfunction

  // WRITES
  // Every field is direct, because nothing here feeds the loop.
  telem_cfg_t        cfg_q;
  logic              write_hit;
  word_t             write_word;
  logic       [31:0] wdata;

  assign write_hit  = regs_ext_bus.write && ext_hit(regs_ext_bus.addr, SlotTelem);
  assign write_word = regs_ext_bus.addr[ExtWordW-1:0];
  assign wdata      = regs_ext_bus.wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= cfg_default();
    end else if (write_hit) begin
      unique case (write_word)
        WordCtrl: cfg_q.avg_log2 <= wdata[TelemAvgLog2W-1:0];
        WordVoutLevel: begin
          cfg_q.vout_high <= wdata[15:0];
          cfg_q.vout_low  <= wdata[31:16];
        end
        WordIoutLevel: cfg_q.iout_high <= wdata[CurTotW-1:0];
        WordPoutLevel: cfg_q.pout_high <= wdata[TelemPowerW-1:0];
        WordPgWindow: begin
          cfg_q.pg_low  <= wdata[PgWindowW-1:0];
          cfg_q.pg_high <= wdata[16+:PgWindowW];
        end
        WordPgDelay: cfg_q.pg_delay <= wdata[PgDelayW-1:0];
        default: ;
      endcase
    end
  end

  assign regs_telem_cfg = cfg_q;

  // Commands act on the edge of the write. The merged data of TELEM_CMD
  // reads zero, so a byte without its strobe never starts a command.
  logic cmd_hit;

  assign cmd_hit = write_hit && (write_word == WordCmd);

  assign regs_telem_cmd.avg_restart = write_hit && (write_word == WordCtrl)
                                    && (wdata[TelemAvgLog2W-1:0] != cfg_q.avg_log2);
  assign regs_telem_cmd.clear_peaks = cmd_hit && wdata[0];
  assign regs_telem_cmd.clear_energy = cmd_hit && wdata[1];
  assign regs_telem_cmd.snapshot = cmd_hit && wdata[2];

  // WAIT-STATE READ
  logic  setup_hit;
  word_t setup_word;
  logic  mapped;
  logic  read_only;

  assign setup_hit  = regs_ext_bus.setup_hit[SlotTelem];
  assign setup_word = regs_ext_bus.setup_word[SlotTelem];

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b1;
    regs_telem_rsp.rdata = '0;
    unique case (setup_word)
      WordCtrl: begin
        read_only = 1'b0;
        regs_telem_rsp.rdata[TelemAvgLog2W-1:0] = cfg_q.avg_log2;
      end
      WordCmd: read_only = 1'b0;
      WordStatus:
      regs_telem_rsp.rdata[3:0] = {
        telem_read.avg_valid, telem_read.energy_wrap, telem_read.in_window, telem_read.power_good
      };
      WordVoutLevel: begin
        read_only = 1'b0;
        regs_telem_rsp.rdata = {cfg_q.vout_low, cfg_q.vout_high};
      end
      WordIoutLevel: begin
        read_only = 1'b0;
        regs_telem_rsp.rdata[CurTotW-1:0] = cfg_q.iout_high;
      end
      WordPoutLevel: begin
        read_only = 1'b0;
        regs_telem_rsp.rdata[TelemPowerW-1:0] = cfg_q.pout_high;
      end
      WordPgWindow: begin
        read_only = 1'b0;
        regs_telem_rsp.rdata[PgWindowW-1:0] = cfg_q.pg_low;
        regs_telem_rsp.rdata[16+:PgWindowW] = cfg_q.pg_high;
      end
      WordPgDelay: begin
        read_only = 1'b0;
        regs_telem_rsp.rdata[PgDelayW-1:0] = cfg_q.pg_delay;
      end
      WordVoutAvg: regs_telem_rsp.rdata[TelemVoltW-1:0] = telem_read.vout_avg;
      WordIoutAvg: regs_telem_rsp.rdata = 32'(telem_read.iout_avg);
      WordPoutAvg: regs_telem_rsp.rdata = 32'(telem_read.pout_avg);
      WordAvgBlocks: regs_telem_rsp.rdata[TelemCountW-1:0] = telem_read.avg_blocks;
      WordVoutPeak: regs_telem_rsp.rdata[TelemVoltW-1:0] = telem_read.vout_peak;
      WordVoutMin: regs_telem_rsp.rdata[TelemVoltW-1:0] = telem_read.vout_min;
      WordIoutPeak: regs_telem_rsp.rdata = 32'(telem_read.iout_peak);
      WordIoutMin: regs_telem_rsp.rdata = 32'(telem_read.iout_min);
      WordPoutPeak: regs_telem_rsp.rdata = 32'(telem_read.pout_peak);
      WordPoutMin: regs_telem_rsp.rdata = 32'(telem_read.pout_min);
      WordEnergyLo: regs_telem_rsp.rdata = telem_read.energy[31:0];
      WordEnergyHi: regs_telem_rsp.rdata = telem_read.energy[63:32];
      default: begin
        mapped    = 1'b0;
        read_only = 1'b0;
      end
    endcase
    regs_telem_rsp.mapped    = setup_hit && mapped;
    regs_telem_rsp.read_only = setup_hit && read_only;
    regs_telem_rsp.staging   = 1'b0;
    if (!setup_hit) begin
      regs_telem_rsp.rdata = '0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Telemetry has no staging copy, so the apply is not used
  logic unused_apply;
  assign unused_apply = regs_ext_bus.apply_done;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
