// PLANT OBSERVATION WINDOW
import "DPI-C" function void wvp_window_clear();
import "DPI-C" function real wvp_window_ticks();
import "DPI-C" function real wvp_window_vout();
import "DPI-C" function real wvp_window_iout();
import "DPI-C" function real wvp_window_pout();
import "DPI-C" function real wvp_window_energy();
import "DPI-C" function real wvp_window_vout_min();
import "DPI-C" function real wvp_window_vout_max();
import "DPI-C" function real wvp_window_iout_min();
import "DPI-C" function real wvp_window_iout_max();

// TELEMETRY MODEL
import "DPI-C" function void wvm_telem_select(input int index);
import "DPI-C" function void wvm_telem_reset();
import "DPI-C" function void wvm_telem_avg_log2(input int value);
import "DPI-C" function int wvm_telem_sample_sums(
  input int volt,
  input int current,
  input int clear_peaks,
  input int add_to_sums
);
import "DPI-C" function void wvm_telem_clear_peaks();
import "DPI-C" function int wvm_telem_energy_clock(
  input int switching,
  input int clear,
  input int snapshot
);
import "DPI-C" function int wvm_telem_read(input int which);
import "DPI-C" function void wvm_telem_levels(
  input int vout_high,
  input int vout_low,
  input int iout,
  input int pout
);
import "DPI-C" function int wvm_telem_latest();
import "DPI-C" function int wvm_itrim(
  input int adc,
  input int i_offset,
  input int i_gain
);

// Model reading codes, in register order from VOUT_AVG
localparam int ReadVoutAvg = 0;
localparam int ReadAvgBlocks = 3;
localparam int ReadVoutPeak = 4;
localparam int ReadEnergyLo = 10;
localparam int ReadEnergyHi = 11;

localparam real AmpsPerTelemLsb = 0.125 / 16.0;
localparam real VoltsPerTelemLsb = 0.5e-3 / 16.0;
localparam real WattsPerPoutLsb = 0.5e-3 * 0.125;
localparam real JoulesPerEnergyLsb = 0.5e-3 * 0.125 * 15.625e-9;

// Model 0 takes the total current from the observation points, as the
// telemetry notes state. Models 1 and up take a total rebuilt from the
// I-ADC pins and delayed by 1 to 7 clocks, which only reports how far the
// sense unit's total lags the pins.
localparam int TelemLags = 8;
localparam int TelemHistory = 16;

int telem_phase_current[NumPhases];
int telem_current;  // total current of the latest update strobe
int telem_total_history[TelemHistory];  // total after each edge, by edge number
longint telem_edge = 0;
bit telem_stage1_valid;
bit telem_stage2_valid;
int telem_stage1_volt;
int telem_stage2_volt;
int telem_stage1_current[TelemLags];
int telem_stage2_current[TelemLags];
int telem_events[TelemLags][5];  // model interrupt pulses by kind
int telem_clear_met_sample;  // CLEAR_PEAKS writes that met a sample's third edge
int telem_avg_log2 = 8;  // TELEM_CTRL.AVG_LOG2 as written
logic [31:0] telem_vout_level = VoutLevelReset;
logic [31:0] telem_iout_level = IoutLevelReset;
logic [31:0] telem_pout_level = PoutLevelReset;

// One level bit of IRQ_STATUS rebuilt from the model's pulses and the W1C
// clears on the bus, a set winning over a clear on the same edge
bit telem_level_watch = 0;
int telem_level_kind;  // model pulse, 1 to 4
int telem_level_source;  // IRQ_STATUS bit
bit telem_level_bit;
bit telem_level_pulse;  // pulse of the previous edge, which sets the bit on this edge
int telem_level_rises;

// Plant window aligned with the model's blocks and with the energy writes
int telem_plant_arm = 0;  // 1: clear at the next publication, 2: record at the one after
real telem_plant_vout;
real telem_plant_iout;
real telem_plant_pout;
real telem_plant_ticks;
bit telem_energy_arm = 0;
real telem_plant_energy;
real telem_plant_energy_ticks;

function automatic int telem_sign_extend(input logic [31:0] value, input int width);
  logic [31:0] shifted;
  shifted = value << (32 - width);
  return int'($signed(shifted) >>> (32 - width));
endfunction

task automatic telem_model_reset();
  for (int k = 0; k < TelemLags; k++) begin
    wvm_telem_select(k);
    wvm_telem_reset();
    for (int e = 0; e < 5; e++) telem_events[k][e] = 0;
  end
  for (int n = 0; n < NumPhases; n++) telem_phase_current[n] = 0;
  telem_avg_log2 = 8;
  telem_current = 0;
  for (int h = 0; h < TelemHistory; h++) telem_total_history[h] = 0;
  telem_stage1_valid = 0;
  telem_stage2_valid = 0;
  telem_clear_met_sample = 0;
  telem_vout_level = VoutLevelReset;
  telem_iout_level = IoutLevelReset;
  telem_pout_level = PoutLevelReset;
  telem_level_bit = 0;
  telem_level_pulse = 0;
endtask

// The model runs only in the telemetry tests, because its DPI calls on every
// clock would slow every other test.
bit telem_model_on;

initial begin
  string name;
  telem_model_on = 0;
  if ($value$plusargs("test=%s", name)) telem_model_on = name.substr(0, 9) == "top_telem_";
end

function automatic logic [31:0] telem_merge(input logic [31:0] old, input logic [31:0] data,
                                            input logic [3:0] strobe);
  logic [31:0] merged;
  merged = old;
  for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
  return merged;
endfunction

function automatic void telem_level_watch_start(input int source, input int kind);
  telem_level_source = source;
  telem_level_kind = kind;
  telem_level_bit = 0;
  telem_level_pulse = 0;
  telem_level_rises = 0;
  telem_level_watch = 1;
endfunction

