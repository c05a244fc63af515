// REFERENCE MODEL OF THE PROTECTION SEQUENCE
import "DPI-C" function void wvm_prot_reset();
import "DPI-C" function void wvm_prot_config(
  input int enable,
  input int action,
  input int hiccup_wait,
  input int retry,
  input int deglitch
);
import "DPI-C" function int wvm_prot_ovp(
  input int volt,
  input int reference_code,
  input int level
);
import "DPI-C" function int wvm_prot_uvp(
  input int volt,
  input int reference_code,
  input int level
);
import "DPI-C" function int wvm_prot_otp(
  input int present,
  input int temp,
  input int fault_level,
  input int release_level
);
import "DPI-C" function int wvm_prot_uvlo(
  input int present,
  input int vin,
  input int fall_level,
  input int rise_level
);
import "DPI-C" function int wvm_prot_clock(
  input int pins_low,
  input int conditions,
  input int phase_oc,
  input int limit,
  input int values[12],
  input int any_high,
  input int unsigned stamp,
  input int good,
  input int clear,
  input int enable_low,
  input int log_clear
);
import "DPI-C" function void wvm_prot_side(
  input int warnings,
  input int alert_clear,
  input int warning_clear,
  input int irq_clear
);
import "DPI-C" function int wvm_prot_limit_condition();
import "DPI-C" function void wvm_prot_limit_edge(
  input int events,
  input int period_start,
  input int switching,
  input int level
);
import "DPI-C" function int wvm_prot_alert();
import "DPI-C" function int wvm_prot_warning_bits();
import "DPI-C" function int wvm_prot_irq();
import "DPI-C" function int wvm_prot_reasons();
import "DPI-C" function int wvm_prot_retries();
import "DPI-C" function int wvm_prot_ovp_low();
import "DPI-C" function int wvm_prot_first();
import "DPI-C" function int wvm_prot_events();
import "DPI-C" function int wvm_prot_limit_hits();
import "DPI-C" function int wvm_prot_restarts();
import "DPI-C" function int wvm_prot_log_count();
import "DPI-C" function int wvm_prot_log_overflow();
import "DPI-C" function int wvm_prot_log_entry(
  input int index,
  output int kind,
  output int phase,
  output int value,
  output int unsigned stamp
);

localparam int KindPhaseOc = 0;
localparam int KindTotalOc = 1;
localparam int KindOvp = 2;
localparam int KindUvp = 3;
localparam int KindOtp = 4;
localparam int KindUvlo = 5;
localparam int KindStage = 6;
localparam int KindSense = 7;
localparam int KindResidue = 8;
localparam int KindCal = 9;
localparam int KindLimit = 10;
localparam int ActShutdownCode = 1;
localparam int ActHiccupCode = 2;
localparam int ActLatchCode = 3;
localparam int StateRun = 0;
localparam int StateStop = 1;
localparam int StateWait = 2;
localparam int StateHold = 3;
localparam real ProtCodesPerAmp = 128.0;  // trimmed current, 1/16 I-ADC LSB per ampere

function automatic bit prot_is_test(input string name);
  string names[15];
  names = '{
      "top_prot_regs",
      "top_prot_actions",
      "top_prot_oc_positions",
      "top_prot_change",
      "top_prot_hiccup",
      "top_prot_ovp_priority",
      "top_prot_uvlo_cut",
      "top_prot_reset",
      "top_prot_log",
      "top_prot_warning",
      "top_prot_residue",
      "top_prot_cal",
      "top_prot_limit",
      "top_prot_none",
      "top_prot_positions"
  };
  foreach (names[k]) if (names[k] == name) return 1;
  return 0;
endfunction

// REGISTER SHADOW
// The monitor follows every completed write on the bus, so the model sees
// exactly the levels, actions and requests that the block took.
logic [31:0] pr_enable;
logic [31:0] pr_action;
logic [31:0] pr_hiccup;
logic [31:0] pr_volt;
logic [31:0] pr_volt_warn;
logic [31:0] pr_oc_total_warn;
logic [31:0] pr_temp_warn;
logic [31:0] pr_oc_phase;
logic [31:0] pr_oc_total;
logic [31:0] pr_temp;
logic [31:0] pr_uvlo;
logic [31:0] pr_stage;
logic [31:0] pr_oc_count;
bit pr_ctrl_enable;

function automatic void prot_shadow_reset();
  pr_enable = 32'h044;
  pr_action = 32'h3000;
  pr_hiccup = 32'h0003_00fa;
  pr_volt = 32'h0190_0280;
  pr_volt_warn = 32'h012c_01e0;
  pr_oc_total_warn = 32'h3ffff;
  pr_temp_warn = 32'hfff;
  pr_oc_phase = 32'h7fff_7fff;
  pr_oc_total = 32'h3ffff;
  pr_temp = 32'h0f00_0fff;
  pr_uvlo = 32'h084d_08ca;
  pr_stage = 32'h4;
  pr_oc_count = 32'h4;
  pr_ctrl_enable = 0;
endfunction

