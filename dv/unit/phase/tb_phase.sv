// Unit testbench of the phase manager and its registers against a model written from the spec.
module tb_phase;
  import wv_pkg::*;
  import wv_phase_pkg::*;
  import wv_tb_regs_pkg::*;

  localparam longint WatchdogCycles = 3_000_000;
  localparam int Period = 64;
  localparam int LightGainReset = 6635;

  import "DPI-C" function int wvm_light_entry(
    input int level,
    input int gain,
    input int period
  );
  import "DPI-C" function void wvm_phase_light_stop();
  import "DPI-C" function int wvm_phase_light_state();
  import "DPI-C" function int wvm_phase_light(
    input int level,
    input int enter,
    input int exit_level,
    input int dwell_periods,
    input int commit
  );
  import "DPI-C" function int wvm_light_over(
    input int ontime,
    input int exit_level,
    input int gain,
    input int period
  );
  import "DPI-C" function void wvm_phase_light_ontime(input int over);
  import "DPI-C" function int wvm_light_resume(
    input int ref_value,
    input int vin,
    input int period
  );

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  regbus_t bus;
  regrsp_t rsp;
  phase_cfg_t cfg_phase;
  phase_status_t status;
  count_t cfg_count;
  count_t cfg_populated;
  logic switching;
  logic soft_start;
  logic period_start;
  logic apply_done;
  count_t tb_count;
  cur_total_t current;
  logic undershoot;
  ontime_t ontime;
  ref_t reference;
  logic [SAdcW-1:0] vin;

  count_t phase_count;
  logic phase_follow;
  logic phase_restart;
  logic phase_diode;
  logic phase_comp_light;
  ontime_t phase_comp_entry;
  ontime_t phase_comp_resume;
  cur_total_t phase_level;
  logic irq_count;
  logic irq_diode;
  logic [DiodeDropW-1:0] diode_drop;

  wv_regs_phase u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs_ext_bus(bus),
      .regs_ext_rsp(rsp),
      .cfg_phase   (cfg_phase),
      .regs_sense_diode_drop(diode_drop),
      .phase_status(status)
  );

  wv_phase dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_phase           (cfg_phase),
      .cfg_count           (cfg_count),
      .cfg_populated       (cfg_populated),
      .cfg_period          (tick_t'(Period)),
      .switching           (switching),
      .ref_soft_start      (soft_start),
      .tb_period_start     (period_start),
      .tb_apply_done       (apply_done),
      .tb_count            (tb_count),
      .tb_light_count      (tb_count),
      .sense_total_current (current),
      .nlt_phase_undershoot(undershoot),
      .nlt_force_on        (1'b0),
      .comp_phase_ontime   (ontime),
      .ref_phase_reference (reference),
      .sense_phase_vin     (vin),
      .phase_count         (phase_count),
      .phase_follow        (phase_follow),
      .phase_restart       (phase_restart),
      .phase_restart_count (),
      .phase_diode         (phase_diode),
      .phase_comp_light    (phase_comp_light),
      .phase_comp_entry    (phase_comp_entry),
      .phase_comp_resume   (phase_comp_resume),
      .phase_level         (phase_level),
      .phase_target        (status.target),
      .phase_adds          (status.adds),
      .phase_sheds         (status.sheds),
      .phase_restarts      (status.restarts),
      .phase_diode_entries (status.diode_entries),
      .phase_irq_count     (irq_count),
      .phase_irq_diode     (irq_diode)
  );

  assign status.count = tb_count;
  assign status.diode = phase_diode;
  assign status.level = phase_level;
  assign status.light_current = 16'sd1234;
  assign status.light_ontime = phase_comp_entry;

  // ERRORS
  int errors = 0;
  longint cycles = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR at cycle %0d: %s", cycles, what);
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("ERROR watchdog expired");
      $display("RESULT FAIL");
      $finish;
    end
  end

  // REGISTER ACCESS
  localparam logic [RegAddrW-1:0] Window = ExtBase + RegAddrW'(int'(SlotPhase) << ExtWordW);

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    @(negedge clk);
    bus.write = 1'b1;
    bus.addr  = Window + RegAddrW'(window_word(address));
    bus.wdata = data;
    @(negedge clk);
    bus.write = 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] value, output bit mapped,
                         output bit read_only);
    bus.setup_hit = ext_select(Window + RegAddrW'(window_word(address)));
    bus.setup_word = {ExtSlots{ExtWordW'(Window + RegAddrW'(window_word(address)))}};
    #1;
    mapped = rsp.mapped;
    read_only = rsp.read_only;
    value = rsp.rdata;
  endtask

  // MODEL
  // Cycle model of the spec: filter at each period start on the current of
  // the clock before, decision on the next clock, diode emulation at period
  // starts, restart a clock after the undershoot.
  longint m_filter;
  cur_total_t m_current_before;  // total current of the previous clock
  int m_target;
  int m_dwell;
  bit m_dwell_up;
  bit m_evaluate;
  bit m_restart;
  int m_populated;
  int m_last_count;
  int m_adds;
  int m_sheds;
  int m_restarts;
  int m_entries;
  bit m_diode_prev;

  // Entry on-time: the root of the level at each filter update, written 21
  // clocks after the update's evaluation clock. An update that comes before
  // a root is written starts the root again.
  typedef struct {
    longint due;
    int value;
  } root_t;
  root_t m_roots[$];
  int m_entry;
  longint m_clock;

  // Exit on-time: the square is taken a clock after the on-time, and the
  // radicand two clocks after the configuration
  int m_ontime_before;
  int m_exit_before[2];
  int m_gain_before[2];

  // Entry level and dwell: the diode-emulation decision reads them, like
  // the exit level in m_exit_before[0], a clock after a write
  int m_diode_enter_before;
  int m_dwell_before;

  function automatic int legal(input int value);
    return value < 1 ? 1 : value > NumPhases ? NumPhases : value;
  endfunction

  function automatic longint level_of(input longint filter);
    return filter >>> FilterFracW;
  endfunction

  function automatic bit model_diode();
    return cfg_phase.diode && switching
           && (soft_start || (wvm_phase_light_state() != 0 && tb_count == 1));
  endfunction

  // Mode that the next period start gives, as the compensator reads it
  function automatic bit model_light_next();
    if (!cfg_phase.diode || !switching || soft_start || tb_count != 1) return 0;
    return wvm_phase_light(int'(level_of(m_filter)), m_diode_enter_before, m_exit_before[0],
                           m_dwell_before, 0) != 0;
  endfunction

  task automatic model_root();
    root_t root;
    m_clock++;
    if (m_roots.size() > 0 && m_roots[0].due == m_clock) m_entry = m_roots.pop_front().value;
    if (m_evaluate) begin
      while (m_roots.size() > 0 && m_roots[$].due >= m_clock + 1) void'(m_roots.pop_back());
      root.due = m_clock + 21;
      root.value = wvm_light_entry(int'(level_of(m_filter)), int'(cfg_phase.light_gain), Period);
      m_roots.push_back(root);
    end
  endtask

  task automatic model_step();
    int hi, lo, n, need, next_dwell;
    bit up, down, decide, take_up, take_down, settled, moved, request, clamp;
    longint level;
    hi = m_populated;
    lo = legal(int'(cfg_phase.min_count));
    if (lo > hi) lo = hi;
    n = int'(tb_count);
    level = level_of(m_filter);
    up = level > longint'(cfg_phase.add[n-1]) && n < hi;
    down = level < longint'(cfg_phase.shed[n-1]) && n > lo;
    decide = cfg_phase.auto_count && switching && !soft_start && m_evaluate;
    settled = m_target == n;
    moved = n != m_last_count;
    need = cfg_phase.dwell == 0 ? 1 : int'(cfg_phase.dwell);
    next_dwell = (m_dwell_up == up) ? m_dwell + 1 : 1;
    clamp = m_evaluate && (m_target > hi || m_target < lo);
    take_up = decide && settled && !clamp && up && next_dwell >= need;
    take_down = decide && settled && !clamp && !up && down && next_dwell >= need;
    request = undershoot && switching && cfg_phase.undershoot_add && n < hi;

    // diode emulation, before the filter moves
    if (!cfg_phase.diode || !switching || n != 1) wvm_phase_light_stop();
    else if (period_start) begin
      void'(wvm_phase_light(int'(level), m_diode_enter_before, m_exit_before[0],
                            m_dwell_before, 1));
      wvm_phase_light_ontime(int'(!soft_start) & wvm_light_over(
                             m_ontime_before, m_exit_before[1], m_gain_before[1], Period));
    end
    m_ontime_before = int'(ontime);
    m_exit_before[1] = m_exit_before[0];
    m_gain_before[1] = m_gain_before[0];
    m_exit_before[0] = int'(cfg_phase.diode_exit);
    m_gain_before[0] = int'(cfg_phase.light_gain);
    m_diode_enter_before = int'(cfg_phase.diode_enter);
    m_dwell_before = int'(cfg_phase.dwell);

    if (take_up) m_adds++;
    if (take_down) m_sheds++;
    if (m_restart) m_restarts++;

    if (!cfg_phase.auto_count || !switching || moved || !settled || clamp || take_up || take_down)
      m_dwell = 0;
    else if (decide && (up || down)) begin
      m_dwell = next_dwell;
      m_dwell_up = up;
    end else if (decide) m_dwell = 0;

    if (!cfg_phase.auto_count) m_target = n;
    else if (!switching) begin
      m_target = legal(int'(cfg_count));
      if (m_target > hi) m_target = hi;
      if (m_target < lo) m_target = lo;
    end else if (request) m_target = hi;
    else if (m_evaluate && m_target > hi) m_target = hi;
    else if (m_evaluate && m_target < lo) m_target = lo;
    else if (take_up) m_target++;
    else if (take_down) m_target--;

    if (!switching) m_filter = 0;
    else if (period_start) begin
      longint target_value;
      target_value = longint'(m_current_before) <<< FilterFracW;
      m_filter = m_filter + ((target_value - m_filter) >>> cfg_phase.filter_shift);
    end
    m_evaluate = switching && period_start;
    m_current_before = current;
    m_restart = request;
    if (!switching || apply_done) m_populated = legal(int'(cfg_populated));
    m_last_count = n;
  endtask

  // The diode output and its entry count are combinational views of the
  // state, compared before the clock edge.
  always @(negedge clk) begin
    if (rst_n) begin
      bit expected_diode;
      expected_diode = model_diode();
      check(phase_diode == expected_diode, $sformatf("diode %0b, model %0b", phase_diode,
                                                     expected_diode));
      check(irq_diode == (expected_diode != m_diode_prev), "diode interrupt");
      check(phase_comp_light == model_light_next(), $sformatf(
            "light flag %0b, model %0b", phase_comp_light, model_light_next()));
      check(int'(phase_comp_entry) == m_entry, $sformatf(
            "entry on-time %0d, model %0d", phase_comp_entry, m_entry));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      bit diode_now;
      diode_now = model_diode();
      if (diode_now && !m_diode_prev) m_entries++;
      m_diode_prev = diode_now;
      model_root();
      model_step();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(int'(dut.target_q) == m_target, $sformatf("target %0d, model %0d", dut.target_q,
                                                      m_target));
      check(phase_count == (cfg_phase.auto_count ? count_t'(m_target) : cfg_count),
            "count output");
      check(phase_follow == cfg_phase.auto_count, "follow");
      check(longint'(phase_level) == level_of(m_filter), $sformatf(
            "level %0d, model %0d", phase_level, level_of(m_filter)));
      check(phase_restart == m_restart, "restart");
      check(int'(status.adds) == m_adds && int'(status.sheds) == m_sheds
            && int'(status.restarts) == m_restarts && int'(status.diode_entries) == m_entries,
            "counters");
    end
  end

  // LOOP STAND-IN
  // N in force follows the requested count at a period start one to two
  // periods later, as the V scheduler and timebase do.
  int tick = 0;
  int pending_delay = -1;
  bit force_restart_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick <= 0;
      period_start <= 1'b0;
      tb_count <= count_t'(1);
      pending_delay = -1;
    end else if (!switching) begin
      tick <= 0;
      period_start <= 1'b0;
      tb_count <= count_t'(legal(int'(phase_count)));
      pending_delay = -1;
    end else if (phase_restart) begin
      tick <= 1;
      period_start <= 1'b1;
      tb_count <= dut.populated_q;
      pending_delay = -1;
    end else begin
      tick <= (tick + 1) % Period;
      period_start <= (tick + 1) % Period == 0;
      if ((tick + 1) % Period == 0) begin
        if (pending_delay == 0) begin
          tb_count <= count_t'(legal(int'(phase_count)));
          pending_delay = -1;
        end else if (pending_delay > 0) pending_delay--;
        else if (phase_follow && legal(int'(phase_count)) != int'(tb_count))
          pending_delay = $urandom_range(0, 1);
      end
    end
  end

  // STIMULUS
  int level_seen[NumPhases+1];
  int seen_resume = 0;
  int step_shifts[4] = '{0, 1, 2, 4};

  // Stimulus moves on falling edges only, away from the flops
  task automatic wait_periods(input int count);
    repeat (count * Period) @(negedge clk);
  endtask

  // The filter takes the current of the clock before a period start. This
  // sets it there and returns on the falling edge before that start, where a
  // current set in the clock of the start would wait for the next one.
  task automatic current_at_start(input cur_total_t value);
    @(posedge period_start);
    @(negedge clk);
    repeat (Period - 1) @(negedge clk);
    current = value;
    @(posedge period_start);
    @(negedge clk);
  endtask

  task automatic set_thresholds();
    // Add at 100 per phase in force, shed at 80 per phase below
    for (int n = 1; n < NumPhases; n++) reg_write(addr_ph_add(n - 1), 32'(100 * 16 * n));
    for (int n = 2; n <= NumPhases; n++) reg_write(addr_ph_shed(n - 1), 32'(80 * 16 * (n - 1)));
  endtask

  // THRESHOLDS FROM THE BOUNDARY OF CONTINUOUS CONDUCTION
  // I_bound = (Vin - Vout) * D * T / (2 L) in 1/16 I-ADC LSB, with ENTER at
  // half of it and EXIT at three quarters, for the plant of the notes
  function automatic real boundary_level(input int period);
    real vin_volts, vout_volts, duty, seconds, amps;
    vin_volts = 12.0;
    vout_volts = 0.8;
    duty = vout_volts / vin_volts;
    seconds = real'(period) / 64.0e6;
    amps = (vin_volts - vout_volts) * duty * seconds / (2.0 * 150.0e-9);
    return amps * 16.0 / 0.125;
  endfunction

  function automatic int diode_enter_rule(input int period);
    return int'($floor(boundary_level(period) / 2.0));
  endfunction

  function automatic int diode_exit_rule(input int period);
    return int'($floor(3.0 * boundary_level(period) / 4.0));
  endfunction

  function automatic logic [31:0] diode_level_reset();
    return ph_diode_level_word(.exit(diode_exit_rule(Period)), .enter(diode_enter_rule(Period)));
  endfunction

  // RESUME ON-TIME
  // The reference and Vin are held from before a period start. The on-time
  // keeps its old value through the 28th clock after that start and takes
  // the new one on the 29th.
  task automatic check_resume(input int reference_value, input int vin_value);
    int held;
    int want;
    reference = ref_t'(reference_value);
    vin = SAdcW'(vin_value);
    want = wvm_light_resume(reference_value, vin_value, Period);
    @(negedge clk);
    while (!period_start) @(negedge clk);
    held = int'(phase_comp_resume);
    repeat (28) @(negedge clk);
    check(int'(phase_comp_resume) == held, $sformatf(
          "resume on-time %0d moved before the 29th clock, held %0d", phase_comp_resume, held));
    @(negedge clk);
    check(int'(phase_comp_resume) == want, $sformatf(
          "resume on-time %0d for R %0d and Vin %0d, want %0d", phase_comp_resume,
          reference_value, vin_value, want));
    seen_resume++;
  endtask

  task automatic check_registers();
    bit mapped, read_only;
    logic [31:0] value;
    reg_read(AddrPhCtrl, value, mapped, read_only);
    check(mapped && !read_only && value == PhCtrlReset, "PH_CTRL reset");
    reg_read(AddrPhTiming, value, mapped, read_only);
    check(mapped && value == PhTimingReset, $sformatf("PH_TIMING reset %08x", value));
    reg_read(addr_ph_add(0), value, mapped, read_only);
    check(mapped && value == PhAddReset, "PH_ADD0 reset");
    reg_read(addr_ph_add(7), value, mapped, read_only);
    check(!mapped, "PH_ADD7 unmapped");
    reg_read(addr_ph_shed(0), value, mapped, read_only);
    check(!mapped, "PH_SHED0 unmapped");
    reg_read(addr_ph_shed(1), value, mapped, read_only);
    check(mapped && value == PhShedReset, "PH_SHED1 reset");
    reg_read(AddrPhLightCurrent, value, mapped, read_only);
    check(mapped && read_only && value == 32'd1234, "PH_LIGHT_CURRENT");
    reg_read(AddrPhStatus, value, mapped, read_only);
    check(mapped && read_only, "PH_STATUS read only");
    reg_read(AddrPhDiodeDrop, value, mapped, read_only);
    check(mapped && !read_only && value == PhDiodeDropReset, "PH_DIODE_DROP reset");
    reg_write(AddrPhDiodeDrop, 32'hFFFF_FFAF);
    reg_read(AddrPhDiodeDrop, value, mapped, read_only);
    check(value == 32'hAF && diode_drop == 8'hAF, "PH_DIODE_DROP width and output");
    reg_read(12'h61c, value, mapped, read_only);
    check(!mapped, "word 7 unmapped");
    reg_read(12'h6fc, value, mapped, read_only);
    check(!mapped, "word 63 unmapped");
    reg_read(AddrPhDiodeLevel, value, mapped, read_only);
    check(mapped && !read_only && value == diode_level_reset(), $sformatf(
          "PH_DIODE_LEVEL reset %08x, boundary rule %08x", value, diode_level_reset()));
    reg_write(AddrPhDiodeLevel, 32'h0123_0045);
    reg_read(AddrPhDiodeLevel, value, mapped, read_only);
    check(value == 32'h0123_0045, "PH_DIODE_LEVEL read back");
    reg_write(addr_ph_shed(1), 32'hFFFF_FFFF);
    reg_read(addr_ph_shed(1), value, mapped, read_only);
    check(value == PhThresholdMask, "PH_SHED1 width");
    reg_read(AddrPhLightKp, value, mapped, read_only);
    check(mapped && !read_only && value == 32'd52736, "PH_LIGHT_KP reset");
    reg_read(AddrPhLightKi, value, mapped, read_only);
    check(mapped && !read_only && value == 32'd5274, "PH_LIGHT_KI reset");
    reg_read(AddrPhLightKd, value, mapped, read_only);
    check(mapped && !read_only && value == PhLightKdReset, "PH_LIGHT_KD reset");
    reg_read(AddrPhLightShift, value, mapped, read_only);
    check(mapped && !read_only && value == 32'd8, "PH_LIGHT_SHIFT reset");
    reg_read(AddrPhLightIntMin, value, mapped, read_only);
    check(mapped && !read_only && value == 0, "PH_LIGHT_INT_MIN reset");
    reg_read(AddrPhLightIntMax, value, mapped, read_only);
    check(mapped && !read_only && value == 32'd131071, "PH_LIGHT_INT_MAX reset");
    reg_read(AddrPhLightGain, value, mapped, read_only);
    check(mapped && !read_only && value == 32'(LightGainReset), "PH_LIGHT_GAIN reset");
    reg_read(AddrPhLightOntime, value, mapped, read_only);
    check(mapped && read_only && value == 0, "PH_LIGHT_ONTIME reset and read only");
    reg_write(AddrPhLightKp, 32'hFFFF_FFFF);
    reg_read(AddrPhLightKp, value, mapped, read_only);
    check(value == 32'h3FFFF && cfg_phase.light_bank.kp == -18'sd1, "PH_LIGHT_KP width");
    reg_write(AddrPhLightShift, 32'hFFFF_FFFF);
    reg_read(AddrPhLightShift, value, mapped, read_only);
    check(value == 32'h1F && cfg_phase.light_bank.shift == 5'h1F, "PH_LIGHT_SHIFT width");
    reg_write(AddrPhLightIntMax, 32'hFFFF_FFFF);
    reg_read(AddrPhLightIntMax, value, mapped, read_only);
    check(value == 32'hFFFFF && cfg_phase.light_bank.int_max == -20'sd1, "PH_LIGHT_INT_MAX width");
    reg_write(AddrPhLightGain, 32'hFFFF_FFFF);
    reg_read(AddrPhLightGain, value, mapped, read_only);
    check(value == 32'hFFFF && cfg_phase.light_gain == 16'hFFFF, "PH_LIGHT_GAIN width");
    reg_write(AddrPhLightOntime, 32'h1234);
    reg_read(AddrPhLightOntime, value, mapped, read_only);
    check(value == 0, "PH_LIGHT_ONTIME not written");
    reg_write(AddrPhLightKp, 32'd52736);
    reg_write(AddrPhLightShift, 32'd8);
    reg_write(AddrPhLightIntMax, 32'd131071);
    reg_write(AddrPhLightGain, 32'(LightGainReset));
  endtask

  task automatic ramp_current(input int from, input int to, input int periods);
    for (int p = 0; p <= periods; p++) begin
      current = cur_total_t'(from + (to - from) * p / periods);
      wait_periods(1);
      level_seen[int'(tb_count)]++;
    end
  endtask

  // Hold a current until the filter settles. The level must move toward it
  // every period without passing it, and end within one LSB below it.
  task automatic hold_current(input int value, input int shift);
    int previous;
    int level;
    bit rising;
    bit toward;
    current  = cur_total_t'(value);
    previous = int'(phase_level);
    rising   = value >= previous;
    repeat ((24 << shift) + 8) begin
      wait_periods(1);
      level  = int'(phase_level);
      toward = rising ? level >= previous && level <= value : level <= previous && level >= value;
      check(toward, $sformatf(
            "level %0d after %0d toward %0d at shift %0d", level, previous, value, shift));
      previous = level;
    end
    check(previous >= value - 1, $sformatf(
          "level %0d after holding %0d at shift %0d", previous, value, shift));
  endtask

  initial begin
    bit mapped, read_only;
    logic [31:0] value;
    int adds_before;
    bus = '0;
    cfg_count = count_t'(2);
    cfg_populated = count_t'(8);
    switching = 1'b0;
    soft_start = 1'b0;
    apply_done = 1'b0;
    current = '0;
    undershoot = 1'b0;
    ontime = '0;
    reference = '0;
    vin = '0;
    m_ontime_before = 0;
    m_exit_before = '{0, 0};
    m_gain_before = '{0, 0};
    m_filter = 0;
    m_current_before = '0;
    m_target = 1;
    m_dwell = 0;
    m_dwell_up = 0;
    m_evaluate = 0;
    wvm_phase_light_stop();
    m_restart = 0;
    m_populated = 8;
    m_last_count = 1;
    m_adds = 0;
    m_sheds = 0;
    m_restarts = 0;
    m_entries = 0;
    m_diode_prev = 0;
    m_entry = 0;
    m_clock = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_registers();
    set_thresholds();

    // Automatic shedding off: N is left to COUNT
    switching = 1'b1;
    ramp_current(0, 900 * 16, 40);
    check(status.adds == 0 && tb_count == count_t'(2), "no decision with AUTO off");

    // Up through every N and back down, dwell 4, shift 2
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(2), .dwell(4), .min_count(1)));
    reg_write(AddrPhCtrl, ph_ctrl_word(.auto(1)));
    ramp_current(900 * 16, 0, 200);
    ramp_current(0, 900 * 16, 200);
    ramp_current(900 * 16, 0, 200);
    for (int n = 1; n <= NumPhases; n++) check(level_seen[n] > 0, $sformatf("N = %0d never seen", n));
    check(tb_count == count_t'(1), "back at one phase");

    // Minimum count and a populated limit
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(2), .dwell(1), .min_count(3)));
    ramp_current(0, 0, 20);
    check(tb_count == count_t'(3), "held at the minimum count");
    cfg_populated = count_t'(5);
    @(negedge clk);
    apply_done = 1'b1;
    @(negedge clk);
    apply_done = 1'b0;
    ramp_current(0, 900 * 16, 60);
    check(tb_count == count_t'(5), "held at the populated count");

    // Soft start blocks decisions, and the undershoot restart without and with its enable
    soft_start = 1'b1;
    ramp_current(900 * 16, 0, 30);
    check(tb_count == count_t'(5), "no decision in soft start");
    soft_start = 1'b0;
    ramp_current(0, 0, 60);
    check(tb_count == count_t'(3), "shed after soft start");
    @(negedge clk);
    undershoot = 1'b1;
    @(negedge clk);
    undershoot = 1'b0;
    check(status.restarts == 0, "no restart without its enable");
    reg_write(AddrPhCtrl, ph_ctrl_word(.undershoot_add(1), .auto(1)));
    for (int k = 0; k < 6; k++) begin
      wait_periods(2);
      repeat ($urandom_range(0, Period - 1)) @(negedge clk);
      undershoot = 1'b1;
      @(negedge clk);
      undershoot = 1'b0;
      repeat (3) @(negedge clk);
      check(tb_count == count_t'(5), "restart to the populated count");
      wait_periods(15);
    end
    check(status.restarts != 0, "restart taken");

    // A restart at every clock of the period, so one lands in the clock where
    // the resume on-time of the previous period start is written
    for (int offset = 0; offset < Period; offset++) begin
      reference = ref_t'($urandom_range(0, 65535));
      vin = SAdcW'($urandom_range(1, 4095));
      @(negedge clk);
      while (!period_start) @(negedge clk);
      repeat (2) @(negedge clk);
      reference = ref_t'($urandom_range(0, 65535));
      while (!period_start) @(negedge clk);
      repeat (offset) @(negedge clk);
      reference = ref_t'($urandom_range(0, 65535));
      undershoot = 1'b1;
      @(negedge clk);
      undershoot = 1'b0;
      wait_periods(15);
      check(tb_count == count_t'(3), "shed back after a restart");
    end

    // Diode emulation at one phase, with hysteresis, and through soft start
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(2), .dwell(1), .min_count(1)));
    reg_write(AddrPhDiodeLevel, ph_diode_level_word(.exit(diode_exit_rule(Period)),
                                                    .enter(diode_enter_rule(Period))));
    reg_write(AddrPhCtrl, ph_ctrl_word(.diode(1), .auto(1)));
    ramp_current(0, 0, 60);
    check(tb_count == count_t'(1) && phase_diode, "diode emulation at light load");
    ramp_current(150, 350, 20);
    ramp_current(350, 100, 20);
    ramp_current(100, 1500, 20);
    check(!phase_diode, "diode emulation left above the exit level");

    // Exit at the first period start above the exit level, entry after the dwell
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(0), .dwell(4), .min_count(1)));
    current = 16'sd100;
    wait_periods(8);
    check(phase_diode, "diode emulation at light load with a dwell of 4");
    current_at_start(16'sd1500);
    @(posedge period_start);
    @(negedge clk);
    check(phase_diode, "diode emulation left before the level passed the exit level");
    @(posedge period_start);
    @(negedge clk);
    check(!phase_diode, "diode emulation kept at the first period start above the exit level");
    current_at_start(16'sd100);
    repeat (4) begin
      @(posedge period_start);
      @(negedge clk);
      check(!phase_diode, "diode emulation entered inside the dwell");
    end
    @(posedge period_start);
    @(negedge clk);
    check(phase_diode, "diode emulation not entered after the dwell");

    // A level written in the clock of a period start waits for the next start
    repeat (Period - 2) @(negedge clk);
    reg_write(AddrPhDiodeLevel, ph_diode_level_word(.exit(50), .enter(25)));
    check(period_start && cfg_phase.diode_exit == 16'd50, "level write in a period start");
    check(phase_comp_light, "light flag took the exit level of the write clock");
    @(negedge clk);
    check(phase_diode && !phase_comp_light, "light flag kept the old exit level");
    @(posedge period_start);
    repeat (2) @(negedge clk);
    check(!phase_diode, "diode emulation kept above the written exit level");

    // The same for a dwell written in the clock of a period start
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(0), .dwell(8), .min_count(1)));
    reg_write(AddrPhDiodeLevel, ph_diode_level_word(.exit(diode_exit_rule(Period)),
                                                    .enter(diode_enter_rule(Period))));
    @(posedge period_start);
    @(negedge clk);
    repeat (Period - 2) @(negedge clk);
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(0), .dwell(1), .min_count(1)));
    check(period_start && cfg_phase.dwell == 8'd1, "dwell write in a period start");
    check(!phase_comp_light, "light flag took the dwell of the write clock");
    @(negedge clk);
    check(!phase_diode && phase_comp_light, "light flag kept the old dwell");
    @(posedge period_start);
    repeat (2) @(negedge clk);
    check(phase_diode, "diode emulation not entered after the written dwell");
    reg_write(AddrPhTiming, ph_timing_word(.filter_shift(0), .dwell(4), .min_count(1)));

    // Exit on the on-time. An exit level of 238 puts the exit on-time between
    // 2513 and 2514 at the reset gain and P = 64. The first start after the
    // on-time squares it, the next takes the test, and the one after leaves.
    check(cfg_phase.diode_exit == 16'd238, "exit level of the rule at P = 64");
    ontime = ontime_t'(2513);
    wait_periods(3);
    check(phase_diode, "diode emulation left below the exit on-time");
    @(posedge period_start);
    @(negedge clk);
    ontime = ontime_t'(2514);
    repeat (2) begin
      @(posedge period_start);
      @(negedge clk);
      check(phase_diode, "diode emulation left before a start took the on-time test");
    end
    @(posedge period_start);
    @(negedge clk);
    check(!phase_diode, "diode emulation kept after the exit on-time");
    ontime = '0;
    wait_periods(6);
    check(phase_diode, "diode emulation not entered again below the exit on-time");
    soft_start = 1'b1;
    ontime = '1;
    wait_periods(3);
    ontime = '0;
    @(negedge clk);
    soft_start = 1'b0;
    @(posedge period_start);
    @(negedge clk);
    check(phase_diode, "diode emulation left on an on-time of soft start");
    switching = 1'b0;
    repeat (10) @(negedge clk);
    switching = 1'b1;
    soft_start = 1'b1;
    current = 16'sd5000;
    wait_periods(20);
    check(phase_diode, "diode emulation held through soft start");
    soft_start = 1'b0;
    wait_periods(4);

    // Resume on-time for continuous conduction: 0.8 V and 1.2 V at 12 V,
    // 0.6 V at 13.2 V, a quotient past 18 bits and a Vin of zero. The duty
    // in fine LSB is Vout / Vin * P * 512, so the model must agree with it.
    check(wvm_light_resume(25600, 3000, Period) == int'($floor(0.8 / 12.0 * Period * 512.0)),
          "resume model against the duty at 0.8 V and 12 V");
    check_resume(25600, 3000);
    check_resume(38400, 3000);
    check_resume(19200, 3300);
    check_resume(65535, 1);
    check_resume(25600, 0);
    check_resume(25600, 2700);
    check(seen_resume == 6, "resume cases run");

    // Large steps and sign changes at one phase, with diode emulation only
    reg_write(AddrPhCtrl, ph_ctrl_word(.diode(1)));
    switching = 1'b0;
    cfg_count = count_t'(1);
    repeat (4) @(negedge clk);
    switching = 1'b1;
    foreach (step_shifts[k]) begin
      int shift;
      shift = step_shifts[k];
      reg_write(AddrPhTiming, ph_timing_word(.filter_shift(shift), .dwell(1), .min_count(1)));
      hold_current(1440 * 16, shift);
      check(!phase_diode, "diode emulation off at heavy load");
      hold_current(-100 * 16, shift);
      check(phase_diode, "diode emulation on after a step to a negative current");
      hold_current(1440 * 16, shift);
      hold_current(120, shift);
      check(phase_diode, "diode emulation on after a step down to a light load");
      hold_current(-(1 << (CurTotW - 1)), shift);
      hold_current((1 << (CurTotW - 1)) - 1, shift);
      hold_current(-(1 << (CurTotW - 1)), shift);
      hold_current(0, shift);
    end

    // Minimum count raised above N in the clock an add completes. The clamp
    // must win, and the add is not counted.
    reg_write(AddrPhCtrl, 32'h0);
    switching = 1'b0;
    cfg_count = count_t'(2);
    repeat (4) @(negedge clk);
    switching = 1'b1;
    reg_write(AddrPhTiming, ph_timing_word(.dwell(4), .min_count(1)));
    current = 16'sd4000;
    wait_periods(4);
    adds_before = int'(status.adds);
    reg_write(AddrPhCtrl, ph_ctrl_word(.auto(1)));
    begin
      int waited;
      waited = 0;
      while (!(period_start && dut.dwell_q == 8'd3 && tb_count == count_t'(2))
             && waited < 20 * Period) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 20 * Period, "no add decision came due");
    end
    bus.write = 1'b1;
    bus.addr  = Window + RegAddrW'(window_word(AddrPhTiming));
    bus.wdata = ph_timing_word(.dwell(4), .min_count(4));
    @(negedge clk);
    bus.write = 1'b0;
    wait_periods(4);
    check(tb_count == count_t'(4), $sformatf("N %0d after the minimum rose to 4", tb_count));
    check(int'(status.adds) == adds_before, "add counted against a raised minimum");
    reg_write(AddrPhTiming, ph_timing_word(.dwell(4), .min_count(1)));

    // Random traffic with every setting moving
    adds_before = int'(status.adds);
    for (int k = 0; k < 400; k++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick == 0) begin
        int filter_shift;
        int dwell;
        filter_shift = $urandom_range(0, 6);
        dwell = $urandom_range(0, 5);
        reg_write(AddrPhTiming, ph_timing_word(.filter_shift(filter_shift), .dwell(dwell),
                                               .min_count($urandom_range(0, 9))));
      end else if (pick == 1) reg_write(AddrPhCtrl, 32'($urandom_range(0, 7)));
      else if (pick == 2) begin
        int exit_level;
        exit_level = $urandom_range(0, 400);
        reg_write(AddrPhDiodeLevel, ph_diode_level_word(.exit(exit_level),
                                                        .enter($urandom_range(0, 400))));
      end
      else if (pick == 3) soft_start = 1'($urandom_range(0, 3) == 0);
      else if (pick == 6) reg_write(30, 32'($urandom_range(0, 65535)));
      else if (pick == 4) begin
        @(negedge clk);
        undershoot = 1'b1;
        @(negedge clk);
        undershoot = 1'b0;
      end else if (pick == 5 && $urandom_range(0, 9) == 0) begin
        switching = 1'b0;
        cfg_count = count_t'($urandom_range(0, 9));
        cfg_populated = count_t'($urandom_range(1, 8));
        repeat ($urandom_range(1, 20)) @(negedge clk);
        switching = 1'b1;
      end
      current = cur_total_t'($urandom_range(0, 1000 * 16));
      ontime = ontime_t'($urandom_range(0, 3000));
      reference = ref_t'($urandom_range(0, 65535));
      vin = SAdcW'($urandom_range(0, 4095));
      repeat ($urandom_range(1, 3 * Period)) @(negedge clk);
    end
    check(int'(status.adds) > adds_before, "random traffic added phases");

    $display("adds %0d sheds %0d restarts %0d diode entries %0d", status.adds, status.sheds,
             status.restarts, status.diode_entries);

    // reset under traffic, then the register reset values again
    @(negedge clk);
    rst_n = 1'b0;
    m_filter = 0;
    m_current_before = '0;
    m_target = 1;
    m_dwell = 0;
    m_evaluate = 0;
    wvm_phase_light_stop();
    m_restart = 0;
    m_populated = 8;
    m_last_count = 1;
    m_adds = 0;
    m_sheds = 0;
    m_restarts = 0;
    m_entries = 0;
    m_diode_prev = 0;
    m_roots.delete();
    m_entry = 0;
    m_ontime_before = 0;
    m_exit_before = '{0, 0};
    m_gain_before = '{0, 0};
    switching = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    reg_read(AddrPhCtrl, value, mapped, read_only);
    check(value == PhCtrlReset, "PH_CTRL after reset");
    reg_read(AddrPhDiodeLevel, value, mapped, read_only);
    check(value == diode_level_reset(), "PH_DIODE_LEVEL after reset");

    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
