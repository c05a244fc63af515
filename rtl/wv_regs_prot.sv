// Register window of protection.
module wv_regs_prot
  import wv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Every field is direct, so the apply is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  regbus_t                          regs_ext_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prot_status_t                     seq_status,
    input  logic         [    ProtKinds-1:0] detect_active,
    input  logic         [    NumPhases-1:0] pins_detect_fault,
    input  logic         [    ProtKinds-1:0] detect_event,
    input  logic         [ProtWarnKinds-1:0] detect_warn_rise,
    output prot_cfg_t                        regs_prot_cfg,
    output regrsp_t                          regs_prot_rsp,
    output logic                             regs_prot_clear,
    output logic                             alert_n
);

  // WORDS OF THE WINDOW
  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordEnable = 6'h00;
  localparam word_t WordAction = 6'h01;
  localparam word_t WordHiccup = 6'h02;
  localparam word_t WordVolt = 6'h03;
  localparam word_t WordVoltWarn = 6'h04;
  localparam word_t WordOcPhase = 6'h05;
  localparam word_t WordOcTotal = 6'h06;
  localparam word_t WordOcTotalWarn = 6'h07;
  localparam word_t WordOcCount = 6'h08;
  localparam word_t WordTemp = 6'h09;
  localparam word_t WordTempWarn = 6'h0A;
  localparam word_t WordUvlo = 6'h0B;
  localparam word_t WordStage = 6'h0C;
  localparam word_t WordClear = 6'h0D;
  localparam word_t WordStatus = 6'h10;
  localparam word_t WordActive = 6'h11;
  localparam word_t WordWarning = 6'h12;
  localparam word_t WordAlert = 6'h13;
  localparam word_t WordStagePins = 6'h14;

  localparam int unsigned ActionBits = 2 * ProtKinds;

  // Stage faults latch at reset and OVP is reported only, every other source is off
  function automatic prot_cfg_t cfg_default();
    prot_cfg_t cfg;
    cfg                    = '0;
    cfg.enable[FaultOvp]   = 1'b1;
    cfg.enable[FaultStage] = 1'b1;
    cfg.action[FaultStage] = ActLatch;
    cfg.hiccup_wait        = ProtWaitW'(250);
    cfg.retry              = ProtRetryW'(3);
    cfg.ovp                = ProtVoltW'(640);
    cfg.uvp                = ProtVoltW'(400);
    cfg.ovp_warn           = ProtVoltW'(480);
    cfg.uvp_warn           = ProtVoltW'(300);
    cfg.phase_oc           = '1;
    cfg.phase_oc_warn      = '1;
    cfg.total_oc           = ProtTotalW'(18'h3ffff);
    cfg.total_oc_warn      = ProtTotalW'(18'h3ffff);
    cfg.oc_count           = ProtOcCountW'(4);
    cfg.temp_fault         = SAdcW'(12'hfff);
    cfg.temp_release       = SAdcW'(12'hf00);
    cfg.temp_warn          = SAdcW'(12'hfff);
    cfg.uvlo_rise          = SAdcW'(2250);
    cfg.uvlo_fall          = SAdcW'(2125);
    cfg.deglitch           = ProtDeglitchW'(4);
    return cfg;
  endfunction

  // WRITES
  prot_cfg_t cfg_q;
  logic write_hit;
  word_t write_word;
  logic [31:0] wdata;

  assign write_hit  = regs_ext_bus.write && ext_hit(regs_ext_bus.addr, SlotProt);
  assign write_word = regs_ext_bus.addr[ExtWordW-1:0];
  assign wdata      = regs_ext_bus.wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= cfg_default();
    end else if (write_hit) begin
      unique case (write_word)
        WordEnable:      cfg_q.enable <= wdata[ProtKinds-1:0];
        WordAction: begin
          cfg_q.action <= wdata[ActionBits-1:0];
          cfg_q.action[FaultUvlo] <= ActNone;
        end
        WordHiccup: begin
          cfg_q.hiccup_wait <= wdata[ProtWaitW-1:0];
          cfg_q.retry       <= wdata[16+:ProtRetryW];
        end
        WordVolt: begin
          cfg_q.ovp <= wdata[ProtVoltW-1:0];
          cfg_q.uvp <= wdata[16+:ProtVoltW];
        end
        WordVoltWarn: begin
          cfg_q.ovp_warn <= wdata[ProtVoltW-1:0];
          cfg_q.uvp_warn <= wdata[16+:ProtVoltW];
        end
        WordOcPhase: begin
          cfg_q.phase_oc      <= wdata[ProtPhaseW-1:0];
          cfg_q.phase_oc_warn <= wdata[16+:ProtPhaseW];
        end
        WordOcTotal:     cfg_q.total_oc <= wdata[ProtTotalW-1:0];
        WordOcTotalWarn: cfg_q.total_oc_warn <= wdata[ProtTotalW-1:0];
        WordOcCount: begin
          cfg_q.oc_count   <= wdata[ProtOcCountW-1:0];
          cfg_q.oc_samples <= wdata[4+:ProtOcCountW];
        end
        WordTemp: begin
          cfg_q.temp_fault   <= wdata[SAdcW-1:0];
          cfg_q.temp_release <= wdata[16+:SAdcW];
        end
        WordTempWarn:    cfg_q.temp_warn <= wdata[SAdcW-1:0];
        WordUvlo: begin
          cfg_q.uvlo_rise <= wdata[SAdcW-1:0];
          cfg_q.uvlo_fall <= wdata[16+:SAdcW];
        end
        WordStage:       cfg_q.deglitch <= wdata[ProtDeglitchW-1:0];
        default:         ;
      endcase
    end
  end

  assign regs_prot_cfg = cfg_q;

  // CLEARS
  logic clear_write;

  assign clear_write     = write_hit && (write_word == WordClear);
  assign regs_prot_clear = clear_write && wdata[0];

  // STICKY WARNINGS AND ALERT
  // A set on the clock of a clear wins
  logic [ProtWarnKinds-1:0] warning_q;
  logic alert_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warning_q <= '0;
      alert_q   <= 1'b0;
    end else begin
      warning_q <= (warning_q & ~{ProtWarnKinds{clear_write && wdata[2]}}) | detect_warn_rise;
      alert_q <= (alert_q && !(clear_write && wdata[1])) || (|detect_event) || (|detect_warn_rise);
    end
  end

  assign alert_n = !alert_q;

  // WAIT-STATE READ
  logic setup_hit;
  word_t setup_word;
  logic [31:0] status_word;

  assign setup_hit  = regs_ext_bus.setup_hit[SlotProt];
  assign setup_word = regs_ext_bus.setup_word[SlotProt];

  always_comb begin
    status_word        = '0;
    status_word[1:0]   = seq_status.state;
    status_word[2]     = seq_status.ovp_low;
    status_word[3]     = seq_status.block;
    status_word[4]     = seq_status.uvlo;
    status_word[5]     = seq_status.hiccup;
    status_word[6]     = seq_status.shutdown;
    status_word[7]     = seq_status.latch;
    status_word[11:8]  = seq_status.retries;
    status_word[19:16] = seq_status.first_kind;
    status_word[22:20] = seq_status.first_phase;
  end

  always_comb begin
    regs_prot_rsp = '0;
    if (setup_hit) begin
      regs_prot_rsp.mapped = 1'b1;
      unique case (setup_word)
        WordEnable:      regs_prot_rsp.rdata[ProtKinds-1:0] = cfg_q.enable;
        WordAction:      regs_prot_rsp.rdata[ActionBits-1:0] = cfg_q.action;
        WordHiccup: begin
          regs_prot_rsp.rdata[ProtWaitW-1:0]  = cfg_q.hiccup_wait;
          regs_prot_rsp.rdata[16+:ProtRetryW] = cfg_q.retry;
        end
        WordVolt: begin
          regs_prot_rsp.rdata[ProtVoltW-1:0] = cfg_q.ovp;
          regs_prot_rsp.rdata[16+:ProtVoltW] = cfg_q.uvp;
        end
        WordVoltWarn: begin
          regs_prot_rsp.rdata[ProtVoltW-1:0] = cfg_q.ovp_warn;
          regs_prot_rsp.rdata[16+:ProtVoltW] = cfg_q.uvp_warn;
        end
        WordOcPhase: begin
          regs_prot_rsp.rdata[ProtPhaseW-1:0] = cfg_q.phase_oc;
          regs_prot_rsp.rdata[16+:ProtPhaseW] = cfg_q.phase_oc_warn;
        end
        WordOcTotal:     regs_prot_rsp.rdata[ProtTotalW-1:0] = cfg_q.total_oc;
        WordOcTotalWarn: regs_prot_rsp.rdata[ProtTotalW-1:0] = cfg_q.total_oc_warn;
        WordOcCount: begin
          regs_prot_rsp.rdata[ProtOcCountW-1:0] = cfg_q.oc_count;
          regs_prot_rsp.rdata[4+:ProtOcCountW]  = cfg_q.oc_samples;
        end
        WordTemp: begin
          regs_prot_rsp.rdata[SAdcW-1:0] = cfg_q.temp_fault;
          regs_prot_rsp.rdata[16+:SAdcW] = cfg_q.temp_release;
        end
        WordTempWarn:    regs_prot_rsp.rdata[SAdcW-1:0] = cfg_q.temp_warn;
        WordUvlo: begin
          regs_prot_rsp.rdata[SAdcW-1:0] = cfg_q.uvlo_rise;
          regs_prot_rsp.rdata[16+:SAdcW] = cfg_q.uvlo_fall;
        end
        WordStage:       regs_prot_rsp.rdata[ProtDeglitchW-1:0] = cfg_q.deglitch;
        WordClear:       ;
        WordStatus: begin
          regs_prot_rsp.read_only = 1'b1;
          regs_prot_rsp.rdata     = status_word;
        end
        WordActive: begin
          regs_prot_rsp.read_only = 1'b1;
          regs_prot_rsp.rdata[ProtKinds-1:0] = detect_active;
        end
        WordWarning: begin
          regs_prot_rsp.read_only = 1'b1;
          regs_prot_rsp.rdata[ProtWarnKinds-1:0] = warning_q;
        end
        WordAlert: begin
          regs_prot_rsp.read_only = 1'b1;
          regs_prot_rsp.rdata[0]  = alert_q;
        end
        WordStagePins: begin
          regs_prot_rsp.read_only = 1'b1;
          regs_prot_rsp.rdata[NumPhases-1:0] = pins_detect_fault;
        end
        default:         regs_prot_rsp.mapped = 1'b0;
      endcase
    end
  end

  // The window has no field in these bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wdata;
  assign unused_wdata = ^{wdata[31:28], wdata[15]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