function automatic logic [31:0] strobed(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
  logic [31:0] value;
  for (int b = 0; b < 4; b++) value[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
  return value;
endfunction

// MONITOR
// The model takes every clock with the conditions as the protection note
// defines them at the unit's inputs. The fault pin must follow the model's
// state, and the pin invariants get the block, low and tri-state windows
// from it.
bit prot_model_on;
bit prot_trace = 0;  // +prot_trace prints every change of the fault pin and the model state
logic prot_fault_seen;
initial prot_trace = $test$plusargs("prot_trace");

// The model and the pin windows it sets run only in the protection tests, so
// the other tests keep the pin checks they were written against.
initial begin
  string name;
  prot_model_on = 0;
  if ($value$plusargs("test=%s", name)) prot_model_on = prot_is_test(name);
end
int prot_state;  // model state in the present clock
int prot_state_last;
int prot_fault_mismatch;  // clocks in a row the fault pin disagrees
int prot_fault_errors;
int prot_fault_checks;
int prot_alert_errors;
int prot_alert_mismatch;
bit prot_ovp_warn_held;
logic [NumPhases-1:0] prot_fresh;  // a sample taken since switching started counts
int prot_fresh_wait[NumPhases];
bit prot_total_fresh;
int prot_total_wait;
int prot_oc_run[NumPhases];  // samples in a row above the phase level before the latest
bit prot_oc_judge[NumPhases];  // the latest sample is judged at the end of this clock
bit prot_uvp_warn_held;
int prot_stop_entries;
int prot_run_returns;
int prot_safe_clocks;  // clocks in Wait or Hold
int prot_low_gone;  // clocks since the model dropped the low request
longint prot_stop_cycle;  // cycle of the latest entry to Stop
longint prot_run_cycle;  // cycle of the latest return to Run
int unsigned prot_stamp;
int unsigned prot_stamp_reads[2];  // monitor count in the wait states of TIMESTAMP reads
bit prot_ovp_held;
bit prot_uvp_held;
bit prot_otp_level;
bit prot_uvlo_level;
int prot_volt_last;

// expected results of log-window reads, taken in their wait state
logic [31:0] prot_read_expected;
logic [31:0] prot_read_mask;
bit prot_read_pending;
bit prot_read_checked;
int prot_log_reads;
int prot_log_read_errors;

function automatic logic [31:0] prot_log_word(input logic [11:0] address);
  int index;
  int kind;
  int phase;
  int value;
  int unsigned stamp;
  if (address == AddrIrqStatus) return {8'h0, 8'(wvm_prot_irq()), 16'h0};
  if (address == AddrProtWarning) return {27'h0, 5'(wvm_prot_warning_bits())};
  if (address == AddrProtAlert) return {31'h0, 1'(wvm_prot_alert())};
  if (address == AddrLogStatus)
    return {23'h0, 1'(wvm_prot_log_overflow()), 3'h0, 5'(wvm_prot_log_count())};
  if (address >= addr_log_entry(0) && address < addr_log_entry(LogEntries)) begin
    index = int'(address - addr_log_entry(0)) / 8;
    if (wvm_prot_log_entry(index, kind, phase, value, stamp) == 0) return 32'h0;
    if (address[2]) return stamp;
    return {16'(value), 8'h0, 1'b1, 3'(phase), 4'(kind)};
  end
  return 32'hx;
endfunction

always @(posedge clk) begin
  int conditions;
  int phase_oc;
  int values[12];
  int any_high;
  int clear;
  int log_clear;
  int alert_clear;
  int warning_clear;
  int irq_clear;
  int warnings;
  bit all_fresh;
  bit switching;
  bit enable_held;
  int oc_run_held[NumPhases];  // the counts in force in the clock that ends here
  // rst_n overrides the low request at once, before the core reset follows
  if (dut.core_rst_n !== 1'b1 || rst_n !== 1'b1) begin
    wvm_prot_reset();
    prot_shadow_reset();
    prot_stamp = 0;
    prot_ovp_held = 0;
    prot_uvp_held = 0;
    prot_ovp_warn_held = 0;
    prot_uvp_warn_held = 0;
    prot_alert_mismatch = 0;
    prot_otp_level = 0;
    prot_uvlo_level = 0;
    prot_volt_last = 0;
    prot_state = StateRun;
    prot_state_last = StateRun;
    prot_oc_run = '{default: 0};
    prot_oc_judge = '{default: 0};
    prot_fault_mismatch = 0;
    prot_read_pending = 0;
    prot_low_gone = 1000;
    inv.block_expected = 0;
    inv.low_expected = 0;
    inv.tri_expected = 0;
  end else if (prot_model_on) begin
    wvm_prot_config(int'(pr_enable), int'(pr_action), int'(pr_hiccup[15:0]),
                    int'(pr_hiccup[19:16]), int'(pr_stage[7:0]));
    clear = 0;
    log_clear = 0;
    alert_clear = 0;
    warning_clear = 0;
    irq_clear = 0;
    // CTRL.ENABLE acts as the register held it in the clock that ends here
    enable_held = pr_ctrl_enable;

    // requests that take effect on this edge
    if (psel && penable && pwrite && pready === 1'b1 && pslverr !== 1'b1) begin
      case (paddr & 12'hffc)
        AddrProtEnable: pr_enable = strobed(pr_enable, pwdata, pstrb) & 32'h7ff;
        AddrProtAction: pr_action = strobed(pr_action, pwdata, pstrb) & 32'h3ff3ff;
        AddrProtHiccup: pr_hiccup = strobed(pr_hiccup, pwdata, pstrb) & 32'hfffff;
        AddrProtVolt: pr_volt = strobed(pr_volt, pwdata, pstrb) & 32'h0fff_0fff;
        AddrProtVoltWarn: pr_volt_warn = strobed(pr_volt_warn, pwdata, pstrb) & 32'h0fff_0fff;
        AddrProtOcTotalWarn: pr_oc_total_warn = strobed(pr_oc_total_warn, pwdata, pstrb) & 32'h3ffff;
        AddrProtTempWarn: pr_temp_warn = strobed(pr_temp_warn, pwdata, pstrb) & 32'hfff;
        AddrProtOcPhase: pr_oc_phase = strobed(pr_oc_phase, pwdata, pstrb) & 32'h7fff_7fff;
        AddrProtOcTotal: pr_oc_total = strobed(pr_oc_total, pwdata, pstrb) & 32'h3ffff;
        AddrProtTemp: pr_temp = strobed(pr_temp, pwdata, pstrb) & 32'h0fff_0fff;
        AddrProtUvlo: pr_uvlo = strobed(pr_uvlo, pwdata, pstrb) & 32'h0fff_0fff;
        AddrProtStage: pr_stage = strobed(pr_stage, pwdata, pstrb) & 32'hff;
        AddrProtOcCount: pr_oc_count = strobed(pr_oc_count, pwdata, pstrb) & 32'hff;
        AddrProtClear: begin
          clear = int'(pstrb[0] && pwdata[0]);
          alert_clear = int'(pstrb[0] && pwdata[1]);
          warning_clear = int'(pstrb[0] && pwdata[2]);
        end
        AddrIrqStatus: if (pstrb[2]) irq_clear = int'(pwdata[23:16]);
        AddrLogClear: log_clear = int'(pstrb[0] && pwdata[0]);
        AddrCtrl: if (pstrb[0]) pr_ctrl_enable = pwdata[0];
        default: ;
      endcase
    end

    // log reads, checked against the model as it was in the wait state
    if (prot_read_pending && psel && penable && pready === 1'b1) begin
      prot_log_reads++;
      if (pslverr === 1'b1 || (prdata & prot_read_mask) !== prot_read_expected) begin
        prot_log_read_errors++;
        fail($sformatf("read of 0x%03h gives 0x%08h, model 0x%08h (pslverr %0d)", paddr, prdata,
                       prot_read_expected, pslverr));
      end
      prot_read_pending = 0;
    end
    if (psel && penable && pready !== 1'b1 && !pwrite && paddr == AddrTimestamp) begin
      prot_stamp_reads[1] = prot_stamp_reads[0];
      prot_stamp_reads[0] = prot_stamp;
    end
    if (psel && penable && pready !== 1'b1 && !pwrite && (paddr >= addr_log_entry(0) &&
        paddr <= AddrLogStatus || paddr == AddrIrqStatus || paddr == AddrProtWarning ||
        paddr == AddrProtAlert)) begin
      prot_read_expected = prot_log_word(paddr & 12'hffc);
      // IRQ_STATUS holds other units' bits beside bits 23 to 16
      prot_read_mask = paddr == AddrIrqStatus ? 32'h00ff_0000 : 32'hffff_ffff;
      prot_read_pending = 1;
    end

    // conditions of the clock that ends here
    switching = dut.ref_switching === 1'b1;
    if (dut.sense_comp_vtok.valid && dut.sense_comp_vtok.tag.sample_ok) begin
      prot_volt_last = int'(dut.sense_comp_vtok.volt);
      prot_ovp_held = wvm_prot_ovp(prot_volt_last, int'(dut.ref_comp_reference),
                                   int'(pr_volt[11:0])) != 0;
      prot_uvp_held = wvm_prot_uvp(prot_volt_last, int'(dut.ref_comp_reference),
                                   int'(pr_volt[27:16])) != 0;
      prot_ovp_warn_held = wvm_prot_ovp(prot_volt_last, int'(dut.ref_comp_reference),
                                        int'(pr_volt_warn[11:0])) != 0;
      prot_uvp_warn_held = wvm_prot_uvp(prot_volt_last, int'(dut.ref_comp_reference),
                                        int'(pr_volt_warn[27:16])) != 0;
    end
    if (!switching) begin
      prot_ovp_held = 0;
      prot_uvp_held = 0;
      prot_ovp_warn_held = 0;
      prot_uvp_warn_held = 0;
    end
    if (dut.ref_soft_start === 1'b1 || dut.ref_prot_ramp_down === 1'b1) begin
      prot_uvp_held = 0;
      prot_uvp_warn_held = 0;
    end
    prot_otp_level = wvm_prot_otp(int'(prot_otp_level), int'(dut.sense_temp), int'(pr_temp[11:0]),
                                  int'(pr_temp[27:16])) != 0;
    prot_uvlo_level = wvm_prot_uvlo(int'(prot_uvlo_level), int'(dut.sense_vin),
                                    int'(pr_uvlo[27:16]), int'(pr_uvlo[11:0])) != 0;
    // A current counts from two clocks after its first strobe since
    // switching started, the total from two clocks after every phase below
    // N has one.
    for (int n = 0; n < NumPhases; n++) begin
      if (prot_fresh_wait[n] > 0) begin
        prot_fresh_wait[n]--;
        if (prot_fresh_wait[n] == 0) prot_fresh[n] = 1;
      end
    end
    if (prot_total_wait > 0) begin
      prot_total_wait--;
      if (prot_total_wait == 0) prot_total_fresh = 1;
    end
    // The latest sample is judged in the clock after the next strobe of its
    // phase, one clock before the next sample is written. A stale sample
    // restarts the count. The judged sample is still the latest in that
    // clock, so the new count acts from the clock of the next sample.
    oc_run_held = prot_oc_run;
    for (int n = 0; n < NumPhases; n++) begin
      if (prot_oc_judge[n]) begin
        if (prot_fresh[n] && int'(dut.sense_phase_current[n]) > int'(pr_oc_phase[14:0]))
          prot_oc_run[n] = prot_oc_run[n] < 15 ? prot_oc_run[n] + 1 : 15;
        else prot_oc_run[n] = 0;
      end
      prot_oc_judge[n] = iadc_strobe === 1'b1 && iadc_valid === 1'b1 && int'(iadc_phase) == n;
    end
    if (iadc_strobe === 1'b1 && iadc_valid === 1'b1 && !prot_fresh[iadc_phase] &&
        prot_fresh_wait[iadc_phase] == 0)
      prot_fresh_wait[iadc_phase] = 2;
    if (!switching) begin
      prot_fresh = '0;
      prot_fresh_wait = '{default: 0};
      prot_total_fresh = 0;
      prot_total_wait = 0;
    end
    all_fresh = 1;
    for (int n = 0; n < NumPhases; n++) if (n < int'(dut.tb_count) && !prot_fresh[n]) all_fresh = 0;
    if (all_fresh && !prot_total_fresh && prot_total_wait == 0) prot_total_wait = 2;

    phase_oc = 0;
    warnings = 0;
    for (int n = 0; n < NumPhases; n++) begin
      values[n] = int'(dut.sense_phase_current[n]);
      if (switching && prot_fresh[n] && n < int'(dut.tb_count) &&
          values[n] > int'(pr_oc_phase[14:0]) &&
          oc_run_held[n] >= (pr_oc_count[7:4] == 0 ? 0 : int'(pr_oc_count[7:4]) - 1))
        phase_oc |= 1 << n;
      if (switching && prot_fresh[n] && n < int'(dut.tb_count) &&
          values[n] > int'(pr_oc_phase[30:16]))
        warnings |= 1;
    end
    if (switching && prot_total_fresh &&
        int'(dut.sense_total_current) > int'(pr_oc_total_warn[17:0]))
      warnings |= 2;
    if (prot_ovp_warn_held) warnings |= 4;
    if (prot_uvp_warn_held) warnings |= 8;
    if (int'(dut.sense_temp) > int'(pr_temp_warn[11:0])) warnings |= 16;
    values[8] = int'(dut.sense_total_current);
    values[9] = prot_volt_last;
    values[10] = int'(dut.sense_temp);
    values[11] = int'(dut.sense_vin);
    conditions = 0;
    if (switching && prot_total_fresh && values[8] > int'(pr_oc_total[17:0]))
      conditions |= 1 << KindTotalOc;
    if (prot_ovp_held) conditions |= 1 << KindOvp;
    if (prot_uvp_held) conditions |= 1 << KindUvp;
    if (prot_otp_level) conditions |= 1 << KindOtp;
    if (prot_uvlo_level) conditions |= 1 << KindUvlo;
    if (dut.status.sense_fault === 1'b1) conditions |= 1 << KindSense;
    if (dut.status.residue_error === 1'b1) conditions |= 1 << KindResidue;
    if (dut.cal_prot_fault === 1'b1) conditions |= 1 << KindCal;
    any_high = 0;
    for (int n = 0; n < NumPhases; n++) if (pwm[n] === 1'b1 && pwm_oe[n] === 1'b1) any_high = 1;

    // the fault pin shows the state of the clock that ends here
    prot_fault_checks++;
    if ((fault === 1'b1) != (prot_state != StateRun)) begin
      prot_fault_mismatch++;
      if (prot_fault_mismatch == 3) begin
        prot_fault_errors++;
        fail($sformatf("fault pin %b for three clocks while the model is in state %0d", fault,
                       prot_state));
      end
    end else begin
      prot_fault_mismatch = 0;
    end

    // alert_n shows the alert of the clock that ends here
    if ((alert_n === 1'b0) != (wvm_prot_alert() != 0)) begin
      prot_alert_mismatch++;
      if (prot_alert_mismatch == 3) begin
        prot_alert_errors++;
        fail($sformatf("alert_n %b for three clocks while the model's alert is %0d", alert_n,
                       wvm_prot_alert()));
      end
    end else begin
      prot_alert_mismatch = 0;
    end

    if (prot_trace && (fault !== prot_fault_seen || prot_state != prot_state_last))
      $display("TRACE %0t stamp %0d fault %b model state %0d reasons %0b high %0d", $time,
               prot_stamp, fault, prot_state, wvm_prot_reasons(), any_high);
    prot_fault_seen = fault;
    prot_state_last = prot_state;
    wvm_prot_side(warnings, alert_clear, warning_clear, irq_clear);
    // The limit event that completes the count is the clock of the condition.
    wvm_prot_limit_edge(int'(dut.bal_prot_limit), int'(dut.tb_period_start === 1'b1),
                        int'(switching), int'(pr_oc_count[3:0]));
    prot_state = wvm_prot_clock(int'(~stage_fault_n), conditions, phase_oc,
                                wvm_prot_limit_condition(), values, any_high, prot_stamp,
                                int'(power_good === 1'b1), clear, int'(!enable_held), log_clear);
    prot_stamp++;
    if (prot_state == StateStop && prot_state_last == StateRun) begin
      prot_stop_entries++;
      prot_stop_cycle = cycles;
      inv.stop_edge = inv.prot_edge;
      inv.min_on = power.min_on;
    end
    if (prot_state == StateRun && prot_state_last != StateRun) begin
      prot_run_returns++;
      prot_run_cycle = cycles;
    end
    if (prot_state == StateWait || prot_state == StateHold) prot_safe_clocks++;
    else prot_safe_clocks = 0;

    // Every phase is off once Wait or Hold is entered, and tri-stated after
    // its minimum off time, so the tri-state check starts a few clocks in.
    inv.block_expected = prot_state_last == StateWait || prot_state_last == StateHold;
    inv.low_expected = inv.block_expected && wvm_prot_ovp_low() != 0 && prot_safe_clocks > 2;
    if (wvm_prot_ovp_low() != 0) prot_low_gone = 0;
    else if (prot_low_gone < 1000) prot_low_gone++;
    inv.tri_expected = inv.block_expected && prot_safe_clocks > 2 + int'(staged.min_off) &&
        prot_low_gone > 4;
  end
end


// STIMULUS
task automatic prot_set_vin(input real volts);
  vin_volts = volts;
  power.wvp_set_vin(volts);
endtask

// A stage-fault pin changes between clock edges, because it is asynchronous.
task automatic prot_pin(input int phase, input bit low);
  @(posedge clk);
  #(4000);
  stage_fault_n[phase] = !low;
endtask

// Sources, actions, hiccup wait and retry limit in one go
task automatic prot_setup(input int enable, input int action, input int wait_units,
                          input int retry);
  reg_write(AddrProtEnable, 32'(enable));
  reg_write(AddrProtAction, 32'(action));
  reg_write(AddrProtHiccup, prot_hiccup_word(.retry(retry), .wait_value(wait_units)));
endtask

function automatic int action_word(input int kind, input int action);
  return ProtActionReset & ~(3 << prot_action_shift(kind)) | (action << prot_action_shift(kind));
endfunction

task automatic prot_wait_state(input int state, input int limit, input string what);
  int waited;
  waited = 0;
  while (prot_state != state && waited < limit) begin
    ticks(1);
    waited++;
  end
  expect_true(prot_state == state, $sformatf("%s: model state %0d, not %0d after %0d clocks", what,
                                             prot_state, state, limit));
endtask

task automatic prot_wait_fault(input int limit, input string what);
  int waited;
  waited = 0;
  while (fault !== 1'b1 && waited < limit) begin
    ticks(1);
    waited++;
  end
  expect_true(fault === 1'b1, $sformatf("%s: no fault within %0d clocks", what, limit));
endtask

// PROT_STATUS and the log against the model
task automatic prot_compare_status(input string where);
  logic [31:0] value;
  int expected_state;
  int reasons;
  ticks(4);
  reg_read(AddrProtStatus, value);
  expected_state = prot_state;
  reasons = wvm_prot_reasons();
  checks++;
  if (int'(value[1:0]) != expected_state || value[5] != reasons[0] || value[6] != reasons[1] ||
      value[7] != reasons[2] || int'(value[11:8]) != wvm_prot_retries() ||
      value[2] != (wvm_prot_ovp_low() != 0))
    fail($sformatf("%s: PROT_STATUS 0x%08h, model state %0d reasons %0b retries %0d ovp_low %0d",
                   where, value, expected_state, reasons, wvm_prot_retries(), wvm_prot_ovp_low()));
  if (expected_state != StateRun) begin
    checks++;
    if (int'(value[22:16]) != (wvm_prot_first() & 8'h7f))
      fail($sformatf("%s: first fault kind %0d phase %0d, model 0x%02h", where, value[19:16],
                     value[22:20], wvm_prot_first()));
  end
endtask

// Every held entry and the status word, read through the log monitor
task automatic prot_read_log();
  logic [31:0] value;
  logic [31:0] stamp;
  int count;
  reg_read(AddrLogStatus, value);
  count = int'(value[4:0]);
  for (int i = 0; i <= count && i < 16; i++) begin
    reg_read(addr_log_entry(i), value);
    reg_read(addr_log_stamp(i), stamp);
    if (i < count)
      $display("INFO log %0d: kind %0d phase %0d value %0d stamp %0d", i, value[3:0], value[6:4],
               $signed(value[31:16]), stamp);
  end
endtask

task automatic prot_clear();
  reg_write(AddrProtClear, prot_clear_word(.clear(1)));
endtask

// Start with the rail up, the model following from the reset
task automatic prot_start(input int count, input int period);
  start_case(count, period, 12.0, 25600, 0);
  inv.min_on = int'(staged.min_on);
endtask

task automatic prot_expect_restart(input int limit, input string what);
  int waited;
  waited = 0;
  while (power_good !== 1'b1 && waited < limit) begin
    ticks(16);
    waited += 16;
  end
  expect_true(power_good === 1'b1, $sformatf("%s: no power good %0d clocks after the release", what,
                                             waited));
endtask

// An open-loop command holds the output far from the reference, so power
// good never comes back. The restart shows as pulses of every active phase.
task automatic prot_expect_pulses(input int count, input int limit, input string what);
  int rises[NumPhases];
  int waited;
  bit all_pulsed;
  foreach (rises[n]) rises[n] = power.pulse_rises[n];
  waited = 0;
  all_pulsed = 0;
  while (!all_pulsed && waited < limit) begin
    ticks(16);
    waited += 16;
    all_pulsed = 1;
    for (int n = 0; n < count; n++) if (power.pulse_rises[n] < rises[n] + 2) all_pulsed = 0;
  end
  expect_true(all_pulsed, $sformatf("%s: not every phase pulsed twice within %0d clocks of the release",
                                    what, limit));
endtask

// A subcycle start, or a failure once a period has passed without one
task automatic prot_wait_sub_start(input string what);
  int waited;
  waited = 0;
  while (dut.tb_sub_start !== 1'b1 && waited < 512) begin
    ticks(1);
    waited++;
  end
  expect_true(dut.tb_sub_start === 1'b1, $sformatf("%s: no subcycle start in %0d clocks", what,
                                                   waited));
endtask

// Summary of the monitor, at the end of every protection test
task automatic prot_summary();
  $display("INFO protection: %0d stops, %0d returns to Run, %0d model events, %0d register reads, %0d pin cuts, %0d pin checks",
           prot_stop_entries, prot_run_returns, wvm_prot_events(), prot_log_reads, inv.prot_cuts,
           inv.prot_checks);
  expect_true(prot_fault_checks > 0, "fault pin never compared");
  expect_true(prot_log_reads > 0, "no log or interrupt read compared with the model");
endtask

// SOURCES
// Each source is raised by the plant, the ADCs or the pins, and removed
// again, so the restart after the release runs on a healthy regulator.
task automatic prot_raise(input int kind, input bit on);
  int waited;
  case (kind)
    KindPhaseOc: adc.i_extra_amps[1] = on ? 40.0 : 0.0;
    KindTotalOc: begin
      adc.i_extra_amps[0] = on ? 25.0 : 0.0;
      adc.i_extra_amps[1] = on ? 25.0 : 0.0;
    end
    KindOvp: power.wvp_set_short(0, int'(on));
    KindUvp: power.wvp_set_load(on ? 200.0 : 4.0);
    KindOtp: adc.temperature_code = on ? 3000 : 1100;
    KindUvlo: prot_set_vin(on ? 8.0 : 12.0);
    KindStage: stage_fault_n[3] = !on;
    // The fault stops switching and with it the V requests, so the misses end
    // once the fault pin is up, and a miss still armed is taken back.
    KindSense: begin
      if (on) begin
        repeat (int'(staged.v_miss_limit) + 2) begin
          if (fault !== 1'b1) begin
            adc.fault_next = FaultMissing;
            waited = 0;
            while (vadc_req !== 1'b1 && fault !== 1'b1 && waited < 4096) begin
              ticks(1);
              waited++;
            end
            ticks(2);
          end
        end
        adc.fault_next = 0;
      end
    end
    // A full open-loop command keeps the residue that the chain built when
    // it formed, because the chain then delivers exactly the command. Each
    // overshoot event forces every phase off, and the chain that forms again
    // after it adds as much once more, past the bound of four periods.
    KindResidue: begin
      if (on) begin
        force_command(40000);
        write_banks_and_apply();
        nlt_setup(1);
      end
    end
    // The replica ring stops toggling, and a clean block clears the fault
    // once it runs again.
    KindCal: power.ring_stuck = on;
    // Every current sample of phase 1 lies above the balance limit, so each
    // period has a limit event of that phase.
    KindLimit: begin
      if (on) begin
        reg_write(AddrBalLimit, 32'(int'(30.0 * ProtCodesPerAmp)));
        reg_write(AddrBalCtrl, bal_ctrl_word(.limit_enable(1)));
        apply_and_wait();
      end
      adc.i_extra_amps[1] = on ? 40.0 : 0.0;
    end
    default: fail($sformatf("no stimulus for kind %0d", kind));
  endcase
endtask

// Levels that the sources above cross and a healthy regulator never does
task automatic prot_levels();
  reg_write(AddrProtVolt, prot_volt_word(.uvp(60), .ovp(100)));  // UVP 30 mV, OVP 50 mV
  reg_write(AddrProtOcPhase, prot_oc_phase_word(.warn(15'h7fff),
                                                .fault(int'(30.0 * ProtCodesPerAmp))));
  reg_write(AddrProtOcTotal, 32'(int'(40.0 * ProtCodesPerAmp)));
  reg_write(AddrProtTemp, prot_temp_word(.release_value(1500), .fault(2000)));
  reg_write(AddrProtUvlo, prot_uvlo_word(.fall(2125), .rise(2250)));
  reg_write(AddrSlowAvg, 32'h2);
  staged.slow_avg_log2 = 4'd2;
endtask

// TESTS

// Every protection and log register at reset, then each writable field
// read back and each read-only one refused
task automatic prot_test_regs();
  reg_entry_t entries[$];
  logic [31:0] value;
  logic [31:0] pattern;
  logic [31:0] first_stamp;
  bit error;
  logic [11:0] unmapped[$];
  setup_plant(12.0, 0.8);
  reset_block();
  entries.push_back('{AddrProtEnable, ProtEnableReset, 32'h7ff, 0});
  entries.push_back('{AddrProtAction, ProtActionReset, 32'h3ff3ff, 0});
  entries.push_back('{AddrProtHiccup, ProtHiccupReset, 32'hfffff, 0});
  entries.push_back('{AddrProtVolt, ProtVoltReset, 32'h0fff_0fff, 0});
  entries.push_back('{AddrProtVoltWarn, ProtVoltWarnReset, 32'h0fff_0fff, 0});
  entries.push_back('{AddrProtOcPhase, ProtOcPhaseReset, 32'h7fff_7fff, 0});
  entries.push_back('{AddrProtOcTotal, ProtOcTotalReset, 32'h3ffff, 0});
  entries.push_back('{AddrProtOcTotalWarn, ProtOcTotalWarnReset, 32'h3ffff, 0});
  entries.push_back('{AddrProtOcCount, ProtOcCountReset, 32'hff, 0});
  entries.push_back('{AddrProtTemp, ProtTempReset, 32'h0fff_0fff, 0});
  entries.push_back('{AddrProtTempWarn, ProtTempWarnReset, 32'hfff, 0});
  entries.push_back('{AddrProtUvlo, ProtUvloReset, 32'h0fff_0fff, 0});
  entries.push_back('{AddrProtStage, ProtStageReset, 32'hff, 0});
  entries.push_back('{AddrProtClear, ProtClearReset, 32'h0, 0});
  entries.push_back('{AddrProtStatus, ProtStatusReset, 32'h0, 1});
  entries.push_back('{AddrProtActive, 32'h0, 32'h0, 1});
  entries.push_back('{AddrProtWarning, ProtWarningReset, 32'h0, 1});
  entries.push_back('{AddrProtAlert, ProtAlertReset, 32'h0, 1});
  entries.push_back('{AddrProtStagePins, ProtStagePinsReset, 32'h0, 1});
  for (int i = 0; i < 16; i++) begin
    entries.push_back('{addr_log_entry(i), LogEntryReset, 32'h0, 1});
    entries.push_back('{addr_log_stamp(i), LogEntryReset, 32'h0, 1});
  end
  entries.push_back('{AddrLogStatus, LogStatusReset, 32'h0, 1});
  entries.push_back('{AddrLogClear, LogClearReset, 32'h0, 0});

  foreach (entries[k]) begin
    // UVLO's condition is present until the first Vin average
    if (entries[k].address == AddrProtActive) entries[k].reset = 32'(prot_uvlo_level) << KindUvlo;
    apb.read(entries[k].address, value, error);
    checks++;
    if (error || value != entries[k].reset)
      fail($sformatf("reset value of 0x%03h reads 0x%08h (err %0d), expected 0x%08h",
                     entries[k].address, value, error, entries[k].reset));
  end

  // TIMESTAMP counts clocks, as the monitor does from the core reset
  apb.read(AddrTimestamp, first_stamp, error);
  apb.read(AddrTimestamp, value, error);
  checks++;
  if (error || value - first_stamp != 32'(prot_stamp_reads[0] - prot_stamp_reads[1]))
    fail($sformatf("TIMESTAMP reads %0d then %0d, %0d clocks apart", first_stamp, value,
                   prot_stamp_reads[0] - prot_stamp_reads[1]));
  $display("INFO TIMESTAMP read %0d in the clock the monitor counts as %0d", first_stamp,
           prot_stamp_reads[1]);
  apb.write(AddrTimestamp, 32'h0, error);
  expect_true(error, "write to TIMESTAMP completed");

  foreach (entries[k]) begin
    if (entries[k].read_only) begin
      apb.write(entries[k].address, 32'hffff_ffff, error);
      checks++;
      if (!error) fail($sformatf("write to read-only 0x%03h completed", entries[k].address));
    end else if (entries[k].writable != 0) begin
      // the sources stay off while the levels take random values
      pattern = $urandom & entries[k].writable;
      if (entries[k].address == AddrProtEnable) pattern = 32'h0;
      apb.write(entries[k].address, pattern, error);
      apb.read(entries[k].address, value, error);
      checks++;
      if (error || value != pattern)
        fail($sformatf("0x%03h reads 0x%08h after writing 0x%08h", entries[k].address, value,
                       pattern));
      // Only sources that cannot trip while stopped are enabled, because the
      // Vin average is zero until its first sample and the unit faults are
      // not modelled.
      pattern = entries[k].writable;
      if (entries[k].address == AddrProtEnable) pattern = 32'h05f;
      apb.write(entries[k].address, 32'hffff_ffff & (pattern | ~entries[k].writable), error);
      apb.read(entries[k].address, value, error);
      checks++;
      if (error || value != pattern)
        fail($sformatf("0x%03h reads 0x%08h after writing ones, expected 0x%08h",
                       entries[k].address, value, pattern));
      apb.write(entries[k].address, entries[k].reset, error);
    end else begin
      apb.write(entries[k].address, 32'h0000_0007, error);
      apb.read(entries[k].address, value, error);
      checks++;
      if (error || value != 0)
        fail($sformatf("W1S register 0x%03h reads 0x%08h (err %0d)", entries[k].address, value,
                       error));
    end
  end
  expect_true(fault === 1'b0 && alert_n === 1'b1, "fault or alert after the register walk");

  unmapped = '{12'h838, 12'h83c, 12'h854, 12'h8fc, 12'h98c, 12'h9fc};
  foreach (unmapped[k]) begin
    apb.read(unmapped[k], value, error);
    checks++;
    if (!error || value != 0)
      fail($sformatf("read of unmapped 0x%03h: err %0d data 0x%08h", unmapped[k], error, value));
    apb.write(unmapped[k], 32'hffff_ffff, error);
    checks++;
    if (!error) fail($sformatf("write to unmapped 0x%03h completed", unmapped[k]));
  end

  // A stage-fault pin at reset: deglitch 4 and Latch, so fault rises with
  // the regulator stopped, and clears through PROT_CLEAR once the pin is high
  prot_pin(5, 1);
  prot_wait_fault(40, "stage pin at reset settings");
  reg_read(AddrProtStagePins, value);
  expect_true(value == 32'h20, $sformatf("PROT_STAGE_PINS reads 0x%02h", value));
  prot_compare_status("stage pin at reset settings");
  prot_pin(5, 0);
  ticks(10);
  prot_clear();
  ticks(10);
  expect_true(fault === 1'b0, "fault still high after the clear");
  reg_read(AddrProtAlert, value);
  expect_true(value == 32'h1 && alert_n === 1'b0, "PROT_ALERT not set by the fault");
  reg_write(AddrProtClear, prot_clear_word(.alert(1)));
  ticks(2);
  expect_true(alert_n === 1'b1, "alert_n still low after PROT_CLEAR.ALERT");
  reg_read(AddrIrqStatus, value);
  expect_true(value[IrqProtFaultShift] && value[IrqProtHoldShift], $sformatf(
              "IRQ_STATUS 0x%08h after a latched stage fault", value));
  prot_read_log();

  // the regulator then starts at the reset settings of protection
  prot_start(2, 64);
  ticks(64 * 64);
  expect_true(fault === 1'b0 && alert_n === 1'b1, "fault or alert in regulation");
  prot_summary();
endtask

// One source with one action: the fault, the held state, the release and
// the restart
task automatic prot_action_case(input int kind, input int action);
  string where;
  int wait_units;
  int polls;
  logic [31:0] value;
  where = $sformatf("kind %0d action %0d", kind, action);
  wait_units = 8;
  prot_start(2, 64);
  prot_levels();
  power.wvp_set_load(4.0);
  prot_setup(ProtEnableReset | (1 << kind), action_word(kind, action), wait_units, 3);
  ticks(2000);
  prot_raise(kind, 1);
  prot_wait_fault(kind == KindOtp || kind == KindUvlo ? 4000 : 2000, where);
  if (kind == KindOvp) begin
    // The short stays long enough for the output to be held low. The level
    // then goes back to reset for the soft start from the present output.
    ticks(20);
    reg_write(AddrProtVolt, prot_volt_word(.uvp(60), .ovp(640)));
  end
  if (kind != KindSense) prot_raise(kind, 0);
  prot_wait_state(kind == KindUvlo ? StateRun : (action == ActHiccupCode ? StateRun : StateHold),
                  action == ActHiccupCode ? wait_units * 256 + 4000 : 6000, where);
  prot_compare_status(where);
  if (kind == KindSense) begin
    // sticky until rst_n, so the release raises it again at once
    if (action != ActHiccupCode) begin
      prot_clear();
      ticks(20);
      expect_true(fault === 1'b1, $sformatf("%s: released with the sense fault set", where));
    end
  end else if (kind != KindUvlo) begin
    // A condition still present at the release raises a new event at once,
    // and the OTP average takes a few slow samples to fall below RELEASE.
    polls = 0;
    do begin
      reg_read(AddrProtActive, value);
      polls++;
    end while (value[kind] && polls < 200);
    expect_true(!value[kind], $sformatf("%s: PROT_ACTIVE 0x%03h before the release", where, value));
    if (action == ActShutdownCode && kind % 2 == 0) begin
      write_ctrl(1'b0, 1'b0);
      ticks(10);
      write_ctrl(1'b1, 1'b0);
    end else if (action == ActShutdownCode) begin
      ticks(1000);
      expect_true(fault === 1'b1, $sformatf("%s: shutdown released on its own", where));
      prot_clear();
    end else if (action == ActLatchCode) begin
      ticks(1000);
      expect_true(fault === 1'b1, $sformatf("%s: latch released on its own", where));
      prot_clear();
    end
    prot_wait_state(StateRun, 200, where);
    prot_expect_restart(40000, where);
  end else begin
    prot_expect_restart(40000, where);
  end
  prot_read_log();
endtask

task automatic prot_test_actions();
  int kinds[7];
  int kind;
  int action;
  // single case from the command line
  if ($value$plusargs("prot_kind=%d", kind) && $value$plusargs("prot_action=%d", action)) begin
    prot_action_case(kind, action);
    prot_summary();
    return;
  end
  kinds = '{KindPhaseOc, KindTotalOc, KindOvp, KindUvp, KindOtp, KindStage, KindSense};
  foreach (kinds[k]) begin
    for (int action = ActShutdownCode; action <= ActLatchCode; action++)
      prot_action_case(kinds[k], action);
  end
  prot_action_case(KindUvlo, 0);
  prot_summary();
endtask

// Residue error, calibration fault and current limit with each action. The
// residue error is sticky until rst_n, so every release raises it again.
task automatic prot_source_case(input int kind, input int action);
  string where;
  int wait_units;
  int count;
  int period;
  int waited;
  logic [31:0] value;
  where = $sformatf("kind %0d action %0d", kind, action);
  count = kind == KindResidue ? 8 : 2;
  // Pulses of 17 ticks at P = 256 always hold the current sample's blanking
  // windows, so the limit sees a sample in every period.
  period = kind == KindLimit ? 256 : 64;
  // The hiccup wait outlasts the clean calibration block that clears the fault.
  wait_units = kind == KindCal ? 160 : 8;
  prot_start(count, period);
  power.wvp_set_load(4.0);
  // A block of one cycle of the shortest windows, about 9,000 clocks, so the
  // fault clears soon after the ring runs again (16 cycles at reset).
  if (kind == KindCal) reg_write(AddrCalWindow, cal_window_word(.window(8)));
  reg_write(AddrIrqStatus, 32'hffff_ffff);
  prot_setup((1 << KindStage) | (1 << kind), action_word(kind, action), wait_units, 3);
  ticks(2000);
  expect_true(fault === 1'b0 && alert_n === 1'b1, {where, ": fault or alert before the source"});

  if (kind == KindLimit) begin
    // limit events in fewer periods in a row than PROT_OC_COUNT
    prot_raise(kind, 1);
    ticks(2 * period + 20);
    prot_raise(kind, 0);
    ticks(20 * period);
    expect_true(wvm_prot_events() == 0 && fault === 1'b0,
                {where, ": limit events in three periods raised a fault"});
  end

  prot_raise(kind, 1);
  waited = 0;
  while (wvm_prot_events() == 0 && waited < 60000) begin
    ticks(1);
    waited++;
  end
  expect_true(wvm_prot_events() > 0, $sformatf("%s: no event in %0d clocks", where, waited));
  if (kind == KindResidue) begin
    reg_read(AddrStatus, value);
    expect_true(value[5] && sb.residue_errors > 0, $sformatf(
                "%s: STATUS 0x%08h, %0d plans of the model at the bound", where, value,
                sb.residue_errors));
  end
  if (kind == KindCal) begin
    reg_read(AddrCalStatus, value);
    expect_true(value[1] && value[2], $sformatf("%s: CAL_STATUS 0x%08h", where, value));
  end
  ticks(20);
  if (action == 0) begin
    ticks(4000);
    expect_true(fault === 1'b0 && alert_n === 1'b0 && wvm_prot_events() == 1,
                $sformatf("%s: fault %b alert_n %b after a report-only source, %0d events", where,
                          fault, alert_n, wvm_prot_events()));
    if (kind != KindResidue) prot_raise(kind, 0);
  end else if (kind == KindResidue) begin
    if (action == ActHiccupCode) begin
      // every restart meets the error again until the retry limit latches
      prot_wait_state(StateHold, 4 * (wait_units * 256 + 2000), where);
      expect_true(wvm_prot_limit_hits() == 1, {where, ": no retry limit"});
    end else begin
      prot_wait_state(StateHold, 2000, where);
      if (action == ActShutdownCode) begin
        write_ctrl(1'b0, 1'b0);
        ticks(10);
        write_ctrl(1'b1, 1'b0);
      end else begin
        prot_clear();
      end
      ticks(20);
      expect_true(fault === 1'b1, {where, ": released with the residue error set"});
    end
  end else begin
    prot_raise(kind, 0);
    if (kind == KindCal) begin
      waited = 0;
      while (dut.cal_prot_fault === 1'b1 && waited < 60000) begin
        ticks(64);
        waited += 64;
      end
      expect_true(dut.cal_prot_fault === 1'b0, {where, ": no clean block after the ring restarted"});
      $display("INFO %s: calibration fault clear %0d clocks after the ring restarted", where, waited);
    end
    if (action == ActHiccupCode) begin
      prot_wait_state(StateRun, 2 * wait_units * 256 + 4000, where);
    end else begin
      prot_wait_state(StateHold, 2000, where);
      ticks(1000);
      expect_true(fault === 1'b1, {where, ": released on its own"});
      if (action == ActShutdownCode) begin
        write_ctrl(1'b0, 1'b0);
        ticks(10);
        write_ctrl(1'b1, 1'b0);
      end else begin
        prot_clear();
      end
      prot_wait_state(StateRun, 200, where);
    end
    // After a long wait the output has drained to 0 V, and the soft start
    // then waits out its rest check and ramps the whole way (about 45,000
    // clocks at the slowest slew).
    prot_expect_restart(80000, where);
  end
  prot_compare_status(where);
  reg_read(AddrIrqStatus, value);
  expect_true(value[16], $sformatf("%s: IRQ_STATUS 0x%08h without PROT_FAULT", where, value));
  if (kind == KindLimit)
    expect_true(value[14], $sformatf("%s: IRQ_STATUS 0x%08h without BAL_LIMIT", where, value));
  if (kind == KindCal)
    expect_true(value[9], $sformatf("%s: IRQ_STATUS 0x%08h without CAL_RING_STOP", where, value));
  prot_read_log();

  // rst_n clears the sticky residue error
  if (kind == KindResidue) begin
    reset_block();
    reg_read(AddrStatus, value);
    expect_true(!value[5] && fault === 1'b0, $sformatf("%s: STATUS 0x%08h, fault %b after rst_n",
                                                       where, value, fault));
  end
endtask

// Phase overcurrent with PROT_OC_COUNT.SAMPLES of 3: two samples in a row
// above the level are no fault, three are.
task automatic prot_oc_samples_case();
  prot_start(2, 256);
  power.wvp_set_load(4.0);
  prot_levels();
  reg_write(AddrProtOcCount, prot_oc_count_word(.samples(3), .limit(4)));
  prot_setup((1 << KindStage) | (1 << KindPhaseOc), action_word(KindPhaseOc, ActLatchCode), 8, 3);
  ticks(2000);
  prot_raise(KindPhaseOc, 1);
  ticks(256 + 40);
  prot_raise(KindPhaseOc, 0);
  ticks(10 * 256);
  expect_true(wvm_prot_events() == 0 && fault === 1'b0,
              "two samples above the phase level with SAMPLES 3 raised a fault");
  prot_raise(KindPhaseOc, 1);
  prot_wait_fault(6 * 256, "three samples above the phase level with SAMPLES 3");
  prot_raise(KindPhaseOc, 0);
  prot_wait_state(StateHold, 2000, "phase overcurrent with SAMPLES 3");
  prot_compare_status("phase overcurrent with SAMPLES 3");
  prot_clear();
  prot_wait_state(StateRun, 200, "phase overcurrent with SAMPLES 3");
  prot_expect_restart(40000, "phase overcurrent with SAMPLES 3");
  prot_read_log();
endtask

task automatic prot_test_source(input int kind);
  int action;
  if ($value$plusargs("prot_action=%d", action)) begin
    prot_source_case(kind, action);
  end else begin
    for (int a = 0; a <= ActLatchCode; a++) prot_source_case(kind, a);
  end
  if (kind == KindLimit) prot_oc_samples_case();
  prot_summary();
endtask

// Overcurrent and a stage pin inside a subcycle, with the phases at each
// chain position: the newest Mod pulse, a chained pulse, and a phase on for
// the full subcycle. The pin monitors check every pulse's minimum on time
// and the end of every pulse cut.
task automatic prot_test_oc_positions();
  int commands[3];
  int events;
  int offsets[2];
  int sublen;
  min_on_ticks = 6;
  commands = '{9 * 512 + 300, 16 * 512 + 200, 33 * 512 + 100};  // N = 4, P = 64, S = 16 ticks
  offsets = '{1, 8};
  sublen = 16;
  foreach (commands[c]) begin
    prot_start(4, 64);
    prot_levels();
    // The restart of the 33-tick command from a stop starts every phase at
    // zero current, which puts its first samples near 31 A, so the phase
    // level sits at 45 A here and the injected current clears it.
    reg_write(AddrProtOcPhase, prot_oc_phase_word(.warn(15'h7fff),
                                                  .fault(int'(45.0 * ProtCodesPerAmp))));
    force_command(commands[c]);
    write_banks_and_apply();
    // The step to the open-loop output rings on the output filter with
    // phase currents well above the 30 A level, so protection is enabled
    // once the ringing has died down. The command is far above the rail's,
    // so OVP stays off.
    ticks(40000);
    prot_setup((1 << KindStage) | (1 << KindPhaseOc), action_word(KindPhaseOc, ActLatchCode), 8, 3);
    foreach (offsets[k]) begin
      ticks(40 * 64);

      // phase overcurrent, raised a few ticks into a subcycle
      events = wvm_prot_events();
      prot_wait_sub_start("overcurrent in a subcycle");
      ticks(offsets[k]);
      adc.i_extra_amps[k % 4] = 60.0;
      prot_wait_fault(400, $sformatf("command %0d offset %0d", commands[c], offsets[k]));
      adc.i_extra_amps[k % 4] = 0.0;
      prot_wait_state(StateHold, 400, "overcurrent");
      prot_clear();
      prot_wait_state(StateRun, 100, "overcurrent clear");
      prot_expect_pulses(4, 2000, "overcurrent");
      expect_true(fault === 1'b0 && wvm_prot_events() == events + 1,
                  $sformatf("overcurrent: fault %b, %0d events after the restart", fault,
                             wvm_prot_events() - events));
      ticks(40 * 64);

      // stage pin low so that the fault lands the given ticks into a subcycle
      prot_wait_sub_start("stage pin in a subcycle");
      ticks(offsets[k] + sublen - 7);
      stage_fault_n[k % 4] = 0;
      prot_wait_fault(40, "stage pin in a subcycle");
      stage_fault_n[k % 4] = 1;
      prot_wait_state(StateHold, 400, "stage pin");
      prot_clear();
      prot_wait_state(StateRun, 100, "stage pin clear");
      prot_expect_pulses(4, 2000, "stage pin");
      expect_true(fault === 1'b0 && wvm_prot_events() == events + 2,
                  $sformatf("stage pin: fault %b, %0d events after the restart", fault,
                             wvm_prot_events() - events));
    end
    prot_read_log();
  end
  min_on_ticks = 3;
  expect_true(inv.prot_cuts > 0, "no pulse was cut by a fault");
  prot_summary();
endtask

// A fault during a phase-count change and during a transient event
task automatic prot_test_change();
  int waited;
  bit enable_stop;
  enable_stop = $test$plusargs("prot_enable_stop");
  prot_start(2, 64);
  phase_thresholds();
  reg_write(AddrPhTiming, ph_timing_word(.filter_shift(2), .dwell(4), .min_count(1)));
  reg_write(AddrPhCtrl, ph_ctrl_word(.auto(1)));
  power.monitor_period = 0;
  prot_setup(ProtEnableReset, ProtActionReset, 8, 3);
  for (int step = 0; step < 3; step++) begin
    power.wvp_set_load(20.0 + 20.0 * step);
    waited = 0;
    while (dut.phase_count == dut.tb_count && waited < 20000) begin
      ticks(1);
      waited++;
    end
    expect_true(dut.phase_count != dut.tb_count, $sformatf("no N change at step %0d", step));
    if (enable_stop) begin
      // the same stop through CTRL.ENABLE, to tell protection from the stop itself
      write_ctrl(1'b0, 1'b0);
      ticks(12);
      write_ctrl(1'b1, 1'b0);
    end else begin
      stage_fault_n[step] = 0;
      prot_wait_fault(40, "stage pin at an N change");
      stage_fault_n[step] = 1;
      prot_wait_state(StateHold, 400, "stage pin at an N change");
      prot_compare_status("N change");
      prot_clear();
      prot_wait_state(StateRun, 100, "N change clear");
    end
    prot_expect_restart(80000, "N change");
  end
  reg_write(AddrPhCtrl, 32'h0);
  power.monitor_period = 1;

  // transient event: the pin falls on the first clock of force-on
  prot_start(4, 64);
  nlt_setup(1);
  power.wvp_set_load(4.0);
  ticks(20000);
  for (int step = 0; step < 2; step++) begin
    power.wvp_set_load(60.0);
    waited = 0;
    while (dut.nlt_force_on !== 1'b1 && waited < 20000) begin
      ticks(1);
      waited++;
    end
    expect_true(dut.nlt_force_on === 1'b1, "no force-on after the load step");
    stage_fault_n[2 + step] = 0;
    prot_wait_fault(40, "stage pin in a transient event");
    stage_fault_n[2 + step] = 1;
    prot_wait_state(StateHold, 400, "stage pin in a transient event");
    power.wvp_set_load(4.0);
    prot_clear();
    prot_wait_state(StateRun, 100, "transient clear");
    prot_expect_restart(80000, "transient");
    ticks(20000);
  end
  prot_read_log();
  prot_summary();
endtask

// A stage fault that persists: every restart meets it again, and the fault
// after the last retry latches
task automatic prot_test_hiccup();
  logic [31:0] value;
  int wait_units;
  int retry;
  longint stop_at;
  longint run_at;
  int restarts_seen;
  wait_units = 4;
  retry = 3;
  prot_start(2, 64);
  reg_write(AddrIrqStatus, 32'hffff_ffff);
  prot_setup(ProtEnableReset, action_word(KindStage, ActHiccupCode), wait_units, retry);
  ticks(2000);
  stage_fault_n[1] = 0;
  restarts_seen = 0;
  for (int r = 0; r <= retry; r++) begin
    prot_wait_fault(400, $sformatf("hiccup %0d", r));
    stop_at = cycles;
    if (r < retry) begin
      while (fault === 1'b1 && cycles - stop_at < wait_units * 256 + 200) ticks(1);
      run_at = cycles;
      expect_true(fault === 1'b0, $sformatf("no restart after hiccup %0d", r));
      if (fault === 1'b0) restarts_seen++;
      // Stop lasts until the pulses end, then the wait runs its full count
      measure("hiccup_fault_clocks", $sformatf("retry %0d wait %0d", r, wait_units * 256),
              real'(run_at - stop_at), real'(wait_units * 256 + 40),
              run_at - stop_at >= wait_units * 256 && run_at - stop_at <= wait_units * 256 + 40);
    end
  end
  prot_wait_state(StateHold, 400, "retry limit");
  ticks(wait_units * 256 + 500);
  expect_true(fault === 1'b1, "fault released after the retry limit");
  expect_true(wvm_prot_limit_hits() == 1, "model saw no retry limit");
  expect_true(restarts_seen == retry, $sformatf("%0d restarts, retry limit %0d", restarts_seen,
                                                retry));
  prot_compare_status("retry limit");
  reg_read(AddrIrqStatus, value);
  expect_true(value[19] && value[23] && value[18], $sformatf(
              "IRQ_STATUS 0x%08h after the retry limit", value));
  stage_fault_n[1] = 1;
  ticks(20);
  prot_clear();
  prot_wait_state(StateRun, 100, "clear after the retry limit");
  prot_expect_restart(60000, "retry limit");
  prot_compare_status("after the retry limit");

  // a fault now and then: the retry count clears once power good has held
  for (int r = 0; r < retry + 2; r++) begin
    ticks(wait_units * 256 + 3000);
    prot_pin(1, 1);
    prot_wait_fault(40, "occasional hiccup");
    prot_pin(1, 0);
    prot_wait_state(StateRun, wait_units * 256 + 400, "occasional hiccup");
    prot_expect_restart(60000, "occasional hiccup");
  end
  expect_true(wvm_prot_limit_hits() == 1, "an occasional fault reached the retry limit");
  prot_read_log();
  prot_summary();
endtask

localparam int OvpDecayClocks = 57600;  // 0.9 ms, three L/R of the circulating current

// OVP on a shorted stage, then UVLO, that stage's fault pin and an output
// pulled below the UVP level. The outputs stay low until OVP is cleared.
task automatic prot_test_ovp_priority();
  logic [31:0] value;
  int low_clocks;
  int held_clocks;
  bit holding;
  prot_start(2, 64);
  prot_levels();
  prot_setup((1 << KindOvp) | (1 << KindUvp) | (1 << KindUvlo) | (1 << KindStage),
             action_word(KindUvp, ActLatchCode) | (ActLatchCode << prot_action_shift(KindOvp)),
             8, 3);
  ticks(3000);
  power.wvp_set_short(0, 1);
  prot_wait_fault(4000, "OVP on a shorted stage");
  prot_wait_state(StateHold, 400, "OVP");
  expect_true(wvm_prot_ovp_low() != 0, "model did not hold the outputs low");
  low_clocks = 0;
  held_clocks = 0;
  holding = 1;
  fork
    begin
      prot_set_vin(8.0);
      ticks(3000);
      stage_fault_n[0] = 0;
      ticks(200);
      power.wvp_set_short(0, 0);
      power.wvp_set_load(300.0);
      ticks(4000);

      // Phase 0 was driven from the bus for about 50 us, and its current
      // now circulates through the low sides and decays only with their L/R
      // (about 0.3 ms). Software keeps the latch for three of those, because
      // a release tri-states the phases and the body diodes would hand the
      // whole current to the output.
      ticks(OvpDecayClocks);
      holding = 0;
    end
    begin
      while (holding) begin
        @(posedge clk);
        held_clocks++;
        if (pwm_oe == '1 && stage_en == '1 && pwm == '0) low_clocks++;
      end
    end
  join
  expect_true(low_clocks == held_clocks, $sformatf("outputs low in %0d of %0d clocks after OVP",
                                                   low_clocks, held_clocks));
  $display("INFO phase 0 carries %0.1f A at the release of OVP", power.phase_current[0]);
  reg_read(AddrProtStatus, value);
  expect_true(value[2] && value[4], $sformatf("PROT_STATUS 0x%08h under OVP and UVLO", value));
  prot_compare_status("OVP then UVLO, pin and UVP");
  power.wvp_set_load(4.0);
  stage_fault_n[0] = 1;
  ticks(20);

  // clearing the latch leaves UVLO alone, so the outputs tri-state
  prot_clear();
  ticks(20);
  expect_true(fault === 1'b1, "released under UVLO");
  expect_true(pwm_oe == '0 && pwm == '0, $sformatf("outputs after OVP cleared under UVLO: oe %b",
                                                   pwm_oe));
  prot_compare_status("OVP cleared under UVLO");

  // The output collapsed under the load, so the restart is a full soft start
  // and OVP goes back to its reset level for it.
  reg_write(AddrProtVolt, ProtVoltReset);
  prot_set_vin(12.0);
  prot_wait_state(StateRun, 4000, "UVLO release");
  prot_expect_restart(80000, "UVLO release");
  prot_read_log();
  prot_summary();
endtask

// UVLO arriving at each tick of a subcycle, so at N = 8 also one tick into
// a pulse. Only the ADC sees Vin fall. The Vin strobe is held and let go a
// chosen number of ticks after a subcycle start, with an average of one
// sample, so the stop lands at a known tick.
task automatic prot_uvlo_cut_case(input int count, input int period, input int offset);
  longint rise_at;
  int waited;
  string where;
  where = $sformatf("n=%0d p=%0d release %0d ticks after a subcycle start", count, period, offset);
  prot_start(count, period);
  reg_write(AddrSlowAvg, 32'h0);
  staged.slow_avg_log2 = 4'd0;
  prot_setup((1 << KindOvp) | (1 << KindUvlo) | (1 << KindStage), ProtActionReset, 8, 3);
  ticks(2000);
  adc.s_hold = 1;
  vin_volts = 7.0;
  waited = 0;
  while (!(adc.s_due_used && !adc.s_due_channel) && waited < 400) begin
    ticks(1);
    waited++;
  end
  expect_true(adc.s_due_used && !adc.s_due_channel, $sformatf("%s: no Vin request to hold", where));
  prot_wait_sub_start(where);
  ticks(offset);
  @(negedge clk);
  adc.s_hold = 0;
  prot_wait_state(StateStop, 200, where);
  rise_at = -1;
  for (int n = 0; n < count; n++) if (inv.prot_rise[n] > rise_at) rise_at = inv.prot_rise[n];
  $display("INFO %s: stop %0d clocks after the latest on edge", where, inv.prot_edge - rise_at);
  prot_wait_state(StateHold, 400, where);
  ticks(200);
  vin_volts = 12.0;
  prot_wait_state(StateRun, 4000, $sformatf("%s, release", where));
  prot_expect_restart(80000, where);
  prot_read_log();
endtask

task automatic prot_test_uvlo_cut();
  real shortest;
  power.clear_measurements();
  for (int k = 0; k < 8; k++) prot_uvlo_cut_case(8, 64, k);
  for (int k = 0; k < 32; k += 5) prot_uvlo_cut_case(2, 64, k);
  expect_true(inv.prot_cuts > 0, "no pulse was cut by UVLO");
  shortest = 1.0e9;
  for (int n = 0; n < NumPhases; n++)
    if (power.min_pulse_ticks[n] < shortest) shortest = power.min_pulse_ticks[n];
  measure("shortest_pulse_ticks", $sformatf("%0d pulses cut by UVLO", inv.prot_cuts), shortest,
          real'(staged.min_on), shortest >= real'(staged.min_on) - 0.01);
  prot_summary();
endtask

// rst_n with a fault latched and the pin still low, then with a fault
// sequence in progress
task automatic prot_test_reset();
  logic [31:0] value;
  prot_start(2, 64);
  ticks(2000);
  stage_fault_n[2] = 0;
  prot_wait_state(StateHold, 400, "latched stage fault");
  rst_n = 0;
  ticks(80);
  expect_true(fault === 1'b0 && alert_n === 1'b1, "fault or alert high in reset");
  expect_true(pwm_oe == '0 && pwm == '0, "outputs not off in reset");
  #1;
  rst_n = 1;
  ticks(3);
  ctrl_enable = 0;
  reg_read(AddrLogStatus, value);
  expect_true(value[4:0] <= 1, $sformatf("LOG_STATUS 0x%08h after rst_n", value));
  prot_wait_state(StateHold, 400, "pin still low after rst_n");
  prot_compare_status("pin still low after rst_n");
  stage_fault_n[2] = 1;
  ticks(20);
  prot_clear();
  prot_wait_state(StateRun, 100, "clear after rst_n");
  reg_write(AddrLogClear, log_clear_word(.clear(1)));
  stage_case(2, 64, 25600, 0);
  bring_up(80000);

  // rst_n one tick after a stop that cuts a young pulse
  min_on_ticks = 8;
  prot_start(1, 256);
  ticks(3000);
  while (!(pwm[0] === 1'b1 && pwm_oe[0] === 1'b1)) ticks(1);
  prot_pin(0, 1);
  prot_wait_state(StateStop, 40, "stop before rst_n");
  ticks(1);
  rst_n = 0;
  ticks(80);
  #1;
  rst_n = 1;
  prot_pin(0, 0);
  ticks(4);
  ctrl_enable = 0;
  stage_case(1, 256, 25600, 0);
  bring_up(80000);
  prot_compare_status("after rst_n in a stop");
  min_on_ticks = 3;
  prot_read_log();
  prot_summary();
endtask

// Report-only stage faults fill the log and overflow it. Log reads are swept
// across the edge that writes an entry.
task automatic prot_test_log();
  logic [31:0] value;
  bit error;
  prot_start(2, 64);
  reg_write(AddrIrqStatus, 32'hffff_ffff);
  prot_setup(ProtEnableReset, action_word(KindStage, 0), 8, 3);
  for (int k = 0; k < 18; k++) begin
    stage_fault_n[k % 8] = 0;
    if (k % 5 == 4) stage_fault_n[(k + 3) % 8] = 0;
    ticks(6 + k % 3);
    stage_fault_n = '1;
    ticks(30 + 7 * k);
  end
  ticks(20);
  expect_true(fault === 1'b0, "report-only faults stopped the regulator");
  expect_true(power_good === 1'b1, "power good lost under report-only faults");
  prot_read_log();
  reg_read(AddrLogStatus, value);
  expect_true(value == 32'h110, $sformatf("LOG_STATUS 0x%08h after 18 faults", value));
  reg_read(AddrIrqStatus, value);
  expect_true(value[22] && value[16], $sformatf("IRQ_STATUS 0x%08h after the overflow", value));

  // clear, then a read of the next entry started on each clock around its write
  reg_write(AddrLogClear, log_clear_word(.clear(1)));
  prot_read_log();
  for (int offset = 0; offset < 8; offset++) begin
    @(posedge clk);
    #(4000);
    stage_fault_n[6] = 0;
    // pin low before edge e: the entry is written on edge e + D + 4
    ticks(offset);
    apb.read(addr_log_entry(offset), value, error);
    apb.read(AddrLogStatus, value, error);
    stage_fault_n[6] = 1;
    ticks(40);
  end

  // a clear on the clock of a new entry keeps the new entry
  for (int offset = 0; offset < 6; offset++) begin
    @(posedge clk);
    #(4000);
    stage_fault_n[7] = 0;
    ticks(offset);
    apb.write(AddrLogClear, log_clear_word(.clear(1)), error);
    ticks(10);
    prot_read_log();
    stage_fault_n[7] = 1;
    ticks(40);
  end
  prot_summary();
endtask

// Warnings raise alert_n and never stop switching. Software clears alert_n.
task automatic prot_test_warning();
  logic [31:0] value;
  int pulses_before;
  prot_start(2, 64);
  // The soft start waits for the output to rest, so the loop is still
  // settling at power good, and the voltage warnings below are 30 mV.
  ticks(20000);
  reg_write(AddrIrqStatus, 32'hffff_ffff);
  // phase and total OC, OVP, UVP, OTP with None
  prot_setup((1 << KindPhaseOc) | (1 << KindTotalOc) | (1 << KindOvp) | (1 << KindUvp) |
             (1 << KindOtp) | (1 << KindStage), 32'h0, 8, 3);
  reg_write(AddrProtOcPhase, prot_oc_phase_word(.warn(int'(20.0 * ProtCodesPerAmp)),
                                                .fault(15'h7fff)));
  reg_write(AddrProtOcTotalWarn, 32'(int'(30.0 * ProtCodesPerAmp)));
  reg_write(AddrProtTempWarn, 32'd2000);
  reg_write(AddrProtVoltWarn, prot_volt_warn_word(.uvp(60), .ovp(60)));
  ticks(2000);
  expect_true(alert_n === 1'b1, "alert_n low before any warning");

  // phase overcurrent warning
  adc.i_extra_amps[1] = 25.0;
  ticks(400);
  expect_true(alert_n === 1'b0, "no alert from the phase overcurrent warning");
  reg_read(AddrProtWarning, value);
  expect_true(value[ProtWarningPhaseOcShift], $sformatf("PROT_WARNING 0x%02h after a phase warning",
                                                       value));
  power.clear_measurements();
  ticks(40 * 64);
  expect_true(power.pulse_rises[0] >= 39 && fault === 1'b0 && power_good === 1'b1,
              "switching stopped by a warning");
  adc.i_extra_amps[1] = 0.0;

  // software clears the alert, which stays clear while nothing new rises
  reg_write(AddrProtClear, prot_clear_word(.warning(1), .alert(1)));
  ticks(4);
  expect_true(alert_n === 1'b1, "alert_n low after PROT_CLEAR.ALERT");
  reg_read(AddrProtWarning, value);
  expect_true(value == 0, $sformatf("PROT_WARNING 0x%02h after PROT_CLEAR.WARNING", value));

  // total overcurrent and temperature warnings
  adc.i_extra_amps[0] = 18.0;
  adc.i_extra_amps[1] = 18.0;
  adc.temperature_code = 2500;
  ticks(2000);
  expect_true(alert_n === 1'b0, "no alert from the total and temperature warnings");
  reg_read(AddrProtWarning, value);
  expect_true(value[ProtWarningTotalOcShift] && value[ProtWarningOtpShift], $sformatf(
              "PROT_WARNING 0x%02h", value));
  expect_true(fault === 1'b0 && power_good === 1'b1, "stopped by a warning");
  adc.i_extra_amps[0] = 0.0;
  adc.i_extra_amps[1] = 0.0;
  adc.temperature_code = 1100;
  reg_read(AddrIrqStatus, value);
  expect_true(value[IrqProtWarningShift], $sformatf("IRQ_STATUS 0x%08h after warnings", value));
  ticks(1000);
  reg_write(AddrProtClear, prot_clear_word(.warning(1), .alert(1)));
  ticks(4);
  expect_true(alert_n === 1'b1, "alert_n low after the second clear");

  // a report-only fault asserts alert_n too
  prot_pin(4, 1);
  ticks(40);
  prot_pin(4, 0);
  expect_true(alert_n === 1'b0 && fault === 1'b0, "report-only fault: no alert or a stop");
  reg_write(AddrProtClear, prot_clear_word(.alert(1)));
  ticks(4);
  expect_true(alert_n === 1'b1, "alert_n low after clearing a report-only fault");
  prot_read_log();
  prot_summary();
endtask

// REPORT-ONLY FAULTS
// Each source is raised with the action None. The event is logged and
// reported on alert_n and IRQ_STATUS, and switching goes on.
task automatic prot_none_case(input int kind);
  string where;
  int events;
  int waited;
  int log_before;
  logic [31:0] value;
  where = $sformatf("kind %0d action None", kind);
  prot_start(2, 64);
  prot_levels();
  power.wvp_set_load(4.0);
  reg_write(AddrIrqStatus, 32'hffff_ffff);
  prot_setup(ProtEnableReset | (1 << kind), action_word(kind, 0), 8, 3);
  ticks(2000);
  expect_true(fault === 1'b0 && alert_n === 1'b1, {where, ": fault or alert before the source"});
  reg_read(AddrLogStatus, value);
  log_before = int'(value[4:0]);

  events = wvm_prot_events();
  prot_raise(kind, 1);
  waited = 0;
  while (wvm_prot_events() == events && waited < 8000) begin
    ticks(1);
    waited++;
  end
  expect_true(wvm_prot_events() > events, $sformatf("%s: no event in %0d clocks", where, waited));

  // reported, not acted on
  prot_expect_pulses(2, 2000, where);
  expect_true(fault === 1'b0 && alert_n === 1'b0 && prot_state == StateRun, $sformatf(
              "%s: fault %b alert_n %b model state %0d after the event", where, fault, alert_n,
              prot_state));
  prot_compare_status(where);
  reg_read(AddrIrqStatus, value);
  expect_true(value[16], $sformatf("%s: IRQ_STATUS 0x%08h without PROT_FAULT", where, value));
  reg_read(AddrLogStatus, value);
  expect_true(int'(value[4:0]) > log_before, $sformatf("%s: LOG_STATUS 0x%08h, %0d entries before",
                                                       where, value, log_before));
  if (kind != KindSense) prot_raise(kind, 0);
  ticks(2000);
  expect_true(fault === 1'b0, {where, ": fault after the source went away"});
  prot_read_log();
endtask

task automatic prot_test_none();
  int kinds[5];
  kinds = '{KindPhaseOc, KindTotalOc, KindUvp, KindOtp, KindSense};
  foreach (kinds[k]) prot_none_case(kinds[k]);
  prot_summary();
endtask

// CHAIN POSITIONS
// A stage pin lands a few ticks into a subcycle while a chained Mod pulse
// is high. At N = 4, P = 64 and 26.6 ticks the newest phase is On for the
// whole subcycle and the one before it carries a chained Mod pulse of 10.6
// ticks.
task automatic prot_chain_fault();
  int offsets[2];
  int events;
  int high_at_fault;
  int high_after;
  offsets = '{4, 6};
  prot_start(4, 64);
  force_command(26 * 512 + 300);
  write_banks_and_apply();
  ticks(40000);
  foreach (offsets[k]) begin
    events = wvm_prot_events();
    prot_wait_sub_start("stage pin in a chained subcycle");
    ticks(offsets[k] + 16 - 7);
    stage_fault_n[k % 4] = 0;
    prot_wait_fault(40, $sformatf("stage pin at offset %0d", offsets[k]));
    high_at_fault = $countones(pwm & pwm_oe);
    stage_fault_n[k % 4] = 1;
    ticks(3);
    high_after = $countones(pwm & pwm_oe);
    $display("INFO chained fault offset %0d: %0d phases high at the fault, %0d three clocks later",
             offsets[k], high_at_fault, high_after);
    expect_true(high_at_fault == 2, $sformatf(
                "offset %0d: %0d phases high at the fault, not the On and the chained Mod phase",
                offsets[k], high_at_fault));
    expect_true(high_after == 0, $sformatf("offset %0d: %0d phases high three clocks after the fault",
                                           offsets[k], high_after));
    prot_wait_state(StateHold, 400, "chained stage pin");
    prot_clear();
    prot_wait_state(StateRun, 100, "chained stage pin clear");
    prot_expect_pulses(4, 2000, "chained stage pin");
    expect_true(fault === 1'b0 && wvm_prot_events() == events + 1, $sformatf(
                "chained stage pin: fault %b, %0d events", fault, wvm_prot_events() - events));
    ticks(40 * 64);
  end
  prot_read_log();
endtask

// Limit cuts that reach a phase while its plan is On for the whole
// subcycle. At N = 8, P = 256 and 40 ticks the newest phase is On for 32
// ticks and chained for 8, and its sample near tick 20 is decided well
// inside the On subcycle.
bit cut_watch = 0;
int cut_full_on;  // cuts of a high phase planned On
int cut_end_worst;  // clocks from such a cut to the pin going low
longint cut_cycle[NumPhases];

always @(posedge clk) begin
  for (int n = 0; n < NumPhases; n++) begin
    if (cut_watch && dut.bal_dpwm_cut[n] === 1'b1 && pwm[n] === 1'b1 && pwm_oe[n] === 1'b1 &&
        dut.dpwm_sense_active[n].state == PhOn && dut.tb_sub_start !== 1'b1) begin
      cut_full_on++;
      cut_cycle[n] = cycles;
    end
    if (cut_cycle[n] >= 0 && pwm[n] !== 1'b1) begin
      if (int'(cycles - cut_cycle[n]) > cut_end_worst) cut_end_worst = int'(cycles - cut_cycle[n]);
      cut_cycle[n] = -1;
    end
  end
end

task automatic prot_cut_full_on();
  prot_start(8, 256);
  force_command(40 * 512);
  write_banks_and_apply();
  ticks(20 * 256);
  invariants_on();
  cut_full_on = 0;
  cut_end_worst = 0;
  foreach (cut_cycle[n]) cut_cycle[n] = -1;
  prot_raise(KindLimit, 1);
  cut_watch = 1;
  ticks(40 * 256);
  cut_watch = 0;
  prot_raise(KindLimit, 0);
  ticks(8 * 256);
  $display("INFO limit cuts on a phase planned On: %0d, pin low at most %0d clocks after the cut",
           cut_full_on, cut_end_worst);
  expect_true(cut_full_on > 0, "no limit cut reached a phase planned On");
  expect_true(cut_end_worst <= 3, $sformatf(
              "a cut phase planned On stayed high %0d clocks after its cut", cut_end_worst));
  expect_true(fault === 1'b0, "a limit cut stopped switching with the limit fault off");
  invariants_report("limit cut on a full subcycle");
  inv.enable = 0;
endtask

// EVENTS ENDED BY THEIR RELEASE LEVEL
// With MAX at its largest the undershoot of a 4 A to 60 A step and the
// overshoot of the step back end on a sample inside the release level.
int force_ends[2];  // force-on, force-off events ended
int force_longest[2];
int force_clocks;
bit force_level_last[2];

always @(posedge clk) begin
  bit level[2];
  level[0] = dut.nlt_force_on === 1'b1;
  level[1] = dut.nlt_force_off === 1'b1;
  for (int d = 0; d < 2; d++) begin
    if (force_level_last[d] && !level[d]) begin
      force_ends[d]++;
      if (force_clocks > force_longest[d]) force_longest[d] = force_clocks;
    end
  end
  force_clocks = (level[0] || level[1]) ? force_clocks + 1 : 0;
  force_level_last = level;
end

task automatic prot_force_release();
  localparam int MaxClocks = 4095;
  logic [31:0] events_before[2];
  logic [31:0] events_after[2];
  prot_start(4, 64);
  power.wvp_set_load(4.0);
  ticks(20000);
  nlt_config(40, 40, 10, MaxClocks, 4095);
  invariants_on();
  nlt_clear();
  nlt_releases = 0;
  nlt_release_step_max = 0;
  nlt_event_step_max = 0;
  force_ends = '{0, 0};
  force_longest = '{0, 0};
  nlt_watch = 1;
  reg_read(AddrNltUnderEvents, events_before[0]);
  reg_read(AddrNltOverEvents, events_before[1]);

  power.wvp_ramp_load(60.0, 1.0);
  ticks(8000);
  power.wvp_ramp_load(4.0, 1.0);
  ticks(8000);
  nlt_watch = 0;

  reg_read(AddrNltUnderEvents, events_after[0]);
  reg_read(AddrNltOverEvents, events_after[1]);
  $display("INFO release: %0d undershoot and %0d overshoot events, longest %0d and %0d clocks, u step at release %0d, in events %0d",
           events_after[0][15:0] - events_before[0][15:0], events_after[1][15:0] - events_before[1][15:0], force_longest[0],
           force_longest[1], nlt_release_step_max, nlt_event_step_max);
  expect_true(force_ends[0] > 0 && force_ends[0] == int'(events_after[0][15:0] - events_before[0][15:0]),
              $sformatf("%0d force-on ends for %0d undershoot events", force_ends[0],
                        events_after[0][15:0] - events_before[0][15:0]));
  expect_true(force_ends[1] > 0 && force_ends[1] == int'(events_after[1][15:0] - events_before[1][15:0]),
              $sformatf("%0d force-off ends for %0d overshoot events", force_ends[1],
                        events_after[1][15:0] - events_before[1][15:0]));
  expect_true(force_longest[0] < MaxClocks && force_longest[1] < MaxClocks, $sformatf(
              "an event ran %0d and %0d clocks, to its MAX", force_longest[0], force_longest[1]));
  expect_true(fault === 1'b0, "switching stopped by the events");
  expect_true(nlt_releases > 0, "no token released after an event");
  measure("u_step_at_release_lsb", "n=4 released by level", real'(nlt_release_step_max),
          real'(nlt_event_step_max), nlt_release_step_max <= nlt_event_step_max);
  expect_true(nlt_rises_under_force_off == 0, $sformatf("%0d on edges under force-off",
                                                        nlt_rises_under_force_off));
  invariants_report("events ended by release");
  inv.enable = 0;
endtask

task automatic prot_test_positions();
  prot_chain_fault();
  prot_cut_full_on();
  prot_force_release();
  prot_summary();
endtask

// TEST PROCESSES
initial begin
  wait (started);
  if (test_name == "top_prot_regs") begin
    prot_test_regs();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_actions") begin
    prot_test_actions();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_oc_positions") begin
    prot_test_oc_positions();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_change") begin
    prot_test_change();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_hiccup") begin
    prot_test_hiccup();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_ovp_priority") begin
    prot_test_ovp_priority();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_uvlo_cut") begin
    prot_test_uvlo_cut();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_reset") begin
    prot_test_reset();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_log") begin
    prot_test_log();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_warning") begin
    prot_test_warning();
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_residue") begin
    prot_test_source(KindResidue);
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_cal") begin
    prot_test_source(KindCal);
    finish_test();
  end
end

initial begin
  wait (started);
  if (test_name == "top_prot_limit") begin
    prot_test_source(KindLimit);
    finish_test();
  end
end
