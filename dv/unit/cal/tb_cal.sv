// Unit testbench of the calibration engine and its register window, against
// an independent ring model and the sampling rule of the specification.
module tb_cal;
  import wv_pkg::*;
  import wv_tb_regs_pkg::*;

  timeunit 1ps; timeprecision 1fs;

  localparam real TickPs = 15625.0;
  localparam real FirstEdgePs = 1000.0;  // time of rising clock edge 0
  localparam longint WatchdogCycles = 12_000_000;
  localparam real ScaleBudget = 1.5e-3;

  // Register words of the window
  localparam int WordCtrl = window_word(AddrCalCtrl);
  localparam int WordCode = window_word(AddrCalCode);
  localparam int WordWindow = window_word(AddrCalWindow);
  localparam int WordScaleLimit = window_word(AddrCalScaleLimit);
  localparam int WordHighLimit = window_word(AddrCalHighLimit);
  localparam int WordStatus = window_word(AddrCalStatus);
  localparam int WordScale = window_word(AddrCalScale);
  localparam int WordHighTime = window_word(AddrCalHighTime);
  localparam int WordAccepted = window_word(AddrCalAccepted);
  localparam int WordRejected = window_word(AddrCalRejected);
  localparam int WordCount = WordRejected + 1;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int high_ps = 7813;  // clock high time, whole ps
  longint cycle = 0;

  // The high time is read once per cycle, so a change never moves the edges
  initial begin
    int high;
    #(FirstEdgePs);
    forever begin
      high = high_ps;
      clk  = 1'b1;
      #(real'(high));
      clk = 1'b0;
      #(TickPs - real'(high));
    end
  end

  regbus_t bus;
  regrsp_t rsp;
  cal_cfg_t cfg;
  cal_status_t status;
  logic ring_en;
  logic [TapW-1:0] ring_code;
  logic ring_out;
  logic reject_event;
  logic stop_event;

  wv_regs_cal u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs_ext_bus(bus),
      .regs_cal_rsp(rsp),
      .regs_cal_cfg(cfg),
      .cal_status  (status)
  );

  wv_cal dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .ring_out        (ring_out),
      .ring_en         (ring_en),
      .ring_code       (ring_code),
      .cal_status      (status),
      .cal_reject_event(reject_event),
      .cal_stop_event  (stop_event)
  );

  // BOOKKEEPING
  int checks = 0;
  int errors = 0;
  string first_error = "";
  int seed = 1;
  string test_name = "cal_random";
  bit expect_stop = 1'b0;  // the test has stopped the ring
  bit drift_active = 1'b0;
  bit true_check_off = 1'b0;  // tap delay moving, skip the constant-ring bound

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    if (first_error == "") first_error = message;
  endfunction

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("RESULT FAIL watchdog expired");
      $finish;
    end
  end

  // RING MODEL
  // The replica line at the ring code, behind a divide-by-16. Its tap and
  // fixed delays are the ring's true parameters, drawn by the test.
  real tap_ps = 372.0;
  real fix_ps = 2976.0;  // fixed loop delay, 8 nominal taps
  bit  ring_frozen = 1'b0;

  initial begin
    real half;
    ring_out = 1'b0;
    forever begin
      if (ring_en === 1'b1 && !ring_frozen) begin
        half = 16.0 * (real'(ring_code) * tap_ps + fix_ps);
        #(half);
        if (!ring_frozen) begin
          ring_out = ~ring_out;
          ring_transition($realtime, ring_out);
        end
      end else begin
        @(ring_en or ring_frozen);
      end
    end
  end

  // True scale in taps per tick
  function automatic real true_scale();
    return TickPs / tap_ps;
  endfunction

  // SAMPLING-RULE MODEL
  // Which clock edge first samples each transition, and in which half of
  // the clock it fell, give the window counts and the high-half count.
  typedef enum int {
    ModelIdle,
    ModelSettle,
    ModelArm,
    ModelCount,
    ModelWait
  } model_state_e;

  typedef struct {
    bit scale_ok;  // counts and division fit, limits not yet applied
    int scale;
    bit block_end;
    bit steady;  // scales of the block within 1/64 of the largest
    real high_error;  // LSB, against the true high time
    real high_bound;  // LSB, the bound of the DPWM notes for this block
    int high_time;  // 1/16 fine LSB
    longint count_hi;
    longint count_lo;
  } record_t;

  // Block configuration, as the test programmed it
  int shadow[WordCount];
  int blk_lo;
  int blk_hi;
  int blk_window;
  int blk_cycles;

  model_state_e m_state = ModelIdle;
  bit m_lo;  // window at CODE_LO
  int m_settle;
  longint m_open;
  int m_periods;
  longint m_count_hi;
  longint m_high;  // transitions in the high half, this block
  int m_cycle;
  bit m_scale_in_block;
  int m_block_min;
  int m_block_max;
  int steady_drops;
  record_t m_records[$];
  bit m_ring_en = 1'b0;
  logic [TapW-1:0] m_code = '0;
  real m_true_at_hi;  // true scale at the middle of the CODE_HI window
  real worst_scale_error = 0.0;  // relative, against the true tap
  real worst_high_error = 0.0;  // LSB, against the true high time
  real worst_high_free = 0.0;  // the same for rings of any fixed delay
  real worst_high_margin = -1.0e9;  // largest accepted error less its bound
  real last_high_bound = 0.0;
  real m_bound_sum;  // window bounds of the block so far
  int m_bound_windows;
  real m_alpha_open;  // phase step of the window, at its opening
  bit bound_check = 1'b0;  // fail on an accepted high time outside its bound
  int over_bound = 0;
  real case_worst = 0.0;  // LSB, largest accepted high-time error of a case
  bit accuracy_round = 1'b0;  // macro-like ring at the reset settings
  int cycles_seen = 0;
  int blocks_seen = 0;

  function automatic longint edge_of(input real t);
    longint m;
    m = longint'((t - FirstEdgePs) / TickPs);
    if (FirstEdgePs + real'(m) * TickPs < t) m++;
    while (m > 0 && FirstEdgePs + real'(m - 1) * TickPs >= t) m--;
    return m;
  endfunction

  function automatic bit in_high_half(input real t);
    longint m;
    m = edge_of(t);
    return t - (FirstEdgePs + real'(m - 1) * TickPs) <= real'(high_ps);
  endfunction

  function automatic void model_block_start();
    int window;
    int cycles;
    window = shadow[WordWindow] & 'hf;
    cycles = (shadow[WordWindow] >> 8) & 'h7;
    blk_lo = shadow[WordCode] & 'h1f;
    blk_hi = (shadow[WordCode] >> 8) & 'h1f;
    blk_window = window < CalWindowMin ? CalWindowMin : window > CalWindowMax ? CalWindowMax
                                                                               : window;
    blk_cycles = cycles > CalCyclesMax ? CalCyclesMax : cycles;
    m_high = 0;
    m_cycle = 0;
    m_scale_in_block = 1'b0;
    m_bound_sum = 0.0;
    m_bound_windows = 0;
  endfunction

  // HIGH-TIME BOUND
  // Phase step of consecutive transitions at a code, in clock periods
  function automatic real ring_alpha(input int code);
    return 16.0 * (real'(code) * tap_ps + fix_ps) / TickPs;
  endfunction

  function automatic int gcd(input int a, input int b);
    while (b != 0) begin
      int t;
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // Bound of one window of n transitions, the phase step moving from
  // alpha_open to alpha_close, in fine LSB
  function automatic real window_bound(input real alpha_open, input real alpha_close,
                                       input int n);
    real best;
    best = 512.0;
    for (int q = 1; q <= n; q++) begin
      real p;
      real e_open;
      real e_close;
      real drift;
      real value;
      p = real'(longint'(0.5 * real'(q) * (alpha_open + alpha_close)));
      if (gcd(int'(p), q) != 1) continue;
      e_open = real'(q) * alpha_open - p;
      e_close = real'(q) * alpha_close - p;
      if (e_open < 0.0) e_open = -e_open;
      if (e_close < 0.0) e_close = -e_close;
      drift = real'(q) * (alpha_close - alpha_open);
      if (drift < 0.0) drift = -drift;
      value = 512.0 * (1.0 / real'(q) + (e_open > e_close ? e_open : e_close) + drift
                       + real'(n % q) / real'(n));
      if (value < best) best = value;
    end
    return best;
  endfunction

  function automatic void model_code_change(input real t);
    if (m_state == ModelWait && m_lo) begin
      if (m_cycle == (1 << blk_cycles)) model_block_start();
      m_lo = 1'b0;
    end else if (m_state == ModelWait) begin
      m_lo = 1'b1;
    end
    check(int'(m_code) == (m_lo ? blk_lo : blk_hi), $sformatf(
          "ring code %0d, expected %0d", m_code, m_lo ? blk_lo : blk_hi));
    m_state  = ModelSettle;
    m_settle = 0;
  endfunction

  // Expected values of one cycle, from the counts alone
  function automatic void model_cycle_end(input longint count_lo);
    record_t r;
    longint span;
    longint numerator;
    longint quotient;
    longint d;
    int shift;
    longint rounded;
    real rel;
    real high_true;
    r.count_hi = m_count_hi;
    r.count_lo = count_lo;
    span = longint'(blk_hi) - longint'(blk_lo);
    d = m_count_hi - count_lo;
    r.scale_ok = 1'b0;
    r.scale = 0;
    if (span > 0 && d > 0 && m_count_hi < (1 << 20) - 1 && count_lo < (1 << 20) - 1
        && (span << (blk_window - 1)) < d) begin
      numerator = span << (16 + blk_window);
      quotient = numerator / d;
      r.scale = int'((quotient + 1) >> 1);
      r.scale_ok = r.scale < 65536;
      if (r.scale_ok) begin
        if (!m_scale_in_block || r.scale < m_block_min) m_block_min = r.scale;
        if (!m_scale_in_block || r.scale > m_block_max) m_block_max = r.scale;
        m_scale_in_block = 1'b1;
      end
      rel = (real'(r.scale) / 1024.0 - m_true_at_hi) / m_true_at_hi;
      if (rel < 0.0) rel = -rel;
      if (rel > worst_scale_error) worst_scale_error = rel;
      // Two clocks of count error and half an LSB of rounding, with the
      // tap delay taken at the middle of the CODE_HI window
      if (!true_check_off) begin
        check(rel <= 2.0 / (real'(d) - 2.0) + 0.5 / (1024.0 * m_true_at_hi) + 1e-9, $sformatf(
              "scale %0d is %0.2e off the true %0.4f taps per tick, window difference %0d",
              r.scale,
              rel,
              m_true_at_hi,
              d
              ));
      end
    end
    m_cycle++;
    cycles_seen++;
    r.block_end = m_cycle == (1 << blk_cycles);
    r.high_time = 0;
    r.steady = !m_scale_in_block || (m_block_max - m_block_min) <= (m_block_max >> 6);
    r.high_error = 0.0;
    r.high_bound = 0.0;
    if (r.block_end) begin
      shift = blk_window + blk_cycles - 7;
      rounded = ((m_high << HighFracW) + (longint'(1) << (shift - 1))) >> shift;
      r.high_time = int'(rounded);
      high_true = 512.0 * real'(high_ps) / TickPs;
      rel = real'(r.high_time) / real'(1 << HighFracW) - high_true;
      if (rel < 0.0) rel = -rel;
      if (accuracy_round && rel > worst_high_error) worst_high_error = rel;
      if (!accuracy_round && rel > worst_high_free) worst_high_free = rel;
      r.high_error = rel;
      r.high_bound = m_bound_sum / real'(m_bound_windows) + 1.0 / 32.0;
      last_high_bound = r.high_bound;
      blocks_seen++;
    end
    m_records.push_back(r);
  endfunction

  function automatic void ring_transition(input real t, input logic level);
    longint m;
    if (!m_ring_en && m_state == ModelIdle) return;
    m = edge_of(t);
    unique case (m_state)
      ModelSettle: begin
        m_settle++;
        if (m_settle == 4) m_state = ModelArm;
      end
      ModelArm: begin
        if (level == 1'b1) begin
          m_open = m;
          m_alpha_open = ring_alpha(int'(m_code));
          m_periods = 0;
          m_state = ModelCount;
          if (!m_lo) m_true_at_hi = true_scale();
        end
      end
      ModelCount: begin
        if (in_high_half(t)) m_high++;
        if (level == 1'b1) begin
          m_periods++;
          if (!m_lo && m_periods == (1 << (blk_window - 1))) m_true_at_hi = true_scale();
          if (m_periods == (1 << blk_window)) begin
            m_state = ModelWait;
            m_bound_sum += window_bound(m_alpha_open, ring_alpha(int'(m_code)), 2 << blk_window);
            m_bound_windows++;
            if (!m_lo) m_count_hi = m - m_open;
            else model_cycle_end(m - m_open);
          end
        end
      end
      default: ;
    endcase
  endfunction

  // Ring enable and code as the DUT drives them. A change lands on a rising
  // clock edge, so every later transition is first sampled after it.
  always @(ring_en or ring_code) begin
    if (rst_n === 1'b1) begin
      if (ring_en === 1'b1 && !m_ring_en) begin
        m_ring_en = 1'b1;
        m_code = ring_code;
        model_block_start();
        m_lo = 1'b0;
        m_state = ModelSettle;
        m_settle = 0;
        check(int'(ring_code) == blk_hi, $sformatf(
              "block starts at code %0d, expected %0d", ring_code, blk_hi));
      end else if (ring_en !== 1'b1 && m_ring_en) begin
        m_ring_en = 1'b0;
        m_state   = ModelIdle;
      end else if (m_ring_en && ring_code !== m_code) begin
        m_code = ring_code;
        model_code_change($realtime);
      end
    end
  end

  // RESULT MONITOR
  // Every check in the DUT shows as a change of the accepted or rejected
  // count, and a stopped ring as a stop event.
  int stops_seen = 0;
  int rejects_seen = 0;
  bit m_scale_seen = 1'b0;
  bit m_high_seen = 1'b0;
  bit m_fault = 1'b0;
  bit m_ring_stopped = 1'b0;
  bit m_block_clean = 1'b1;
  int m_scale = 0;
  int m_high_time = 0;
  int m_accepted = 0;
  int m_rejected = 0;

  function automatic void model_reset();
    m_state   = ModelIdle;
    m_ring_en = 1'b0;
    m_records.delete();
    m_scale_in_block = 1'b0;
    m_scale_seen = 1'b0;
    m_high_seen = 1'b0;
    m_fault = 1'b0;
    m_ring_stopped = 1'b0;
    m_block_clean = 1'b1;
    m_scale = 0;
    m_high_time = 0;
    m_accepted = 0;
    m_rejected = 0;
    shadow_reset();
  endfunction

  function automatic void shadow_reset();
    foreach (shadow[i]) shadow[i] = 0;
    shadow[WordCtrl] = CalCtrlReset;
    shadow[WordCode] = CalCodeReset;
    shadow[WordWindow] = CalWindowReset;
    shadow[WordScaleLimit] = CalScaleLimitReset;
    shadow[WordHighLimit] = CalHighLimitReset;
  endfunction

  int limits_prev[2];  // limit words as the DUT saw them at the previous edge

  always @(posedge clk) begin
    record_t r;
    int reject_count;
    bit scale_ok;
    bit high_ok;
    int limits[2];
    limits = limits_prev;
    limits_prev = '{shadow[WordScaleLimit], shadow[WordHighLimit]};
    if (rst_n === 1'b1) begin
      if (stop_event) begin
        check(expect_stop, "ring reported stopped while it was running");
        stops_seen++;
        m_rejected++;
        m_fault = 1'b1;
        m_ring_stopped = 1'b1;
        m_block_clean = 1'b1;
      end
      if (status.accepted != 16'(m_accepted) || status.rejected != 16'(m_rejected)) begin
        if (m_records.size() == 0) begin
          fail($sformatf(
               "result with no cycle completed: accepted %0d rejected %0d",
               status.accepted,
               status.rejected
               ));
          m_accepted = int'(status.accepted);
          m_rejected = int'(status.rejected);
        end else begin
          r = m_records.pop_front();
          scale_ok = r.scale_ok && r.scale >= (limits[0] & 'hffff)
                   && r.scale <= ((limits[0] >> 16) & 'hffff);
          high_ok = r.block_end && r.high_time >= (limits[1] & 'h1ff) << HighFracW
                  && r.high_time <= ((limits[1] >> 16) & 'h1ff) << HighFracW;
          if (high_ok && !r.steady) steady_drops++;
          if (high_ok && r.steady && r.high_error - r.high_bound > worst_high_margin) begin
            worst_high_margin = r.high_error - r.high_bound;
          end
          if (high_ok && r.steady && r.high_error > case_worst) case_worst = r.high_error;
          if (bound_check && high_ok && r.steady && r.high_error > r.high_bound) begin
            over_bound++;
            fail($sformatf(
                 "high time %0d accepted %0.2f LSB off the true %0.2f, bound %0.2f LSB",
                 r.high_time,
                 r.high_error,
                 512.0 * real'(high_ps) / TickPs,
                 r.high_bound
                 ));
          end
          reject_count = 0;
          if (scale_ok) begin
            m_accepted++;
            m_scale = r.scale;
            m_scale_seen = 1'b1;
          end else begin
            reject_count++;
          end
          if (high_ok && r.steady) begin
            m_high_time = r.high_time;
            m_high_seen = 1'b1;
          end else if (r.block_end && !high_ok) begin
            reject_count++;
          end
          check(reject_event == (reject_count > 0), $sformatf(
                "reject event %b, expected %0d rejections", reject_event, reject_count));
          m_rejected += reject_count;
          rejects_seen += reject_count;
          if (reject_count > 0) begin
            m_fault = 1'b1;
            m_ring_stopped = 1'b0;
            m_block_clean = 1'b0;
          end else if (r.block_end && m_block_clean) begin
            m_fault = 1'b0;
            m_ring_stopped = 1'b0;
          end
          if (r.block_end) m_block_clean = 1'b1;
          check(scale_ok ? status.scale == 16'(r.scale) : 1'b1, $sformatf(
                "scale %0d, expected %0d from window counts %0d and %0d",
                status.scale,
                r.scale,
                r.count_hi,
                r.count_lo
                ));
        end
      end
      check(status.accepted == 16'(m_accepted), $sformatf(
            "accepted %0d, expected %0d", status.accepted, m_accepted));
      check(status.rejected == 16'(m_rejected), $sformatf(
            "rejected %0d, expected %0d", status.rejected, m_rejected));
      check(status.scale == 16'(m_scale), $sformatf("scale %0d, expected %0d", status.scale, m_scale
            ));
      check(status.high_time == HighTimeW'(m_high_time), $sformatf(
            "high time %0d, expected %0d", status.high_time, m_high_time));
      check(status.valid == (m_scale_seen && m_high_seen), $sformatf(
            "valid %b, expected %b", status.valid, m_scale_seen && m_high_seen));
      check(status.fault == m_fault, $sformatf("fault %b, expected %b", status.fault, m_fault));
      check(status.ring_stopped == m_ring_stopped, $sformatf(
            "ring stopped %b, expected %b", status.ring_stopped, m_ring_stopped));
      check(status.busy == (ring_en === 1'b1), "busy differs from ring_en");
    end
  end

  // REGISTER ACCESS
  // The register file's bus: a setup-phase address answered in the same
  // clock, and a write taken on the clock edge.
  task automatic reg_write(input int word, input int value);
    @(negedge clk);
    bus.write = 1'b1;
    bus.addr  = RegAddrW'(ExtBase + word);
    bus.wdata = value;
    @(negedge clk);
    bus.write = 1'b0;
    if (word < WordStatus) shadow[word] = value;
  endtask

  // The register block answers combinationally; this wrapper waits the 1 ps
  // a read needs to settle.
  task automatic read_word(input int word, output int value, output bit mapped,
                           output bit read_only);
    bus.setup_hit = ext_select(RegAddrW'(ExtBase + word));
    bus.setup_word = {ExtSlots{ExtWordW'(RegAddrW'(ExtBase + word))}};
    #1;
    mapped = rsp.mapped;
    read_only = rsp.read_only;
    value = int'(rsp.rdata);
    check(!rsp.staging, $sformatf("word %0d reported as staging", word));
  endtask

  task automatic ticks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    ticks(4);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until n more cycles have completed in the model
  task automatic wait_cycles(input int n);
    int target;
    longint limit;
    target = cycles_seen + n;
    limit  = cycle + (longint'(n) + 2) * 300_000;
    while (cycles_seen < target && cycle < limit) ticks(64);
    check(cycles_seen >= target, $sformatf("only %0d of %0d cycles completed", cycles_seen, target
          ));
    ticks(64);  // division and check
  endtask

  task automatic restart_engine();
    reg_write(WordCtrl, shadow[WordCtrl] & ~cal_ctrl_word(.enable(1)));
    ticks(4);
    reg_write(WordCtrl, shadow[WordCtrl] | cal_ctrl_word(.enable(1)));
  endtask

  // Random ring within the macro's drift, every level at least 2.1 clocks
  task automatic draw_ring(input int lo);
    tap_ps = 279.0 + 186.0 * real'($urandom % 100000) / 100000.0;
    fix_ps = 2100.0 + 2400.0 * real'($urandom % 100000) / 100000.0;
    if (16.0 * (real'(lo) * tap_ps + fix_ps) < 2.1 * TickPs) begin
      fix_ps = 2.1 * TickPs / 16.0 - real'(lo) * tap_ps;
    end
  endtask

  // TESTS
  task automatic test_registers();
    int value;
    bit mapped;
    bit read_only;
    int reset_value[WordCount];
    int mask[WordCount];
    reset_value = '{
        CalCtrlReset,
        CalCodeReset,
        CalWindowReset,
        CalScaleLimitReset,
        CalHighLimitReset,
        CalStatusReset,
        CalReadReset,
        CalReadReset,
        CalReadReset,
        CalReadReset
    };
    mask = '{'h3, 'h1f1f, 'h70f, 'hffffffff, 'h1ff01ff, 'hf, 'hffff, 'h1ff, 'hffff, 'hffff};

    // Reset values, read in the first clock after reset
    rst_n = 1'b0;
    model_reset();
    ticks(3);
    @(negedge clk);
    rst_n = 1'b1;
    read_word(WordCtrl, value, mapped, read_only);
    check(value == 1 && mapped && !read_only, $sformatf(
          "CAL_CTRL reads 0x%0h in the first clock after reset", value));
    for (int w = 0; w < WordCount; w++) begin
      read_word(w, value, mapped, read_only);
      if (w < WordStatus) begin
        check(value == reset_value[w], $sformatf(
              "word %0d resets to 0x%0h, expected 0x%0h", w, value, reset_value[w]));
      end else if (w != WordStatus) begin
        check(value == 0, $sformatf("word %0d reads 0x%0h before any result", w, value));
      end
      check(mapped && read_only == (w >= WordStatus), $sformatf(
            "word %0d mapped %b read-only %b", w, mapped, read_only));
    end
    for (int w = WordCount; w < 64; w++) begin
      read_word(w, value, mapped, read_only);
      check(!mapped && value == 0, $sformatf("word %0d of the window is mapped", w));
    end

    // Other windows are not ours
    bus.setup_hit = ext_select(RegAddrW'(ExtBase + 64));
    bus.setup_word = {ExtSlots{ExtWordW'(RegAddrW'(ExtBase + 64))}};
    #1;
    check(!rsp.mapped && rsp.rdata == '0, "the calibration block answers the next window");

    // Every writable field, with random data, and the bits outside the fields
    for (int k = 0; k < 40; k++) begin
      int w;
      int data;
      w = int'($urandom % WordStatus);
      data = int'($urandom);
      if (w == WordCtrl) data = data & ~1;  // keep the engine quiet here
      reg_write(w, data);
      read_word(w, value, mapped, read_only);
      check(value == (data & mask[w]), $sformatf(
            "word %0d reads 0x%0h after writing 0x%0h", w, value, data));
      check(cfg == cfg_from_shadow(), "configuration differs from the written words");
    end
    do_reset();
  endtask

  function automatic cal_cfg_t cfg_from_shadow();
    cal_cfg_t c;
    c.enable = shadow[WordCtrl][0];
    c.reg_override = shadow[WordCtrl][1];
    c.code_lo = shadow[WordCode][4:0];
    c.code_hi = shadow[WordCode][12:8];
    c.window = shadow[WordWindow][3:0];
    c.high_cycles = shadow[WordWindow][10:8];
    c.scale_min = shadow[WordScaleLimit][15:0];
    c.scale_max = shadow[WordScaleLimit][31:16];
    c.high_min = shadow[WordHighLimit][8:0];
    c.high_max = shadow[WordHighLimit][24:16];
    return c;
  endfunction

  // Random rings, clocks and settings, checked exactly against the model
  // and against the true tap delay. Then rings shaped like the macro at the
  // reset settings, where the high time is held to 1 LSB of the true value.
  task automatic test_random(input int rounds);
    int  lo;
    int  hi;
    int  window;
    int  cycles;
    real drift;
    for (int round = 0; round < 2 * rounds; round++) begin
      accuracy_round = round >= rounds;
      if (!accuracy_round) begin
        lo = int'($urandom % 9);
        hi = 20 + int'($urandom % 12);
        window = 8 + int'($urandom % 3);
        cycles = int'($urandom % 4);
        draw_ring(lo);
        high_ps = 7031 + int'($urandom % 1563);  // 45% to 55%
      end else begin
        lo = 0;
        hi = 31;
        window = 9;
        cycles = 4;
        unique case (round % 4)
          0: drift = 0.75;
          1: drift = 1.25;
          default: drift = 0.75 + 0.5 * real'($urandom % 10000) / 10000.0;
        endcase
        tap_ps = 372.0 * drift;
        fix_ps = 8.0 * tap_ps;
        unique case (round % 3)
          0: high_ps = 7031;
          1: high_ps = 8594;
          default: high_ps = 7031 + int'($urandom % 1563);
        endcase
      end
      rst_n = 1'b0;
      model_reset();
      ticks(4);
      @(negedge clk);
      rst_n = 1'b1;
      reg_write(WordCtrl, 0);
      reg_write(WordCode, cal_code_word(.hi(hi), .lo(lo)));
      reg_write(WordWindow, cal_window_word(.high_cycles(cycles), .window(window)));
      ticks(int'($urandom % 200));
      reg_write(WordCtrl, cal_ctrl_word(.enable(1)));
      $display(
          "round %0d: tap %0.2f ps, fixed %0.1f ps, high %0d ps, codes %0d and %0d, W 2^%0d, block 2^%0d",
          round, tap_ps, fix_ps, high_ps, lo, hi, window, cycles);
      wait_cycles((1 << cycles) * 2 + 1);
      check(status.valid, "no valid measurement after two blocks");
    end
  endtask

  // Values out of range, bad codes, a stopped ring, disable in mid-window,
  // and reset in mid-measurement
  task automatic test_faults();
    int value;
    bit mapped;
    bit read_only;
    draw_ring(0);
    high_ps = 7031 + int'($urandom % 1563);
    do_reset();
    reg_write(WordWindow, cal_window_word(.high_cycles(1), .window(8)));
    restart_engine();
    wait_cycles(2);
    check(status.valid, "no valid measurement");

    // Scale above its limit, then the high time below its limit
    reg_write(WordScaleLimit, cal_scale_limit_word(.max(int'(true_scale() * 1024.0 * 0.9)),
                                                   .min(30720)));
    wait_cycles(3);
    check(status.fault && status.rejected > 0, "scale above the limit not rejected");
    reg_write(WordScaleLimit, CalScaleLimitReset);
    reg_write(WordHighLimit, cal_high_limit_word(
              .max(511), .min(int'(512.0 * real'(high_ps) / TickPs) + 20)));
    wait_cycles(4);
    check(status.fault, "high time below the limit not rejected");
    reg_write(WordHighLimit, CalHighLimitReset);
    wait_cycles(5);
    check(!status.fault, "fault not cleared by a clean block");

    // Codes in the wrong order
    reg_write(WordCode, cal_code_word(.hi(3), .lo(20)));
    restart_engine();
    wait_cycles(2);
    check(status.fault, "codes in the wrong order not rejected");
    reg_write(WordCode, CalCodeReset);
    restart_engine();
    wait_cycles(3);

    // Ring stops in mid-window, then runs again
    ticks(int'($urandom % 3000));
    expect_stop = 1'b1;
    ring_frozen = 1'b1;
    ticks(400);
    check(stops_seen == 1 && status.ring_stopped && status.fault, "stopped ring not reported");
    ring_frozen = 1'b0;
    ticks(40);
    expect_stop = 1'b0;
    wait_cycles(5);
    check(!status.fault && !status.ring_stopped, "fault stays after the ring recovered");

    // Disable in mid-window keeps the values
    ticks(int'($urandom % 3000));
    reg_write(WordCtrl, 0);
    ticks(50);
    check(ring_en === 1'b0 && status.valid, "disable dropped the values or left the ring on");
    reg_write(WordCtrl, cal_ctrl_word(.enable(1)));
    wait_cycles(2);

    // Reset in mid-measurement, then a read in the first clock after it
    ticks(int'($urandom % 5000));
    rst_n = 1'b0;
    model_reset();
    #1;
    check(ring_en === 1'b0 && status == '0, "reset left the ring or the results");
    ticks(3);
    @(negedge clk);
    rst_n = 1'b1;
    read_word(WordStatus, value, mapped, read_only);
    check(value == 0, $sformatf("CAL_STATUS 0x%0h in the first clock after reset", value));
    reg_write(WordWindow, cal_window_word(.window(8)));
    restart_engine();
    wait_cycles(3);
    check(status.valid, "no valid measurement after reset");
  endtask

  // Slow drift at the specified limit and a step, with the scale checked
  // against the true tap delay in every clock
  real drift_rate = 0.0;  // relative per clock
  bit budget_on = 1'b0;
  real worst_budget = 0.0;
  real scale_true_lag;  // true scale one period and a lead earlier
  real lag_queue[$];

  always @(posedge clk) begin
    real rel;
    real rel_lag;
    if (drift_active) tap_ps = tap_ps * (1.0 + drift_rate);
    lag_queue.push_back(true_scale());
    if (lag_queue.size() > 400) void'(lag_queue.pop_front());
    if (budget_on && status.valid) begin
      rel = (real'(status.scale) / 1024.0 - true_scale()) / true_scale();
      rel_lag = (real'(status.scale) / 1024.0 - lag_queue[0]) / lag_queue[0];
      if (rel < 0.0) rel = -rel;
      if (rel_lag < 0.0) rel_lag = -rel_lag;
      if (rel_lag < rel) rel = rel_lag;
      if (rel > worst_budget) worst_budget = rel;
      check(rel <= ScaleBudget, $sformatf(
            "scale %0d off the true %0.4f by %0.2e", status.scale, true_scale(), rel));
    end
  end

  task automatic test_drift();
    longint step_at;
    longint settled_at;
    real cycle_clocks;
    real tap_before;
    // Slow extreme, default window, the longest cycle
    tap_ps  = 465.0 * (1.0 - 0.02);
    fix_ps  = 8.0 * tap_ps;
    high_ps = 7031 + int'($urandom % 1563);
    do_reset();
    reg_write(WordWindow, cal_window_word(.high_cycles(1), .window(9)));
    restart_engine();
    wait_cycles(3);
    check(status.valid, "no valid measurement before the drift");

    // Drift at 1.5e-3 per ms, either way
    true_check_off = 1'b1;
    drift_active = 1'b1;
    drift_rate = ((($urandom % 2) != 0) ? 1.0 : -1.0) * 1.5e-3 / 64000.0;
    budget_on = 1'b1;
    wait_cycles(12);
    drift_rate = -drift_rate;
    wait_cycles(12);
    budget_on = 1'b0;
    drift_active = 1'b0;
    $display("drift: worst scale error %0.2e at 1.5e-3 per ms", worst_budget);
    measure("cal_drift_scale_error", worst_budget, ScaleBudget);

    // Step of 5%
    ticks(int'($urandom % 20000));
    cycle_clocks = 512.0 * 32.0 * (real'(31) * tap_ps + 2.0 * fix_ps) / TickPs + 60.0;
    tap_before = tap_ps;
    tap_ps = tap_ps * 1.05;
    step_at = cycle;
    settled_at = cycle;
    while (cycle - step_at < longint'(4.0 * cycle_clocks)) begin
      real rel;
      @(posedge clk);
      rel = (real'(status.scale) / 1024.0 - true_scale()) / true_scale();
      if (rel < 0.0) rel = -rel;
      if (rel > ScaleBudget) settled_at = cycle;
    end
    true_check_off = 1'b0;
    $display("step: scale back within budget %0d clocks after the step, bound %0.0f",
             settled_at - step_at, 2.0 * cycle_clocks + 400.0);
    check(real'(settled_at - step_at) <= 2.0 * cycle_clocks + 400.0, $sformatf(
          "scale took %0d clocks to settle after a step from %0.1f ps",
          settled_at - step_at,
          tap_before
          ));

    // The block that spans the step keeps the previous high time
    wait_cycles(20);
    $display("step: %0d high times dropped for the spread of their scales", steady_drops);
    check(steady_drops > 0, "the block across the step kept its high time");
  endtask

  // Rings whose half period is a small ratio of the clock period, with the
  // transitions locked to a few clock phases, and a short block. A high
  // time must be accepted, and every accepted one must lie within its bound.
  task automatic run_case(input real tap, input int high, input int lo, input int hi,
                          input int window, input int cycles, input string name);
    real high_true;
    real error;
    tap_ps  = tap;
    fix_ps  = 8.0 * tap;
    high_ps = high;
    do_reset();
    reg_write(WordCtrl, 0);
    reg_write(WordCode, cal_code_word(.hi(hi), .lo(lo)));
    reg_write(WordWindow, cal_window_word(.high_cycles(cycles), .window(window)));
    case_worst = 0.0;
    reg_write(WordCtrl, cal_ctrl_word(.enable(1)));
    wait_cycles((1 << cycles) * 2 + 1);
    check(status.valid, $sformatf("case %s: CAL_STATUS.VALID low after two blocks", name));
    high_true = 512.0 * real'(high_ps) / TickPs;
    error = real'(status.high_time) / 16.0 - high_true;
    $display("case %s: tap %0.3f ps, high %0d ps (%0.2f LSB), CAL_HIGH_TIME %0d, %0.2f LSB off, worst accepted %0.2f LSB off, bound %0.2f LSB",
             name, tap_ps, high_ps, high_true, status.high_time, error, case_worst,
             last_high_bound);
    measure($sformatf("cal_case_high_error_lsb_%s", name), case_worst, last_high_bound);
  endtask

  task automatic test_cases();
    real nominal;
    int  high[5];
    nominal = TickPs / 42.0;
    high = '{7031, 7422, 7813, 8204, 8594};  // 45% to 55%
    bound_check = 1'b1;
    foreach (high[i]) begin
      run_case(0.75 * nominal, high[i], 0, 31, 9, 4, $sformatf("0.75_exact_%0d", high[i]));
    end
    run_case(nominal, 7031, 0, 31, 9, 4, "1.0_exact_7031");
    run_case(nominal, 8594, 0, 31, 9, 4, "1.0_exact_8594");
    run_case(1.25 * nominal, 7031, 0, 31, 9, 4, "1.25_exact_7031");
    run_case(1.25 * nominal, 8594, 0, 31, 9, 4, "1.25_exact_8594");
    run_case(1.0515 * nominal, 7891, 0, 31, 9, 4, "1.0515_7891");
    run_case(281.2, 7858, 5, 22, 9, 0, "short_block");

    // Half period a whole number of clocks at code 31, then at code 0
    run_case(TickPs * 16.0 / 624.0, 7031, 0, 31, 9, 4, "whole_clocks_code31");
    run_case(TickPs * 3.0 / 128.0, 8594, 0, 31, 9, 4, "whole_clocks_code0");
    check(over_bound == 0, $sformatf("%0d accepted high times outside their bound", over_bound));
  endtask

  function automatic void measure(input string name, input real value, input real limit);
    $display("MEASURE %s %0.3e limit %0.3e", name, value, limit);
  endfunction

  // MAIN
  initial begin
    bus = '0;
    model_reset();
    steady_drops = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cal_random";
    void'($urandom(seed));
    ticks(2);
    test_registers();
    unique case (test_name)
      "cal_random": test_random(6);
      "cal_faults": test_faults();
      "cal_drift": test_drift();
      "cal_cases": test_cases();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("cycles %0d, blocks %0d, rejections %0d, stops %0d", cycles_seen, blocks_seen,
             rejects_seen, stops_seen);
    $display("worst scale error %0.2e (relative), worst high time error %0.3f LSB",
             worst_scale_error, worst_high_error);
    $display("worst high time error %0.3f LSB for rings of any fixed delay and shorter blocks",
             worst_high_free);
    $display("worst accepted high time error less its bound %0.3f LSB", worst_high_margin);
    if (test_name == "cal_random") begin
      measure("cal_scale_error", worst_scale_error, ScaleBudget);
      measure("cal_high_time_error_lsb", worst_high_error, 1.0);
      check(worst_high_error <= 1.0, $sformatf(
            "high time %0.3f LSB off the true clock high time", worst_high_error));
    end
    if (errors == 0 && checks > 0) $display("RESULT PASS");
    else if (checks == 0) $display("RESULT FAIL no checks ran");
    else $display("RESULT FAIL %s", first_error);
    $finish;
  end

endmodule
