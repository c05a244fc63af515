// Shared widths, formats and structs of the regulator.
package wv_pkg;

  // CLOCK AND TIME BASE
  localparam int unsigned NumPhases = 8;
  localparam int unsigned PhaseW = 3;  // phase or subcycle index
  localparam int unsigned CountW = 4;  // phase count, 1 to 8
  localparam int unsigned TickW = 9;  // tick count within a period
  localparam int unsigned PeriodMin = 64;
  localparam int unsigned PeriodMax = 256;
  localparam int unsigned MinTimeW = 5;  // minimum on and off times in ticks
  localparam int unsigned LeadW = 7;  // V request lead in ticks

  // Register copies of N for the units that decode it into wide selects
  localparam int unsigned CountCopies = 6;
  localparam int unsigned CopySense = 0;  // V scheduler and pairing
  localparam int unsigned CopyPhase = 1;  // phase manager
  localparam int unsigned CopyDpwm = 2;
  localparam int unsigned CopyCurrent = 3;  // current sampler
  localparam int unsigned CopyLight = 4;  // light-load select of the total current
  localparam int unsigned CopyPhaseLight = 5;  // phase manager's single-phase decode

  // ON-TIME AND COMMAND (fine LSB = 1/512 tick)
  localparam int unsigned FineFracW = 9;
  localparam int unsigned FineW = TickW + FineFracW;  // 18, a whole period at P = 256
  localparam int unsigned OnTimeW = 18;  // loop command u, unsigned
  localparam int unsigned ResidueW = 21;  // signed, four periods at P = 256
  localparam int unsigned CmdW = 22;  // c = y + r, signed
  localparam int unsigned CombSumW = 21;  // sum of up to eight commands
  localparam int unsigned RecipFracW = 20;  // 1/N constants, 2^-20 units
  localparam int unsigned RecipW = 21;

  // VOLTAGE (ADC LSB = 0.5 mV, trimmed values carry 4 fraction bits)
  localparam int unsigned VAdcW = 12;
  localparam int unsigned VFracW = 4;
  localparam int unsigned VoltW = 18;  // signed trimmed sample, 1/16 LSB
  localparam int unsigned RefW = 16;  // unsigned reference, 1/16 LSB
  localparam int unsigned VOffsetW = 16;  // signed, 1/16 LSB
  localparam int unsigned GainW = 16;  // unsigned gain, 2 integer and 14 fraction bits
  localparam int unsigned GainFracW = 14;
  localparam int unsigned RippleW = 12;  // signed ripple table entry, 1/16 LSB
  localparam int unsigned RippleStepsW = 2;  // log2 of M, M = 1, 2, 4 or 8
  localparam int unsigned ErrW = 14;  // signed error, whole ADC LSB

  // COMPENSATOR
  localparam int unsigned CoefW = 18;  // signed Kp, Ki, Kd
  localparam int unsigned ShiftW = 5;  // post-shift, 0 to 16
  localparam int unsigned ShiftMax = 16;
  localparam int unsigned IntFracW = 16;  // integrator fraction bits
  localparam int unsigned IntW = 36;  // signed integrator, fine LSB with 16 fraction bits
  localparam int unsigned IntLimW = 20;  // signed integrator limits, fine LSB
  localparam int unsigned ProdW = 32;  // coefficient times error

  // CURRENT (trimmed values in 1/16 ADC LSB)
  localparam int unsigned IAdcW = 10;
  localparam int unsigned CurW = 16;  // signed per-phase current
  localparam int unsigned CurTotW = 19;  // signed total current
  localparam int unsigned IOffsetW = 14;  // signed, 1/16 LSB
  localparam int unsigned ISlopeW = 16;  // current LSB per tick per V LSB, 2^-24
  localparam int unsigned SlopeW = 18;  // current LSB per tick, 8 fraction bits
  localparam int unsigned TapTimeW = 12;  // delay of one tap, 2^-14 tick

  // SLOW CHANNEL
  localparam int unsigned SAdcW = 12;
  localparam int unsigned AvgLog2W = 4;
  localparam int unsigned DiodeDropW = 8;  // stage freewheel drop, Vin ADC LSB

  // REFERENCE
  localparam int unsigned TargetCodeW = 10;  // fast port target, 1.25 mV steps
  localparam int unsigned TargetStep = 40;  // 1.25 mV in 1/16 ADC LSB
  localparam int unsigned SlewW = 3;
  localparam int unsigned SlewRateW = 16;  // 2^-8 of 1/16 LSB per tick
  localparam int unsigned SlewFracW = 8;
  localparam int unsigned LoadLineW = 16;  // 1/16 LSB per 1/16 I LSB, 16 fraction bits

  // DELAY LINE AND FINE CODE
  localparam int unsigned TapW = 5;
  localparam int unsigned TapFracW = 4;  // dither resolution, 1/16 tap
  localparam int unsigned TapFineW = TapW + TapFracW;
  localparam int unsigned ScaleW = 16;  // taps per tick, 10 fraction bits
  localparam logic [TapW-1:0] LateCode = '1;  // tap code of a late on edge
  localparam int unsigned HighFracW = 4;  // fraction bits of the clock high time
  localparam int unsigned HighTimeW = FineFracW + HighFracW;  // 1/16 fine LSB

  // DELAY-LINE CALIBRATION
  localparam int unsigned CalWindowW = 4;  // log2 of the ring periods per code
  localparam int unsigned CalWindowMin = 8;
  localparam int unsigned CalWindowMax = 12;
  localparam int unsigned CalCyclesW = 3;  // log2 of the cycles per high-time block
  localparam int unsigned CalCyclesMax = 6;
  localparam int unsigned CalCountW = 16;  // accepted and rejected counters

  // TYPES
  typedef logic [TickW-1:0] tick_t;
  typedef logic [FineW-1:0] fine_t;
  typedef logic [OnTimeW-1:0] ontime_t;
  typedef logic signed [ResidueW-1:0] residue_t;
  typedef logic signed [CmdW-1:0] cmd_t;
  typedef logic signed [VoltW-1:0] volt_t;
  typedef logic [RefW-1:0] ref_t;
  typedef logic signed [CurW-1:0] cur_t;
  typedef logic signed [CurTotW-1:0] cur_total_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [PhaseW-1:0] phase_t;
  typedef logic signed [IOffsetW-1:0] ioffset_t;
  typedef logic [GainW-1:0] gain_t;
  typedef logic signed [FineW:0] trim_t;  // signed balance trim, fine LSB

  // Period number modulo 4, counted in every unit from the period starts
  // since the core reset. With the subcycle index it names a subcycle from
  // one period back to two ahead.
  localparam int unsigned PeriodIdW = 2;
  typedef logic [PeriodIdW-1:0] period_id_t;

  // LOOP TOKEN TAG
  // One token per subcycle. A token whose sample is missing or invalid still
  // travels with sample_ok low, so every stage sees exactly one token per
  // subcycle and the apply mark is never lost.
  typedef struct packed {
    logic sample_ok;  // ADC strobe arrived with valid
    logic apply;  // first token under a newly applied configuration
    logic hold;  // transient event or soft start holds comb and residue
    count_t count;  // phase count N of this subcycle
    phase_t bank;  // coefficient bank, N - 1
    phase_t subcycle;  // subcycle index k within its period
    tick_t sublen;  // subcycle length S in ticks
    logic [2:0] ripple_offset;  // sampling offset index, 0 to M - 1
    logic epoch;  // toggles at every grid restart
    period_id_t period;  // period of this subcycle
  } tag_t;

  // Sense to compensator, one per subcycle
  typedef struct packed {
    logic  valid;
    tag_t  tag;
    volt_t volt;   // trimmed V sample
  } vtok_t;

  // Compensator to comb
  typedef struct packed {
    logic valid;
    tag_t tag;
    ontime_t ontime;  // u
  } utok_t;

  // Comb to distributor
  typedef struct packed {
    logic valid;
    tag_t tag;
    cmd_t command;  // c = y + r
  } ctok_t;

  // PLAN
  typedef enum logic [1:0] {
    PhOff = 2'd0,  // low from the subcycle start
    PhOn  = 2'd1,  // high for the whole subcycle
    PhMod = 2'd2,  // high from the start, off edge inside the subcycle
    PhTri = 2'd3   // tri-stated, shed or not populated
  } phase_state_e;

  typedef struct packed {
    phase_state_e state;
    tick_t off_tick;  // off edge, ticks after the subcycle start
    logic late;  // on edge with LateCode taps; for a forced On, the loop plan was On
    logic [TapFineW-1:0] taps;  // undithered tap count, 1/16 tap
  } phase_plan_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    phase_plan_t [NumPhases-1:0] phase;
  } plan_t;

  // Pending and active edge register of one phase, after dither
  typedef struct packed {
    phase_state_e state;
    tick_t off_tick;
    logic late;
    logic [TapW-1:0] code;
  } edge_t;

  // CONFIGURATION
  typedef struct packed {
    logic signed [CoefW-1:0] kp;
    logic signed [CoefW-1:0] ki;
    logic signed [CoefW-1:0] kd;
    logic [ShiftW-1:0] shift;
    logic signed [IntLimW-1:0] int_min;
    logic signed [IntLimW-1:0] int_max;
  } bank_t;

  typedef struct packed {
    // switching
    logic enable;  // start switching, soft start first
    count_t populated;  // populated power stages, 1 to 8
    count_t count;  // phase count N while no phase manager overrides it
    tick_t period;  // P, 64 to 256 ticks
    logic [MinTimeW-1:0] min_on;
    logic [MinTimeW-1:0] min_off;
    // V sensing
    logic [LeadW-1:0] v_lead;
    logic [2:0] v_blank;  // ticks each side of an edge
    logic [2:0] v_timeout;  // ticks after v_latency
    logic [7:0] v_miss_limit;
    logic [2:0] v_latency;  // V ADC latency, 0 and 7 act as 6
    logic signed [VOffsetW-1:0] v_offset;
    logic [GainW-1:0] v_gain;
    logic [RippleStepsW-1:0] ripple_steps;
    logic [3:0] ripple_shift;  // learning filter, 2^-shift per sample
    logic ripple_enable;
    // I sensing
    logic [2:0] i_blank;
    ioffset_t [NumPhases-1:0] i_offset;
    gain_t [NumPhases-1:0] i_gain;
    logic [ISlopeW-1:0] i_slope;  // midpoint correction, 0 is off
    // slow channel
    logic [AvgLog2W-1:0] slow_avg_log2;
    // reference
    ref_t target;
    logic target_written;  // target staged since the last apply
    ref_t target_min;
    ref_t target_max;
    logic [7:0][SlewRateW-1:0] slew_rate;
    logic [SlewW-1:0] soft_start_slew;
    logic [LoadLineW-1:0] load_line;
    // compensator
    bank_t [NumPhases-1:0] bank;
    ontime_t ontime_max;
    // DPWM
    logic [ScaleW-1:0] scale;
    logic [FineFracW-1:0] high_time;  // clock high time, whole fine LSB
  } cfg_t;

  // Calibration registers, all direct
  typedef struct packed {
    logic enable;
    logic reg_override;  // distributor takes SCALE and HIGH_TIME instead
    logic [TapW-1:0] code_lo;
    logic [TapW-1:0] code_hi;
    logic [CalWindowW-1:0] window;
    logic [CalCyclesW-1:0] high_cycles;
    logic [ScaleW-1:0] scale_min;
    logic [ScaleW-1:0] scale_max;
    logic [FineFracW-1:0] high_min;
    logic [FineFracW-1:0] high_max;
  } cal_cfg_t;

  typedef struct packed {
    logic valid;  // a scale and a high time accepted since reset
    logic fault;  // rejection or stop, no clean block since
    logic ring_stopped;  // latest fault was a stopped ring
    logic busy;
    logic [ScaleW-1:0] scale;
    logic [HighTimeW-1:0] high_time;
    logic [CalCountW-1:0] accepted;
    logic [CalCountW-1:0] rejected;
  } cal_status_t;

  // STATUS
  typedef struct packed {
    logic [15:0] v_unblanked;
    logic [15:0] v_unexpected;
    logic [15:0] v_missed;
    logic [15:0] i_unblanked;
    logic sense_fault;
    logic target_clamped;
    logic residue_error;  // sticky, residue reached its bound
    logic [15:0] residue_errors;
    logic [15:0] guard_corrections;
    logic [15:0] late_plans;
  } status_t;

  // Live values that software reads directly
  typedef struct packed {
    volt_t volt;  // latest trimmed V sample
    ref_t ref_value;  // reference after ramp and load line
    ontime_t ontime;  // latest compensator output u
    residue_t residue;
    cur_total_t current;  // total current
    logic [SAdcW-1:0] vin;  // averaged Vin code
    logic [SAdcW-1:0] temp;  // averaged temperature code
  } observe_t;

  // ACTIVE BALANCE
  localparam int unsigned BalGainW = 16;  // integrator gain, 20 fraction bits
  localparam int unsigned BalPropW = 16;  // proportional gain, 16 fraction bits
  localparam int unsigned BalPropFracW = 16;
  localparam int unsigned BalClipW = 14;  // integrator bound, fine LSB
  localparam int unsigned BalLimitW = 15;  // current limit, 1/16 I-ADC LSB
  localparam int unsigned BalSlopeW = 12;  // current rise per tick of on-time
  localparam int unsigned BalIntFracW = 20;
  localparam int unsigned BalIntW = BalClipW + BalIntFracW + 1;  // signed integrator

  typedef struct packed {
    logic enable;
    logic limit_enable;
    logic [BalGainW-1:0] gain;
    logic [BalPropW-1:0] prop;
    logic [BalClipW-1:0] clip;
    logic [BalLimitW-1:0] limit;
    logic [BalSlopeW-1:0] slope;
  } bal_cfg_t;

  // TRANSIENT PATH
  localparam int unsigned NltLevelW = 10;  // threshold and release, ADC LSB
  localparam int unsigned NltTimeW = 12;  // event length and lockout, clocks
  localparam int unsigned NltCountW = 16;

  typedef struct packed {
    logic enable;
    logic [1:0] count;  // consecutive samples minus one
    logic [NltLevelW-1:0] threshold;
    logic [NltLevelW-1:0] release_level;
    logic [NltTimeW-1:0] max_ticks;  // longest event
  } nlt_side_t;

  typedef struct packed {
    nlt_side_t under;
    nlt_side_t over;
    logic [NltTimeW-1:0] lockout;
  } nlt_cfg_t;

  // PROTECTION
  localparam int unsigned ProtLogDepth = 16;
  localparam int unsigned ProtLogW = 4;  // log index
  localparam int unsigned ProtValueW = 16;  // logged measurement
  localparam int unsigned StampW = 32;  // free-running tick count

  typedef enum logic [1:0] {
    ActNone     = 2'd0,
    ActShutdown = 2'd1,
    ActHiccup   = 2'd2,
    ActLatch    = 2'd3
  } prot_action_e;

  typedef enum logic [3:0] {
    FaultPhaseOc  = 4'd0,
    FaultTotalOc  = 4'd1,
    FaultOvp      = 4'd2,
    FaultUvp      = 4'd3,
    FaultOtp      = 4'd4,
    FaultUvlo     = 4'd5,
    FaultStage    = 4'd6,
    FaultSense    = 4'd7,
    FaultResidue  = 4'd8,
    FaultCal      = 4'd9,
    FaultBalLimit = 4'd10
  } prot_fault_e;

  typedef struct packed {
    prot_fault_e kind;
    phase_t phase;
    logic [ProtValueW-1:0] value;
    logic [StampW-1:0] stamp;
  } prot_log_t;

  localparam int unsigned ProtKinds = 11;
  localparam int unsigned ProtWarnKinds = 5;  // phase and total overcurrent, OVP, UVP, OTP
  localparam int unsigned ProtVoltW = 12;  // OVP and UVP levels, ADC LSB
  localparam int unsigned ProtPhaseW = 15;  // phase current level, 1/16 I-ADC LSB
  localparam int unsigned ProtTotalW = 18;  // total current level, 1/16 I-ADC LSB
  localparam int unsigned ProtOcCountW = 4;
  localparam int unsigned ProtWaitW = 16;  // hiccup wait, 256 clocks per LSB
  localparam int unsigned ProtWaitFracW = 8;
  localparam int unsigned ProtRetryW = 4;
  localparam int unsigned ProtDeglitchW = 8;

  typedef enum logic [1:0] {
    ProtRun  = 2'd0,
    ProtStop = 2'd1,
    ProtWait = 2'd2,
    ProtHold = 2'd3
  } prot_state_e;

  typedef struct packed {
    logic [ProtKinds-1:0] enable;
    prot_action_e [ProtKinds-1:0] action;
    logic [ProtWaitW-1:0] hiccup_wait;
    logic [ProtRetryW-1:0] retry;
    logic [ProtVoltW-1:0] ovp;
    logic [ProtVoltW-1:0] uvp;
    logic [ProtVoltW-1:0] ovp_warn;
    logic [ProtVoltW-1:0] uvp_warn;
    logic [ProtPhaseW-1:0] phase_oc;
    logic [ProtPhaseW-1:0] phase_oc_warn;
    logic [ProtTotalW-1:0] total_oc;
    logic [ProtTotalW-1:0] total_oc_warn;
    logic [ProtOcCountW-1:0] oc_count;
    logic [ProtOcCountW-1:0] oc_samples;
    logic [SAdcW-1:0] temp_fault;
    logic [SAdcW-1:0] temp_release;
    logic [SAdcW-1:0] temp_warn;
    logic [SAdcW-1:0] uvlo_rise;
    logic [SAdcW-1:0] uvlo_fall;
    logic [ProtDeglitchW-1:0] deglitch;
  } prot_cfg_t;

  // Sequence state that the register window shows
  typedef struct packed {
    prot_state_e state;
    logic ovp_low;
    logic block;
    logic uvlo;
    logic hiccup;
    logic shutdown;
    logic latch;
    logic [ProtRetryW-1:0] retries;
    prot_fault_e first_kind;
    phase_t first_phase;
  } prot_status_t;

  // TELEMETRY
  localparam int unsigned TelemVoltW = 16;  // clamped Vout sample, 1/16 ADC LSB
  localparam int unsigned TelemProdW = 34;  // v * (i >>> 1)
  localparam int unsigned TelemPowerShift = 7;
  localparam int unsigned TelemPowerW = TelemProdW - TelemPowerShift;  // ADC LSB times I-ADC LSB
  localparam int unsigned TelemAvgLog2W = 5;
  localparam int unsigned TelemAvgLog2Max = 16;
  localparam int unsigned TelemEnergyW = 64;  // POUT LSB times one clock
  localparam int unsigned TelemCountW = 16;
  localparam int unsigned PgWindowW = 10;  // ADC LSB
  localparam int unsigned PgDelayW = 16;  // units of 64 clocks
  localparam int unsigned PgDelayUnitLog2 = 6;
  localparam int unsigned TelemIrqW = 8;

  typedef logic [TelemVoltW-1:0] tvolt_t;
  typedef logic signed [TelemPowerW-1:0] tpower_t;

  // Bits of the telemetry interrupt sources, IRQ_STATUS bits 31 to 24
  typedef enum int unsigned {
    TmAvgReady   = 0,
    TmVoutHigh   = 1,
    TmVoutLow    = 2,
    TmIoutHigh   = 3,
    TmPoutHigh   = 4,
    TmEnergyWrap = 5,
    TmPgRise     = 6,
    TmPgFall     = 7
  } telem_irq_e;

  typedef struct packed {
    logic [TelemAvgLog2W-1:0] avg_log2;
    tvolt_t vout_high;
    tvolt_t vout_low;
    cur_total_t iout_high;
    tpower_t pout_high;
    logic [PgWindowW-1:0] pg_low;
    logic [PgWindowW-1:0] pg_high;
    logic [PgDelayW-1:0] pg_delay;
  } telem_cfg_t;

  // One-clock commands, acting on the edge of the write
  typedef struct packed {
    logic avg_restart;   // AVG_LOG2 changed
    logic clear_peaks;
    logic clear_energy;
    logic snapshot;
  } telem_cmd_t;

  // Readings that software reads directly
  typedef struct packed {
    logic power_good;
    logic in_window;
    logic energy_wrap;
    logic avg_valid;
    tvolt_t vout_avg;
    cur_total_t iout_avg;
    tpower_t pout_avg;
    logic [TelemCountW-1:0] avg_blocks;
    tvolt_t vout_peak;
    tvolt_t vout_min;
    cur_total_t iout_peak;
    cur_total_t iout_min;
    tpower_t pout_peak;
    tpower_t pout_min;
    logic [TelemEnergyW-1:0] energy;  // snapshot
  } telem_read_t;

  // REGISTER WINDOWS OF THE UNITS
  // Word addresses 0x100 to 0x2FF (bytes 0x400 to 0xBFF) are eight windows
  // of 64 words. Each window belongs to one unit's register block, which
  // decodes the word address of a read itself and answers in the same clock,
  // the wait state of the APB transfer.
  localparam int unsigned RegAddrW = 10;  // word address
  localparam int unsigned ExtSlots = 8;
  localparam int unsigned ExtSlotW = 3;
  localparam int unsigned ExtWordW = 6;  // word within a window
  localparam int unsigned ExtIrqW = 24;  // IRQ_STATUS bits 31 to 8
  localparam logic [RegAddrW-1:0] ExtBase = 10'h100;

  localparam logic [ExtSlotW-1:0] SlotCal = 3'd0;  // 0x400
  localparam logic [ExtSlotW-1:0] SlotNlt = 3'd1;  // 0x500
  localparam logic [ExtSlotW-1:0] SlotPhase = 3'd2;  // 0x600
  localparam logic [ExtSlotW-1:0] SlotBal = 3'd3;  // 0x700
  localparam logic [ExtSlotW-1:0] SlotProt = 3'd4;  // 0x800
  localparam logic [ExtSlotW-1:0] SlotFaultLog = 3'd5;  // 0x900
  localparam logic [ExtSlotW-1:0] SlotTelem = 3'd6;  // 0xA00
  localparam logic [ExtSlotW-1:0] SlotSpare = 3'd7;  // 0xB00

  // Register file to the unit blocks. The read address is registered in the
  // setup phase with one copy of the word per window, so that no address
  // flop drives the read muxes of every unit.
  typedef struct packed {
    logic [ExtSlots-1:0] setup_hit;  // window of the transfer
    logic [ExtSlots-1:0][ExtWordW-1:0] setup_word;  // word address, per window
    logic write;  // write takes effect on this clock edge
    logic [RegAddrW-1:0] addr;  // address of the write
    logic [31:0] wdata;  // write data merged under the byte strobes
    logic apply_done;  // a pending apply took effect
  } regbus_t;

  // One unit block back to the register file, for the read address
  typedef struct packed {
    logic mapped;
    logic read_only;
    logic staging;  // refused while an apply is pending
    logic [31:0] rdata;
  } regrsp_t;

  function automatic logic ext_hit(input logic [RegAddrW-1:0] addr,
                                   input logic [ExtSlotW-1:0] slot);
    ext_hit = (addr >= ExtBase) && (addr < ExtBase + RegAddrW'(ExtSlots << ExtWordW))
            && (ExtSlotW'((addr - ExtBase) >> ExtWordW) == slot);
  endfunction

  // Window select of an address, one bit per window
  function automatic logic [ExtSlots-1:0] ext_select(input logic [RegAddrW-1:0] addr);
    for (int slot = 0; slot < ExtSlots; slot++) begin
      ext_select[slot] = ext_hit(addr, ExtSlotW'(slot));
    end
  endfunction

  // 1/N CONSTANTS
  // round(2^20 / N). The comb and the mean compute sum * recip(N) with shifts
  // and adds only, so these constants must stay exact.
  function automatic logic [RecipW-1:0] recip(input count_t n);
    unique case (n)
      4'd1: recip = 21'd1048576;
      4'd2: recip = 21'd524288;
      4'd3: recip = 21'd349525;
      4'd4: recip = 21'd262144;
      4'd5: recip = 21'd209715;
      4'd6: recip = 21'd174763;
      4'd7: recip = 21'd149797;
      4'd8: recip = 21'd131072;
      default: recip = 21'd0;
    endcase
  endfunction

endpackage