always @(posedge clk) begin
  bit write_edge;
  logic [31:0] data;
  bit clear_peaks;
  bit clear_energy;
  bit snapshot;
  bit log2_change;
  bit level_write;
  int total;
  int model_events;
  telem_edge++;
  model_events = 0;
  if (dut.core_rst_n !== 1'b1) begin
    telem_model_reset();
  end else if (telem_model_on) begin
    write_edge = psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1 &&
        pslverr !== 1'b1;
    data = pwdata;
    clear_peaks = write_edge && paddr == AddrTelemCmd && pstrb[0] && data[0];
    clear_energy = write_edge && paddr == AddrTelemCmd && pstrb[0] && data[1];
    snapshot = write_edge && paddr == AddrTelemCmd && pstrb[0] && data[2];
    log2_change = write_edge && paddr == AddrTelemCtrl && pstrb[0] &&
        int'(data[4:0]) != telem_avg_log2;

    // energy of this clock, with the p in force before this edge
    for (int k = 0; k < TelemLags; k++) begin
      wvm_telem_select(k);
      void'(wvm_telem_energy_clock(int'(dut.ref_switching === 1'b1), int'(clear_energy),
                                   int'(snapshot)));
    end
    if (clear_energy && telem_energy_arm) wvp_window_clear();
    if (snapshot && telem_energy_arm) begin
      telem_plant_energy = wvp_window_energy();
      telem_plant_energy_ticks = wvp_window_ticks();
    end

    // AVG_LOG2 write, which takes a sample on the same edge with its block
    if (log2_change) begin
      telem_avg_log2 = int'(data[4:0]);
      for (int k = 0; k < TelemLags; k++) begin
        wvm_telem_select(k);
        wvm_telem_avg_log2(telem_avg_log2);
      end
    end

    // third edge of a sample
    if (telem_stage2_valid) begin
      int events;
      if (clear_peaks) telem_clear_met_sample++;
      for (int k = 0; k < TelemLags; k++) begin
        wvm_telem_select(k);
        events = wvm_telem_sample_sums(telem_stage2_volt, telem_stage2_current[k],
                                       int'(clear_peaks), int'(!log2_change));
        for (int e = 0; e < 5; e++) if (events[e]) telem_events[k][e]++;
        if (k == 0) model_events = events;
      end
      if (events[0]) begin
        if (telem_plant_arm == 2) begin
          telem_plant_vout = wvp_window_vout();
          telem_plant_iout = wvp_window_iout();
          telem_plant_pout = wvp_window_pout();
          telem_plant_ticks = wvp_window_ticks();
          telem_plant_arm = 0;
        end
        if (telem_plant_arm == 1) begin
          wvp_window_clear();
          telem_plant_arm = 2;
        end
      end
    end else if (clear_peaks) begin
      for (int k = 0; k < TelemLags; k++) begin
        wvm_telem_select(k);
        wvm_telem_clear_peaks();
      end
    end

    // level writes, in force for the samples after this edge
    level_write = 1'b1;
    if (write_edge && paddr == AddrVoutLevel)
      telem_vout_level = telem_merge(telem_vout_level, data, pstrb);
    else if (write_edge && paddr == AddrIoutLevel)
      telem_iout_level = telem_merge(telem_iout_level, data, pstrb);
    else if (write_edge && paddr == AddrPoutLevel)
      telem_pout_level = telem_merge(telem_pout_level, data, pstrb);
    else level_write = 1'b0;
    if (level_write) begin
      for (int k = 0; k < TelemLags; k++) begin
        wvm_telem_select(k);
        wvm_telem_levels(int'(telem_vout_level[15:0]), int'(telem_vout_level[31:16]),
                         telem_sign_extend(telem_iout_level, 19),
                         telem_sign_extend(telem_pout_level, 27));
      end
    end

    // rebuilt level bit
    if (telem_level_watch) begin
      if (telem_level_pulse) begin
        if (!telem_level_bit) telem_level_rises++;
        telem_level_bit = 1;
      end else if (write_edge && paddr == AddrIrqStatus && pstrb[telem_level_source / 8] &&
                   data[telem_level_source]) begin
        telem_level_bit = 0;
      end
    end
    telem_level_pulse = model_events[telem_level_kind];

    // sample pipeline, edge 1 and edge 2
    telem_stage2_valid = telem_stage1_valid;
    telem_stage2_volt = telem_stage1_volt;
    telem_stage2_current = telem_stage1_current;
    telem_stage1_valid = dut.sense_nlt_vtok.valid === 1'b1 &&
        dut.sense_nlt_vtok.tag.sample_ok === 1'b1;
    telem_stage1_volt = int'(dut.sense_nlt_vtok.volt);
    telem_stage1_current[0] = telem_current;
    for (int k = 1; k < TelemLags; k++)
      telem_stage1_current[k] = telem_total_history[int'((telem_edge - k) % TelemHistory)];

    // A strobe on the token's own clock counts for the next sample
    if (dut.sense_current_update === 1'b1) telem_current = int'(dut.sense_total_current);

    // total current rebuilt from the pins
    if (iadc_strobe === 1'b1 && iadc_valid === 1'b1)
      telem_phase_current[int'(iadc_phase)] = wvm_itrim(
          int'(iadc_data), int'(staged.i_offset[int'(iadc_phase)]),
          int'(staged.i_gain[int'(iadc_phase)]));
    total = 0;
    for (int n = 0; n < NumPhases; n++) if (n < int'(dut.tb_count)) total += telem_phase_current[n];
    telem_total_history[int'(telem_edge % TelemHistory)] = total;
  end
end

// READINGS AGAINST THE MODEL
// Each register is read through APB and compared with every model instance.
// The set of delays that matched every reading so far is kept.
bit telem_lag_ok[TelemLags];
int telem_compares;

function automatic void telem_lags_reset();
  for (int k = 0; k < TelemLags; k++) telem_lag_ok[k] = 1;
  telem_compares = 0;
endfunction

task automatic telem_compare(input logic [11:0] address, input int which, input int width,
                             input bit is_signed, input string where);
  logic [31:0] value;
  bit error;
  int seen;
  int expected[TelemLags];
  string line;

  // The register reads as it was in the wait-state clock, so the models
  // are read as the access phase starts, after that clock's first edge.
  fork
    apb.read(address, value, error);
    begin
      // The access phase starts with penable; a wait on penable alone keeps
      // one trigger for every call site (see the APB service)
      while (!(psel === 1'b1 && penable === 1'b1 && pwrite !== 1'b1 && paddr == address)) begin
        @(penable);
      end
      for (int k = 0; k < TelemLags; k++) begin
        wvm_telem_select(k);
        expected[k] = wvm_telem_read(which);
      end
    end
  join
  checks++;
  if (error) fail($sformatf("%s: read of 0x%03h ended with PSLVERR", where, address));
  seen = is_signed ? telem_sign_extend(value, width) : int'(value);
  line = $sformatf(" %0d", expected[0]);
  for (int k = 0; k < TelemLags; k++) begin
    if (expected[k] != seen) telem_lag_ok[k] = 0;
    if (k > 0 && expected[k] != seen) line = {line, $sformatf(", pin rebuild %0d: %0d", k, expected[k])};
  end
  telem_compares++;
  $display("INFO telemetry %s 0x%03h reads %0d, model%s", where, address, seen, line);
endtask

task automatic telem_compare_verdict(input string where);
  string lags;
  lags = "";
  for (int k = 1; k < TelemLags; k++) if (telem_lag_ok[k]) lags = {lags, $sformatf(" %0d", k)};
  expect_true(telem_compares > 0, {where, ": nothing compared with the model"});
  expect_true(telem_lag_ok[0], $sformatf("%s: readings differ from the model", where));
  $display("INFO telemetry %s: %0d readings against the model, %s; pin rebuilds that also match at delays%s",
           where, telem_compares, telem_lag_ok[0] ? "all equal" : "some differ", lags);
endtask

// APB HELPERS
task automatic telem_expect_read(input logic [11:0] address, input logic [31:0] mask,
                                 input logic [31:0] expected, input string what);
  logic [31:0] value;
  bit error;
  apb.read(address, value, error);
  checks++;
  if (error || (value & mask) != (expected & mask))
    fail($sformatf("%s: 0x%03h reads 0x%08h (err %0d), expected 0x%08h under mask 0x%08h", what,
                   address, value, error, expected, mask));
endtask

task automatic irq_clear(input logic [31:0] bits);
  reg_write(AddrIrqStatus, bits);
endtask

// CLEAR-EDGE AND IRQ MONITOR
// Every clock edge that ends a write access to IRQ_STATUS is recorded with
// its data, and every rise of irq with the edge before it. A set that
// lands on a clearing edge must survive it.
bit irq_watch = 0;
logic [31:0] irq_clear_data_at_edge;  // W1C data of the write ending at this edge, else 0
longint irq_last_clear_edge;
int irq_rises;
int irq_rises_on_clear;  // rises whose set edge also ended a clearing write
logic irq_seen;

always @(posedge clk) begin
  logic [31:0] clearing;
  clearing = '0;
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1 &&
      pslverr !== 1'b1 && paddr == AddrIrqStatus)
    clearing = pwdata;
  irq_clear_data_at_edge <= clearing;
end

// irq is sampled half a clock after each edge, where it shows the status
// that edge wrote.
always @(negedge clk) begin
  if (irq_watch) begin
    if (irq === 1'b1 && irq_seen !== 1'b1) begin
      irq_rises++;
      if (irq_clear_data_at_edge != 0) irq_rises_on_clear++;
    end
  end
  irq_seen = irq;
end

function automatic void irq_watch_clear();
  irq_rises = 0;
  irq_rises_on_clear = 0;
endfunction

// STATUS PIN MONITOR
// First edges of power_good, fault and alert_n since the last clear, and
// the latest end of soft start, in clock cycles.
bit pin_watch = 0;
longint pg_rise_cycle;
longint pg_fall_cycle;
longint fault_rise_cycle;
longint fault_fall_cycle;
longint alert_fall_cycle;
longint alert_rise_cycle;
longint soft_start_end_cycle;
longint switching_fall_cycle;
int pg_rises;
int pg_falls;
logic pg_seen;
logic fault_seen;
logic alert_seen;
logic soft_start_seen;
logic switching_seen;

always @(posedge clk) begin
  if (pin_watch) begin
    if (power_good === 1'b1 && pg_seen !== 1'b1) begin
      if (pg_rise_cycle < 0) pg_rise_cycle = cycles;
      pg_rises++;
    end
    if (power_good !== 1'b1 && pg_seen === 1'b1) begin
      if (pg_fall_cycle < 0) pg_fall_cycle = cycles;
      pg_falls++;
    end
    if (fault === 1'b1 && fault_seen !== 1'b1 && fault_rise_cycle < 0) fault_rise_cycle = cycles;
    if (fault !== 1'b1 && fault_seen === 1'b1 && fault_fall_cycle < 0) fault_fall_cycle = cycles;
    if (alert_n === 1'b0 && alert_seen !== 1'b0 && alert_fall_cycle < 0) alert_fall_cycle = cycles;
    if (alert_n !== 1'b0 && alert_seen === 1'b0 && alert_rise_cycle < 0) alert_rise_cycle = cycles;
    if (dut.ref_soft_start !== 1'b1 && soft_start_seen === 1'b1 && dut.ref_switching === 1'b1)
      soft_start_end_cycle = cycles;
    if (dut.ref_switching !== 1'b1 && switching_seen === 1'b1 && switching_fall_cycle < 0)
      switching_fall_cycle = cycles;
  end
  pg_seen = power_good;
  fault_seen = fault;
  alert_seen = alert_n;
  soft_start_seen = dut.ref_soft_start;
  switching_seen = dut.ref_switching;
end

function automatic void pin_watch_clear();
  pg_rise_cycle = -1;
  pg_fall_cycle = -1;
  fault_rise_cycle = -1;
  fault_fall_cycle = -1;
  alert_fall_cycle = -1;
  alert_rise_cycle = -1;
  soft_start_end_cycle = -1;
  switching_fall_cycle = -1;
  pg_rises = 0;
  pg_falls = 0;
endfunction

// PROTECTION ACTIONS
localparam logic [31:0] OvpLatch = 32'(ProtActLatch << prot_action_shift(ProtKindOvp));
localparam logic [31:0] StageHiccup = 32'(ProtActHiccup << prot_action_shift(ProtKindStage));

// From the first rising edge that samples a low stage-fault pin to the edge
// that sets IRQ_STATUS.PROT_FAULT, with DEGLITCH at its reset value of 4
localparam int StagePinToIrqClocks = 4 + 4;
localparam int ApbTransferClocks = 3;  // setup, wait state and access

task automatic stage_fault_pulse(input int phase, input int clocks);
  @(negedge clk);
  stage_fault_n[phase] = 1'b0;
  repeat (clocks) @(negedge clk);
  stage_fault_n[phase] = 1'b1;
endtask

// INTERRUPT SOURCES
typedef enum int {
  SourceApplyDone     = 0,
  SourceApplyRefused  = 1,
  SourceSenseFault    = 2,
  SourceTargetClamped = 4,
  SourceNltUnder      = 10,
  SourceNltOver       = 11,
  SourceProtFault     = 16,
  SourceAvgReady      = 24,
  SourceVoutHigh      = 25,
  SourceVoutLow       = 26,
  SourceIoutHigh      = 27,
  SourcePoutHigh      = 28,
  SourcePgRise        = 30,
  SourcePgFall        = 31
} irq_source_e;

int irq_clamp_commands;  // clamped fast commands sent, each one rise of TARGET_CLAMPED

// One event of the source. A target clamp is a clamped fast command after
// an unclamped one, and a transient event is a load step with the path on.
task automatic irq_provoke(input int source);
  case (source)
    SourceApplyDone: apply_and_wait();
    SourceApplyRefused: begin
      bit error;
      apb.write(AddrPeriod, 32'(staged.period + 4), error);
      write_ctrl(ctrl_enable, 1'b1);
      apb.write(AddrPeriod, 32'(staged.period), error);
    end
    SourceTargetClamped: begin
      send_command(1023, 0);
      irq_clamp_commands++;
      ticks(40);
      send_command(int'(staged.target) / 40, 0);
      ticks(40);
    end
    SourceNltUnder: begin
      power.wvp_set_load(4.0);
      ticks(12000);
      power.wvp_set_load(60.0);
      ticks(12000);
    end
    SourceNltOver: begin
      power.wvp_set_load(60.0);
      ticks(12000);
      power.wvp_set_load(4.0);
      ticks(12000);
    end
    SourceSenseFault: begin
      // Protection may stop switching once the sense fault is up, so the
      // wait for each request is bounded.
      for (int k = 0; k <= int'(staged.v_miss_limit) + 2; k++) begin
        int waited;
        adc.fault_next = FaultMissing;
        waited = 0;
        while (vadc_req !== 1'b1 && waited < 1000) begin
          ticks(1);
          waited++;
        end
        ticks(2);
      end
      adc.fault_next = 0;
      ticks(200);
    end
    // A level past every sample and a clear of the extremes fire once, and
    // the level goes back to its reset value so nothing fires later.
    SourceVoutHigh: begin
      reg_write(AddrVoutLevel, vout_level_word(.low(0), .high(0)));
      reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
      ticks(300);
      reg_write(AddrVoutLevel, VoutLevelReset);
    end
    SourceVoutLow: begin
      reg_write(AddrVoutLevel, vout_level_word(.low(16'hffff), .high(16'hffff)));
      reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
      ticks(300);
      reg_write(AddrVoutLevel, VoutLevelReset);
    end
    SourceIoutHigh: begin
      reg_write(AddrIoutLevel, 32'h4_0000);
      reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
      ticks(300);
      reg_write(AddrIoutLevel, IoutLevelReset);
    end
    SourcePoutHigh: begin
      reg_write(AddrPoutLevel, 32'h400_0000);
      reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
      ticks(300);
      reg_write(AddrPoutLevel, PoutLevelReset);
    end
    // A stage-fault pin low for longer than the deglitch with the action
    // None is one report-only event
    SourceProtFault: begin
      reg_write(AddrProtAction, OvpLatch);
      stage_fault_pulse(3, 20);
      ticks(50);
      reg_write(AddrProtAction, ProtActionReset | OvpLatch);
    end
    SourceAvgReady: begin
      reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(4)));
      ticks(16 * 16 * 2 + 100);
      reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(16)));
    end
    // A load step out of a 5 mV window drops power_good, and it comes back
    // once Vout has settled.
    SourcePgRise, SourcePgFall: begin
      reg_write(AddrPgDelay, 32'h1);
      reg_write(AddrPgWindow, pg_window_word(.high(10), .low(10)));
      power.wvp_set_load(50.0);
      ticks(4000);
      reg_write(AddrPgWindow, PgWindowReset);
      power.wvp_set_load(4.0);
      ticks(4000);
    end
    default: fail($sformatf("no way to provoke interrupt source %0d", source));
  endcase
endtask

// Set, masked, enabled, held against a clear of the other bits, cleared and
// set again, for one IRQ_STATUS bit.
task automatic irq_source_case(input int source, input string name);
  logic [31:0] value;
  logic [31:0] bit_mask;
  bit_mask = 32'h1 << source;
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
  telem_expect_read(AddrIrqStatus, bit_mask, 32'h0, {name, " clear before the event"});

  // set while masked
  irq_provoke(source);
  telem_expect_read(AddrIrqStatus, bit_mask, bit_mask, {name, " set by its event"});
  expect_true(irq === 1'b0, {name, ": irq high while the bit is masked"});

  // enabled, then a clear of every other bit leaves it set
  reg_write(AddrIrqEnable, bit_mask);
  ticks(2);
  expect_true(irq === 1'b1, {name, ": irq low with the bit set and enabled"});
  irq_clear(~bit_mask);
  telem_expect_read(AddrIrqStatus, bit_mask, bit_mask, {name, " kept by a clear of other bits"});
  expect_true(irq === 1'b1, {name, ": irq fell on a clear of other bits"});

  // cleared
  irq_clear(bit_mask);
  telem_expect_read(AddrIrqStatus, bit_mask, 32'h0, {name, " cleared by W1C"});
  ticks(2);
  expect_true(irq === 1'b0, {name, ": irq high after the clear"});

  // set again and masked again
  if (source != SourceSenseFault) begin
    irq_provoke(source);
    telem_expect_read(AddrIrqStatus, bit_mask, bit_mask, {name, " set again"});
    ticks(2);
    expect_true(irq === 1'b1, {name, ": irq low after the second event"});
    reg_write(AddrIrqEnable, 32'h0);
    ticks(2);
    expect_true(irq === 1'b0, {name, ": irq high after the enable was cleared"});
    irq_clear(bit_mask);
  end
  reg_read(AddrIrqStatus, value);
  $display("INFO irq %s done, IRQ_STATUS 0x%08h", name, value);
endtask

// SET IN THE CLEARING CYCLE
// A stream of clearing writes runs while the source fires at many offsets.
// Every event must give one rise of irq, and at least one of them must have
// landed on an edge that also ended a clearing write.
task automatic irq_clear_race(input int source, input string name, input int events);
  logic [31:0] bit_mask;
  int stream_errors;
  int expected;
  logic [31:0] events_before;
  logic [31:0] events_after;
  stream_errors = 0;
  bit_mask = 32'h1 << source;
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
  reg_write(AddrIrqEnable, bit_mask);
  irq_watch_clear();
  irq_watch = 1;
  expected = 0;
  case (source)
    SourceTargetClamped: begin
      fork
        apb.write_stream(AddrIrqStatus, bit_mask, events * 70, stream_errors);
        for (int k = 0; k < events; k++) begin
          ticks(3 + k % 5);
          send_command(1023, 0);
          ticks(40);
          send_command(int'(staged.target) / 40, 0);
          expected++;
        end
      join
    end
    SourceNltUnder, SourceNltOver: begin
      // Events start on samples, which sit on the even subcycle grid, so
      // half the events run with the stream started one clock later.
      reg_read(source == SourceNltUnder ? AddrNltUnderEvents : AddrNltOverEvents, events_before);
      for (int half = 0; half < 2; half++) begin
        @(posedge clk iff dut.tb_period_start === 1'b1);
        ticks(half);
        fork
          begin
            int half_errors;
            apb.write_stream(AddrIrqStatus, bit_mask, events / 2 * 5500 + 750, half_errors);
            stream_errors += half_errors;
          end
          for (int k = 0; k < events / 2; k++) begin
            ticks(1000);
            power.wvp_set_load(60.0);
            ticks(5000);
            power.wvp_set_load(4.0);
            ticks(5000);
          end
        join
      end
      reg_read(source == SourceNltUnder ? AddrNltUnderEvents : AddrNltOverEvents, events_after);
      expected = int'(events_after - events_before);
    end
    SourceProtFault: begin
      // Each pulse is placed against the stream, with its set edge on a
      // clearing edge and then one and two clocks after one in turn. The pin
      // is lowered on the w-th falling edge after the access clock of a
      // clearing write, so it is first sampled w edges after that write ends.
      reg_write(AddrProtAction, OvpLatch);
      fork
        apb.write_stream(AddrIrqStatus, bit_mask, events * 60 + 20, stream_errors);
        for (int k = 0; k < events; k++) begin
          int w;
          ticks(30);
          @(negedge clk iff (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 &&
                             pready === 1'b1));
          w = ApbTransferClocks - StagePinToIrqClocks % ApbTransferClocks + k % ApbTransferClocks;
          repeat (w - 1) @(negedge clk);
          stage_fault_pulse(3, 8);
          ticks(50);
          expected++;
        end
      join
      reg_write(AddrProtAction, ProtActionReset | OvpLatch);
    end
    SourceAvgReady, SourcePgFall: begin
      // Publications and power_good falls follow samples, so the two halves
      // start the stream on both parities of the grid.
      int published;
      pin_watch_clear();
      pin_watch = 1;
      if (source == SourceAvgReady) reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(16)));
      else begin
        reg_write(AddrPgDelay, 32'h1);
        reg_write(AddrPgWindow, pg_window_word(.high(10), .low(10)));
      end
      published = telem_events[0][0];
      for (int half = 0; half < 2; half++) begin
        // A publication comes with every sample only while the stream runs,
        // so no two of them meet an uncleared bit.
        @(posedge clk iff dut.tb_period_start === 1'b1);
        ticks(half);
        if (source == SourceAvgReady) reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(0)));
        fork
          begin
            int half_errors;
            apb.write_stream(AddrIrqStatus, bit_mask, events / 2 * 5000 + 200, half_errors);
            stream_errors += half_errors;
          end
          for (int k = 0; k < events / 2; k++) begin
            // Vout settles well inside the window before each step, so
            // power_good does not toggle after the stream ends.
            if (source == SourceAvgReady) begin
              ticks(10000);
            end else begin
              ticks(100);
              power.wvp_set_load(50.0);
              ticks(2900);
              power.wvp_set_load(4.0);
              ticks(7000);
            end
          end
        join
        if (source == SourceAvgReady) begin
          reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(16)));
          irq_clear(bit_mask);
        end
      end
      ticks(4);
      expected = source == SourceAvgReady ? telem_events[0][0] - published : pg_falls;
      pin_watch = 0;
      reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(8)));
      reg_write(AddrPgWindow, PgWindowReset);
    end
    default: fail($sformatf("no clear race for interrupt source %0d", source));
  endcase
  ticks(4);
  irq_watch = 0;
  expect_true(stream_errors == 0, $sformatf("%s: %0d clearing writes with PSLVERR", name,
                                            stream_errors));
  $display("INFO irq clear race %s: %0d events, %0d rises of irq, %0d on a clearing edge", name,
           expected, irq_rises, irq_rises_on_clear);
  expect_true(expected > 0, {name, ": no event during the clear stream"});
  expect_true(irq_rises == expected, $sformatf("%s: %0d events gave %0d rises of irq", name,
                                               expected, irq_rises));
  expect_true(irq_rises_on_clear > 0, {name, ": no event landed on a clearing edge"});
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
endtask

task automatic test_telem_irq();
  start_case(4, 64, 12.0, 25600, 0);
  sb.plan_model_checks = 0;
  power.wvp_set_load(4.0);
  ticks(20000);
  irq_clamp_commands = 0;
  irq_source_case(SourceApplyDone, "APPLY_DONE");
  irq_source_case(SourceApplyRefused, "APPLY_REFUSED");
  irq_source_case(SourceTargetClamped, "TARGET_CLAMPED");
  nlt_setup(1);
  irq_source_case(SourceNltUnder, "NLT_UNDER");
  irq_source_case(SourceNltOver, "NLT_OVER");
  irq_source_case(SourceAvgReady, "TM_AVG_READY");
  irq_source_case(SourceVoutHigh, "TM_VOUT_HIGH");
  irq_source_case(SourceVoutLow, "TM_VOUT_LOW");
  irq_source_case(SourceIoutHigh, "TM_IOUT_HIGH");
  irq_source_case(SourcePoutHigh, "TM_POUT_HIGH");
  irq_source_case(SourcePgRise, "TM_PG_RISE");
  irq_source_case(SourcePgFall, "TM_PG_FALL");
  irq_source_case(SourceSenseFault, "SENSE_FAULT");
endtask

task automatic test_telem_irq_clear();
  start_case(4, 64, 12.0, 25600, 0);
  sb.plan_model_checks = 0;
  power.wvp_set_load(4.0);
  ticks(20000);
  irq_clear_race(SourceTargetClamped, "TARGET_CLAMPED", 24);
  nlt_setup(1);
  irq_clear_race(SourceNltUnder, "NLT_UNDER", 8);
  irq_clear_race(SourceNltOver, "NLT_OVER", 8);
  irq_clear_race(SourceAvgReady, "TM_AVG_READY", 2);
  irq_clear_race(SourcePgFall, "TM_PG_FALL", 8);
endtask

// CLEAR RACE SWEEP
// Each try raises the source once while a stream of clearing writes runs,
// from before the stimulus until a tail after it has passed.
// The stream starts 0 to 2 clocks after a period start, and the pin or
// plant stimulus 0 to 2 clocks later again in a slower cycle, so events tied
// to the sample grid and events tied to the stimulus both meet every phase
// of the three-clock write. Tries stop once a set has landed on a clearing
// edge, and every event must have given its own rise of irq.
localparam int SweepTries = 9;
localparam int IrqCalReject = 8;
localparam int IrqCalRingStop = 9;
localparam int IrqPhCount = 12;
localparam int IrqPhDiode = 13;
localparam int IrqResidueError = 3;
localparam int IrqBalLimit = 14;
localparam int IrqBalClip = 15;
localparam int IrqTmEnergyWrap = 29;
localparam int IrqProtWarning = 17;
localparam int IrqProtHold = 18;
localparam int IrqProtHiccup = 19;
localparam int IrqProtUvlo = 20;
localparam int IrqProtUvloClear = 21;
localparam int IrqProtLogOverflow = 22;
localparam int IrqProtRetryLimit = 23;
localparam real SweepAmpsPerCode = 128.0;  // trimmed current per ampere
localparam int SweepClipWrites = 128;  // six periods of 64 clocks
localparam int SweepClipStart = 48;  // clocks from a period start, past the 40 of an update
localparam int SweepEnergyClocks = 100;  // additions from the preset to the carry
logic [63:0] sweep_energy_preset;

// Model pulse of each telemetry level source
function automatic int sweep_level_kind(input int source);
  case (source)
    SourceVoutHigh: return 1;
    SourceVoutLow: return 2;
    SourceIoutHigh: return 3;
    SourcePoutHigh: return 4;
    default: return 0;
  endcase
endfunction

function automatic logic [31:0] stage_action_word(input int action);
  return 32'(action << prot_action_shift(ProtKindStage));
endfunction

task automatic sweep_set_vin(input real volts);
  vin_volts = volts;
  power.wvp_set_vin(volts);
endtask

task automatic sweep_wait_period_start();
  int waited;
  waited = 0;
  while (dut.tb_period_start !== 1'b1 && waited < 512) begin
    ticks(1);
    waited++;
  end
endtask

// Settings that hold for every try of a source, and those of each try
task automatic sweep_arm(input int source, input int try_index);
  case (source)
    SourceVoutHigh: reg_write(AddrVoutLevel, vout_level_word(.low(0), .high(0)));
    SourceVoutLow: reg_write(AddrVoutLevel, vout_level_word(.low(16'hffff), .high(16'hffff)));
    SourceIoutHigh: reg_write(AddrIoutLevel, 32'h4_0000);
    SourcePoutHigh: reg_write(AddrPoutLevel, 32'h400_0000);
    SourcePgRise: begin
      reg_write(AddrPgDelay, 32'h1);
      reg_write(AddrPgWindow, pg_window_word(.high(10), .low(10)));
    end
    IrqProtWarning: begin
      if (try_index == 0) begin
        reg_write(AddrProtOcPhase, prot_oc_phase_word(.warn(int'(20.0 * SweepAmpsPerCode)),
                                                      .fault(15'h7fff)));
        reg_write(AddrProtEnable, ProtEnableReset | (1 << ProtKindPhaseOc));
      end
    end
    IrqBalLimit: begin
      if (try_index == 0) begin
        reg_write(AddrBalLimit, 32'(int'(30.0 * SweepAmpsPerCode)));
        reg_write(AddrBalCtrl, bal_ctrl_word(.limit_enable(1)));
        apply_and_wait();
      end
    end
    // Every update clamps, because CLIP 0 holds each integrator at zero and
    // the offset on phase 1 keeps its error away from zero.
    IrqBalClip: begin
      if (try_index == 0) begin
        adc.i_extra_amps[1] = 10.0;
        reg_write(AddrBalGain, 32'd699);
        reg_write(AddrBalProp, 32'd0);
        reg_write(AddrBalClip, 32'd0);
        reg_write(AddrBalLimit, bal_limit_word(.slope(0), .limit(15'h7fff)));
        reg_write(AddrBalCtrl, bal_ctrl_word(.enable(1)));
        apply_and_wait();
        ticks(640);
      end
    end
    IrqPhDiode: begin
      if (try_index == 0) begin
        diode_levels(int'(staged.period));
        reg_write(AddrPhCtrl, ph_ctrl_word(.auto(1), .diode(1)));
        ticks(2000);
      end
    end
    IrqCalReject: begin
      // blocks of about 9,000 clocks, every scale of the stretched ring rejected
      if (try_index == 0) begin
        reg_write(AddrCalWindow, cal_window_word(.window(8)));
        power.ring_stretch = 2.5;
      end
    end
    IrqProtHold, IrqProtLogOverflow:
      reg_write(AddrProtAction, stage_action_word(source == IrqProtHold ? ProtActLatch : ProtActNone));
    IrqProtHiccup, IrqProtRetryLimit: begin
      reg_write(AddrProtAction, stage_action_word(ProtActHiccup));
      reg_write(AddrProtHiccup, prot_hiccup_word(.wait_value(1),
                                                 .retry(source == IrqProtHiccup ? 15 : 0)));
    end
    IrqProtUvlo, IrqProtUvloClear: begin
      if (try_index == 0) begin
        reg_write(AddrProtUvlo, prot_uvlo_word(.fall(2125), .rise(2250)));
        reg_write(AddrProtEnable, ProtEnableReset | (1 << ProtKindUvlo));
      end
      // UVLO is up before each try of its fall
      if (source == IrqProtUvloClear) begin
        sweep_set_vin(8.0);
        ticks(4000);
      end
    end
    // Both are sticky until rst_n, so every try starts from a reset. A full
    // open-loop command at N = 8 with the transient path on drives the
    // residue to its bound, as in the protection tests.
    SourceSenseFault, IrqResidueError: begin
      start_case(source == IrqResidueError ? 8 : 4, 64, 12.0, 25600, 0);
      sb.plan_model_checks = 0;
      power.wvp_set_load(4.0);
      ticks(2000);
      reg_write(AddrIrqEnable, 32'h1 << source);
      if (source == IrqResidueError) begin
        force_command(40000);
        write_banks_and_apply();
        nlt_setup(1);
      end
    end
    default: ;
  endcase
endtask

// The event itself, apart from the clearing stream
task automatic sweep_fire(input int source);
  case (source)
    SourcePgRise: begin
      power.wvp_set_load(50.0);
      ticks(2900);
      power.wvp_set_load(4.0);
      ticks(7000);
    end
    IrqProtWarning: begin
      adc.i_extra_amps[1] = 25.0;
      ticks(160);
      adc.i_extra_amps[1] = 0.0;
    end
    IrqBalLimit: begin
      adc.i_extra_amps[1] = 40.0;
      ticks(64);
      adc.i_extra_amps[1] = 0.0;
    end
    IrqPhCount: begin
      power.wvp_set_load(20.0);
      ticks(4000);
      power.wvp_set_load(4.0);
      ticks(6000);
    end
    // entry at 1 A and exit at 6 A, below the add level of N = 2 and on
    // either side of the levels of P = 64 (1.24 A and 1.86 A)
    IrqPhDiode: begin
      power.wvp_set_load(1.0);
      ticks(8000);
      power.wvp_set_load(6.0);
      ticks(8000);
      power.wvp_set_load(4.0);
    end
    IrqCalRingStop: begin
      power.ring_stuck = 1;
      ticks(320);
      power.ring_stuck = 0;
    end
    IrqCalReject: ticks(10000);
    IrqProtHold, IrqProtLogOverflow, IrqProtHiccup, IrqProtRetryLimit: stage_fault_pulse(3, 20);
    IrqProtUvlo: sweep_set_vin(8.0);
    IrqProtUvloClear: sweep_set_vin(12.0);
    // Preset of the accumulator, the one deposit the bench makes in the
    // design, because no register presets it and a carry takes hours. The
    // carry and the set then come from the design's own additions.
    IrqTmEnergyWrap: begin
      int power_now;
      wvm_telem_select(0);
      power_now = wvm_telem_latest();
      if (power_now < 1) power_now = 1;
      sweep_energy_preset = 64'hffff_ffff_ffff_ffff - 64'(power_now) * SweepEnergyClocks;
      @(negedge clk);
      force dut.u_telem.u_energy.energy_q = sweep_energy_preset;
      #1 release dut.u_telem.u_energy.energy_q;
    end
    SourceSenseFault: begin
      for (int k = 0; k <= int'(staged.v_miss_limit) + 2; k++) begin
        int waited;
        adc.fault_next = FaultMissing;
        waited = 0;
        while (vadc_req !== 1'b1 && waited < 1000) begin
          ticks(1);
          waited++;
        end
        ticks(2);
      end
      adc.fault_next = 0;
    end
    IrqResidueError: begin
      int waited;
      waited = 0;
      while (dut.status.residue_error !== 1'b1 && waited < 60000) begin
        ticks(1);
        waited++;
      end
    end
    default: ;
  endcase
endtask

// Clocks that the stream runs on after the stimulus
function automatic int sweep_tail(input int source);
  case (source)
    IrqProtHiccup: return 400;
    IrqProtUvlo, IrqProtUvloClear: return 4500;
    default: return 240;
  endcase
endfunction

// Back to a quiet state, no event of the source left to come
task automatic sweep_settle(input int source);
  case (source)
    SourceVoutHigh, SourceVoutLow: reg_write(AddrVoutLevel, VoutLevelReset);
    SourceIoutHigh: reg_write(AddrIoutLevel, IoutLevelReset);
    SourcePoutHigh: reg_write(AddrPoutLevel, PoutLevelReset);
    SourcePgRise: reg_write(AddrPgWindow, PgWindowReset);
    IrqProtWarning: ticks(200);
    IrqBalLimit: ticks(200);
    IrqProtHold, IrqProtRetryLimit: begin
      ticks(20);
      reg_write(AddrProtClear, prot_clear_word(.clear(1)));
      ticks(20);
    end
    IrqProtHiccup: ticks(100);
    IrqProtUvlo: begin
      sweep_set_vin(12.0);
      ticks(4000);
    end
    IrqBalClip: ticks(128);
    IrqTmEnergyWrap: reg_write(AddrTelemCmd, telem_cmd_word(.clear_energy(1)));
    default: ticks(20);
  endcase
endtask

// Events of the sources that the block counts, from their counters
task automatic sweep_count(input int source, output int total);
  logic [31:0] value;
  total = 0;
  case (source)
    IrqBalLimit: begin
      reg_read(addr_bal_limit_events(1), value);
      total = int'(value[15:0]);
    end
    IrqPhCount: begin
      reg_read(AddrPhAdds, value);
      total += int'(value[15:0]);
      reg_read(AddrPhSheds, value);
      total += int'(value[15:0]);
      reg_read(AddrPhRestarts, value);
      total += int'(value[15:0]);
    end
    IrqCalReject, IrqCalRingStop: begin
      reg_read(AddrCalRejected, value);
      total = int'(value);
    end
    // every entry is left again in the same try
    IrqPhDiode: begin
      reg_read(AddrPhDiodeEntries, value);
      total = 2 * int'(value[15:0]);
    end
    default: ;
  endcase
endtask

task automatic irq_sweep(input int source, input string name);
  logic [31:0] bit_mask;
  int stream_errors;
  int expected;
  int tries;
  int count_before;
  int count_after;
  bit fire_done;
  logic [31:0] value;
  bit_mask = 32'h1 << source;
  stream_errors = 0;
  expected = 0;
  tries = 0;
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
  reg_write(AddrIrqEnable, bit_mask);
  irq_watch_clear();
  pin_watch_clear();
  pin_watch = 1;
  irq_watch = 1;
  if (sweep_level_kind(source) > 0) telem_level_watch_start(source, sweep_level_kind(source));
  sweep_count(source, count_before);
  while (tries < SweepTries && irq_rises_on_clear == 0) begin
    sweep_arm(source, tries);
    pg_rises = 0;

    // The rise and fall of UVLO follow a Vin result of the slow channel, which
    // runs free of the period grid, so their streams start from a Vin strobe.
    if (source inside {IrqProtUvlo, IrqProtUvloClear})
      @(posedge clk iff (sadc_strobe === 1'b1 && sadc_valid === 1'b1 && sadc_channel === 1'b0));
    else sweep_wait_period_start();
    if (source == IrqBalClip) ticks(SweepClipStart);
    ticks(tries % 3);

    fire_done = 0;
    fork
      begin
        int errors_now;
        if (sweep_level_kind(source) > 0)
          reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
        if (source == IrqBalClip) begin
          apb.write_stream(AddrIrqStatus, bit_mask, SweepClipWrites, errors_now);
          stream_errors += errors_now;
        end else begin
          do begin
            apb.write_stream(AddrIrqStatus, bit_mask, 40, errors_now);
            stream_errors += errors_now;
          end while (!fire_done);
          apb.write_stream(AddrIrqStatus, bit_mask, sweep_tail(source) / ApbTransferClocks,
                           errors_now);
          stream_errors += errors_now;
        end
      end
      begin
        ticks(12 + (tries / 3) % 3);
        sweep_fire(source);
        fire_done = 1;
      end
    join
    ticks(4);

    // events of this try
    if (source == SourcePgRise) expected += pg_rises;
    else if (source inside {SourceSenseFault, IrqResidueError}) begin
      reg_read(AddrStatus, value);
      if (value[source == SourceSenseFault ? StatusSenseFaultShift : StatusResidueErrorShift])
        expected++;
    end else if (source == IrqBalClip) begin
      // The updates of the six periods whose sets fall inside the stream,
      // and the first one after its last clear. The first of the sweep
      // comes before the first stream.
      expected += SweepClipWrites * ApbTransferClocks / 64 + 1;
      if (tries == 0) expected++;
    end else if (source == IrqTmEnergyWrap) begin
      reg_read(AddrTelemStatus, value);
      expect_true(value[TelemStatusEnergyWrapShift] === 1'b1,
                  $sformatf("%s: ENERGY_WRAP clear after the preset, try %0d", name, tries));
      expected++;
    end else if (!(source inside {IrqBalLimit, IrqPhCount, IrqPhDiode, IrqCalReject,
                                  IrqCalRingStop}) && sweep_level_kind(source) == 0) begin
      expected++;
    end
    sweep_settle(source);
    tries++;
  end
  ticks(4);
  sweep_count(source, count_after);
  if (source inside {IrqBalLimit, IrqPhCount, IrqPhDiode, IrqCalReject, IrqCalRingStop})
    expected = count_after - count_before;
  if (sweep_level_kind(source) > 0) expected = telem_level_rises;
  telem_level_watch = 0;
  irq_watch = 0;
  pin_watch = 0;
  $display("INFO irq clear sweep %s: %0d tries, %0d events, %0d rises of irq, %0d on a clearing edge",
           name, tries, expected, irq_rises, irq_rises_on_clear);
  expect_true(stream_errors == 0, $sformatf("%s: %0d clearing writes with PSLVERR", name,
                                            stream_errors));
  expect_true(expected > 0, {name, ": no event during the clear stream"});
  expect_true(irq_rises == expected, $sformatf("%s: %0d events gave %0d rises of irq", name,
                                               expected, irq_rises));
  expect_true(irq_rises_on_clear > 0, $sformatf("%s: no event of %0d tries landed on a clearing edge",
                                                name, tries));
  reg_write(AddrIrqEnable, 32'h0);
  irq_clear(32'hffff_ffff);
endtask

// Each call site of a task is inlined into the test's process, so the
// sweeps of a group share one call.
task automatic irq_sweep_each(input int sources[$], input string names[$]);
  foreach (sources[k]) irq_sweep(sources[k], names[k]);
endtask

task automatic test_telem_irq_sweep();
  logic [31:0] value;
  start_case(4, 64, 12.0, 25600, 0);
  sb.plan_model_checks = 0;
  power.wvp_set_load(4.0);
  ticks(20000);

  // while switching
  irq_sweep_each('{SourceVoutHigh, SourceVoutLow, SourceIoutHigh, SourcePoutHigh, SourcePgRise,
                   IrqProtWarning, IrqBalLimit, IrqBalClip},
                 '{"TM_VOUT_HIGH", "TM_VOUT_LOW", "TM_IOUT_HIGH", "TM_POUT_HIGH", "TM_PG_RISE",
                   "PROT_WARNING", "BAL_LIMIT", "BAL_CLIP"});
  adc.i_extra_amps[1] = 0.0;
  reg_write(AddrBalCtrl, bal_ctrl_word(.enable(0)));
  reg_write(AddrBalClip, 32'd1024);
  apply_and_wait();
  irq_sweep_each('{IrqTmEnergyWrap, IrqCalRingStop, IrqCalReject},
                 '{"TM_ENERGY_WRAP", "CAL_RING_STOP", "CAL_REJECT"});
  power.ring_stretch = 1.0;

  // The sheds of arming the automatic mode come before the count is read.
  // The pin monitor's period check does not allow for N changes.
  power.monitor_period = 0;
  phase_thresholds();
  reg_write(AddrPhTiming, ph_timing_word(.filter_shift(2), .dwell(4), .min_count(1)));
  reg_write(AddrPhCtrl, ph_ctrl_word(.auto(1)));
  ticks(20000);
  irq_sweep_each('{IrqPhCount, IrqPhDiode},
                 '{"PH_COUNT", "PH_DIODE"});
  reg_write(AddrPhCtrl, 32'h0);
  ticks(2000);
  power.monitor_period = 1;

  // Protection sequence with switching off, where a stop is safe at once
  // and Hold or Wait follow without a restart. The short Vin average for
  // UVLO is applied while the periods still run.
  reg_write(AddrSlowAvg, 32'h2);
  staged.slow_avg_log2 = 4'd2;
  apply_and_wait();
  write_ctrl(1'b0, 1'b0);
  ticks(2000);
  irq_sweep_each('{IrqProtHold, IrqProtHiccup, IrqProtRetryLimit, IrqProtUvlo, IrqProtUvloClear},
                 '{"PROT_HOLD", "PROT_HICCUP", "PROT_RETRY_LIMIT", "PROT_UVLO",
                   "PROT_UVLO_CLEAR"});

  // A full log, then one dropped entry per try
  reg_write(AddrProtAction, stage_action_word(ProtActNone));
  reg_write(AddrLogClear, log_clear_word(.clear(1)));
  repeat (16) begin
    stage_fault_pulse(3, 20);
    ticks(20);
  end
  reg_read(AddrLogStatus, value);
  expect_true(int'(value[4:0]) == 16, $sformatf("LOG_STATUS 0x%08h after 16 events", value));
  irq_sweep(IrqProtLogOverflow, "PROT_LOG_OVERFLOW");

  irq_sweep_each('{SourceSenseFault, IrqResidueError},
                 '{"SENSE_FAULT", "RESIDUE_ERROR"});
endtask

// REGISTERS
typedef struct {
  logic [11:0] address;
  logic [31:0] reset;
  logic [31:0] writable;  // bits that read back as written
  bit read_only;
} telem_entry_t;

task automatic test_telem_registers();
  telem_entry_t entries[$];
  logic [31:0] value;
  logic [31:0] pattern;
  bit error;
  logic [11:0] unmapped[$];
  setup_plant(12.0, 0.8);
  reset_block();

  entries.push_back('{AddrTelemCtrl, TelemCtrlReset, 32'h1f, 0});
  entries.push_back('{AddrTelemCmd, TelemCmdReset, 32'h0, 0});
  entries.push_back('{AddrTelemStatus, TelemStatusReset, 32'h0, 1});
  entries.push_back('{AddrVoutLevel, VoutLevelReset, 32'hffff_ffff, 0});
  entries.push_back('{AddrIoutLevel, IoutLevelReset, IoutLevelMask, 0});
  entries.push_back('{AddrPoutLevel, PoutLevelReset, PoutLevelMask, 0});
  entries.push_back('{AddrPgWindow, PgWindowReset, 32'h03ff_03ff, 0});
  entries.push_back('{AddrPgDelay, PgDelayReset, PgDelayMask, 0});
  entries.push_back('{AddrVoutAvg, AvgReset, 32'h0, 1});
  entries.push_back('{AddrIoutAvg, AvgReset, 32'h0, 1});
  entries.push_back('{AddrPoutAvg, AvgReset, 32'h0, 1});
  entries.push_back('{AddrAvgBlocks, AvgReset, 32'h0, 1});
  entries.push_back('{AddrVoutPeak, VoutPeakReset, 32'h0, 1});
  entries.push_back('{AddrVoutMin, VoutMinReset, 32'h0, 1});
  entries.push_back('{AddrIoutPeak, IoutPeakReset, 32'h0, 1});
  entries.push_back('{AddrIoutMin, IoutMinReset, 32'h0, 1});
  entries.push_back('{AddrPoutPeak, PoutPeakReset, 32'h0, 1});
  entries.push_back('{AddrPoutMin, PoutMinReset, 32'h0, 1});
  entries.push_back('{AddrEnergyLo, EnergyReset, 32'h0, 1});
  entries.push_back('{AddrEnergyHi, EnergyReset, 32'h0, 1});

  // reset values
  telem_expect_read(AddrIrqStatus, 32'hff00_0000, 32'h0, "IRQ_STATUS telemetry bits at reset");
  telem_expect_read(AddrIrqEnable, 32'hff00_0000, 32'h0, "IRQ_ENABLE telemetry bits at reset");
  foreach (entries[k]) begin
    apb.read(entries[k].address, value, error);
    checks++;
    if (error || value != entries[k].reset)
      fail($sformatf("reset value of 0x%03h reads 0x%08h (err %0d), expected 0x%08h",
                     entries[k].address, value, error, entries[k].reset));
  end

  // access types: RO refuses, RW reads back with reserved bits at zero,
  // TELEM_CMD takes the write and reads zero
  foreach (entries[k]) begin
    if (entries[k].read_only) begin
      apb.write(entries[k].address, 32'hffff_ffff, error);
      checks++;
      if (!error) fail($sformatf("write to read-only 0x%03h completed", entries[k].address));
      apb.read(entries[k].address, value, error);
      checks++;
      if (value != entries[k].reset)
        fail($sformatf("read-only 0x%03h reads 0x%08h after a write", entries[k].address, value));
    end else begin
      for (int trial = 0; trial < 3; trial++) begin
        pattern = trial == 0 ? 32'hffff_ffff : (trial == 1 ? 32'h0 : $urandom);
        apb.write(entries[k].address, pattern, error);
        checks++;
        if (error) fail($sformatf("write of 0x%08h to 0x%03h ended with PSLVERR", pattern,
                                  entries[k].address));
        apb.read(entries[k].address, value, error);
        checks++;
        if (error || value != (pattern & entries[k].writable))
          fail($sformatf("0x%03h reads 0x%08h after writing 0x%08h, expected 0x%08h",
                         entries[k].address, value, pattern, pattern & entries[k].writable));
      end
      apb.write(entries[k].address, entries[k].reset, error);
    end
  end

  // byte strobes on a level
  apb.write_strobe(AddrPgWindow, 32'h0155_0133, 4'b0100, error);
  telem_expect_read(AddrPgWindow, 32'hffff_ffff, 32'h0055_0064, "PG_WINDOW after a byte-2 write");
  apb.write(AddrPgWindow, PgWindowReset, error);

  // the telemetry enable bits and W1C of the telemetry status bits
  pattern = $urandom;
  apb.write(AddrIrqEnable, pattern, error);
  telem_expect_read(AddrIrqEnable, 32'hff00_0000, pattern, "IRQ_ENABLE bits 31 to 24");
  apb.write(AddrIrqEnable, 32'h0, error);
  apb.write(AddrIrqStatus, 32'hff00_0000, error);
  expect_true(!error, "W1C write of the telemetry IRQ bits ended with PSLVERR");
  telem_expect_read(AddrIrqStatus, 32'hff00_0000, 32'h0, "IRQ_STATUS after a clear at reset");

  // unmapped words of the window
  unmapped = '{12'ha0c, 12'ha1c, 12'ha28, 12'ha3c, 12'ha70, 12'hafc};
  foreach (unmapped[k]) begin
    apb.read(unmapped[k], value, error);
    checks++;
    if (!error || value != 0)
      fail($sformatf("read of unmapped 0x%03h: err %0d data 0x%08h", unmapped[k], error, value));
    apb.write(unmapped[k], 32'hffff_ffff, error);
    checks++;
    if (!error) fail($sformatf("write to unmapped 0x%03h completed", unmapped[k]));
  end

  // the window answers while the regulator runs, and a staging write
  // pending an apply does not hold a telemetry write back
  stage_case(2, 64, 25600, 2);
  bring_up(20000);
  apb.write(AddrOntimeMax, 32'(staged.ontime_max), error);
  apb.write(AddrCtrl, ctrl_word(.apply(1), .enable(1)), error);
  apb.write(AddrPgDelay, 32'h5, error);
  expect_true(!error, "telemetry write while an apply is pending ended with PSLVERR");
  telem_expect_read(AddrPgDelay, 32'hffff, 32'h5, "PG_DELAY written while an apply is pending");
  apply_and_wait();
endtask

// ACCURACY AGAINST THE PLANT AND THE MODEL
// One block of 4096 samples at each point, with the ripple table on. The
// plant window is aligned with the block by the model's publication.
task automatic accuracy_case(input int count, input int period, input int target, input real amps);
  string where;
  logic [31:0] value;
  real vout_read;
  real iout_read;
  real pout_read;
  real bound;
  int waited;
  where = $sformatf("n=%0d p=%0d vout=%0.3f load=%0.0f A", count, period,
                    real'(target) / 16.0 * VoltsPerLsb, amps);
  start_case(count, period, 12.0, target, 2);
  telem_lags_reset();
  power.wvp_set_load(amps);
  reg_write(AddrTelemCtrl, telem_ctrl_word(.avg_log2(12)));
  ticks(60000 + 150 * period);

  // arm on the next publication, record at the one after
  telem_plant_arm = 1;
  waited = 0;
  while (telem_plant_arm != 0 && waited < 2_000_000) begin
    ticks(1000);
    waited += 1000;
  end
  expect_true(telem_plant_arm == 0, {where, ": no two publications of the model"});
  ticks(20);

  telem_compare(AddrVoutAvg, ReadVoutAvg, 16, 0, where);
  telem_compare(AddrIoutAvg, ReadVoutAvg + 1, 32, 1, where);
  telem_compare(AddrPoutAvg, ReadVoutAvg + 2, 32, 1, where);
  telem_compare(AddrAvgBlocks, ReadAvgBlocks, 16, 0, where);
  telem_compare_verdict(where);
  telem_expect_read(AddrTelemStatus, 32'h8, 32'h8, {where, ": AVG_VALID"});

  reg_read(AddrVoutAvg, value);
  vout_read = real'(value) * VoltsPerTelemLsb;
  reg_read(AddrIoutAvg, value);
  iout_read = real'(int'(value)) * AmpsPerTelemLsb;
  reg_read(AddrPoutAvg, value);
  pout_read = real'(int'(value)) * WattsPerPoutLsb;
  $display("INFO telemetry %s: plant %0.5f V %0.3f A %0.3f W over %0.0f ticks, read %0.5f V %0.3f A %0.3f W",
           where, telem_plant_vout, telem_plant_iout, telem_plant_pout, telem_plant_ticks,
           vout_read, iout_read, pout_read);
  measure("vout_avg_error_mV", where, (vout_read - telem_plant_vout) * 1.0e3, 1.0,
          vout_read - telem_plant_vout <= 1.0e-3 && vout_read - telem_plant_vout >= -1.0e-3);
  bound = 0.03 * telem_plant_iout + 0.25 * count;
  measure("iout_avg_error_A", where, iout_read - telem_plant_iout, bound,
          iout_read - telem_plant_iout <= bound && iout_read - telem_plant_iout >= -bound);
  bound = 0.03 * telem_plant_pout + 0.25 * count * telem_plant_vout;
  measure("pout_avg_error_W", where, pout_read - telem_plant_pout, bound,
          pout_read - telem_plant_pout <= bound && pout_read - telem_plant_pout >= -bound);
endtask

task automatic test_telem_accuracy();
  accuracy_case(4, 64, 25600, 40.0);
  accuracy_case(8, 64, 32000, 100.0);
  accuracy_case(2, 100, 25600, 15.0);
endtask

// PEAK AND MINIMUM THROUGH A LOAD STEP
task automatic telem_compare_extremes(input string where);
  for (int r = 0; r < 6; r++)
    telem_compare(AddrVoutPeak + 12'(4 * r), ReadVoutPeak + r, r < 2 ? 16 : (r < 4 ? 19 : 27),
                  r >= 2, where);
endtask

task automatic test_telem_extremes();
  logic [31:0] peak;
  logic [31:0] minimum;
  string where;
  int met;
  where = "n=4 p=64 load 10 to 60 A";
  start_case(4, 64, 12.0, 25600, 2);
  telem_lags_reset();
  power.wvp_set_load(10.0);
  ticks(40000);

  // clear, step up and back down
  telem_energy_arm = 0;
  reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
  wvp_window_clear();
  ticks(5000);
  power.wvp_set_load(60.0);
  ticks(15000);
  power.wvp_set_load(10.0);
  ticks(15000);
  telem_compare_extremes(where);
  reg_read(AddrVoutPeak, peak);
  reg_read(AddrVoutMin, minimum);
  $display("INFO telemetry extremes: VOUT_PEAK %0.3f mV, VOUT_MIN %0.3f mV, plant %0.3f to %0.3f mV",
           real'(peak) * VoltsPerTelemLsb * 1.0e3, real'(minimum) * VoltsPerTelemLsb * 1.0e3,
           wvp_window_vout_min() * 1.0e3, wvp_window_vout_max() * 1.0e3);
  measure("vout_peak_above_plant_mV", where,
          (real'(peak) * VoltsPerTelemLsb - wvp_window_vout_max()) * 1.0e3, 1.0,
          real'(peak) * VoltsPerTelemLsb <= wvp_window_vout_max() + 1.0e-3);
  measure("vout_min_below_plant_mV", where,
          (wvp_window_vout_min() - real'(minimum) * VoltsPerTelemLsb) * 1.0e3, 1.0,
          real'(minimum) * VoltsPerTelemLsb >= wvp_window_vout_min() - 1.0e-3);
  expect_true(peak > minimum, {where, ": VOUT_PEAK not above VOUT_MIN after a load step"});

  // A clear that meets a sample restarts tracking with it. The clear is
  // swept over every clock of the subcycle and each is read back at once,
  // before the next sample.
  power.wvp_set_load(20.0);
  ticks(20000);
  met = telem_clear_met_sample;
  for (int offset = 0; offset < 24; offset++) begin
    @(posedge clk iff (dut.sense_comp_vtok.valid === 1'b1));
    ticks(offset % 16);
    reg_write(AddrTelemCmd, telem_cmd_word(.clear_peaks(1)));
    telem_compare(AddrVoutPeak, ReadVoutPeak, 16, 0, $sformatf("clear at offset %0d", offset));
    telem_compare(AddrVoutMin, ReadVoutPeak + 1, 16, 0,
                  $sformatf("clear at offset %0d", offset));
  end
  measure("clears_meeting_a_sample", where, real'(telem_clear_met_sample - met), 1.0,
          telem_clear_met_sample - met >= 1);
  ticks(400);
  telem_compare_extremes({where, ", after the clear sweep"});
  telem_compare_verdict(where);
endtask

// ENERGY OVER A FIXED INTERVAL
// Cleared, then read by snapshot 2 ms later at two operating points, and a
// snapshot with a clear in one write.
task automatic energy_case(input int count, input int target, input real amps, input int interval);
  logic [31:0] low;
  logic [31:0] high;
  real joules;
  real bound;
  string where;
  where = $sformatf("n=%0d vout=%0.3f load=%0.0f A, %0d clocks", count,
                    real'(target) / 16.0 * VoltsPerLsb, amps, interval);
  start_case(count, 64, 12.0, target, 2);
  telem_lags_reset();
  power.wvp_set_load(amps);
  ticks(60000);
  telem_energy_arm = 1;
  reg_write(AddrTelemCmd, telem_cmd_word(.clear_energy(1)));
  ticks(interval);
  reg_write(AddrTelemCmd, telem_cmd_word(.snapshot(1)));
  telem_energy_arm = 0;
  telem_compare(AddrEnergyLo, ReadEnergyLo, 32, 0, where);
  telem_compare(AddrEnergyHi, ReadEnergyHi, 32, 0, where);
  reg_read(AddrEnergyLo, low);
  reg_read(AddrEnergyHi, high);
  joules = (real'(high) * 4294967296.0 + real'(low)) * JoulesPerEnergyLsb;
  bound = (0.03 * telem_plant_energy / (telem_plant_energy_ticks * 15.625e-9) +
           0.25 * count * real'(target) / 16.0 * VoltsPerLsb) * telem_plant_energy_ticks * 15.625e-9;
  $display("INFO telemetry energy %s: read %0.4f mJ, plant %0.4f mJ over %0.0f ticks", where,
           joules * 1.0e3, telem_plant_energy * 1.0e3, telem_plant_energy_ticks);
  measure("energy_error_mJ", where, (joules - telem_plant_energy) * 1.0e3, bound * 1.0e3,
          joules - telem_plant_energy <= bound && telem_plant_energy - joules <= bound);
  telem_expect_read(AddrTelemStatus, 32'h4, 32'h0, {where, ": ENERGY_WRAP"});

  // snapshot and clear in one write lose nothing
  ticks(3000);
  reg_write(AddrTelemCmd, telem_cmd_word(.snapshot(1), .clear_energy(1)));
  telem_compare(AddrEnergyLo, ReadEnergyLo, 32, 0, {where, ", snapshot with clear"});
  telem_compare(AddrEnergyHi, ReadEnergyHi, 32, 0, {where, ", snapshot with clear"});
  ticks(3000);
  reg_write(AddrTelemCmd, telem_cmd_word(.snapshot(1)));
  telem_compare(AddrEnergyLo, ReadEnergyLo, 32, 0, {where, ", after the clear"});
  telem_compare(AddrEnergyHi, ReadEnergyHi, 32, 0, {where, ", after the clear"});
  telem_compare_verdict(where);
endtask

task automatic test_telem_energy();
  energy_case(4, 25600, 40.0, 128000);
  energy_case(8, 32000, 100.0, 128000);
endtask

// POWER GOOD
// power_good must stay low through soft start, rise within one period plus
// 64 * PG_DELAY + 12 clocks of its end, fall within one period plus 12
// clocks of Vout leaving the window by 2 mV, and fall at a stop.
int pg_high_in_soft_start = 0;
longint pg_leave_cycle;
longint pg_enter_cycle;  // since when Vout has stayed 10 mV inside the default window
real pg_window_volts;  // half width checked by the monitor, 0 turns it off

always @(posedge clk) begin
  real reference;
  real error;
  if (pin_watch) begin
    if (power_good === 1'b1 && dut.ref_soft_start === 1'b1) pg_high_in_soft_start++;
    if (pg_window_volts > 0.0 && pg_leave_cycle < 0) begin
      reference = real'(dut.ref_comp_reference) / 16.0 * VoltsPerLsb;
      error = power.vout - reference;
      if (error > pg_window_volts + 2.0e-3 || error < -pg_window_volts - 2.0e-3)
        pg_leave_cycle = cycles;
    end
    // The rise can be stamped on this same edge by the pin monitor, which at
    // PG_DELAY 0 follows the soft-start end by one clock.
    if (soft_start_end_cycle > 0 && (pg_rise_cycle < 0 || cycles - pg_rise_cycle <= 1)) begin
      reference = real'(dut.ref_comp_reference) / 16.0 * VoltsPerLsb;
      error = power.vout - reference;
      if (error > 40.0e-3 || error < -40.0e-3) pg_enter_cycle = -1;
      else if (pg_enter_cycle < 0) pg_enter_cycle = cycles;
    end
  end
end

task automatic power_good_case(input int count, input int period, input int delay_us);
  string where;
  longint bound;
  longint start;
  logic [31:0] value;
  where = $sformatf("n=%0d p=%0d PG_DELAY=%0d", count, period, delay_us);
  setup_plant(12.0, 0.0);
  reset_block();
  stage_case(count, period, 25600, 2);
  staged.soft_start_slew = 3'd0;
  reg_write(AddrPgDelay, 32'(delay_us));
  sb.enable_checks = 1;
  pin_watch_clear();
  pg_high_in_soft_start = 0;
  pg_window_volts = 0.0;
  pg_enter_cycle = -1;
  pin_watch = 1;
  bring_up(200000);
  ticks(4 * period);
  expect_true(pg_high_in_soft_start == 0, $sformatf("%s: power_good high on %0d clocks of soft start",
                                                    where, pg_high_in_soft_start));
  expect_true(soft_start_end_cycle > 0 && pg_rise_cycle > 0, {where, ": no soft-start end or no rise"});
  // counted from the later of the soft-start end and Vout entering the window
  bound = longint'(period + 64 * delay_us + 12);
  start = soft_start_end_cycle > pg_enter_cycle ? soft_start_end_cycle : pg_enter_cycle;
  $display("INFO power good %s: soft start ends at %0d, Vout in the window from %0d, rise at %0d",
           where, soft_start_end_cycle, pg_enter_cycle, pg_rise_cycle);
  measure("power_good_rise_clocks", where, real'(pg_rise_cycle - start), real'(bound),
          pg_enter_cycle > 0 && pg_rise_cycle - start <= bound &&
          pg_rise_cycle - soft_start_end_cycle >= longint'(64 * delay_us));
  telem_expect_read(AddrTelemStatus, 32'h3, 32'h3, {where, ": POWER_GOOD and IN_WINDOW"});

  // a load step of 10 A per phase out of a 5 mV window
  power.wvp_set_load(4.0);
  ticks(20000);
  reg_write(AddrPgWindow, pg_window_word(.high(10), .low(10)));
  ticks(2000);
  expect_true(power_good === 1'b1, {where, ": power_good low in steady state with a 5 mV window"});
  pg_leave_cycle = -1;
  pg_fall_cycle = -1;
  pg_window_volts = 5.0e-3;
  power.wvp_set_load(4.0 + 10.0 * count);
  ticks(3000);
  pg_window_volts = 0.0;
  expect_true(pg_leave_cycle > 0, {where, ": Vout never left the window by 2 mV"});
  bound = longint'(period + 12);
  measure("power_good_fall_after_window_clocks", where, real'(pg_fall_cycle - pg_leave_cycle),
          real'(bound), pg_fall_cycle > 0 && pg_fall_cycle - pg_leave_cycle <= bound);
  ticks(30000);
  expect_true(power_good === 1'b1, {where, ": power_good not back after the load step"});
  reg_write(AddrPgWindow, PgWindowReset);

  // a stop drops it on the next clock edges
  pg_fall_cycle = -1;
  sb.enable_checks = 0;
  write_ctrl(1'b0, 1'b0);
  ticks(50);
  expect_true(power_good === 1'b0, {where, ": power_good high after the stop"});
  $display("INFO power good %s: fall %0d clocks after the stop write", where,
           pg_fall_cycle - switching_fall_cycle);
  reg_read(AddrIrqStatus, value);
  expect_true(value[IrqTmPgRiseShift] && value[IrqTmPgFallShift], $sformatf(
              "%s: IRQ_STATUS 0x%08h lacks TM_PG_RISE or TM_PG_FALL", where, value));
  pin_watch = 0;
endtask

task automatic test_telem_power_good();
  power_good_case(4, 64, 0);
  power_good_case(4, 64, 5);
  power_good_case(2, 100, 0);
  power_good_case(2, 100, 20);
  power_good_case(1, 256, 100);
endtask

// FAULT AND RESTART
// A stage-fault pin with the hiccup and with the latch action: fault and
// alert_n at the event, power_good low on every clock of the fault, the
// restart and alert_n held until software clears it. The fault pin stands
// for prot_telem_fault, which the protection notes give the same level.
int pg_high_in_fault = 0;

always @(posedge clk) begin
  if (pin_watch && power_good === 1'b1 && fault === 1'b1) pg_high_in_fault++;
end

task automatic fault_case(input bit hiccup);
  string where;
  logic [31:0] value;
  longint bound;
  int waited;
  where = hiccup ? "stage fault, hiccup" : "stage fault, latch";
  sb.enable_checks = 1;
  start_case(4, 64, 12.0, 25600, 2);
  power.wvp_set_load(20.0);
  reg_write(AddrPgDelay, 32'd10);
  reg_write(AddrProtAction, (hiccup ? StageHiccup : ProtActionReset) | OvpLatch);
  reg_write(AddrProtHiccup, prot_hiccup_word(.retry(3), .wait_value(16)));  // 16 * 256 clocks
  ticks(20000);
  irq_clear(32'hffff_ffff);

  // The OVP warning is on from reset at 240 mV, so an overshoot of the load
  // step may have set the alert. What set it is shown, and software clears
  // it before the fault.
  begin
    logic [31:0] warning;
    logic [31:0] count;
    logic [31:0] entry;
    reg_read(AddrProtWarning, warning);
    reg_read(AddrLogStatus, count);
    reg_read(addr_log_entry(0), entry);
    $display("INFO %s: before the fault alert_n %b, PROT_WARNING 0x%02h, LOG_STATUS 0x%03h, first entry 0x%08h",
             where, alert_n, warning, count, entry);
    expect_true(count[4:0] == 0, $sformatf("%s: %0d fault events before the fault", where,
                                           count[4:0]));
  end
  reg_write(AddrProtClear, prot_clear_word(.warning(1), .alert(1)));
  ticks(4);
  expect_true(power_good === 1'b1 && fault === 1'b0 && alert_n === 1'b1,
              {where, ": status pins before the fault"});
  pin_watch_clear();
  pg_high_in_fault = 0;
  pin_watch = 1;
  sb.enable_checks = 0;
  stage_fault_pulse(2, 40);
  ticks(200);
  expect_true(fault_rise_cycle > 0 && alert_fall_cycle > 0, {where, ": no fault or no alert"});
  measure("power_good_fall_after_fault_clocks", where, real'(pg_fall_cycle - fault_rise_cycle),
          1.0, pg_fall_cycle > 0 && pg_fall_cycle - fault_rise_cycle <= 1);
  reg_read(AddrProtStatus, value);
  $display("INFO fault %s: PROT_STATUS 0x%08h, fault at %0d, alert_n at %0d, power_good fell at %0d",
           where, value, fault_rise_cycle, alert_fall_cycle, pg_fall_cycle);
  if (!hiccup) begin
    ticks(6000);
    expect_true(fault === 1'b1 && power_good === 1'b0, {where, ": latched fault released by itself"});
    reg_write(AddrProtClear, prot_clear_word(.clear(1)));
  end

  // restart by soft start, power_good after its delay. The wait ends on the
  // monitor's record of the rise, not on the pin, because the pin read on
  // the edge where it rises comes before the monitor has recorded it.
  waited = 0;
  while (pg_rise_cycle < 0 && waited < 200000) begin
    ticks(16);
    waited += 16;
  end
  expect_true(fault_fall_cycle > 0 && pg_rise_cycle > 0, {where, ": no restart or no power good"});
  bound = longint'(64 + 64 * 10 + 12);
  measure("power_good_rise_after_soft_start_clocks", {where, " restart"},
          real'(pg_rise_cycle - soft_start_end_cycle), real'(bound),
          soft_start_end_cycle > fault_fall_cycle && pg_rise_cycle - soft_start_end_cycle <= bound &&
          pg_rise_cycle - soft_start_end_cycle >= 640);
  expect_true(pg_high_in_fault == 0, $sformatf("%s: power_good high on %0d clocks of the fault",
                                               where, pg_high_in_fault));

  // alert_n stays low until its clear
  expect_true(alert_n === 1'b0, {where, ": alert_n rose before its clear"});
  reg_write(AddrProtClear, prot_clear_word(.alert(1)));
  ticks(4);
  expect_true(alert_n === 1'b1, {where, ": alert_n low after PROT_CLEAR.ALERT"});
  reg_read(AddrIrqStatus, value);
  $display("INFO fault %s: IRQ_STATUS 0x%08h", where, value);
  expect_true(value[IrqProtFaultShift] && value[IrqTmPgRiseShift] && value[IrqTmPgFallShift],
              $sformatf("%s: IRQ_STATUS 0x%08h lacks PROT_FAULT, TM_PG_RISE or TM_PG_FALL", where,
                        value));
  expect_true(hiccup ? value[IrqProtHiccupShift] : value[IrqProtHoldShift], $sformatf(
              "%s: IRQ_STATUS 0x%08h lacks PROT_HICCUP or PROT_HOLD", where, value));
  pin_watch = 0;
endtask

// The protection interrupt source lives here, because it needs the
// protection unit like the cases above.
task automatic test_telem_fault();
  fault_case(1);
  fault_case(0);
  sb.enable_checks = 1;
  start_case(4, 64, 12.0, 25600, 0);
  power.wvp_set_load(4.0);
  ticks(20000);
  irq_source_case(SourceProtFault, "PROT_FAULT");
  irq_clear_race(SourceProtFault, "PROT_FAULT", 12);
endtask

// TEST PROCESSES
initial begin
  wait (started);
  if (test_name == "top_telem_irq") begin
    test_telem_irq();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_telem_irq_clear") begin
    test_telem_irq_clear();
    finish_test();
  end
end
initial begin
  wait (started);
  if (test_name == "top_telem_registers") begin
    test_telem_registers();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_telem_accuracy") begin
    test_telem_accuracy();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_telem_extremes") begin
    test_telem_extremes();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_telem_energy") begin
    test_telem_energy();
    finish_test();
  end
end
initial begin
  wait (started);
  if (test_name == "top_telem_fault") begin
    test_telem_fault();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_telem_power_good") begin
    test_telem_power_good();
    finish_test();
  end
end
