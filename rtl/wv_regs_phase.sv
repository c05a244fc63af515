// Register window of the phase manager.
module wv_regs_phase
  import wv_pkg::*;
  import wv_phase_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  regbus_t                        regs_ext_bus,
    output regrsp_t                        regs_ext_rsp,
    output phase_cfg_t                     cfg_phase,
    output logic          [DiodeDropW-1:0] regs_sense_diode_drop,
    input  phase_status_t                  phase_status
);

  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordCtrl = 6'h00;
  localparam word_t WordTiming = 6'h01;
  localparam word_t WordStatus = 6'h02;
  localparam word_t WordLevel = 6'h03;
  localparam word_t WordDiodeLevel = 6'h04;
  localparam word_t WordLight = 6'h05;
  localparam word_t WordDiodeDrop = 6'h06;
  localparam word_t WordAdd = 6'h08;  // PH_ADD0 to PH_ADD6
  localparam word_t WordShed = 6'h10;  // PH_SHED1 to PH_SHED7 at 0x11 to 0x17
  localparam word_t WordLightKp = 6'h18;  // light-load bank, laid out as a compensator bank
  localparam word_t WordLightKi = 6'h19;
  localparam word_t WordLightKd = 6'h1A;
  localparam word_t WordLightShift = 6'h1B;
  localparam word_t WordLightIntMin = 6'h1C;
  localparam word_t WordLightIntMax = 6'h1D;
  localparam word_t WordLightGain = 6'h1E;
  localparam word_t WordLightOnTime = 6'h1F;
  localparam word_t WordAdds = 6'h20;
  localparam word_t WordSheds = 6'h21;
  localparam word_t WordRestarts = 6'h22;
  localparam word_t WordDiodeEntries = 6'h23;

  // SETUP DECODE
  logic  setup_hit;
  word_t setup_word;
  logic  add_word;
  logic  shed_word;

  assign setup_hit = regs_ext_bus.setup_hit[SlotPhase];
  assign setup_word = regs_ext_bus.setup_word[SlotPhase];
  assign add_word = (setup_word >= WordAdd) && (setup_word <= WordAdd + word_t'(6));
  assign shed_word = (setup_word >= WordShed + word_t'(1)) && (setup_word <= WordShed + word_t'(7));

  always_comb begin
    regs_ext_rsp = '0;
    if (setup_hit) begin
      unique case (setup_word)
        WordCtrl, WordTiming, WordDiodeLevel, WordDiodeDrop: regs_ext_rsp.mapped = 1'b1;
        WordLightKp, WordLightKi, WordLightKd, WordLightShift: regs_ext_rsp.mapped = 1'b1;
        WordLightIntMin, WordLightIntMax, WordLightGain: regs_ext_rsp.mapped = 1'b1;
        WordStatus, WordLevel, WordLight, WordAdds, WordSheds, WordRestarts, WordDiodeEntries,
        WordLightOnTime: begin
          regs_ext_rsp.mapped    = 1'b1;
          regs_ext_rsp.read_only = 1'b1;
        end
        default: regs_ext_rsp.mapped = add_word || shed_word;
      endcase

      unique case (setup_word)
        WordCtrl:
        regs_ext_rsp.rdata = {
          29'd0, cfg_phase.diode, cfg_phase.undershoot_add, cfg_phase.auto_count
        };
        WordTiming:
        regs_ext_rsp.rdata = {
          12'd0, cfg_phase.filter_shift, cfg_phase.dwell, 4'd0, cfg_phase.min_count
        };
        WordStatus:
        regs_ext_rsp.rdata = {
          15'd0, phase_status.diode, 4'd0, phase_status.target, 4'd0, phase_status.count
        };
        WordLevel:
        regs_ext_rsp.rdata = {{(32 - CurTotW) {phase_status.level[CurTotW-1]}}, phase_status.level};
        WordDiodeLevel: regs_ext_rsp.rdata = {cfg_phase.diode_exit, cfg_phase.diode_enter};
        WordLight: regs_ext_rsp.rdata = {16'd0, phase_status.light_current};
        WordDiodeDrop: regs_ext_rsp.rdata = 32'(regs_sense_diode_drop);
        WordLightKp: regs_ext_rsp.rdata = {14'd0, cfg_phase.light_bank.kp};
        WordLightKi: regs_ext_rsp.rdata = {14'd0, cfg_phase.light_bank.ki};
        WordLightKd: regs_ext_rsp.rdata = {14'd0, cfg_phase.light_bank.kd};
        WordLightShift: regs_ext_rsp.rdata = {27'd0, cfg_phase.light_bank.shift};
        WordLightIntMin: regs_ext_rsp.rdata = {12'd0, cfg_phase.light_bank.int_min};
        WordLightIntMax: regs_ext_rsp.rdata = {12'd0, cfg_phase.light_bank.int_max};
        WordLightGain: regs_ext_rsp.rdata = {16'd0, cfg_phase.light_gain};
        WordLightOnTime: regs_ext_rsp.rdata = {14'd0, phase_status.light_ontime};
        WordAdds: regs_ext_rsp.rdata = {16'd0, phase_status.adds};
        WordSheds: regs_ext_rsp.rdata = {16'd0, phase_status.sheds};
        WordRestarts: regs_ext_rsp.rdata = {16'd0, phase_status.restarts};
        WordDiodeEntries: regs_ext_rsp.rdata = {16'd0, phase_status.diode_entries};
        default: begin
          if (add_word) begin
            regs_ext_rsp.rdata = 32'(cfg_phase.add[phase_t'(setup_word-WordAdd)]);
          end else if (shed_word) begin
            regs_ext_rsp.rdata = 32'(cfg_phase.shed[phase_t'(setup_word-WordShed)]);
          end
        end
      endcase
    end
  end

  // WRITES
  logic write_hit;
  word_t write_word;
  logic [31:0] wdata;

  assign write_hit  = regs_ext_bus.write && ext_hit(regs_ext_bus.addr, SlotPhase);
  assign write_word = word_t'(regs_ext_bus.addr);
  assign wdata      = regs_ext_bus.wdata;

  logic auto_q;
  logic undershoot_add_q;
  logic diode_q;
  count_t min_count_q;
  logic [DwellW-1:0] dwell_q;
  logic [FilterShiftW-1:0] filter_shift_q;
  logic [DiodeLevelW-1:0] diode_enter_q;
  logic [DiodeLevelW-1:0] diode_exit_q;
  logic [DiodeDropW-1:0] diode_drop_q;
  bank_t light_bank_q;
  logic [LightGainW-1:0] light_gain_q;
  threshold_t [NumPhases-1:0] add_q;
  threshold_t [NumPhases-1:0] shed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_q           <= 1'b0;
      undershoot_add_q <= 1'b0;
      diode_q          <= 1'b0;
      min_count_q      <= count_t'(1);
      dwell_q          <= DwellReset;
      filter_shift_q   <= ShiftReset;
      diode_enter_q    <= DiodeEnterReset;
      diode_exit_q     <= DiodeExitReset;
      diode_drop_q     <= DiodeDropReset;
    end else if (write_hit) begin
      unique case (write_word)
        WordCtrl: begin
          auto_q           <= wdata[0];
          undershoot_add_q <= wdata[1];
          diode_q          <= wdata[2];
        end
        WordTiming: begin
          min_count_q    <= wdata[3:0];
          dwell_q        <= wdata[15:8];
          filter_shift_q <= wdata[19:16];
        end
        WordDiodeLevel: begin
          diode_enter_q <= wdata[15:0];
          diode_exit_q  <= wdata[31:16];
        end
        WordDiodeDrop: diode_drop_q <= wdata[DiodeDropW-1:0];
        default: ;
      endcase
    end
  end

  // LIGHT-LOAD BANK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      light_bank_q.kp      <= LightKpReset;
      light_bank_q.ki      <= LightKiReset;
      light_bank_q.kd      <= LightKdReset;
      light_bank_q.shift   <= LightShiftReset;
      light_bank_q.int_min <= '0;
      light_bank_q.int_max <= LightIntMaxReset;
      light_gain_q         <= LightGainReset;
    end else if (write_hit) begin
      unique case (write_word)
        WordLightKp: light_bank_q.kp <= wdata[CoefW-1:0];
        WordLightKi: light_bank_q.ki <= wdata[CoefW-1:0];
        WordLightKd: light_bank_q.kd <= wdata[CoefW-1:0];
        WordLightShift: light_bank_q.shift <= wdata[ShiftW-1:0];
        WordLightIntMin: light_bank_q.int_min <= wdata[IntLimW-1:0];
        WordLightIntMax: light_bank_q.int_max <= wdata[IntLimW-1:0];
        WordLightGain: light_gain_q <= wdata[LightGainW-1:0];
        default: ;
      endcase
    end
  end

  // PH_ADD7 and PH_SHED0 are unmapped, so those entries keep their reset value.
  for (genvar n = 0; n < NumPhases; n++) begin : g_threshold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        add_q[n] <= AddReset;
      end else if (write_hit && (n < NumPhases - 1) && (write_word == WordAdd + word_t'(n))) begin
        add_q[n] <= wdata[ThresholdW-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shed_q[n] <= '0;
      end else if (write_hit && (n > 0) && (write_word == WordShed + word_t'(n))) begin
        shed_q[n] <= wdata[ThresholdW-1:0];
      end
    end
  end

  assign cfg_phase.auto_count     = auto_q;
  assign cfg_phase.undershoot_add = undershoot_add_q;
  assign cfg_phase.diode          = diode_q;
  assign cfg_phase.min_count      = min_count_q;
  assign cfg_phase.dwell          = dwell_q;
  assign cfg_phase.filter_shift   = filter_shift_q;
  assign cfg_phase.diode_enter    = diode_enter_q;
  assign cfg_phase.diode_exit     = diode_exit_q;
  assign regs_sense_diode_drop    = diode_drop_q;
  assign cfg_phase.add            = add_q;
  assign cfg_phase.shed           = shed_q;
  assign cfg_phase.light_bank     = light_bank_q;
  assign cfg_phase.light_gain     = light_gain_q;

  // Every field here is direct, so the apply strobe is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bus;
  assign unused_bus = regs_ext_bus.apply_done;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
