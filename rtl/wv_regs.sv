// APB4 register file with staging copies, apply control and interrupts.
module wv_regs
  import wv_pkg::*;
(
    input  logic                    clk,
    input  logic                    apb_rst_n,
    input  logic                    core_rst_n,
    // APB4
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic     [        11:0] paddr,
    input  logic     [        31:0] pwdata,
    input  logic     [         3:0] pstrb,
    input  logic     [         2:0] pprot,
    output logic     [        31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    // regulator
    output cfg_t                    regs_cfg,
    output logic                    regs_apply_req,
    input  logic                    tb_regs_apply_done,
    input  logic                    switching,
    input  status_t                 status,
    input  observe_t                observe,
    output logic                    regs_irq,
    // unit register blocks
    output regbus_t                 regs_ext_bus,
    input  regrsp_t  [ExtSlots-1:0] regs_ext_rsp,
    input  logic     [ ExtIrqW-1:0] ext_regs_irq_set
);

  // WORD ADDRESSES
  typedef logic [RegAddrW-1:0] word_addr_t;

  localparam word_addr_t AddrId = 10'h000;
  localparam word_addr_t AddrCtrl = 10'h001;
  localparam word_addr_t AddrStatus = 10'h002;
  localparam word_addr_t AddrIrqStatus = 10'h003;
  localparam word_addr_t AddrIrqEnable = 10'h004;
  localparam word_addr_t AddrPhase = 10'h010;
  localparam word_addr_t AddrPeriod = 10'h011;
  localparam word_addr_t AddrMinTime = 10'h012;
  localparam word_addr_t AddrOntimeMax = 10'h013;
  localparam word_addr_t AddrVTiming = 10'h020;
  localparam word_addr_t AddrVOffset = 10'h021;
  localparam word_addr_t AddrVGain = 10'h022;
  localparam word_addr_t AddrRipple = 10'h023;
  localparam word_addr_t AddrIBlank = 10'h030;
  localparam word_addr_t AddrSlowAvg = 10'h031;
  localparam word_addr_t AddrISlope = 10'h032;
  localparam word_addr_t AddrITrim = 10'h040;  // eight words
  localparam word_addr_t AddrTarget = 10'h050;
  localparam word_addr_t AddrTargetLimit = 10'h051;
  localparam word_addr_t AddrLoadLine = 10'h052;
  localparam word_addr_t AddrSoftStart = 10'h053;
  localparam word_addr_t AddrSlewRate = 10'h058;  // eight words
  localparam word_addr_t AddrScale = 10'h070;
  localparam word_addr_t AddrHighTime = 10'h071;
  localparam word_addr_t AddrBank = 10'h080;  // eight banks of eight words
  localparam word_addr_t AddrVUnblanked = 10'h0c0;
  localparam word_addr_t AddrVUnexpected = 10'h0c1;
  localparam word_addr_t AddrVMissed = 10'h0c2;
  localparam word_addr_t AddrIUnblanked = 10'h0c3;
  localparam word_addr_t AddrResidueErrors = 10'h0c4;
  localparam word_addr_t AddrGuardCorrections = 10'h0c5;
  localparam word_addr_t AddrLatePlans = 10'h0c6;
  localparam word_addr_t AddrVolt = 10'h0d0;
  localparam word_addr_t AddrReference = 10'h0d1;
  localparam word_addr_t AddrOntime = 10'h0d2;
  localparam word_addr_t AddrResidue = 10'h0d3;
  localparam word_addr_t AddrCurrent = 10'h0d4;
  localparam word_addr_t AddrVin = 10'h0d5;
  localparam word_addr_t AddrTemp = 10'h0d6;

  // Offsets within a compensator bank
  localparam logic [2:0] BankKp = 3'd0;
  localparam logic [2:0] BankKi = 3'd1;
  localparam logic [2:0] BankKd = 3'd2;
  localparam logic [2:0] BankShift = 3'd3;
  localparam logic [2:0] BankIntMin = 3'd4;
  localparam logic [2:0] BankIntMax = 3'd5;

  localparam logic [31:0] IdValue = 32'h5756_0100;

  // INTERRUPT BITS
  // Bits 31 to 8 belong to the unit blocks. IrqExtMask names the ones in use.
  localparam int unsigned IrqW = 32;
  // calibration 9:8, transient path 11:10, phase manager 13:12, balance 15:14,
  // protection 23:16, telemetry 31:24
  localparam logic [ExtIrqW-1:0] IrqExtMask = ExtIrqW'(24'hffffff);
  localparam logic [IrqW-1:0] IrqMask = {IrqExtMask, 3'b000, 5'b11111};
  localparam int unsigned IrqApplyDone = 0;
  localparam int unsigned IrqApplyRefused = 1;
  localparam int unsigned IrqSenseFault = 2;
  localparam int unsigned IrqResidueError = 3;
  localparam int unsigned IrqTargetClamped = 4;

  // RESET CONFIGURATION
  function automatic cfg_t cfg_default();
    cfg_t cfg;
    cfg                 = '0;
    cfg.populated       = CountW'(NumPhases);
    cfg.count           = CountW'(1);
    cfg.period          = TickW'(PeriodMin);
    cfg.min_on          = MinTimeW'(3);
    cfg.min_off         = MinTimeW'(3);
    cfg.v_lead          = LeadW'(20);
    cfg.v_blank         = 3'd1;
    cfg.v_timeout       = 3'd6;
    cfg.v_miss_limit    = 8'd8;
    cfg.v_latency       = 3'd6;
    cfg.v_gain          = GainW'(16384);
    cfg.ripple_steps    = RippleStepsW'(3);
    cfg.ripple_shift    = 4'd2;
    cfg.ripple_enable   = 1'b1;
    cfg.i_blank         = 3'd1;
    cfg.slow_avg_log2   = AvgLog2W'(4);
    cfg.target          = RefW'(25600);  // 0.8 V
    cfg.target_min      = RefW'(19200);  // 0.6 V
    cfg.target_max      = RefW'(38400);  // 1.2 V
    cfg.soft_start_slew = SlewW'(2);
    cfg.ontime_max      = '1;
    cfg.scale           = ScaleW'(43008);  // 42.0 taps per tick
    cfg.high_time       = FineFracW'(256);
    for (int n = 0; n < NumPhases; n++) begin
      cfg.i_gain[n]    = GainW'(16384);
      cfg.slew_rate[n] = SlewRateW'(32 << n);
    end
    return cfg;
  endfunction

  // ADDRESS DECODE
  typedef struct packed {
    logic mapped;
    logic read_only;
    logic staging;
  } decode_t;

  function automatic decode_t decode(input word_addr_t addr);
    decode_t d;
    d = '0;
    unique case (addr) inside
      AddrId, AddrStatus: begin
        d.mapped    = 1'b1;
        d.read_only = 1'b1;
      end
      AddrCtrl, AddrIrqStatus, AddrIrqEnable: d.mapped = 1'b1;
      AddrPhase, AddrPeriod, AddrMinTime, AddrOntimeMax,
      AddrVTiming, AddrVOffset, AddrVGain, AddrRipple,
      AddrIBlank, AddrSlowAvg, AddrISlope,
      [AddrITrim : AddrITrim + 7],
      AddrTarget, AddrTargetLimit, AddrLoadLine, AddrSoftStart,
      [AddrSlewRate : AddrSlewRate + 7],
      AddrScale, AddrHighTime: begin
        d.mapped  = 1'b1;
        d.staging = 1'b1;
      end
      [AddrBank : AddrBank + 63]: begin
        d.mapped  = addr[2:0] <= BankIntMax;
        d.staging = 1'b1;
      end
      [AddrVUnblanked : AddrLatePlans], [AddrVolt : AddrTemp]: begin
        d.mapped    = 1'b1;
        d.read_only = 1'b1;
      end
      default: d = '0;
    endcase
    return d;
  endfunction

  // STATE
  cfg_t                                    cfg_q;
  logic                                    apply_pending_q;
  logic                                    apply_refused_q;
  tick_t                                   period_active_q;
  logic       [    IrqW-1:0]               irq_status_q;
  logic       [    IrqW-1:0]               irq_enable_q;
  logic       [         2:0]               level_q;  // sense fault, residue error, target clamped

  // APB port state
  logic                                    setup_q;  // setup phase taken, transfer open
  logic                                    ready_q;  // wait state done, response registered
  logic                                    write_q;
  word_addr_t                              addr_q;  // write decode
  logic       [        31:0]               wdata_q;
  logic       [         3:0]               strb_q;
  logic                                    local_select_q;
  word_addr_t                              local_addr_q;  // local read decode
  logic       [ExtSlots-1:0]               ext_select_q;
  logic       [ExtSlots-1:0][ExtWordW-1:0] ext_word_q;
  decode_t                                 local_decode_q;
  logic       [        31:0]               local_rdata_q;
  regrsp_t    [ExtSlots-1:0]               window_rsp_q;

  // READ MUX
  function automatic logic [31:0] read_word(input word_addr_t addr);
    logic [31:0] word;
    logic [ 2:0] index;
    logic [ 2:0] bank;
    word  = '0;
    index = addr[2:0];
    bank  = addr[5:3];
    unique case (addr) inside
      AddrId: word = IdValue;
      AddrCtrl: word[1:0] = {apply_pending_q, cfg_q.enable};
      AddrStatus:
      word[6:0] = {
        cfg_q.target_written,
        status.residue_error,
        status.target_clamped,
        status.sense_fault,
        switching,
        apply_refused_q,
        apply_pending_q
      };
      AddrIrqStatus: word[IrqW-1:0] = irq_status_q;
      AddrIrqEnable: word[IrqW-1:0] = irq_enable_q;
      AddrPhase: begin
        word[3:0]  = cfg_q.populated;
        word[11:8] = cfg_q.count;
      end
      AddrPeriod: word[TickW-1:0] = cfg_q.period;
      AddrMinTime: begin
        word[4:0]  = cfg_q.min_on;
        word[12:8] = cfg_q.min_off;
      end
      AddrOntimeMax: word[OnTimeW-1:0] = cfg_q.ontime_max;
      AddrVTiming: begin
        word[6:0]   = cfg_q.v_lead;
        word[10:8]  = cfg_q.v_blank;
        word[14:12] = cfg_q.v_timeout;
        word[23:16] = cfg_q.v_miss_limit;
        word[26:24] = cfg_q.v_latency;
      end
      AddrVOffset: word[15:0] = cfg_q.v_offset;
      AddrVGain: word[15:0] = cfg_q.v_gain;
      AddrRipple: begin
        word[1:0] = cfg_q.ripple_steps;
        word[7:4] = cfg_q.ripple_shift;
        word[8]   = cfg_q.ripple_enable;
      end
      AddrIBlank: word[2:0] = cfg_q.i_blank;
      AddrSlowAvg: word[3:0] = cfg_q.slow_avg_log2;
      AddrISlope: word[ISlopeW-1:0] = cfg_q.i_slope;
      [AddrITrim : AddrITrim + 7]: begin
        word[IOffsetW-1:0] = cfg_q.i_offset[index];
        word[31:16]        = cfg_q.i_gain[index];
      end
      AddrTarget: word[15:0] = cfg_q.target;
      AddrTargetLimit: word = {cfg_q.target_max, cfg_q.target_min};
      AddrLoadLine: word[15:0] = cfg_q.load_line;
      AddrSoftStart: word[2:0] = cfg_q.soft_start_slew;
      [AddrSlewRate : AddrSlewRate + 7]: word[15:0] = cfg_q.slew_rate[index];
      AddrScale: word[15:0] = cfg_q.scale;
      AddrHighTime: word[8:0] = cfg_q.high_time;
      [AddrBank : AddrBank + 63]: begin
        unique case (index)
          BankKp: word[CoefW-1:0] = cfg_q.bank[bank].kp;
          BankKi: word[CoefW-1:0] = cfg_q.bank[bank].ki;
          BankKd: word[CoefW-1:0] = cfg_q.bank[bank].kd;
          BankShift: word[ShiftW-1:0] = cfg_q.bank[bank].shift;
          BankIntMin: word[IntLimW-1:0] = cfg_q.bank[bank].int_min;
          BankIntMax: word[IntLimW-1:0] = cfg_q.bank[bank].int_max;
          default: word = '0;
        endcase
      end
      AddrVUnblanked: word[15:0] = status.v_unblanked;
      AddrVUnexpected: word[15:0] = status.v_unexpected;
      AddrVMissed: word[15:0] = status.v_missed;
      AddrIUnblanked: word[15:0] = status.i_unblanked;
      AddrResidueErrors: word[15:0] = status.residue_errors;
      AddrGuardCorrections: word[15:0] = status.guard_corrections;
      AddrLatePlans: word[15:0] = status.late_plans;
      AddrVolt: word = 32'(observe.volt);
      AddrReference: word[RefW-1:0] = observe.ref_value;
      AddrOntime: word[OnTimeW-1:0] = observe.ontime;
      AddrResidue: word = 32'(observe.residue);
      AddrCurrent: word = 32'(observe.current);
      AddrVin: word[SAdcW-1:0] = observe.vin;
      AddrTemp: word[SAdcW-1:0] = observe.temp;
      default: word = '0;
    endcase
    return word;
  endfunction

  // APB PHASES
  // Every transfer taken in its setup phase has one wait state. The setup
  // phase registers the address and the write data, and the wait state
  // decodes the address and registers the local word and every window
  // response. The last access clock selects among those flops for the
  // response and the write. Each read mux has its own copy of the address,
  // so no flop drives the read decode of every unit.
  logic                setup_phase;
  logic                access_phase;
  logic                wait_phase;
  logic [ExtSlots-1:0] setup_ext_select;

  assign setup_phase      = psel & ~penable;
  assign access_phase     = psel & penable;
  assign wait_phase       = access_phase & setup_q & ~ready_q;
  assign setup_ext_select = ext_select(paddr[11:2]);

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      setup_q <= 1'b0;
    end else if (setup_phase || ready_q) begin
      setup_q <= setup_phase;
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= wait_phase;
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      write_q        <= 1'b0;
      addr_q         <= '0;
      wdata_q        <= '0;
      strb_q         <= '0;
      local_select_q <= 1'b0;
      ext_select_q   <= '0;
    end else if (setup_phase) begin
      write_q        <= pwrite;
      addr_q         <= paddr[11:2];
      wdata_q        <= pwdata;
      strb_q         <= pstrb;
      local_select_q <= ~|setup_ext_select;
      ext_select_q   <= setup_ext_select;
    end
  end

  // The copies load only for their own window, which also keeps synthesis
  // from merging them back into one flop.
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      local_addr_q <= '0;
    end else if (setup_phase && !(|setup_ext_select)) begin
      local_addr_q <= paddr[11:2];
    end
  end

  for (genvar slot = 0; slot < ExtSlots; slot++) begin : g_ext_word
    always_ff @(posedge clk or negedge apb_rst_n) begin
      if (!apb_rst_n) begin
        ext_word_q[slot] <= '0;
      end else if (setup_phase && setup_ext_select[slot]) begin
        ext_word_q[slot] <= paddr[ExtWordW+1:2];
      end
    end
  end

  // READ IN THE WAIT STATE
  decode_t        local_decode;
  logic    [31:0] local_rdata;

  always_comb begin
    if (local_select_q) begin
      local_decode = decode(local_addr_q);
      local_rdata  = read_word(local_addr_q);
    end else begin
      local_decode = '0;
      local_rdata  = '0;
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      local_decode_q <= '0;
      local_rdata_q  <= '0;
    end else if (wait_phase) begin
      local_decode_q <= local_decode;
      local_rdata_q  <= local_rdata;
    end
  end

  // The window responses go straight into flops, with no enable, so that no
  // gate sits between a response port and its flop. Only the value taken on
  // the edge that ends the wait state is used, in the clock after it.
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      window_rsp_q <= '0;
    end else begin
      window_rsp_q <= regs_ext_rsp;
    end
  end

  // READ SELECT
  regrsp_t        window_rsp;
  decode_t        read_decode;
  logic    [31:0] read_data;

  always_comb begin
    window_rsp = '0;
    for (int slot = 0; slot < ExtSlots; slot++) begin
      window_rsp = window_rsp | (ext_select_q[slot] ? window_rsp_q[slot] : '0);
    end
  end

  assign read_decode = '{
          mapped: local_decode_q.mapped | window_rsp.mapped,
          read_only: local_decode_q.read_only | window_rsp.read_only,
          staging: local_decode_q.staging | window_rsp.staging
      };
  assign read_data = local_rdata_q | window_rsp.rdata;

  // APB RESPONSE
  // An access phase without a taken setup phase (APB reset, or no setup
  // before it) completes at once with an error. The error terms read
  // core_rst_n and the pending flag in the last access clock, so a reset or
  // an apply that comes during the wait state still refuses the write.
  logic        transfer_error;
  logic        access_error;
  logic        write_en;
  logic        read_en;
  logic [31:0] byte_mask;
  logic [31:0] write_word;

  assign transfer_error = ~core_rst_n | ~read_decode.mapped
                        | (write_q & read_decode.read_only)
                        | (write_q & read_decode.staging & apply_pending_q);
  assign access_error = ~setup_q | transfer_error;

  assign pready = access_phase & (ready_q | ~setup_q);
  assign pslverr = pready & access_error;

  assign write_en = ready_q & write_q & ~transfer_error;
  assign read_en = pready & ~write_q & ~access_error;
  assign prdata = read_en ? read_data : '0;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb_q[b]}};
    end
  end

  // In the last access clock read_data is the register as read in the wait
  // state. Only APB writes change RW fields, so it is also the old value for
  // the byte merge.
  assign write_word = (read_data & ~byte_mask) | (wdata_q & byte_mask);

  // CONTROL AND APPLY
  logic apply_write;
  logic apply_refuse;
  logic apply_accept;
  logic apply_done;
  logic target_write;

  assign apply_write = write_en & (addr_q == AddrCtrl) & strb_q[0] & wdata_q[1];
  assign apply_refuse = apply_write & ~apply_pending_q & switching
                      & (cfg_q.period != period_active_q);
  assign apply_accept = apply_write & ~apply_pending_q & ~apply_refuse;
  assign apply_done = tb_regs_apply_done & apply_pending_q;
  assign target_write = write_en & (addr_q == AddrTarget) & (|strb_q[1:0]);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      apply_pending_q <= 1'b0;
    end else if (apply_accept || apply_done) begin
      apply_pending_q <= apply_accept;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      apply_refused_q <= 1'b0;
    end else if (apply_refuse || apply_accept) begin
      apply_refused_q <= apply_refuse;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      period_active_q <= TickW'(PeriodMin);
    end else if (apply_done || (!switching && !cfg_q.enable)) begin
      period_active_q <= cfg_q.period;
    end
  end

  // CONFIGURATION REGISTERS
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cfg_q <= cfg_default();
    end else if (write_en || apply_done) begin
      if (apply_done) begin
        cfg_q.target_written <= 1'b0;
      end
      if (target_write) begin
        cfg_q.target_written <= 1'b1;
      end
      if (write_en) begin
        unique case (addr_q) inside
          AddrCtrl: begin
            if (strb_q[0]) begin
              cfg_q.enable <= wdata_q[0];
            end
          end
          AddrPhase: begin
            cfg_q.populated <= write_word[3:0];
            cfg_q.count     <= write_word[11:8];
          end
          AddrPeriod:                        cfg_q.period <= write_word[TickW-1:0];
          AddrMinTime: begin
            cfg_q.min_on  <= write_word[4:0];
            cfg_q.min_off <= write_word[12:8];
          end
          AddrOntimeMax:                     cfg_q.ontime_max <= write_word[OnTimeW-1:0];
          AddrVTiming: begin
            cfg_q.v_lead       <= write_word[6:0];
            cfg_q.v_blank      <= write_word[10:8];
            cfg_q.v_timeout    <= write_word[14:12];
            cfg_q.v_miss_limit <= write_word[23:16];
            cfg_q.v_latency    <= write_word[26:24];
          end
          AddrVOffset:                       cfg_q.v_offset <= write_word[15:0];
          AddrVGain:                         cfg_q.v_gain <= write_word[15:0];
          AddrRipple: begin
            cfg_q.ripple_steps  <= write_word[1:0];
            cfg_q.ripple_shift  <= write_word[7:4];
            cfg_q.ripple_enable <= write_word[8];
          end
          AddrIBlank:                        cfg_q.i_blank <= write_word[2:0];
          AddrSlowAvg:                       cfg_q.slow_avg_log2 <= write_word[3:0];
          AddrISlope:                        cfg_q.i_slope <= write_word[ISlopeW-1:0];
          [AddrITrim : AddrITrim + 7]: begin
            cfg_q.i_offset[addr_q[2:0]] <= write_word[IOffsetW-1:0];
            cfg_q.i_gain[addr_q[2:0]]   <= write_word[31:16];
          end
          AddrTarget:                        cfg_q.target <= write_word[15:0];
          AddrTargetLimit: begin
            cfg_q.target_min <= write_word[15:0];
            cfg_q.target_max <= write_word[31:16];
          end
          AddrLoadLine:                      cfg_q.load_line <= write_word[15:0];
          AddrSoftStart:                     cfg_q.soft_start_slew <= write_word[2:0];
          [AddrSlewRate : AddrSlewRate + 7]: cfg_q.slew_rate[addr_q[2:0]] <= write_word[15:0];
          AddrScale:                         cfg_q.scale <= write_word[15:0];
          AddrHighTime:                      cfg_q.high_time <= write_word[8:0];
          [AddrBank : AddrBank + 63]: begin
            unique case (addr_q[2:0])
              BankKp: cfg_q.bank[addr_q[5:3]].kp <= write_word[CoefW-1:0];
              BankKi: cfg_q.bank[addr_q[5:3]].ki <= write_word[CoefW-1:0];
              BankKd: cfg_q.bank[addr_q[5:3]].kd <= write_word[CoefW-1:0];
              BankShift: cfg_q.bank[addr_q[5:3]].shift <= write_word[ShiftW-1:0];
              BankIntMin: cfg_q.bank[addr_q[5:3]].int_min <= write_word[IntLimW-1:0];
              BankIntMax: cfg_q.bank[addr_q[5:3]].int_max <= write_word[IntLimW-1:0];
              default: ;
            endcase
          end
          default:                           ;
        endcase
      end
    end
  end

  // INTERRUPTS
  logic [     2:0] level_now;
  logic [     2:0] level_rise;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            irq_status_write;
  logic            irq_enable_write;

  assign level_now  = {status.target_clamped, status.residue_error, status.sense_fault};
  assign level_rise = level_now & ~level_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_now;
    end
  end

  assign irq_set[7:5]              = '0;
  assign irq_set[IrqW-1:8]         = ext_regs_irq_set & IrqExtMask;
  assign irq_set[IrqApplyDone]     = apply_done;
  assign irq_set[IrqApplyRefused]  = apply_refuse;
  assign irq_set[IrqSenseFault]    = level_rise[0];
  assign irq_set[IrqResidueError]  = level_rise[1];
  assign irq_set[IrqTargetClamped] = level_rise[2];

  assign irq_status_write          = write_en & (addr_q == AddrIrqStatus);
  assign irq_enable_write          = write_en & (addr_q == AddrIrqEnable);
  assign irq_clear                 = irq_status_write ? wdata_q & byte_mask : '0;

  // A hardware set on the clock of a software clear wins
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_status_q <= '0;
    end else if (|irq_set || irq_status_write) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= write_word & IrqMask;
    end
  end

  // OUTPUTS
  assign regs_cfg                = cfg_q;
  assign regs_apply_req          = apply_pending_q;
  assign regs_irq                = |(irq_status_q & irq_enable_q);

  assign regs_ext_bus.setup_hit  = ext_select_q;
  assign regs_ext_bus.setup_word = ext_word_q;
  assign regs_ext_bus.write      = write_en & (addr_q >= ExtBase);
  assign regs_ext_bus.addr       = addr_q;
  assign regs_ext_bus.wdata      = write_word;
  assign regs_ext_bus.apply_done = apply_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // pprot is accepted and ignored, and paddr[1:0] are ignored by design
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
