// V, current and slow-channel ADC models of the top-level testbench.
module wv_tb_adc
  import wv_pkg::*;
(
    input  logic              clk,
    input  real               vout,
    input  real               phase_current   [NumPhases],
    input  real               vin,
    // V ADC
    input  logic              vadc_req,
    output logic              vadc_strobe,
    output logic              vadc_valid,
    output logic [ VAdcW-1:0] vadc_data,
    // I ADC
    input  logic              iadc_req,
    input  logic [PhaseW-1:0] iadc_req_phase,
    output logic              iadc_strobe,
    output logic              iadc_valid,
    output logic [PhaseW-1:0] iadc_phase,
    output logic [ IAdcW-1:0] iadc_data,
    // slow ADC
    input  logic              sadc_req,
    input  logic              sadc_req_channel,
    output logic              sadc_strobe,
    output logic              sadc_valid,
    output logic              sadc_channel,
    output logic [ SAdcW-1:0] sadc_data
);

  timeunit 1ps; timeprecision 1ps;

  localparam int Slots = 64;
  localparam real VoltsPerLsb = 0.5e-3;
  localparam real VinVoltsPerLsb = 4.0e-3;

  // strobe faults
  localparam int FaultNone = 0;
  localparam int FaultLate = 1;
  localparam int FaultMissing = 2;
  localparam int FaultDoubled = 3;
  localparam int FaultInvalid = 4;

  // SETTINGS
  int v_latency = 3;  // clocks from the request edge to the strobe edge
  int v_late_extra = 7;  // a late strobe comes this much after the time-out
  int v_timeout = 6;  // programmed V_TIMEOUT, for the expected pairing
  int v_latency_setting = 6;  // programmed V_LATENCY, 0 and 7 act as 6
  int fault_next = FaultNone;  // one-shot fault on the next request
  int fault_rate = 0;  // random faults per 1024 requests
  int i_latency = 4;
  real amps_per_lsb = 0.125;
  int i_offset_codes = 64;
  real i_gain_error[NumPhases];  // per-phase gain of the current channel, 1.0 nominal
  real i_offset_error[NumPhases];  // per-phase offset in codes, added to i_offset_codes
  int temperature_code = 1100;
  real i_extra_amps[NumPhases];  // sensed on top of the plant current, an overcurrent at the stage
  bit s_hold = 1'b0;  // a due Vin strobe waits while this is set
  int v_code_fixed = -1;  // every V sample reads this code when not negative
  int v_code_shift = 0;  // added to every fixed V sample
  int v_code_shift_next = 0;  // added to the next fixed V sample only
  int i_code_fixed[NumPhases];  // every sample of the phase reads this code when not negative
  int s_strobes;  // slow strobes given, Vin and temperature

  int requests;
  int faults_injected;

  // SCHEDULED STROBES
  longint now_tick;
  longint v_due[Slots];
  bit v_due_valid[Slots];
  int v_due_data[Slots];
  bit v_due_used[Slots];
  longint i_due[Slots];
  int i_due_phase[Slots];
  int i_due_data[Slots];
  bit i_due_used[Slots];
  longint s_due;
  bit s_due_used;
  bit s_due_channel;
  int s_due_data;

  bit v_req_seen;
  bit i_req_seen;
  int i_req_phase_seen;
  bit s_req_seen;
  bit s_req_channel_seen;

  initial begin
    now_tick = 0;
    requests = 0;
    faults_injected = 0;
    s_due_used = 0;
    s_strobes = 0;
    for (int k = 0; k < Slots; k++) begin
      v_due_used[k] = 0;
      i_due_used[k] = 0;
    end
    for (int n = 0; n < NumPhases; n++) begin
      i_gain_error[n]   = 1.0;
      i_offset_error[n] = 0.0;
      i_extra_amps[n]   = 0.0;
      i_code_fixed[n]   = -1;
    end
    vadc_strobe = 0;
    vadc_valid = 0;
    vadc_data = '0;
    iadc_strobe = 0;
    iadc_valid = 0;
    iadc_phase = '0;
    iadc_data = '0;
    sadc_strobe = 0;
    sadc_valid = 0;
    sadc_channel = 0;
    sadc_data = '0;
  end

  function automatic int v_code(input real volts);
    int code;
    code = int'($floor(volts / VoltsPerLsb + 0.5));
    if (code < 0) code = 0;
    if (code > 4095) code = 4095;
    return code;
  endfunction

  // Current channel transfer before rounding, in codes
  function automatic real i_code_exact(input int phase, input real amps);
    return amps * i_gain_error[phase] / amps_per_lsb + real'(i_offset_codes) + i_offset_error[phase];
  endfunction

  // Ticks from the request to its time-out, less the one of a latency of one
  function automatic int late_after();
    int setting;
    setting = (v_latency_setting == 0 || v_latency_setting == 7) ? 6 : v_latency_setting;
    return setting + v_timeout - 1;
  endfunction

  // A strobe that would share its clock with another moves one clock later.
  function automatic void v_schedule(input longint due, input bit valid, input int data);
    longint when;
    bit busy;
    when = due;
    do begin
      busy = 0;
      for (int k = 0; k < Slots; k++) if (v_due_used[k] && v_due[k] == when) busy = 1;
      if (busy) when++;
    end while (busy);
    for (int k = 0; k < Slots; k++) begin
      if (!v_due_used[k]) begin
        v_due_used[k] = 1;
        v_due[k] = when;
        v_due_valid[k] = valid;
        v_due_data[k] = data;
        return;
      end
    end
    $display("ERROR %0t adc: V strobe table full", $time);
  endfunction

  // Requests are sampled on the rising edge and the plant value is read half
  // a clock later, once the plant has stepped to this edge.
  always @(posedge clk) begin
    v_req_seen <= vadc_req === 1'b1;
    i_req_seen <= iadc_req === 1'b1;
    i_req_phase_seen <= int'(iadc_req_phase);
    s_req_seen <= sadc_req === 1'b1;
    s_req_channel_seen <= sadc_req_channel;
  end

  always @(negedge clk) begin
    int fault;
    int code;
    now_tick++;

    // V requests
    if (v_req_seen) begin
      code = v_code(vout);
      if (v_code_fixed >= 0) begin
        code = v_code_fixed + v_code_shift + v_code_shift_next;
        v_code_shift_next = 0;
      end
      fault = fault_next;
      fault_next = FaultNone;
      if (fault == FaultNone && fault_rate > 0 && ($urandom % 1024) < fault_rate) begin
        fault = 1 + int'($urandom % 4);
      end
      if (fault != FaultNone) faults_injected++;
      requests++;
      // A latency of one puts the strobe in the clock after the request.
      case (fault)
        FaultLate: v_schedule(now_tick + longint'(late_after() + v_late_extra), 1, code);
        FaultMissing: ;
        FaultDoubled: begin
          v_schedule(now_tick + longint'(v_latency - 1), 1, code);
          v_schedule(now_tick + longint'(v_latency), 1, code);
        end
        FaultInvalid: v_schedule(now_tick + longint'(v_latency - 1), 0, code);
        default: v_schedule(now_tick + longint'(v_latency - 1), 1, code);
      endcase
    end

    // I requests
    if (i_req_seen) begin
      real amps;
      int  slot;
      amps = phase_current[i_req_phase_seen] + i_extra_amps[i_req_phase_seen];
      code = int'($floor(i_code_exact(i_req_phase_seen, amps) + 0.5));
      if (i_code_fixed[i_req_phase_seen] >= 0) code = i_code_fixed[i_req_phase_seen];
      if (code < 0) code = 0;
      if (code > 1023) code = 1023;
      slot = -1;
      for (int k = 0; k < Slots; k++) begin
        if (!i_due_used[k] && slot < 0) slot = k;
      end
      if (slot < 0) begin
        $display("ERROR %0t adc: I strobe table full", $time);
      end else begin
        i_due_used[slot] = 1;
        i_due[slot] = now_tick + longint'(i_latency - 1);
        i_due_phase[slot] = i_req_phase_seen;
        i_due_data[slot] = code;
      end
    end

    // slow requests
    if (s_req_seen) begin
      s_due_used = 1;
      s_due = now_tick + 3;
      s_due_channel = s_req_channel_seen;
      if (s_req_channel_seen) s_due_data = temperature_code;
      else s_due_data = int'($floor(vin / VinVoltsPerLsb + 0.5));
    end
  end

  // Strobes are driven after the falling edge so the block samples them on
  // the next rising edge, which is the due edge.
  always @(negedge clk) begin
    bit v_any;
    bit i_any;
    #1;
    v_any = 0;
    vadc_strobe <= 0;
    vadc_valid  <= 0;
    for (int k = 0; k < Slots; k++) begin
      if (v_due_used[k] && v_due[k] == now_tick) begin
        if (v_any) $display("ERROR %0t adc: two V strobes due on one clock", $time);
        v_any = 1;
        v_due_used[k] = 0;
        vadc_strobe <= 1;
        vadc_valid  <= v_due_valid[k];
        vadc_data   <= VAdcW'(v_due_data[k]);
      end
    end
    i_any = 0;
    iadc_strobe <= 0;
    iadc_valid  <= 0;
    for (int k = 0; k < Slots; k++) begin
      if (i_due_used[k] && i_due[k] == now_tick && !i_any) begin
        i_any = 1;
        i_due_used[k] = 0;
        iadc_strobe <= 1;
        iadc_valid  <= 1;
        iadc_phase  <= PhaseW'(i_due_phase[k]);
        iadc_data   <= IAdcW'(i_due_data[k]);
      end
    end
    sadc_strobe <= 0;
    sadc_valid  <= 0;
    if (s_due_used && s_due <= now_tick && !(s_hold && !s_due_channel)) begin
      s_due_used = 0;
      s_strobes++;
      sadc_strobe <= 1;
      sadc_valid <= 1;
      sadc_channel <= s_due_channel;
      sadc_data <= SAdcW'(s_due_data);
    end
  end

endmodule
