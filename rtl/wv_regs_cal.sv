// Register window of the delay-line calibration engine.
module wv_regs_cal
  import wv_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  regbus_t     regs_ext_bus,
    output regrsp_t     regs_cal_rsp,
    output cal_cfg_t    regs_cal_cfg,
    input  cal_status_t cal_status
);

  // WORDS OF THE WINDOW
  typedef logic [ExtWordW-1:0] word_t;

  localparam word_t WordCtrl = 6'h00;
  localparam word_t WordCode = 6'h01;
  localparam word_t WordWindow = 6'h02;
  localparam word_t WordScaleLimit = 6'h03;
  localparam word_t WordHighLimit = 6'h04;
  localparam word_t WordStatus = 6'h05;
  localparam word_t WordScale = 6'h06;
  localparam word_t WordHighTime = 6'h07;
  localparam word_t WordAccepted = 6'h08;
  localparam word_t WordRejected = 6'h09;

  // RESET VALUES
  function automatic cal_cfg_t cal_cfg_default();
    cal_cfg_t cfg;
    cfg             = '0;
    cfg.enable      = 1'b1;
    cfg.code_hi     = TapW'(31);
    cfg.window      = CalWindowW'(9);
    cfg.high_cycles = CalCyclesW'(4);
    cfg.scale_min   = ScaleW'(31744);  // 31.0 taps per tick, LateCode within a tick
    cfg.scale_max   = ScaleW'(63488);  // 62.0 taps per tick
    cfg.high_min    = FineFracW'(205);  // 40% of a tick
    cfg.high_max    = FineFracW'(307);  // 60% of a tick
    return cfg;
  endfunction

  cal_cfg_t        cfg_q;

  // WAIT-STATE DECODE AND READ
  logic            setup_hit;
  word_t           setup_word;
  logic     [31:0] setup_rdata;

  assign setup_hit  = regs_ext_bus.setup_hit[SlotCal];
  assign setup_word = regs_ext_bus.setup_word[SlotCal];

  always_comb begin
    setup_rdata = '0;
    unique case (setup_word)
      WordCtrl: setup_rdata[1:0] = {cfg_q.reg_override, cfg_q.enable};
      WordCode: begin
        setup_rdata[4:0]  = cfg_q.code_lo;
        setup_rdata[12:8] = cfg_q.code_hi;
      end
      WordWindow: begin
        setup_rdata[3:0]  = cfg_q.window;
        setup_rdata[10:8] = cfg_q.high_cycles;
      end
      WordScaleLimit: setup_rdata = {cfg_q.scale_max, cfg_q.scale_min};
      WordHighLimit: begin
        setup_rdata[8:0]   = cfg_q.high_min;
        setup_rdata[24:16] = cfg_q.high_max;
      end
      WordStatus:
      setup_rdata[3:0] = {
        cal_status.busy, cal_status.ring_stopped, cal_status.fault, cal_status.valid
      };
      WordScale: setup_rdata[ScaleW-1:0] = cal_status.scale;
      WordHighTime: setup_rdata[HighTimeW-1:0] = cal_status.high_time;
      WordAccepted: setup_rdata[CalCountW-1:0] = cal_status.accepted;
      WordRejected: setup_rdata[CalCountW-1:0] = cal_status.rejected;
      default: setup_rdata = '0;
    endcase
  end

  assign regs_cal_rsp.mapped    = setup_hit && setup_word <= WordRejected;
  assign regs_cal_rsp.read_only = setup_hit && setup_word >= WordStatus;
  assign regs_cal_rsp.staging   = 1'b0;
  assign regs_cal_rsp.rdata     = setup_hit ? setup_rdata : '0;

  // WRITES
  logic         write_hit;
  word_t        write_word;
  logic  [31:0] wdata;

  assign write_hit  = regs_ext_bus.write && ext_hit(regs_ext_bus.addr, SlotCal);
  assign write_word = regs_ext_bus.addr[ExtWordW-1:0];
  assign wdata      = regs_ext_bus.wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= cal_cfg_default();
    end else if (write_hit) begin
      unique case (write_word)
        WordCtrl: begin
          cfg_q.enable <= wdata[0];
          cfg_q.reg_override <= wdata[1];
        end
        WordCode: begin
          cfg_q.code_lo <= wdata[4:0];
          cfg_q.code_hi <= wdata[12:8];
        end
        WordWindow: begin
          cfg_q.window      <= wdata[3:0];
          cfg_q.high_cycles <= wdata[10:8];
        end
        WordScaleLimit: begin
          cfg_q.scale_min <= wdata[15:0];
          cfg_q.scale_max <= wdata[31:16];
        end
        WordHighLimit: begin
          cfg_q.high_min <= wdata[8:0];
          cfg_q.high_max <= wdata[24:16];
        end
        default: ;
      endcase
    end
  end

  assign regs_cal_cfg = cfg_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Calibration registers are direct, so the apply strobe is not used
  logic unused_bus;
  assign unused_bus = regs_ext_bus.apply_done;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
