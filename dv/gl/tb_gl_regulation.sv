// Gate-level regulation at N = 4, P = 64 with the buck plant.
module tb_gl_regulation;
  timeunit 1ps; timeprecision 1ps;

  import wv_pkg::*;

  localparam real TickPs = 15625.0;
  localparam int ClockHighPs = 7324;  // 46.9% high, HIGH_TIME 240
  localparam real VoltsPerLsb = 0.5e-3;
  localparam longint CycleLimit = 400_000;
  localparam int Count = 4;
  localparam int Period = 64;
  localparam int MinOff = 3;
  localparam int Target = 25600;  // 0.8 V in 1/16 ADC LSB
  localparam real LoadAmps = 8.0;
  localparam real DcLimitMv = 0.5;

  // REGISTER MAP
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrPhase = 12'h040;
  localparam logic [11:0] AddrPeriod = 12'h044;
  localparam logic [11:0] AddrOntimeMax = 12'h04c;
  localparam logic [11:0] AddrITrim = 12'h100;
  localparam logic [11:0] AddrTarget = 12'h140;
  localparam logic [11:0] AddrSoftStart = 12'h14c;
  localparam logic [11:0] AddrSlewRate = 12'h160;
  localparam logic [11:0] AddrScale = 12'h1c0;
  localparam logic [11:0] AddrHighTime = 12'h1c4;
  localparam logic [11:0] AddrBank = 12'h200;
  localparam logic [11:0] AddrCalCtrl = 12'h400;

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
    for (int n = 0; n < NumPhases; n++) phase_current[n] = power.phase_current[n];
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
    reg_write(AddrCtrl, {30'h0, 1'b1, enable});
    polls = 0;
    do begin
      apb.read(AddrStatus, status, error);
      polls++;
    end while (status[0] && polls < 400);
    if (status[0] || status[1]) fail("apply pending or refused");
  endtask

  // COMPENSATOR BANK FOR N = 4
  // Loop-gain units of the top-level tests (Kp 1, Kd 64, Ki 0.02 at P = 64),
  // divided by the plant gain at 12 V.
  task automatic write_bank();
    real plant_gain;
    real gains[3];
    int shift;
    logic [11:0] base;
    plant_gain = 12.0 / (real'(Period) * 512.0 * VoltsPerLsb);
    gains = '{1.0 / plant_gain, 0.02 / plant_gain, 64.0 / plant_gain};  // kp, ki, kd
    shift = 16;
    while (shift > 0 && gains[2] * real'(1 << shift) > 131000.0) shift--;
    base = AddrBank + 12'(32 * (Count - 1));
    for (int k = 0; k < 3; k++)
      reg_write(base + 12'(4 * k), 32'(int'(gains[k] * real'(1 << shift) + 0.5)));
    reg_write(base + 12'h0c, 32'(shift));
    reg_write(base + 12'h10, 32'h0);
    reg_write(base + 12'h14, 32'((Period - MinOff) * 512));
  endtask

  // REGULATION RUN
  initial begin
    real expected;
    real error_mv;
    int  waited;

    power.wvp_config(8, 2e-3, 0.2e-3, vin_volts, real'(Target) / 16.0 * VoltsPerLsb);
    for (int n = 0; n < NumPhases; n++) power.wvp_phase(n, 150e-9, 0.5e-3);
    power.wvp_set_load(0.0);
    power.min_off = MinOff;
    power.period = Period;

    // The plant starts after the power-up reset, because the outputs start random
    rst_n = 1'b0;
    presetn = 1'b0;
    ticks(80);
    rst_n   = 1'b1;
    presetn = 1'b1;
    ticks(4);
    power.plant_on   = 1;
    power.monitor_on = 1;

    reg_write(AddrPhase, 32'(Count << 8 | NumPhases));
    reg_write(AddrPeriod, 32'(Period));
    reg_write(AddrOntimeMax, 32'((Period - MinOff) * 512));
    // RIPPLE stays at its reset value, because DC accuracy needs ripple learning
    for (int n = 0; n < NumPhases; n++) begin
      reg_write(AddrITrim + 12'(4 * n), {16'd16384, 2'b0, 14'(adc.i_offset_codes * 16)});
    end
    reg_write(AddrTarget, 32'(Target));
    reg_write(AddrSoftStart, 32'h0);
    for (int n = 0; n < 8; n++) reg_write(AddrSlewRate + 12'(4 * n), 32'(160 * (n + 1)));
    reg_write(AddrScale, 32'(int'(TickPs / power.tap_ps * 1024.0 + 0.5)));
    reg_write(AddrHighTime, 32'(int'(real'(ClockHighPs) / TickPs * 512.0 + 0.5)));
    reg_write(AddrCalCtrl, 32'h3);
    write_bank();

    // The second apply, after the first V request, takes the bank to the loop
    apply_and_wait(1'b0);
    reg_write(AddrCtrl, 32'h1);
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

    power.wvp_set_load(LoadAmps);
    ticks(60000 + 150 * Period);
    power.clear_measurements();
    ticks(64 * Period);
    expected = real'(Target) / 16.0 * VoltsPerLsb;
    error_mv = (power.wvp_stats_mean() - expected) * 1.0e3;
    $display("MEASURE dc_error_mV n=%0d p=%0d value=%0.4f limit=%0.4f", Count, Period, error_mv,
             DcLimitMv);
    if (error_mv > DcLimitMv || error_mv < -DcLimitMv) fail("mean Vout outside the limit");
    if (power.errors != 0) fail($sformatf("%0d pin errors", power.errors));
    if (fault !== 1'b0) fail("fault asserted");

    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d errors", errors);
    $finish;
  end

endmodule
