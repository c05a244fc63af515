module tb_comp;
  import wv_pkg::*;

  import "DPI-C" function void wvm_comp_reset();
  import "DPI-C" function void wvm_comp_bank(
    int bank,
    int kp,
    int ki,
    int kd,
    int shift,
    int int_min,
    int int_max
  );
  import "DPI-C" function void wvm_comp_limits(
    int ontime_max,
    int period,
    int min_off
  );
  import "DPI-C" function void wvm_comp_preset(int ontime);
  import "DPI-C" function int wvm_comp_step(
    int ref_value,
    int volt,
    int sample_ok,
    int bank,
    int hold,
    int dist_saturated
  );
  import "DPI-C" function longint wvm_comp_integrator();
  import "DPI-C" function void wvm_comp_light_bank(
    int kp,
    int ki,
    int kd,
    int shift,
    int int_min,
    int int_max
  );
  import "DPI-C" function void wvm_comp_light(
    int diode,
    int ontime
  );
  import "DPI-C" function void wvm_comp_resume(int ontime);
  import "DPI-C" function int wvm_light_resume(
    int ref_value,
    int vin,
    int period
  );

  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned Latency = 4;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  cfg_t cfg;
  vtok_t vtok;
  ref_t reference;
  logic preset;
  ontime_t preset_value;
  logic dist_saturated;
  bank_t cfg_light;
  logic light;
  ontime_t entry_ontime;
  ontime_t resume_ontime;
  utok_t utok;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wv_comp dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .sense_comp_vtok      (vtok),
      .ref_comp_reference   (reference),
      .ref_comp_preset      (preset),
      .ref_comp_preset_value(preset_value),
      .dist_comp_saturated  (dist_saturated),
      .switching            (1'b1),
      .cfg_light            (cfg_light),
      .phase_comp_light     (light),
      .phase_comp_entry     (entry_ontime),
      .phase_comp_resume    (resume_ontime),
      .comp_comb_utok       (utok)
  );

  // RESULT BOOKKEEPING
  int checks;
  int errors;
  int cycle;
  string first_error;

  function automatic void fail(input string what);
    errors++;
    if (errors == 1) first_error = what;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_int(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, want %0d", what, got, want));
  endfunction

  // EVENT COUNTERS
  int seen_tokens;
  int seen_invalid;
  int seen_hold;
  int seen_saturated;
  int seen_bank_switch;
  int seen_bumpless;
  int seen_apply;
  int seen_preset;
  int seen_preset_deferred;
  int seen_at_umax;
  int seen_at_zero;
  int seen_zero_bin;
  int seen_err_sat;
  int seen_reset;
  int seen_token_at_release;
  int seen_settle;
  int seen_settle_refused;
  int seen_quiet_error;
  int seen_quiet_sub;
  int seen_quiet_light;
  int seen_leave;
  int seen_light_enter;
  int seen_light_leave;
  int seen_resume;
  int seen_soft_start_resume;
  int seen_settled_step;

  // MODEL SIDE
  // The model is stepped on the clock where the integrator is written,
  // because dist_comp_saturated is sampled there.
  typedef struct {
    tag_t tag;
    int   reference;
    int   volt;
    int   entry;
    bit   light;
    int   entry_ontime;
    int   resume_ontime;
  } entry_t;

  typedef struct {
    tag_t tag;
    int   ontime;
    int   due;
    bit   bumpless;
    int   want_bumpless;
  } expect_t;

  entry_t entries[$];
  expect_t expects[$];
  int entry_cycles[$];
  bit model_loaded;
  bit preset_pending;
  int preset_pending_value;
  bit check_integ;
  longint want_integ;
  bit check_settled_step;
  longint want_settled_integ;
  bit check_resumed;
  longint want_resumed;
  bank_t active_bank[NumPhases];
  int last_bank;  // 8 for the light-load bank
  int last_u;
  int tb_umax;
  bit bumpless_checks_on;

  function automatic void model_load_cfg();
    for (int b = 0; b < NumPhases; b++) begin
      active_bank[b] = cfg.bank[b];
      wvm_comp_bank(b, int'(cfg.bank[b].kp), int'(cfg.bank[b].ki), int'(cfg.bank[b].kd),
                    int'(cfg.bank[b].shift), int'(cfg.bank[b].int_min), int'(cfg.bank[b].int_max));
    end
    wvm_comp_limits(int'(cfg.ontime_max), int'(cfg.period), int'(cfg.min_off));
    tb_umax = (int'(cfg.period) - int'(cfg.min_off)) * 512;
    if (int'(cfg.ontime_max) < tb_umax) tb_umax = int'(cfg.ontime_max);
  endfunction

  function automatic void model_reset();
    wvm_comp_reset();
    entries.delete();
    expects.delete();
    entry_cycles.delete();
    model_loaded = 1'b0;
    preset_pending = 1'b0;
    check_integ = 1'b0;
    check_settled_step = 1'b0;
    check_resumed = 1'b0;
    last_bank = 0;
    last_u = 0;
    shadow_reset();
    wvm_comp_light_bank(int'(cfg_light.kp), int'(cfg_light.ki), int'(cfg_light.kd),
                        int'(cfg_light.shift), int'(cfg_light.int_min), int'(cfg_light.int_max));
  endfunction

  function automatic bit busy_at(input int edge_cycle);
    foreach (entry_cycles[i]) begin
      if (edge_cycle - entry_cycles[i] >= 0 && edge_cycle - entry_cycles[i] <= 3) return 1'b1;
    end
    return 1'b0;
  endfunction

  // SETTLED STATE SHADOW
  // Tracks the specified settled state so the stimulus can be seen to reach
  // settling, a refused run, a quiet nonzero error and leaving. The model
  // decides the expected outputs.
  bit shadow_settled;
  int shadow_run;
  int shadow_sum;
  int shadow_bank;

  function automatic void shadow_reset();
    shadow_settled = 1'b0;
    shadow_run = 0;
    shadow_sum = 0;
    shadow_bank = 0;
  endfunction

  function automatic bit shadow_step(input int e, input int fine, input int bank);
    int magnitude;
    bit quiet;
    magnitude = e < 0 ? -e : e;
    quiet = 1'b0;
    if (bank != shadow_bank) begin
      shadow_settled = 1'b0;
      shadow_run = 0;
      shadow_sum = 0;
    end else if (shadow_settled) begin
      if (magnitude <= 2) begin
        quiet = 1'b1;
        if (e != 0) seen_quiet_error++;
        if (e == 0 && fine != 0) seen_quiet_sub++;
        if (bank == 8 && fine != 0) seen_quiet_light++;
      end else begin
        shadow_settled = 1'b0;
        seen_leave++;
      end
    end else if (magnitude <= 1 && shadow_run + 1 < 32) begin
      shadow_run++;
      shadow_sum += e;
    end else begin
      if (magnitude <= 1 && (shadow_sum + e) >= -4 && (shadow_sum + e) <= 4) begin
        quiet = 1'b1;
        shadow_settled = 1'b1;
        seen_settle++;
      end else if (magnitude <= 1) begin
        seen_settle_refused++;
      end
      shadow_run = 0;
      shadow_sum = 0;
    end
    shadow_bank = bank;
    return quiet;
  endfunction

  // SETTLED INTEGRATOR STEP
  // A quiet token adds ki * (R - v) at 1/32 of the tracking gain per LSB, or
  // 1/512 in the light-load bank. The fine error is in 1/16 LSB, hence 4 + 5
  // and 4 + 9. Tokens that may be held or clamped are not checked here.
  localparam int unsigned SettledIShift = 9;
  localparam int unsigned LightSettledIShift = 13;

  function automatic void settled_step(input entry_t entry, input int bank,
                                       input longint integ_start, input int u_before);
    bank_t k;
    int sh;
    longint step;
    longint integ_end;
    k = bank == 8 ? cfg_light : active_bank[bank];
    sh = 16 - (int'(k.shift) < 16 ? int'(k.shift) : 16);
    step = (longint'(k.ki) * longint'(entry.reference - entry.volt)) <<< sh;
    step = step >>> (bank == 8 ? LightSettledIShift : SettledIShift);
    integ_end = integ_start + step;
    if (entry.tag.hold || entry.tag.apply || dist_saturated) return;
    if (u_before <= 0 || u_before >= tb_umax) return;
    if (integ_end < (longint'(k.int_min) <<< 16) || integ_end > (longint'(k.int_max) <<< 16))
      return;
    check_settled_step = 1'b1;
    want_settled_integ = integ_end;
    seen_settled_step++;
  endfunction

  function automatic int err_of(input int r, input int v);
    int e;
    e = (r - v + 8) >>> 4;
    if (e > 8191) e = 8191;
    if (e < -8192) e = -8192;
    return e;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // first clock after reset loads the active copies
      if (!model_loaded) begin
        model_load_cfg();
        model_loaded = 1'b1;
      end

      // preset waits for an empty pipeline
      while (entry_cycles.size() > 0 && cycle - entry_cycles[0] > 3)
      void'(entry_cycles.pop_front());
      if (vtok.valid) entry_cycles.push_back(cycle);
      if (preset || preset_pending) begin
        if (!busy_at(cycle)) begin
          wvm_comp_preset(preset ? int'(preset_value) : preset_pending_value);
          shadow_settled = 1'b0;
          shadow_run = 0;
          shadow_sum = 0;
          last_u = preset ? int'(preset_value) : preset_pending_value;
          if (last_bank == 8) last_bank = 0;
          if (shadow_bank == 8) shadow_bank = 0;
          preset_pending = 1'b0;
          seen_preset++;
        end else begin
          if (preset) preset_pending_value = int'(preset_value);
          preset_pending = 1'b1;
          seen_preset_deferred++;
        end
      end

      // token entry
      if (vtok.valid) begin
        entry_t entry;
        if (vtok.tag.apply) begin
          model_load_cfg();
          seen_apply++;
        end
        entry.tag = vtok.tag;
        entry.reference = int'(reference);
        entry.volt = int'(vtok.volt);
        entry.entry = cycle;
        entry.light = light;
        entry.entry_ontime = int'(entry_ontime);
        entry.resume_ontime = int'(resume_ontime);
        entries.push_back(entry);
        seen_tokens++;
      end

      // integrator clock of the token that entered two clocks ago
      if (entries.size() > 0 && entries[0].entry == cycle - 2) begin
        entry_t entry;
        expect_t want;
        int bank_used;
        int handover;
        longint integ_before;
        int u_before;
        bit leaving;
        entry = entries.pop_front();
        want.tag = entry.tag;
        want.due = cycle + 1;
        want.bumpless = 1'b0;
        want.want_bumpless = 0;
        bank_used = (entry.light && entry.tag.bank == 0) ? 8 : int'(entry.tag.bank);
        leaving = 1'b0;
        if (entry.tag.sample_ok && bank_used != last_bank) begin
          handover = last_u;
          if (bank_used == 8) begin
            seen_light_enter++;
            handover = entry.entry_ontime;
          end else if (last_bank == 8) begin
            seen_light_leave++;
            leaving = 1'b1;
          end else begin
            seen_bank_switch++;
          end
          want.bumpless = bumpless_checks_on && !leaving;
          want.want_bumpless = handover < tb_umax ? handover : tb_umax;
        end
        wvm_comp_light(int'(entry.light), entry.entry_ontime);
        wvm_comp_resume(entry.resume_ontime);
        integ_before = wvm_comp_integrator();
        want.ontime = wvm_comp_step(
          entry.reference,
          entry.volt,
          int'(entry.tag.sample_ok),
          int'(entry.tag.bank),
          int'(entry.tag.hold),
          int'(dist_saturated)
        );
        // Leaving diode emulation resumes the integrator at the resume on-time
        // given with the token, within the limits of the bank taken.
        if (leaving && bumpless_checks_on) begin
          longint resumed;
          longint low;
          longint high;
          resumed = longint'(entry.resume_ontime) <<< 16;
          low = longint'(active_bank[bank_used].int_min) <<< 16;
          high = longint'(active_bank[bank_used].int_max) <<< 16;
          resumed = resumed > high ? high : resumed < low ? low : resumed;
          check_resumed = 1'b1;
          want_resumed = resumed;
          seen_resume++;
        end
        if (entry.tag.sample_ok) begin
          u_before = last_u;
          last_bank = bank_used;
          last_u = want.ontime;
          if (shadow_step(
                  err_of(entry.reference, entry.volt), entry.reference - entry.volt, bank_used
              ))
            settled_step(entry, bank_used, integ_before, u_before);
          if (entry.tag.hold) seen_hold++;
          if (dist_saturated) seen_saturated++;
          if (want.ontime == tb_umax) seen_at_umax++;
          if (want.ontime == 0) seen_at_zero++;
          if (err_of(entry.reference, entry.volt) == 0 && entry.reference != entry.volt)
            seen_zero_bin++;
          if (err_of(
                  entry.reference, entry.volt
              ) == 8191 || err_of(
                  entry.reference, entry.volt
              ) == -8192)
            seen_err_sat++;
        end else begin
          seen_invalid++;
        end
        expects.push_back(want);
        check_integ = 1'b1;
        want_integ  = wvm_comp_integrator();
      end
    end
  end

  // OUTPUT CHECK
  // Outputs are compared half a clock after the edge that writes them.
  always @(negedge clk) begin
    if (rst_n && model_loaded) begin
      if (expects.size() > 0 && expects[0].due == cycle) begin
        expect_t want;
        want = expects.pop_front();
        check_int("output valid", int'(utok.valid), 1);
        check_int("output tag", longint'(utok.tag), longint'(want.tag));
        check_int("output u", int'(utok.ontime), want.ontime);
        if (want.bumpless) begin
          check_int("u across a bank switch or diode-emulation change", int'(utok.ontime),
                    want.want_bumpless);
          seen_bumpless++;
        end
      end else begin
        check_int("output valid without token", int'(utok.valid), 0);
      end
      if (check_integ) begin
        check_int("integrator", longint'(dut.integ_q), want_integ);
        check_integ = 1'b0;
      end
      if (check_resumed) begin
        check_int("integrator after diode emulation", longint'(dut.integ_q), want_resumed);
        check_resumed = 1'b0;
      end
      if (check_settled_step) begin
        check_int("settled integrator step", longint'(dut.integ_q), want_settled_integ);
        check_settled_step = 1'b0;
      end
    end
  end

  // STIMULUS
  int seed;
  int gap_min;
  int gap_max;
  int p_invalid;  // percent
  int p_hold;
  int p_saturated;
  int p_preset;
  int p_apply;
  int p_stage;
  int p_bank_change;
  int p_light;  // percent of ticks that drive diode emulation
  int err_mode;
  int bank_now;
  int ref_now;
  bit apply_next;

  function automatic int urange(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic bank_t random_bank(input int style);
    bank_t b;
    case (style)
      // modest gains and wide limits, used for the bumpless check
      0: begin
        b.kp = CoefW'(urange(-1023, 1023));
        b.ki = CoefW'(urange(-255, 255));
        b.kd = CoefW'(urange(-1023, 1023));
        b.shift = ShiftW'(urange(0, 16));
        b.int_min = IntLimW'(-(1 << 19));
        b.int_max = IntLimW'((1 << 19) - 1);
      end
      // typical loop gains
      1: begin
        b.kp = CoefW'(urange(0, 40000));
        b.ki = CoefW'(urange(0, 4000));
        b.kd = CoefW'(urange(0, 60000));
        b.shift = ShiftW'(urange(4, 12));
        b.int_min = IntLimW'(urange(-2000, 1000));
        b.int_max = IntLimW'(urange(20000, 140000));
      end
      // anything, including crossed limits and shifts above 16
      default: begin
        b.kp = CoefW'($urandom);
        b.ki = CoefW'($urandom);
        b.kd = CoefW'($urandom);
        b.shift = ShiftW'($urandom);
        b.int_min = IntLimW'($urandom);
        b.int_max = IntLimW'($urandom);
      end
    endcase
    return b;
  endfunction

  task automatic stage_cfg(input int style);
    for (int b = 0; b < NumPhases; b++) cfg.bank[b] = random_bank(style);
    cfg.period = TickW'(urange(PeriodMin, PeriodMax));
    cfg.min_off = MinTimeW'(urange(3, 31));
    cfg.ontime_max = chance(50) ? '1 : OnTimeW'(urange(1000, 140000));
  endtask

  // One clock of background activity
  // Between tokens the bus carries junk, which must be ignored while valid is low
  task automatic tick();
    @(negedge clk);
    vtok = vtok_t'({$urandom, $urandom});
    vtok.valid = 1'b0;
    dist_saturated = chance(p_saturated);
    // The light inputs draw no random numbers while unused, so the other
    // sections keep their stimulus
    if (p_light > 0) begin
      light = chance(p_light);
      entry_ontime = OnTimeW'($urandom);
      resume_ontime = OnTimeW'($urandom);
    end else begin
      light = 1'b0;
    end
    preset = 1'b0;
    if (chance(p_preset)) begin
      preset = 1'b1;
      preset_value = OnTimeW'($urandom);
    end
    if (chance(p_stage)) stage_cfg(2);
  endtask

  function automatic int pick_volt(input int r);
    case (err_mode)
      0: return r + urange(-40, 40);
      1: return r + urange(-3000, 3000);
      2: return chance(50) ? -(1 << 17) + urange(0, 100) : (1 << 17) - 1 - urange(0, 100);
      3: return r - urange(16, 800);
      4: return r + urange(16, 800);
      6: return r + urange(-12, 12);
      7: return r + urange(-40, 39);
      8: return r + (chance(50) ? urange(41, 60) : -urange(41, 60));
      9: return r + urange(-24, 23);
      default: return urange(-(1 << 17), (1 << 17) - 1);
    endcase
  endfunction

  task automatic send_token();
    @(negedge clk);
    drive_token();
  endtask

  task automatic drive_token();
    int gap;
    vtok = '0;
    vtok.valid = 1'b1;
    vtok.tag.sample_ok = !chance(p_invalid);
    vtok.tag.apply = apply_next || chance(p_apply);
    vtok.tag.hold = chance(p_hold);
    if (chance(p_bank_change)) bank_now = urange(0, NumPhases - 1);
    vtok.tag.bank = PhaseW'(bank_now);
    vtok.tag.count = CountW'(bank_now + 1);
    vtok.tag.subcycle = PhaseW'($urandom);
    vtok.tag.sublen = TickW'($urandom);
    vtok.tag.ripple_offset = 3'($urandom);
    vtok.volt = VoltW'(pick_volt(ref_now));
    reference = RefW'(ref_now);
    dist_saturated = chance(p_saturated);
    if (p_light > 0) begin
      light = chance(p_light);
      entry_ontime = OnTimeW'(chance(50) ? urange(0, 20000) : $urandom);
      resume_ontime = OnTimeW'(chance(50) ? urange(0, 20000) : $urandom);
    end else begin
      light = 1'b0;
    end
    preset = 1'b0;
    if (chance(p_preset)) begin
      preset = 1'b1;
      preset_value = OnTimeW'($urandom);
    end
    apply_next = 1'b0;
    gap = urange(gap_min, gap_max);
    for (int i = 1; i < gap; i++) tick();
  endtask

  task automatic tokens(input int count);
    for (int i = 0; i < count; i++) send_token();
  endtask

  task automatic quiet_knobs();
    gap_min = 5;
    gap_max = 8;
    p_invalid = 0;
    p_hold = 0;
    p_saturated = 0;
    p_preset = 0;
    p_apply = 0;
    p_stage = 0;
    p_bank_change = 0;
    p_light = 0;
    err_mode = 1;
  endtask

  task automatic apply_cfg(input int style);
    stage_cfg(style);
    apply_next = 1'b1;
  endtask

  task automatic do_reset(input int clocks);
    rst_n = 1'b0;
    vtok  = '0;
    seen_reset++;
    model_reset();
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset lands a random number of clocks after a token, often mid-flight
  task automatic reset_in_flight();
    @(negedge clk);
    vtok = '0;
    vtok.valid = 1'b1;
    vtok.tag.sample_ok = 1'b1;
    vtok.tag.bank = PhaseW'(bank_now);
    vtok.tag.count = CountW'(bank_now + 1);
    vtok.volt = VoltW'(pick_volt(ref_now));
    reference = RefW'(ref_now);
    repeat (urange(0, 4)) tick();
    #1;
    do_reset(urange(1, 3));
    if (chance(50)) begin
      drive_token();
      seen_token_at_release++;
    end else begin
      tick();
    end
  endtask


  // A run that settles, a quiet stretch within 2 LSB, then a 3 LSB error
  task automatic settle_and_leave();
    err_mode = 6;
    tokens(urange(33, 70));
    err_mode = 7;
    tokens(urange(20, 200));
    err_mode = 8;
    tokens(urange(1, 4));
  endtask
  // RESUME AFTER A SOFT START IN DIODE EMULATION
  // A preset at the on-time soft start left, light-load tokens at that
  // on-time, then one token outside diode emulation. The integrator must
  // take R * P * 4 / Vin for 0.8 V at 12 V, not the preset.
  task automatic resume_after_soft_start(input int period, input int soft_start_ontime);
    int want;
    quiet_knobs();
    err_mode = 0;
    ref_now = 25600;
    bank_now = 0;
    stage_cfg(0);
    cfg.period = TickW'(period);
    cfg.min_off = MinTimeW'(3);
    cfg.ontime_max = '1;
    apply_next = 1'b1;
    tokens(3);
    repeat (8) tick();
    @(negedge clk);
    preset = 1'b1;
    preset_value = OnTimeW'(soft_start_ontime);
    tick();
    repeat (6) tick();
    p_light = 100;
    tokens(4);
    p_light = 0;
    light = 1'b0;
    want = wvm_light_resume(ref_now, 3000, period);
    check_int("resume model against the duty at 0.8 V and 12 V", want,
              longint'($floor(0.8 / 12.0 * real'(period) * 512.0)));
    resume_ontime = OnTimeW'(want);
    send_token();
    check_int("integrator after diode emulation from soft start", longint'(dut.integ_q),
              longint'(want) <<< 16);
    seen_soft_start_resume++;
    tokens(10);
  endtask

  initial begin
    int scenario;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle  = 0;
    // A falling edge on rst_n resets the flops at once, as at power-up
    rst_n  = 1'b1;
    #1;
    rst_n = 1'b0;
    cfg = '0;
    vtok = '0;
    reference = '0;
    preset = 1'b0;
    preset_value = '0;
    dist_saturated = 1'b0;
    light = 1'b0;
    entry_ontime = '0;
    resume_ontime = '0;
    cfg_light = '{
        kp: 18'sd52736,
        ki: 18'sd5274,
        kd: '0,
        shift: 5'd8,
        int_min: '0,
        int_max: 20'sd131071
    };
    apply_next = 1'b0;
    bank_now = 0;
    ref_now = 25600;
    bumpless_checks_on = 1'b0;
    model_reset();
    quiet_knobs();
    stage_cfg(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();

    // ZERO-ERROR BIN
    // The error rounds to whole ADC LSB, so +-8 around the reference is zero
    err_mode = 0;
    tokens(200);
    ref_now = 25607;
    tokens(100);

    // SETTLED BAND
    // Settle on small errors, stay quiet within 2 LSB while the integrator
    // creeps, leave at 3 LSB, and fail to settle on a run with a biased sum
    ref_now = 25600;
    for (int i = 0; i < 6; i++) begin
      settle_and_leave();
    end
    err_mode = 9;
    tokens(200);
    err_mode = 6;
    tokens(40);
    p_bank_change = 20;
    tokens(100);
    p_bank_change = 0;
    p_preset = 5;
    tokens(100);
    p_preset = 0;

    // LIGHT-LOAD SETTLED BAND
    // The same band in the light-load bank, where quiet tokens keep a
    // proportional term on the filtered error
    bank_now = 0;
    p_light  = 100;
    for (int i = 0; i < 4; i++) begin
      repeat (8) tick();
      cfg_light = random_bank(1);
      wvm_comp_light_bank(int'(cfg_light.kp), int'(cfg_light.ki), int'(cfg_light.kd),
                          int'(cfg_light.shift), int'(cfg_light.int_min), int'(cfg_light.int_max));
      settle_and_leave();
    end
    p_light = 0;
    tokens(10);

    // SATURATE HIGH, THEN LOW, ANTI-WINDUP
    apply_cfg(1);
    err_mode = 3;
    tokens(150);
    err_mode = 4;
    tokens(150);
    err_mode = 2;
    tokens(80);

    // DISTRIBUTOR SATURATION AND TAG HOLD
    err_mode = 1;
    p_saturated = 60;
    tokens(100);
    p_saturated = 0;
    p_hold = 60;
    tokens(100);
    p_hold = 0;

    // INVALID SAMPLES
    p_invalid = 40;
    tokens(100);
    p_invalid = 0;

    // BANK SWITCHES, EVERY BANK
    apply_cfg(0);
    bumpless_checks_on = 1'b1;
    err_mode = 0;
    p_bank_change = 35;
    tokens(50);
    for (int b = 0; b < NumPhases; b++) begin
      bank_now = b;
      p_bank_change = 0;
      tokens(6);
    end
    tokens(150);
    bumpless_checks_on = 1'b0;
    err_mode = 1;
    tokens(150);

    // DIODE EMULATION ENTRY AND EXIT
    // The light-load bank is direct, so it changes only with the pipeline
    // empty. Its wide limits let the handover on-time through unclamped.
    bumpless_checks_on = 1'b1;
    err_mode = 0;
    for (int i = 0; i < 12; i++) begin
      repeat (8) tick();
      cfg_light = random_bank(0);
      wvm_comp_light_bank(int'(cfg_light.kp), int'(cfg_light.ki), int'(cfg_light.kd),
                          int'(cfg_light.shift), int'(cfg_light.int_min), int'(cfg_light.int_max));
      bank_now = 0;
      p_light  = 100;
      tokens(urange(3, 20));
      p_light = 0;
      tokens(urange(3, 20));
      p_bank_change = 30;
      p_light = 60;
      tokens(urange(3, 20));
      p_bank_change = 0;
    end
    bumpless_checks_on = 1'b0;
    err_mode = 1;
    p_light = 50;
    tokens(150);
    p_light = 0;
    resume_after_soft_start(64, 1843);
    resume_after_soft_start(256, 3684);

    // PRESET, INCLUDING WHILE TOKENS ARE IN FLIGHT
    p_bank_change = 10;
    p_preset = 8;
    tokens(200);
    p_preset = 0;

    // APPLY MARKS CHANGE LIMITS, STAGING ALONE DOES NOT
    p_stage  = 10;
    for (int i = 0; i < 20; i++) begin
      apply_cfg(chance(50) ? 1 : 2);
      tokens(10);
    end
    p_stage = 0;

    // RESET IN MID-STREAM
    for (int i = 0; i < 6; i++) begin
      apply_cfg(1);
      tokens(urange(5, 30));
      reset_in_flight();
    end

    // RANDOM MIX
    for (int i = 0; i < 200; i++) begin
      scenario = urange(0, 5);
      err_mode = urange(0, 9);
      p_invalid = urange(0, 20);
      p_hold = urange(0, 20);
      p_saturated = urange(0, 30);
      p_preset = urange(0, 3);
      p_apply = urange(0, 5);
      p_stage = urange(0, 5);
      p_bank_change = urange(0, 30);
      p_light = urange(0, 100);
      gap_max = urange(5, 12);
      ref_now = urange(0, 65535);
      if (scenario == 0) apply_cfg(urange(0, 2));
      tokens(urange(5, 40));
      if (scenario == 5 && chance(30)) begin
        reset_in_flight();
      end
    end

    quiet_knobs();
    tokens(10);
    repeat (10) tick();
    finish_test();
  end

  // WATCHDOG
  int wall;
  always @(posedge clk) begin
    wall++;
    if (wall > WatchdogCycles) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  function automatic void need(input string what, input int count);
    checks++;
    if (count == 0) fail($sformatf("stimulus never reached: %s", what));
  endfunction

  task automatic finish_test();
    need("tokens", seen_tokens);
    need("invalid samples", seen_invalid);
    need("tag hold", seen_hold);
    need("distributor saturation", seen_saturated);
    need("bank switch", seen_bank_switch);
    need("bumpless check", seen_bumpless);
    need("apply", seen_apply);
    need("preset", seen_preset);
    need("deferred preset", seen_preset_deferred);
    need("output at umax", seen_at_umax);
    need("output at zero", seen_at_zero);
    need("zero-error bin", seen_zero_bin);
    need("error saturation", seen_err_sat);
    need("reset", seen_reset);
    need("token on the first clock after reset", seen_token_at_release);
    need("settling", seen_settle);
    need("settling refused on a biased run", seen_settle_refused);
    need("quiet token with a nonzero error", seen_quiet_error);
    need("quiet token with a sub-LSB error only", seen_quiet_sub);
    need("quiet light-load token with a nonzero fine error", seen_quiet_light);
    need("leaving the settled band", seen_leave);
    need("settled integrator step", seen_settled_step);
    need("diode-emulation entry", seen_light_enter);
    need("diode-emulation exit", seen_light_leave);
    need("integrator resumed after diode emulation", seen_resume);
    need("resume after a soft start in diode emulation", seen_soft_start_resume);
    $display("tokens %0d, invalid %0d, hold %0d, saturated %0d, bank switches %0d, applies %0d",
             seen_tokens, seen_invalid, seen_hold, seen_saturated, seen_bank_switch, seen_apply);
    $display("presets %0d, deferred %0d, at umax %0d, at zero %0d, resets %0d", seen_preset,
             seen_preset_deferred, seen_at_umax, seen_at_zero, seen_reset);
    $display("settled %0d, refused %0d, quiet errors %0d, sub-LSB %0d, light %0d, left %0d",
             seen_settle, seen_settle_refused, seen_quiet_error, seen_quiet_sub, seen_quiet_light,
             seen_leave);
    $display("diode-emulation entries %0d, exits %0d, settled steps %0d", seen_light_enter,
             seen_light_leave, seen_settled_step);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && checks > 0) $display("RESULT PASS");
    else if (errors == 0) $display("RESULT FAIL no checks ran");
    else $display("RESULT FAIL %s", first_error);
    $finish;
  endtask

endmodule
