// Gate-level regulation at N = 4, P = 64 with the buck plant.
module tb_gl_regulation;
  timeunit 1ps; timeprecision 1ps;

  import wv_pkg::*;
  import wv_tb_regs_pkg::*;

  localparam real TickPs = 15625.0;
  localparam int ClockHighPs = 7324;  // 46.9% high, HIGH_TIME 240
  localparam real VoltsPerLsb = 0.5e-3;
  localparam longint CycleLimit = 400_000;
  localparam int Count = 4;
  localparam int Period = 64;
  localparam int MinOff = 3;
  localparam int Target = 25600;  // 0.8 V in 1/16 ADC LSB
  localparam real LoadAmps = 8.0;

  // MEASUREMENT
  // Window and limits of the RTL regulation cases
  localparam int SettleTicks = 60000 + 150 * Period;
  localparam int WindowPeriods = 64;
  localparam real DcLimitMv = 0.5;
  localparam int SpreadLimit = 4;  // u within +-2 fine LSB

  // CLOCK
  logic   clk;
  longint cycles;

  initial begin
    cycles = 0;
    clk = 1'b0;
    #(TickPs / 2.0);
    forever begin
      clk = 1'b1;
      #(ClockHighPs);
      clk = 1'b0;
      #(15625 - ClockHighPs);
    end
  end

  // PINS
  logic rst_n;
  logic presetn;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic vadc_req;
  logic vadc_strobe;
  logic vadc_valid;
  logic [VAdcW-1:0] vadc_data;
  logic iadc_req;
  logic [PhaseW-1:0] iadc_req_phase;
  logic iadc_strobe;
  logic iadc_valid;
  logic [PhaseW-1:0] iadc_phase;
  logic [IAdcW-1:0] iadc_data;
  logic sadc_req;
  logic sadc_req_channel;
  logic sadc_strobe;
  logic sadc_valid;
  logic sadc_channel;
  logic [SAdcW-1:0] sadc_data;
  logic [NumPhases-1:0] pwm;
  logic [NumPhases-1:0] pwm_oe;
  logic [NumPhases-1:0] stage_en;
  logic [NumPhases-1:0][TapW-1:0] fine_code;
  logic ring_en;
  logic [TapW-1:0] ring_code;
  logic ring_out;
  logic cmd_ready;
  logic power_good;
  logic fault;
  logic alert_n;
  logic irq;
  real phase_current[NumPhases];
  real high_ticks_sum;
  real vin_volts = 12.0;

  wv_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .presetn         (presetn),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .vadc_req        (vadc_req),
      .vadc_strobe     (vadc_strobe),
      .vadc_valid      (vadc_valid),
      .vadc_data       (vadc_data),
      .iadc_req        (iadc_req),
      .iadc_req_phase  (iadc_req_phase),
      .iadc_strobe     (iadc_strobe),
      .iadc_valid      (iadc_valid),
      .iadc_phase      (iadc_phase),
      .iadc_data       (iadc_data),
      .sadc_req        (sadc_req),
      .sadc_req_channel(sadc_req_channel),
      .sadc_strobe     (sadc_strobe),
      .sadc_valid      (sadc_valid),
      .sadc_channel    (sadc_channel),
      .sadc_data       (sadc_data),
      .cmd_valid       (1'b0),
      .cmd_ready       (cmd_ready),
      .cmd_target      ('0),
      .cmd_slew        ('0),
      .stage_fault_n   ('1),
      .pwm             (pwm),
      .pwm_oe          (pwm_oe),
      .stage_en        (stage_en),
      .fine_code       (fine_code),
      .ring_en         (ring_en),
      .ring_code       (ring_code),
      .ring_out        (ring_out),
      .power_good      (power_good),
      .fault           (fault),
      .alert_n         (alert_n),
      .irq             (irq)
  );

  wv_tb_apb apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  wv_tb_power power (
      .clk      (clk),
      .pwm      (pwm),
      .pwm_oe   (pwm_oe),
      .stage_en (stage_en),
      .fine_code(fine_code),
      .ring_en  (ring_en),
      .ring_code(ring_code),
      .ring_out (ring_out)
  );

  always_comb begin
    high_ticks_sum = 0.0;
    for (int n = 0; n < NumPhases; n++) begin
      phase_current[n] = power.phase_current[n];
      high_ticks_sum += power.high_ticks_total[n];
    end
  end

  wv_tb_adc adc (
      .clk             (clk),
      .vout            (power.vout),
      .phase_current   (phase_current),
      .vin             (vin_volts),
      .vadc_req        (vadc_req),
      .vadc_strobe     (vadc_strobe),
      .vadc_valid      (vadc_valid),
      .vadc_data       (vadc_data),
      .iadc_req        (iadc_req),
      .iadc_req_phase  (iadc_req_phase),
      .iadc_strobe     (iadc_strobe),
      .iadc_valid      (iadc_valid),
      .iadc_phase      (iadc_phase),
      .iadc_data       (iadc_data),
      .sadc_req        (sadc_req),
      .sadc_req_channel(sadc_req_channel),
      .sadc_strobe     (sadc_strobe),
      .sadc_valid      (sadc_valid),
      .sadc_channel    (sadc_channel),
      .sadc_data       (sadc_data)
  );

  // PIN INVARIANTS
  // The grid, plan and residue inputs are internal to the RTL and are tied
  // off, so the conservation and subcycle-position checks stay idle. The
  // two-edge rule, one on edge per clock, the tri-state rules and the
  // protection checks read only pins. The rst_n pin stands in for the core
  // reset, because the outputs are held in reset until after it rises.
  wv_tb_invariants inv (
      .clk            (clk),
      .core_rst_n     (rst_n),
      .switching      (1'b1),
      .pwm            (pwm),
      .pwm_oe         (pwm_oe),
      .stage_en       (stage_en),
      .fault          (fault),
      .tb_sub_start   (1'b0),
      .tb_period_start(1'b0),
      .tb_subcycle    ('0),
      .comb_dist_ctok ('0),
      .dist_dpwm_plan ('0),
      .comb_residue   ('0),
      .high_ticks_sum (high_ticks_sum)
  );

  // CHECKS
  int errors = 0;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  function automatic void measure(input string what, input real value, input real limit,
                                  input bit ok);
    $display("MEASURE %s n=%0d p=%0d value=%0.4f limit=%0.4f %s", what, Count, Period, value, limit,
             ok ? "ok" : "FAIL");
    if (!ok) fail($sformatf("%s is %0.4f, limit %0.4f", what, value, limit));
  endfunction

  task automatic ticks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    bit error;
    apb.write(address, data, error);
    if (error) fail($sformatf("write of 0x%08h to 0x%03h ended with PSLVERR", data, address));
  endtask

  task automatic apply_and_wait(input bit enable);
    logic [31:0] status;
    bit error;
    int polls;
    reg_write(AddrCtrl, ctrl_word(.apply(1), .enable(32'(enable))));
    polls = 0;
    do begin
      apb.read(AddrStatus, status, error);
      polls++;
    end while (status[StatusApplyPendingShift] && polls < 400);
    if (status[StatusApplyPendingShift] || status[StatusApplyRefusedShift])
      fail("apply pending or refused");
  endtask

  // COMPENSATOR BANK FOR N = 4
  // Loop-gain units of the top-level tests (Kp 1, Kd 64, Ki 0.02 at P = 64),
  // divided by the plant gain at 12 V.
  task automatic write_bank();
    real plant_gain;
    real kp, ki, kd;
    int shift;
    int bank;
    plant_gain = 12.0 / (real'(Period) * 512.0 * VoltsPerLsb);
    kp = 1.0 / plant_gain;
    ki = 0.02 / plant_gain;
    kd = 64.0 / plant_gain;
    shift = 16;
    while (shift > 0 && kd * real'(1 << shift) > 131000.0) shift--;
    bank = Count - 1;
    reg_write(addr_kp(bank), 32'(int'(kp * real'(1 << shift) + 0.5)));
    reg_write(addr_ki(bank), 32'(int'(ki * real'(1 << shift) + 0.5)));
    reg_write(addr_kd(bank), 32'(int'(kd * real'(1 << shift) + 0.5)));
    reg_write(addr_shift(bank), 32'(shift));
    reg_write(addr_int_min(bank), 32'h0);
    reg_write(addr_int_max(bank), 32'((Period - MinOff) * 512));
  endtask

  // DUTY COMMAND SPREAD
  // ONTIME holds the latest compensator output. One token comes per
  // subcycle (16 clocks here) and a read takes three, so every u of the
  // window is seen.
  bit window_open = 1'b0;
  int u_min;
  int u_max;
  int u_samples;

  task automatic sample_ontime();
    logic [31:0] value;
    bit error;
    int u;
    apb.read(AddrOntime, value, error);
    if (error) fail("read of ONTIME ended with PSLVERR");
    u = int'(value & OntimeMask);
    if (u < u_min) u_min = u;
    if (u > u_max) u_max = u;
    u_samples++;
  endtask

  // REGULATION RUN
  initial begin
    real expected;
    real error_mv;
    int spread;
    int waited;
    int total_errors;

    // L and DCR spread by up to 10% on the seed, as in the RTL cases
    power.wvp_config(8, 2e-3, 0.2e-3, vin_volts, real'(Target) / 16.0 * VoltsPerLsb);
    for (int n = 0; n < NumPhases; n++) begin
      real skew_l;
      real skew_r;
      skew_l = (real'($urandom % 2001) - 1000.0) / 10000.0;
      skew_r = (real'($urandom % 2001) - 1000.0) / 10000.0;
      power.wvp_phase(n, 150e-9 * (1.0 + skew_l), 0.5e-3 * (1.0 + skew_r));
    end
    power.wvp_set_load(0.0);
    power.min_off = MinOff;
    power.period = Period;
    inv.period = Period;

    // The plant starts after the power-up reset, because the outputs start random
    rst_n = 1'b0;
    presetn = 1'b0;
    ticks(80);
    rst_n   = 1'b1;
    presetn = 1'b1;
    ticks(4);
    power.plant_on   = 1;
    power.monitor_on = 1;

    reg_write(AddrPhase, phase_word(.count(Count), .populated(NumPhases)));
    reg_write(AddrPeriod, 32'(Period));
    reg_write(AddrOntimeMax, 32'((Period - MinOff) * 512));
    // RIPPLE stays at its reset value, because DC accuracy needs ripple learning
    for (int n = 0; n < NumPhases; n++) begin
      reg_write(addr_i_trim(n), i_trim_word(.gain(16384), .offset(adc.i_offset_codes * 16)));
    end
    reg_write(AddrTarget, 32'(Target));
    reg_write(AddrSoftStart, 32'h0);
    for (int n = 0; n < 8; n++) reg_write(addr_slew_rate(n), 32'(160 * (n + 1)));
    reg_write(AddrScale, 32'(int'(TickPs / power.tap_ps * 1024.0 + 0.5)));
    reg_write(AddrHighTime, 32'(int'(real'(ClockHighPs) / TickPs * 512.0 + 0.5)));
    reg_write(AddrCalCtrl, cal_ctrl_word(.override(1), .enable(1)));
    write_bank();

    // The second apply, after the first V request, takes the bank to the loop
    apply_and_wait(1'b0);
    reg_write(AddrCtrl, ctrl_word(.enable(1)));
    waited = 0;
    while (vadc_req !== 1'b1 && waited < 4000) begin
      ticks(1);
      waited++;
    end
    apply_and_wait(1'b1);
    waited = 0;
    while (power_good !== 1'b1 && waited < 20000) begin
      ticks(16);
      waited += 16;
    end
    if (power_good !== 1'b1) fail($sformatf("no power good %0d ticks after enable", waited));
    inv.enable = 1;

    power.wvp_set_load(LoadAmps);
    ticks(SettleTicks);
    power.clear_measurements();
    inv.clear_measurements();
    u_min = 1 << 30;
    u_max = -1;
    u_samples = 0;
    window_open = 1;
    fork
      begin
        ticks(WindowPeriods * Period);
        window_open = 0;
      end
      while (window_open) sample_ontime();
    join

    // MEASURES
    expected = real'(Target) / 16.0 * VoltsPerLsb;
    error_mv = (power.wvp_stats_mean() - expected) * 1.0e3;
    measure("dc_error_mV", error_mv, DcLimitMv, error_mv <= DcLimitMv && error_mv >= -DcLimitMv);
    spread = u_max - u_min;
    measure("u_spread_lsb", real'(spread) / 2.0, real'(SpreadLimit) / 2.0,
            u_samples > 0 && spread <= SpreadLimit);
    $display("INFO vout_mean=%0.4f mV ripple_pp=%0.3f mV u=%0d..%0d load=%0.1f A",
             power.wvp_stats_mean() * 1.0e3,
             (power.wvp_stats_max() - power.wvp_stats_min()) * 1.0e3, u_min, u_max, LoadAmps);

    // Every active phase turns on once per period of the window, and the
    // shed phases never
    for (int n = 0; n < NumPhases; n++) begin
      if (n < Count && (inv.rises[n] < WindowPeriods - 1 || inv.rises[n] > WindowPeriods + 1))
        fail($sformatf("phase %0d turned on %0d times in %0d periods", n, inv.rises[n],
                       WindowPeriods));
      if (n >= Count && inv.rises[n] != 0)
        fail($sformatf("shed phase %0d turned on %0d times", n, inv.rises[n]));
    end
    if (fault !== 1'b0) fail("fault asserted");

    total_errors = errors + power.errors + apb.errors + inv.errors + inv.prot_errors;
    $display("INFO checks: pins %0d, invariants %0d, periods %0d, ontime reads %0d", power.checks,
             inv.checks, inv.strict_rises, u_samples);
    if (total_errors != 0)
      $display("RESULT FAIL %0d errors (test %0d, pins %0d, apb %0d, invariants %0d, protection %0d)",
               total_errors, errors, power.errors, apb.errors, inv.errors, inv.prot_errors);
    else if (power.checks == 0 || inv.strict_rises == 0 || u_samples == 0)
      $display("RESULT FAIL no checks ran");
    else $display("RESULT PASS");
    $finish;
  end

endmodule
