// Types of the phase manager and its register window.
package wv_phase_pkg;
  import wv_pkg::*;

  localparam int unsigned DwellW = 8;  // period starts
  localparam int unsigned FilterShiftW = 4;
  localparam int unsigned FilterFracW = 12;
  localparam int unsigned FilterW = CurTotW + FilterFracW;  // 31, signed
  localparam int unsigned ThresholdW = 18;  // unsigned, 1/16 I-ADC LSB
  localparam int unsigned DiodeLevelW = 16;
  localparam int unsigned LightGainW = 16;  // entry on-time gain, 4 fraction bits

  typedef logic [ThresholdW-1:0] threshold_t;

  // RESET VALUES
  // One setting: the stage of the phase manager notes, 150 nH per phase,
  // 2 mF, 12 V in, 0.8 V out, 0.125 A per I-ADC code, freewheeling through a
  // 0.7 V body diode while it is tri-stated in diode emulation. The phase
  // manager's delayed copies of the diode levels and the dwell reset to the
  // same values as the registers they copy.
  localparam threshold_t AddReset = '1;
  localparam logic [DwellW-1:0] DwellReset = DwellW'(16);
  localparam logic [FilterShiftW-1:0] ShiftReset = FilterShiftW'(4);

  // Half and three quarters of the boundary of continuous conduction at P = 64
  localparam logic [DiodeLevelW-1:0] DiodeEnterReset = DiodeLevelW'(159);
  localparam logic [DiodeLevelW-1:0] DiodeExitReset = DiodeLevelW'(238);

  // 0.7 V at 4 mV per Vin code
  localparam logic [DiodeDropW-1:0] DiodeDropReset = DiodeDropW'(175);

  // Light-load bank and entry gain for a 0.7 V freewheel drop. Kd resets to
  // zero, because with it a slow load ramp at P = 256 drives one token past
  // the exit on-time and the loop leaves diode emulation well below
  // DIODE_EXIT.
  localparam logic signed [CoefW-1:0] LightKpReset = CoefW'(52736);
  localparam logic signed [CoefW-1:0] LightKiReset = CoefW'(5274);
  localparam logic signed [CoefW-1:0] LightKdReset = '0;
  localparam logic [ShiftW-1:0] LightShiftReset = ShiftW'(8);
  localparam logic signed [IntLimW-1:0] LightIntMaxReset = IntLimW'(131071);
  localparam logic [LightGainW-1:0] LightGainReset = LightGainW'(6635);

  typedef struct packed {
    logic auto_count;  // automatic shedding and adding
    logic undershoot_add;
    logic diode;
    count_t min_count;
    logic [DwellW-1:0] dwell;
    logic [FilterShiftW-1:0] filter_shift;
    logic [DiodeLevelW-1:0] diode_enter;
    logic [DiodeLevelW-1:0] diode_exit;
    threshold_t [NumPhases-1:0] add;  // add[N-1], N = 1 to 7 used
    threshold_t [NumPhases-1:0] shed;  // shed[N-1], N = 2 to 8 used
    bank_t light_bank;  // compensator bank in diode emulation
    logic [LightGainW-1:0] light_gain;
  } phase_cfg_t;

  typedef struct packed {
    count_t count;  // N in force
    count_t target;
    logic diode;
    cur_total_t level;
    cur_t light_current;
    logic [15:0] adds;
    logic [15:0] sheds;
    logic [15:0] restarts;
    logic [15:0] diode_entries;
    ontime_t light_ontime;  // entry on-time for the present level
  } phase_status_t;

endpackage
