// Distributor testbench against the reference model.
module tb_dist;
  import wv_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void wvm_dist_reset();
  import "DPI-C" function void wvm_dist_config(
    input int min_on,
    input int min_off,
    input int period,
    input int scale
  );
  import "DPI-C" function int wvm_dist_step(
    input int command,
    input int count,
    input int sublen,
    input int switching,
    input int restart,
    input int trim[8],
    output int state[8],
    output int off_tick[8],
    output int late[8],
    output int taps[8],
    output int saturated,
    output int error
  );
  import "DPI-C" function int wvm_dist_firing_pointer();
  import "DPI-C" function int wvm_dist_row(input int phase);
  import "DPI-C" function void wvm_dist_force(
    input int force_on,
    input int force_off,
    input int high[8]
  );

  localparam int Latency = 3;
  localparam int TrimMax = 2 ** FineW - 1;
  localparam int CmdMax = 2 ** (CmdW - 1) - 1;

  // DUT
  logic                     clk;
  logic                     rst_n;
  cfg_t                     cfg;
  logic                     switching;
  logic                     restart;
  logic                     force_on;
  ctok_t                    ctok;
  trim_t    [NumPhases-1:0] trim;
  logic     [   ScaleW-1:0] scale;
  logic                     track;
  plan_t                    plan;
  residue_t                 residue;
  logic                     saturated;
  logic                     residue_error;
  logic     [         15:0] residue_errors;

  wv_dist u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .switching          (switching),
      .restart            (restart),
      .comb_dist_ctok     (ctok),
      .bal_dist_trim      (trim),
      .nlt_dist_force_on  (force_on),
      .nlt_dist_force_off (1'b0),
      .dpwm_dist_high     ('0),
      .cal_dist_scale     (scale),
      .cal_dist_track     (track),
      .dist_dpwm_plan     (plan),
      .dist_dpwm_forced   (),
      .dist_comb_residue  (residue),
      .dist_comp_saturated(saturated),
      .dist_residue_error (residue_error),
      .dist_residue_errors(residue_errors)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // RESULT
  int unsigned cycle;
  int unsigned watchdog;  // about twice the clocks the run needs
  int unsigned checks;
  int unsigned errors;
  string       scenario;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d [%s] %s", cycle, scenario, what);
  endtask

  task automatic finish_test();
    $display("checks %0d, errors %0d, cycles %0d", checks, errors, cycle);
    if (errors != 0) $display("RESULT FAIL %0d mismatches", errors);
    else if (checks == 0) $display("RESULT FAIL no checks ran");
    else $display("RESULT PASS");
    $finish;
  endtask

  // SCENARIO COUNTS
  int unsigned seen_skip;
  int unsigned seen_reached;
  int unsigned seen_restart;
  int unsigned seen_forced_restart;
  int unsigned seen_stopped;
  int unsigned seen_young;  // newest passed over less than a period after its on edge
  logic        young_newest_s9;
  int unsigned seen_full;
  int unsigned seen_saturated;
  int unsigned seen_count_change;
  int unsigned seen_guard          [NumPhases];
  int unsigned seen_clip_low       [NumPhases];
  int unsigned seen_clip_high      [NumPhases];
  count_t      previous_count;
  int unsigned seen_row            [1:4];  // rows of the fine fraction table
  int unsigned seen_start_late;  // newest started late after a late end at S - min_off
  int unsigned seen_chain_end      [2];  // chain ends by their late record
  int unsigned seen_tracked;

  // MIRROR OF THE SPECIFIED INPUT RULES
  typedef struct {
    int min_on;
    int min_off;
    int period;
    int scale;
  } active_t;

  typedef struct {
    int unsigned due;
    tag_t tag;
    int state[8];
    int off_tick[8];
    int late[8];
    int taps[8];
    int residue;
    int saturated;
    int reached;
    int error;
    int pointer;
    logic restart;
  } expect_t;

  active_t     active;
  logic        pending;
  expect_t     queue        [$];
  logic        residue_due;
  expect_t     last_plan;
  logic        error_sticky;
  int unsigned error_count;

  task automatic clear_mirror();
    active  = '{0, 0, 0, 0};
    pending = 1'b0;
    queue.delete();
    residue_due  = 1'b0;
    error_sticky = 1'b0;
    error_count  = 0;
    wvm_dist_reset();
  endtask

  // Mirrors the clock that the DUT is about to sample.
  task automatic mirror_inputs();
    logic event_now;
    event_now = restart || !switching;
    if (!switching || (ctok.valid && ctok.tag.apply)) begin
      active = '{
          int'(cfg.min_on),
          int'(cfg.min_off),
          int'(cfg.period),
          int'(scale)
      };
    end else if (ctok.valid && track && ctok.tag.subcycle == '0) begin
      if (switching) seen_tracked++;
      active.scale = int'(scale);
    end
    if (ctok.valid) begin
      expect_t item;
      int trims[8];
      for (int n = 0; n < 8; n++) trims[n] = int'(trim[n]);
      item.due = cycle + Latency;
      item.tag = ctok.tag;
      item.restart = pending || event_now;
      wvm_dist_config(active.min_on, active.min_off, active.period, active.scale);
      wvm_dist_force(int'(force_on), 0, '{default: 0});
      item.residue = wvm_dist_step(
          int'(ctok.command),
          int'(ctok.tag.count),
          int'(ctok.tag.sublen),
          int'(switching),
          int'(item.restart),
          trims,
          item.state,
          item.off_tick,
          item.late,
          item.taps,
          item.saturated,
          item.error
      );
      item.pointer = wvm_dist_firing_pointer();
      for (int n = 0; n < NumPhases; n++) begin
        int row;
        row = wvm_dist_row(n);
        if (row % 8 != 0) seen_row[row%8]++;
        if (row / 8 % 2 != 0) seen_start_late++;
        if (row / 16 % 2 != 0) seen_chain_end[item.late[n]]++;
      end
      item.reached = int'(switching && active.period != 0 &&
                          (item.residue == active.period * 2048 ||
                           item.residue == -active.period * 2048));
      queue.push_back(item);
      pending = 1'b0;
    end else begin
      pending = pending || event_now;
    end
  endtask

  // OUTPUT CHECKS
  int unsigned fired       [NumPhases];
  logic        track_fired;

  task automatic check_outputs();
    logic masked;

    // residue and flags, one clock after their plan
    if (residue_due) begin
      masked = pending;
      foreach (queue[j]) if (queue[j].restart) masked = 1'b1;
      checks++;
      if (residue !== (masked ? residue_t'(0) : residue_t'(last_plan.residue)))
        fail($sformatf("residue %0d, model %0d, masked %0b", residue, last_plan.residue, masked));
      if (saturated !== (!masked && last_plan.saturated != 0))
        fail($sformatf("saturated %0b, model %0d", saturated, last_plan.saturated));
      if (last_plan.reached != 0) begin
        seen_reached++;
        error_sticky = 1'b1;
        if (error_count < 65535) error_count++;
      end
      if ((last_plan.error != 0) != (last_plan.reached != 0))
        fail($sformatf("model reports bound %0d, residue %0d", last_plan.error, last_plan.residue));
      if (residue_error !== error_sticky || residue_errors !== 16'(error_count))
        fail($sformatf(
             "error %0b count %0d, expected %0b %0d",
             residue_error,
             residue_errors,
             error_sticky,
             error_count
             ));
      residue_due = 1'b0;
    end

    // plan
    if (plan.valid) begin
      if (queue.size() == 0) begin
        fail("plan without a token");
      end else begin
        expect_t item;
        item = queue.pop_front();
        checks++;
        if (item.due != cycle) fail($sformatf("plan latency, due at %0d", item.due));
        if (plan.tag !== item.tag) fail("plan tag differs from the token tag");
        for (int n = 0; n < NumPhases; n++) begin
          phase_plan_t got;
          got = plan.phase[n];
          if (int'(got.state) != item.state[n] || int'(got.off_tick) != item.off_tick[n] ||
              int'(got.late) != item.late[n] || int'(got.taps) != item.taps[n]) begin
            fail($sformatf(
                 "phase %0d: state %0d tick %0d late %0d taps %0d, model %0d %0d %0d %0d",
                 n,
                 got.state,
                 got.off_tick,
                 got.late,
                 got.taps,
                 item.state[n],
                 item.off_tick[n],
                 item.late[n],
                 item.taps[n]
                 ));
          end
          if (track_fired && got.state inside {PhOn, PhMod}) fired[n]++;
        end
        if (int'(u_dut.pointer_q) != item.pointer)
          fail($sformatf("firing pointer %0d, model %0d", u_dut.pointer_q, item.pointer));
        last_plan   = item;
        residue_due = 1'b1;
      end
    end
    if (queue.size() != 0 && cycle > queue[0].due) begin
      fail("plan missing");
      void'(queue.pop_front());
    end
  endtask

  // CLOCK AND WATCHDOG
  task automatic next_clock();
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) begin
      fail("watchdog expired");
      finish_test();
    end
    ctok.valid = 1'b0;
    restart = 1'b0;
    force_on = 1'b0;
    if (rst_n) check_outputs();
  endtask

  // Drives the inputs set by the caller for one clock.
  task automatic drive();
    mirror_inputs();
  endtask

  // STIMULUS STATE
  int   period;
  int   count;
  int   subcycle;
  int   level;  // comb output while the residue is fed back
  logic feedback;
  int   trim_mode;
  logic force_command;
  int   forced_value;

  function automatic int sublen_of(input int p, input int n, input int k);
    return ((k + 1) * p) / n - (k * p) / n;
  endfunction

  function automatic int shortest(input int p);
    int s;
    s = p;
    for (int n = 1; n <= NumPhases; n++)
    for (int k = 0; k < n; k++) if (sublen_of(p, n, k) < s) s = sublen_of(p, n, k);
    return s;
  endfunction

  function automatic int pick(input int low, input int high);
    return (high <= low) ? low : low + int'($urandom_range(0, high - low));
  endfunction

  task automatic pick_min_times();
    int room;
    room = shortest(period);
    cfg.min_on = 5'(pick(3, (room - 3 > 31) ? 31 : room - 3));
    room = room - int'(cfg.min_on);
    cfg.min_off = 5'(pick(3, room > 31 ? 31 : room));
  endtask

  int fixed_scale;  // scale of the next starts, or -1 for a random one

  task automatic pick_calibration();
    if (fixed_scale >= 0) begin
      scale = ScaleW'(fixed_scale);
    end else begin
      case ($urandom_range(
          0, 7
      ))
        0: scale = '1;  // SCALE_MAX
        1: scale = ScaleW'(pick(53760, 65535));
        default: scale = ScaleW'(pick(32256, 53760));  // 42 taps a tick, plus or minus 25%
      endcase
    end
  endtask

  task automatic pick_trims();
    for (int n = 0; n < NumPhases; n++) begin
      case (trim_mode)
        0: trim[n] = '0;
        1: trim[n] = trim_t'(pick(-1024, 1024));
        2: trim[n] = ($urandom_range(0, 1) == 1) ? trim_t'(TrimMax) : trim_t'(-TrimMax - 1);
        default: begin
          case ($urandom_range(
              0, 5
          ))
            0: trim[n] = trim_t'(TrimMax);
            1: trim[n] = trim_t'(-TrimMax - 1);
            2: trim[n] = '0;
            default: trim[n] = trim_t'(pick(-4096, 4096));
          endcase
        end
      endcase
    end
  endtask

  function automatic int pick_command(input int n, input int s);
    int sf;
    int total;
    sf = s * 512;
    total = n * sf;
    case ($urandom_range(
        0, 19
    ))
      0: return 0;
      1: return total + pick(0, 3 * sf);
      2: return total - pick(0, 2 * int'(cfg.min_off) * 512);
      3: return -pick(1, 4 * sf);
      4: return pick(0, int'(cfg.min_on) * 512);
      5: return pick(0, n) * sf + pick(-1, 1);
      6: return ($urandom_range(0, 1) == 1) ? CmdMax : -CmdMax - 1;
      7: return -int'(cfg.period) * 2048 + pick(-1, 1);
      default: return pick(0, total);
    endcase
  endfunction

  // One token, then a gap of at least five clocks in all.
  task automatic token(input logic apply = 1'b0, input int gap = -1);
    int s;
    int command;
    int spacing;
    s = sublen_of(period, count, subcycle);
    if (force_command) command = forced_value;
    else if (feedback) command = level + int'(residue) + pick(-64, 64);
    else command = pick_command(count, s);
    if (command > CmdMax) command = CmdMax;
    if (command < -CmdMax - 1) command = -CmdMax - 1;
    if ($urandom_range(0, 3) == 0) pick_trims();

    ctok.valid = 1'b1;
    ctok.command = cmd_t'(command);
    ctok.tag = '0;
    ctok.tag.sample_ok = 1'b1;
    ctok.tag.apply = apply;
    ctok.tag.hold = $urandom_range(0, 15) == 0;
    ctok.tag.count = count_t'(count);
    ctok.tag.bank = phase_t'(count - 1);
    ctok.tag.subcycle = phase_t'(subcycle);
    ctok.tag.sublen = tick_t'(s);
    drive();
    subcycle = (subcycle + 1) % count;

    spacing  = (gap < 0) ? pick(5, 9) : gap;
    for (int i = 1; i < spacing; i++) begin
      next_clock();
      drive();
    end
    next_clock();
  endtask

  task automatic set_count(input int n);
    count = n;
    subcycle = 0;
  endtask

  task automatic apply_new_config();
    pick_min_times();
    pick_calibration();
    token(1'b1);
  endtask

  task automatic stop_switching(input int clocks);
    switching = 1'b0;
    for (int i = 0; i < clocks; i++) begin
      drive();
      next_clock();
    end
    switching = 1'b1;
  endtask

  task automatic do_reset(input int clocks);
    rst_n = 1'b0;
    for (int i = 0; i < clocks; i++) next_clock();
    clear_mirror();
    switching = 1'b0;
    rst_n = 1'b1;
    checks++;
    if (plan.valid !== 1'b0 || residue !== '0 || residue_error !== 1'b0 || residue_errors !== '0)
      fail("outputs not cleared by reset");
  endtask

  // Starts switching after the stopped copies of the configuration were taken.
  task automatic start(input int p, input int n);
    period = p;
    cfg.period = tick_t'(p);
    pick_min_times();
    pick_calibration();
    track = $urandom_range(0, 3) == 0;
    set_count(n);
    switching = 1'b0;
    drive();
    next_clock();
    switching = 1'b1;
  endtask

  task automatic expect_every_phase(input string what);
    checks++;
    for (int n = 0; n < count; n++) begin
      if (fired[n] == 0) fail($sformatf("%s: phase %0d never fired", what, n));
    end
  endtask

  task automatic clear_fired();
    foreach (fired[n]) fired[n] = 0;
  endtask

  // DIRECTED SCENARIOS
  task automatic directed();
    int periods[3] = '{64, 100, 256};
    int change_periods[2] = '{128, 64};
    int change_counts[7] = '{4, 2, 3, 4, 1, 2, 8};

    foreach (periods[pi]) begin
      for (int n = 1; n <= NumPhases; n++) begin
        scenario = $sformatf("zero and full, P %0d N %0d", periods[pi], n);
        start(periods[pi], n);
        feedback  = 1'b0;
        trim_mode = 0;
        pick_trims();
        for (int t = 0; t < 2 * n; t++) token_fixed(0);
        for (int t = 0; t < 4 * n; t++) token_fixed(n * sublen_of(period, n, subcycle) * 512);
        for (int t = 0; t < 4 * n; t++) token_fixed((n + 2) * sublen_of(period, n, subcycle) * 512);
        for (int t = 0; t < 2 * n; t++) token_fixed(0);
      end
    end

    // uneven residue at N = 5 and 7 with the residue fed back
    foreach (periods[pi]) begin
      for (int n = 5; n <= 7; n += 2) begin
        scenario = $sformatf("fed back, P %0d N %0d", periods[pi], n);
        start(periods[pi], n);
        feedback  = 1'b1;
        trim_mode = 1;
        pick_trims();
        level = pick(1, (periods[pi] - int'(cfg.min_off)) * 512 - 1);
        for (int t = 0; t < 40 * n; t++) token();
      end
    end

    // min-on skipping and rotation
    for (int n = 2; n <= NumPhases; n += 6) begin
      foreach (periods[pi]) begin
        scenario = $sformatf("skip rotation, P %0d N %0d", periods[pi], n);
        start(periods[pi], n);
        feedback  = 1'b1;
        trim_mode = 0;
        pick_trims();
        level = int'(cfg.min_on) * 512 * 4 / 5;
        for (int t = 0; t < 4 * n; t++) token();
        clear_fired();
        track_fired = 1'b1;
        for (int t = 0; t < 20 * n; t++) token();
        track_fired = 1'b0;
        expect_every_phase(scenario);
      end
    end

    // trims at their clip limits
    foreach (periods[pi]) begin
      for (int n = 1; n <= NumPhases; n++) begin
        scenario = $sformatf("trim limits, P %0d N %0d", periods[pi], n);
        start(periods[pi], n);
        feedback  = 1'b0;
        trim_mode = 2;
        for (int t = 0; t < 6 * n; t++) begin
          pick_trims();
          token();
        end
      end
    end

    // saturation and the residue bound
    foreach (periods[pi]) begin
      scenario = $sformatf("bound, P %0d", periods[pi]);
      start(periods[pi], 4);
      trim_mode = 0;
      pick_trims();
      for (int t = 0; t < 12; t++) token_fixed(CmdMax);
      for (int t = 0; t < 12; t++) token_fixed(-CmdMax - 1);
      for (int t = 0; t < 8; t++) token_fixed(5 * sublen_of(period, count, subcycle) * 512);

      // exactly at the bound and one LSB either side, nothing delivered or a
      // full chain delivered
      for (int delta = -1; delta <= 1; delta++) begin
        token_fixed(-int'(cfg.period) * 2048 + delta);
        token_fixed(int'(cfg.period) * 2048 + delta + count * sublen_of(period, count, subcycle
                    ) * 512 - int'(cfg.min_off) * 512);
      end
    end

    // N changes with chains in flight
    foreach (periods[pi]) begin
      int counts[8] = '{8, 4, 1, 8, 3, 6, 2, 7};
      scenario = $sformatf("N change, P %0d", periods[pi]);
      start(periods[pi], 8);
      feedback  = 1'b1;
      trim_mode = 1;
      for (int c = 0; c < 8; c++) begin
        set_count(counts[c]);
        level = pick(0, 3) * sublen_of(period, count, 0) * 512 + pick(0, 511) * 64;
        for (int t = 0; t < 3 * count + int'($urandom_range(0, 2)); t++) token();
      end
    end

    // N changes at period boundaries, with and without slot rotations, at
    // P = 128 and 64. wv_dist_edge_chk asserts on edges a period apart and
    // the model keeps each passed-over subcycle in the residue.
    foreach (change_periods[pi]) begin
      scenario = $sformatf("N change after rotations, P %0d", change_periods[pi]);
      start(change_periods[pi], 4);
      feedback  = 1'b1;
      trim_mode = 0;
      pick_trims();
      for (int round = 0; round < 4; round++) begin
        foreach (change_counts[c]) begin
          set_count(change_counts[c]);
          if (round % 2 == 0) level = 6000;
          else level = int'(cfg.min_on) * 512 * 4 / 5;
          for (int t = 0; t < 3 * count; t++) token();
        end
      end
    end

    fine_rows();

    // restart in every position relative to a token
    scenario = "restart";
    start(100, 4);
    feedback = 1'b1;
    level = 5 * 25 * 512 / 2;
    for (int gap = 0; gap < 6; gap++) begin
      for (int t = 0; t < 6; t++) token();
      restart_at(gap);
    end

    // A forced token that takes a restart keeps the zero residue it was
    // planned with, and the next token must not see the residue from before.
    scenario = "forced restart";
    for (int k = 0; k < 3; k++) begin
      level = (2 + k) * 25 * 512;
      for (int t = 0; t < 6; t++) token();
      restart_at(0, 1'b1);
      for (int t = 0; t < 2; t++) token();
    end

    // switching low between and around tokens
    scenario = "switching low";
    for (int t = 0; t < 6; t++) token();
    stop_switching(1);
    for (int t = 0; t < 6; t++) token();
    stop_switching(12);
    for (int t = 0; t < 6; t++) token();

    // tokens every second and third clock, the fastest the unit takes
    scenario  = "back to back";
    feedback  = 1'b0;
    trim_mode = 3;
    for (int n = 1; n <= NumPhases; n++) begin
      set_count(n);
      for (int t = 0; t < 4 * n; t++) token(1'b0, pick(2, 3));
    end

    // apply of new minimum times and calibration
    scenario = "apply";
    start(64, 8);
    for (int t = 0; t < 8; t++) begin
      apply_new_config();
      for (int u = 0; u < 5; u++) token();
    end

    // reset under traffic, then a token in the first clock after it
    scenario = "reset";
    for (int offset = 0; offset < 4; offset++) begin
      for (int t = 0; t < 5; t++) token();
      token_then_reset(offset);
      for (int t = 0; t < 5; t++) token();
    end
  endtask

  // Chains of a fixed length k at fixed scales. Every token makes positions 0
  // to k-1 On and ends the chain of position k at m, so each chain end meets
  // the late bit that its newest plan guessed k tokens before. k = N - 1
  // ends in the last position, and N = 1 has only newest phases.
  function automatic int chain_amount(input int s, input int cap);
    int fraction;
    case ($urandom_range(
        0, 4
    ))
      0: fraction = pick(0, 16);
      1: fraction = pick(16, 140);
      2: fraction = pick(480, 511);
      3: return cap - pick(0, 700);
      default: fraction = pick(140, 480);
    endcase
    return pick(0, s - 1) * 512 + fraction;
  endfunction

  task automatic fine_rows();
    int scales[5] = '{57344, 34406, 32256, 53760, 65535};
    int s;
    int cap;
    int chain;
    foreach (scales[si]) begin
      for (int n = 1; n <= 3; n++) begin
        scenario = $sformatf("fine rows, scale %0d N %0d", scales[si], n);
        fixed_scale = scales[si];
        start((si % 2 == 0) ? 64 : 100, n);
        fixed_scale = -1;
        feedback  = 1'b0;
        trim_mode = si % 2;
        pick_trims();
        for (int t = 0; t < 60 * n; t++) begin
          s = sublen_of(period, count, subcycle);
          chain = (n == 1) ? 0 : pick(1, n - 1);
          cap = s * 512 - ((chain == n - 1) ? int'(cfg.min_off) * 512 : 0);
          token_fixed(chain * s * 512 + chain_amount(s, cap));
        end
      end
    end
  endtask

  // Token with a given command, trims as they are.
  task automatic token_fixed(input int command);
    logic keep;
    int   saved;
    keep = feedback;
    feedback = 1'b0;
    saved = level;
    force_command = 1'b1;
    forced_value = command;
    token();
    force_command = 1'b0;
    feedback = keep;
    level = saved;
  endtask

  // Restart a given number of clocks after the latest token arrived.
  task automatic restart_at(input int offset, input bit forced = 1'b0);
    int s;
    s = sublen_of(period, count, subcycle);
    force_on = forced && offset == 0;
    ctok.valid = 1'b1;
    ctok.command = cmd_t'(level + int'(residue));
    ctok.tag = '0;
    ctok.tag.sample_ok = 1'b1;
    ctok.tag.count = count_t'(count);
    ctok.tag.bank = phase_t'(count - 1);
    ctok.tag.subcycle = phase_t'(subcycle);
    ctok.tag.sublen = tick_t'(s);
    if (offset == 0) restart = 1'b1;
    drive();
    subcycle = (subcycle + 1) % count;
    for (int i = 1; i < 6; i++) begin
      next_clock();
      if (i == offset) restart = 1'b1;
      drive();
    end
    next_clock();
  endtask

  // Reset a given number of clocks after a token. The first clock after the
  // reset carries a token taken while switching is still low.
  task automatic token_then_reset(input int offset);
    int s;
    s = sublen_of(period, count, subcycle);
    ctok.valid = 1'b1;
    ctok.command = cmd_t'(pick_command(count, s));
    ctok.tag = '0;
    ctok.tag.sample_ok = 1'b1;
    ctok.tag.count = count_t'(count);
    ctok.tag.bank = phase_t'(count - 1);
    ctok.tag.sublen = tick_t'(s);
    drive();
    for (int i = 0; i < offset; i++) begin
      next_clock();
      drive();
    end
    do_reset(pick(1, 3));
    set_count(pick(1, NumPhases));
    token();
    start(period, count);
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(input int tokens);
    int periods[3] = '{64, 100, 256};
    scenario = "random";
    start(periods[$urandom_range(0, 2)], pick(1, NumPhases));
    for (int t = 0; t < tokens; t++) begin
      case ($urandom_range(
          0, 199
      ))
        0: token_then_reset(pick(0, 4));
        1, 2: restart_at(pick(0, 5), $urandom_range(0, 3) == 0);
        3, 4: stop_switching(pick(1, 12));
        5, 6, 7: apply_new_config();
        8, 9: start(periods[$urandom_range(0, 2)], pick(1, NumPhases));
        default: begin
          if (subcycle == 0 && $urandom_range(0, 15) == 0) set_count(pick(1, NumPhases));
          if ($urandom_range(0, 63) == 0) begin
            feedback = !feedback;
            level = pick(0, (period - int'(cfg.min_off)) * 512 - 1);
          end
          if ($urandom_range(0, 31) == 0) trim_mode = pick(0, 3);
          if ($urandom_range(0, 63) == 0) pick_calibration();
          if (!feedback && $urandom_range(0, 7) == 0) token(1'b0, pick(2, 4));
          else token();
        end
      endcase
    end
  endtask

  // Each named case must occur at least once, so a run that misses one fails.
  always @(posedge clk) begin
    young_newest_s9 <= rst_n && u_dut.valid_s8 && u_dut.running_s8
                       && u_dut.young_s8[u_dut.pointer_s8];
    if (rst_n && u_dut.valid_s9 && u_dut.running_s9 && young_newest_s9 && u_dut.skip) seen_young++;
    if (rst_n && u_dut.valid_s9) begin
      if (!u_dut.running_s9) seen_stopped++;
      if (u_dut.running_s9 && u_dut.skip) seen_skip++;
      if (u_dut.running_s9 && u_dut.restart_s9) seen_restart++;
      if (u_dut.running_s9 && u_dut.restart_s9 && u_dut.force_on_s9) seen_forced_restart++;
      if (u_dut.running_s9 && u_dut.quotient_s9 == u_dut.tag_s9.count) seen_full++;
      if (u_dut.running_s9 && u_dut.tag_s9.count != previous_count) seen_count_change++;
      previous_count <= u_dut.tag_s9.count;
    end
    if (rst_n && u_dut.valid_s10 && u_dut.running_s10 && u_dut.saturated_q) seen_saturated++;
  end

  for (genvar n = 0; n < NumPhases; n++) begin : g_seen
    always @(posedge clk) begin
      if (rst_n && u_dut.valid_s9 && u_dut.running_s9 && u_dut.g_phase[n].u_phase.active_s9) begin
        if (u_dut.g_phase[n].u_phase.guard_s9) seen_guard[n]++;
        if (u_dut.g_phase[n].u_phase.state_next == PhMod) begin
          if (u_dut.g_phase[n].u_phase.clip_low) seen_clip_low[n]++;
          if (u_dut.g_phase[n].u_phase.clip_high) seen_clip_high[n]++;
        end
      end
    end
  end

  task automatic expect_seen(input string what, input int unsigned times);
    checks++;
    if (times == 0) fail($sformatf("case never reached: %s", what));
  endtask

  task automatic check_cases();
    int unsigned guard;
    int unsigned clip_low;
    int unsigned clip_high;
    guard = 0;
    clip_low = 0;
    clip_high = 0;
    for (int n = 0; n < NumPhases; n++) begin
      guard += seen_guard[n];
      clip_low += seen_clip_low[n];
      clip_high += seen_clip_high[n];
    end
    $display("skips %0d, guard skips %0d, clips %0d low %0d high, full chains %0d", seen_skip,
             guard, clip_low, clip_high, seen_full);
    $display(
        "restarts %0d (%0d forced), stopped %0d, N changes %0d, saturated %0d, bound reached %0d",
        seen_restart, seen_forced_restart, seen_stopped, seen_count_change, seen_saturated,
        seen_reached);
    $display("newest passed over less than a period after its on edge %0d", seen_young);
    $display("fine rows %0d %0d %0d %0d, started late %0d, chain ends early %0d late %0d",
             seen_row[1], seen_row[2], seen_row[3], seen_row[4], seen_start_late,
             seen_chain_end[0], seen_chain_end[1]);
    $display("tracked scales %0d", seen_tracked);
    expect_seen("newest pulse skipped", seen_skip);
    expect_seen("newest skipped after an N change", guard);
    expect_seen("trim clipped low", clip_low);
    expect_seen("trim clipped high", clip_high);
    expect_seen("command of full N", seen_full);
    expect_seen("restart", seen_restart);
    expect_seen("forced token at a restart", seen_forced_restart);
    expect_seen("switching low", seen_stopped);
    expect_seen("newest passed over less than a period after its on edge", seen_young);
    expect_seen("N change", seen_count_change);
    expect_seen("saturation", seen_saturated);
    expect_seen("residue bound", seen_reached);
    expect_seen("row r = 0, x reached", seen_row[1]);
    expect_seen("row r = 0, rounded up", seen_row[2]);
    expect_seen("row r = 1, w reached", seen_row[3]);
    expect_seen("row r = 1, rounded down", seen_row[4]);
    expect_seen("newest started late after a late end at S - min_off", seen_start_late);
    expect_seen("chain end from an early on edge", seen_chain_end[0]);
    expect_seen("chain end from a late on edge", seen_chain_end[1]);
    expect_seen("tracked scale", seen_tracked);
  endtask

  // MAIN
  int seed;
  int tokens;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tokens=%d", tokens)) tokens = 3000;
    void'($urandom(seed));
    watchdog = 15 * tokens + 200_000;

    cycle = 0;
    checks = 0;
    errors = 0;
    scenario = "reset";
    force_command = 1'b0;
    forced_value = 0;
    track_fired = 1'b0;
    previous_count = '0;
    feedback = 1'b0;
    level = 0;
    trim_mode = 1;
    cfg = '0;
    ctok = '0;
    trim = '0;
    restart = 1'b0;
    force_on = 1'b0;
    switching = 1'b0;
    scale = 16'(42 << 10);
    track = 1'b0;
    fixed_scale = -1;
    period = 64;
    count = 1;
    subcycle = 0;
    rst_n = 1'b0;
    clear_mirror();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("directed")) directed();
    random_traffic(tokens);

    repeat (8) next_clock();
    checks++;
    if (queue.size() != 0) fail("tokens without a plan at the end");
    check_cases();
    finish_test();
  end

endmodule
