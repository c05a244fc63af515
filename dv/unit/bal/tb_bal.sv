// Active balance testbench against a model of the balance equations.
module tb_bal;
  import wv_pkg::*;
  import wv_tb_regs_pkg::*;

  localparam int TrimWindow = 40;  // clocks after an update starts
  localparam int UpdateLength = 30;  // start to the last clock of the sequence
  localparam int Phases = NumPhases;
  localparam logic [RegAddrW-1:0] WindowBase = ExtBase + RegAddrW'(SlotBal << ExtWordW);

  // Words of the window
  localparam int WordCtrl = window_word(AddrBalCtrl);
  localparam int WordGain = window_word(AddrBalGain);
  localparam int WordClip = window_word(AddrBalClip);
  localparam int WordLimit = window_word(AddrBalLimit);
  localparam int WordStatus = window_word(AddrBalStatus);
  localparam int WordProp = window_word(AddrBalProp);
  localparam int WordTrim = window_word(addr_bal_trim(0));
  localparam int WordCorr = window_word(addr_bal_corr(0));
  localparam int WordLimitEvents = window_word(addr_bal_limit_events(0));

  // DUT
  logic clk;
  logic rst_n;
  logic switching;
  logic tb_period_start;
  count_t tb_count;
  cur_t [NumPhases-1:0] current;
  logic iadc_strobe;
  logic iadc_valid;
  phase_t iadc_phase;
  utok_t utok;
  logic nlt_hold;
  regbus_t bus;
  regrsp_t rsp;
  logic [1:0] irq;
  trim_t [NumPhases-1:0] trim;
  logic [NumPhases-1:0] cut;
  logic [NumPhases-1:0] prot_limit;
  logic comp_hold;

  wv_bal u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .switching        (switching),
      .tb_period_start  (tb_period_start),
      .tb_count         (tb_count),
      .sense_bal_current(current),
      .iadc_strobe      (iadc_strobe),
      .iadc_valid       (iadc_valid),
      .iadc_phase       (iadc_phase),
      .comp_bal_utok    (utok),
      .nlt_bal_hold     (nlt_hold),
      .regs_bal_bus     (bus),
      .bal_regs_rsp     (rsp),
      .bal_regs_irq     (irq),
      .bal_dist_trim    (trim),
      .bal_dpwm_cut     (cut),
      .bal_prot_limit   (prot_limit),
      .bal_comp_hold    (comp_hold)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RESULTS
  int errors;
  int checks;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t %s", $time, what);
  endfunction

  function automatic void compare(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: got %0d, expected %0d", what, seen, expected));
  endfunction

  // MODEL
  // Written from the balance equations, one call per clock edge with the
  // inputs the DUT samples on that edge.
  typedef struct {
    bit enable;
    bit limit_enable;
    int gain;
    int prop;
    int clip;
    int limit;
    int slope;
  } config_t;

  config_t staged;
  config_t in_force;
  longint x[Phases];
  longint e_before[Phases];  // error of the latest fresh update
  longint t[Phases];
  int acc[Phases];  // fraction dither
  longint xd[Phases];
  int count_before;
  bit sampled[Phases];
  bit limited[Phases];
  bit held;
  int ripple;
  int hold_periods;
  int events[Phases];
  int arrive_line[2];  // phase of a valid strobe one and two edges back, -1 if none
  bit expected_cut[Phases];
  bit at_clip[Phases];
  longint clip_irq_at[$];  // edge counts at which a clip interrupt is due
  int compare_at;  // edge count at which to compare integrators and trims
  longint edge_count;

  // What a boundary hands its update, as the unit records it
  typedef struct {
    int count;
    longint current[Phases];
    bit sampled[Phases];
    bit limited[Phases];
    bit held;
    config_t cfg;
  } record_t;

  longint finish_at;  // last clock of the running update, -1 when idle
  bit waiting;
  record_t waiting_record;

  // coverage
  int updates;
  int held_updates;
  int stale_phases;
  int added_phases;
  int clamps;
  int limit_events;
  int count_changes;
  int stops;
  int resets;
  int applies;
  int clip_irqs;
  int window_checks;
  int clip_irqs_expected;
  int uneven_updates;  // sum of xd not a multiple of N
  int waited_updates;
  int merged_records;

  function automatic config_t config_default();
    config_t c;
    c.enable = 0;
    c.limit_enable = 0;
    c.gain = 0;
    c.prop = 0;
    c.clip = 1024;
    c.limit = 32767;
    c.slope = 0;
    return c;
  endfunction

  function automatic void model_reset();
    staged   = config_default();
    in_force = config_default();
    for (int n = 0; n < Phases; n++) begin
      x[n] = 0;
      e_before[n] = 0;
      t[n] = 0;
      acc[n] = 0;
      xd[n] = 0;
      sampled[n] = 0;
      limited[n] = 0;
      events[n] = 0;
      at_clip[n] = 0;
      expected_cut[n] = 0;
    end
    count_before = 0;
    held = 0;
    ripple = 0;
    hold_periods = 0;
    arrive_line[0] = -1;
    arrive_line[1] = -1;
    clip_irq_at.delete();
    compare_at = -1;
    finish_at = -1;
    waiting = 0;
  endfunction

  function automatic longint recip_of(input int n);
    return (n < 1 || n > 8) ? 0 : ((longint'(1) << 20) + longint'(n / 2)) / longint'(n);
  endfunction

  function automatic longint mean_of(input longint sum, input int n);
    return (sum * recip_of(n) + (longint'(1) << 19)) >>> 20;
  endfunction

  // floor(a / b + 1/2) on the exact quotient, b > 0
  function automatic longint round_quotient(input longint a, input longint b);
    longint numerator;
    longint quotient;
    numerator = 2 * a + b;
    quotient  = numerator / (2 * b);
    if (numerator < 0 && quotient * 2 * b != numerator) quotient--;
    return quotient;
  endfunction

  function automatic void model_update(input record_t record);
    longint bound;
    longint sum;
    longint mean;
    longint run;
    int count;
    int fresh_count;
    bit fresh[Phases];
    bit clamped;
    count = record.count;
    bound = longint'(record.cfg.clip) <<< 20;
    updates++;
    clamped = 0;
    for (int n = 0; n < Phases; n++) begin
      fresh[n] = n < count && record.sampled[n] && !record.limited[n] && !record.held;
    end
    for (int n = 0; n < count; n++) begin
      if (n >= count_before) begin
        x[n] = 0;
        e_before[n] = 0;
        acc[n] = 0;
        at_clip[n] = 0;
        added_phases++;
      end
    end
    count_before = count;
    sum = 0;
    fresh_count = 0;
    for (int n = 0; n < count; n++) begin
      if (fresh[n]) begin
        sum += record.current[n];
        fresh_count++;
      end else begin
        stale_phases++;
      end
    end
    if (fresh_count == 0) held_updates++;
    if (fresh_count > 0) begin
      mean = mean_of(sum, fresh_count);
      for (int n = 0; n < count; n++) begin
        if (fresh[n]) begin
          longint next;
          longint error;
          error = record.current[n] - mean;
          next = x[n] - error * longint'(record.cfg.gain)
               - (error - e_before[n]) * longint'(record.cfg.prop) * 16;
          e_before[n] = error;
          at_clip[n] = next >= bound || next <= -bound;
          if (next > bound || next < -bound) begin
            clamped = 1;
            clamps++;
          end
          x[n] = next > bound ? bound : next < -bound ? -bound : next;
        end
      end
    end
    sum = 0;
    for (int n = 0; n < count; n++) begin
      int s;
      s = acc[n] + int'((x[n] >>> 12) & 255);
      xd[n] = (x[n] >>> 20) + longint'(s >> 8);
      acc[n] = s & 255;
      sum += xd[n];
    end
    if (sum % longint'(count) != 0) uneven_updates++;
    run = 0;
    for (int n = 0; n < count; n++) begin
      run += xd[n];
      t[n] = run - round_quotient(longint'(n + 1) * sum, longint'(count));
    end
    if (t[count-1] != 0) fail("model trims do not close");
    // the interrupt follows the last clock of the sequence
    if (clamped) begin
      clip_irq_at.push_back(edge_count + longint'(UpdateLength) + 1);
      clip_irqs_expected++;
    end
    finish_at  = edge_count + longint'(UpdateLength);
    compare_at = int'(edge_count) + TrimWindow;
  endfunction

  // One edge of the model, with every input as the DUT samples it
  function automatic void model_edge();
    bit arrived[Phases];
    bit event_now[Phases];
    bit running;
    int arrive;
    record_t record_now;
    arrive = arrive_line[1];
    for (int n = 0; n < Phases; n++) begin
      arrived[n]   = (arrive == n);
      event_now[n] = 0;
    end
    running = switching && in_force.enable;

    // limit decision on the arrival clock
    if (arrive >= 0 && switching && in_force.limit_enable && arrive < int'(tb_count)) begin
      if (int'(current[arrive]) + ripple > in_force.limit) begin
        event_now[arrive] = 1;
        limit_events++;
      end
    end
    for (int n = 0; n < Phases; n++) begin
      expected_cut[n] = event_now[n];
      if (event_now[n] && events[n] < 65535) events[n]++;
    end
    if (!switching) hold_periods = 0;
    else if (arrive >= 0 && event_now[arrive]) hold_periods = 2;
    else if (tb_period_start && hold_periods > 0) hold_periods--;

    // update at the boundary, or after the running one
    for (int n = 0; n < Phases; n++) begin
      record_now.current[n] = longint'(current[n]);
      record_now.sampled[n] = sampled[n] || arrived[n];
      record_now.limited[n] = limited[n] || event_now[n];
    end
    record_now.held  = held || nlt_hold;
    record_now.count = int'(tb_count);
    record_now.cfg   = in_force;
    if (!running) begin
      for (int n = 0; n < Phases; n++) begin
        x[n] = 0;
        e_before[n] = 0;
        t[n] = 0;
        acc[n] = 0;
        xd[n] = 0;
        at_clip[n] = 0;
      end
      count_before = 0;
      compare_at   = -1;
      finish_at    = -1;
      waiting      = 0;
      clip_irq_at.delete();
    end else begin
      bit free;
      bit start_waiting;
      bit start_now;
      free = edge_count >= finish_at;
      start_waiting = free && waiting;
      start_now = tb_period_start && free && !waiting;
      if (start_waiting) begin
        model_update(waiting_record);
        waiting = 0;
        waited_updates++;
      end
      if (start_now) begin
        model_update(record_now);
      end else if (tb_period_start && waiting) begin
        for (int n = 0; n < Phases; n++) begin
          record_now.sampled[n] |= waiting_record.sampled[n];
          record_now.limited[n] |= waiting_record.limited[n];
        end
        record_now.held |= waiting_record.held;
        waiting_record = record_now;
        merged_records++;
      end else if (tb_period_start) begin
        waiting_record = record_now;
        waiting = 1;
      end
    end

    if (tb_period_start) begin
      for (int n = 0; n < Phases; n++) begin
        sampled[n] = 0;
        limited[n] = 0;
      end
      held = 0;
    end else begin
      for (int n = 0; n < Phases; n++) begin
        sampled[n] |= arrived[n];
        limited[n] |= event_now[n];
      end
      held |= nlt_hold;
    end

    // ripple estimate from the token of this clock, used from the next
    if (utok.valid) begin
      longint product;
      product = longint'(in_force.slope) * longint'(utok.ontime >> 10);
      ripple  = product > 32767 ? 32767 : int'(product);
    end

    // configuration moves into force after this edge
    if (bus.apply_done || !switching) in_force = staged;
    if (bus.write && ext_hit(bus.addr, SlotBal)) begin
      unique case (int'(bus.addr[ExtWordW-1:0]))
        WordCtrl: begin
          staged.enable = bus.wdata[0];
          staged.limit_enable = bus.wdata[1];
        end
        WordGain: staged.gain = int'(bus.wdata[15:0]);
        WordProp: staged.prop = int'(bus.wdata[15:0]);
        WordClip: staged.clip = int'(bus.wdata[13:0]);
        WordLimit: begin
          staged.limit = int'(bus.wdata[14:0]);
          staged.slope = int'(bus.wdata[27:16]);
        end
        default: ;
      endcase
    end

    arrive_line[1] = arrive_line[0];
    arrive_line[0] = (iadc_strobe && iadc_valid) ? int'(iadc_phase) : -1;
  endfunction

  // CHECKS AFTER EACH EDGE
  function automatic void check_outputs();
    for (int n = 0; n < Phases; n++) begin
      compare($sformatf("cut phase %0d", n), longint'(cut[n]), longint'(expected_cut[n]));
    end
    compare("compensator hold", longint'(comp_hold), longint'(hold_periods != 0));
    compare("limit interrupt", longint'(irq[0]), longint'(expected_cut.or() != 0));
    while (clip_irq_at.size() > 0 && clip_irq_at[0] < edge_count) void'(clip_irq_at.pop_front());
    if (clip_irq_at.size() > 0 && clip_irq_at[0] == edge_count) begin
      compare("clip interrupt", longint'(irq[1]), 1);
      void'(clip_irq_at.pop_front());
    end else begin
      compare("clip interrupt", longint'(irq[1]), 0);
    end
    if (compare_at >= 0 && edge_count >= longint'(compare_at)) begin
      for (int n = 0; n < Phases; n++) begin
        compare($sformatf("integrator %0d", n), longint'($signed(u_dut.integ_q[n])), x[n]);
        compare($sformatf("trim %0d", n), longint'(trim[n]), t[n]);
        compare($sformatf("at clip %0d", n), longint'(u_dut.at_clip_q[n]), longint'(at_clip[n]));
      end
      compare_at = -1;
      window_checks++;
    end
  endfunction

  // REGISTER READS
  task automatic check_reads();
    for (int w = 0; w < 64; w++) begin
      logic [31:0] expected;
      bit mapped;
      bit read_only;
      bus.setup_hit = ext_select(WindowBase + RegAddrW'(w));
      bus.setup_word = {ExtSlots{ExtWordW'(WindowBase + RegAddrW'(w))}};
      #1;
      expected = '0;
      mapped = 1;
      read_only = 1;
      if (w == WordCtrl) begin
        expected  = bal_ctrl_word(.limit_enable(staged.limit_enable), .enable(staged.enable));
        read_only = 0;
      end else if (w == WordGain) begin
        expected  = 32'(staged.gain);
        read_only = 0;
      end else if (w == WordClip) begin
        expected  = 32'(staged.clip);
        read_only = 0;
      end else if (w == WordLimit) begin
        expected  = bal_limit_word(.slope(staged.slope), .limit(staged.limit));
        read_only = 0;
      end else if (w == WordStatus) begin
        for (int n = 0; n < Phases; n++) expected[n] = at_clip[n];
      end else if (w == WordProp) begin
        expected  = 32'(staged.prop);
        read_only = 0;
      end else if (w >= WordTrim && w < WordTrim + Phases) begin
        expected = 32'(t[w-WordTrim]);
      end else if (w >= WordCorr && w < WordCorr + Phases) begin
        expected = 32'(x[w-WordCorr] >>> 20);
      end else if (w >= WordLimitEvents && w < WordLimitEvents + Phases) begin
        expected = 32'(events[w-WordLimitEvents]);
      end else begin
        mapped = 0;
        read_only = 0;
      end
      compare($sformatf("word %0d mapped", w), longint'(rsp.mapped), longint'(mapped));
      compare($sformatf("word %0d read only", w), longint'(rsp.read_only), longint'(read_only));
      compare($sformatf("word %0d staging", w), longint'(rsp.staging),
              longint'(mapped && !read_only));
      compare($sformatf("word %0d data", w), longint'(rsp.rdata), longint'(expected));
    end
    // an address of another window is not this unit's
    bus.setup_hit = ext_select(WindowBase - RegAddrW'(1));
    bus.setup_word = {ExtSlots{ExtWordW'(WindowBase - RegAddrW'(1))}};
    #1;
    compare("other window mapped", longint'(rsp.mapped), 0);
  endtask

  // STIMULUS
  int seed;
  int periods;
  int period_length;
  int strobe_at[Phases];
  int strobe_valid[Phases];
  int strobe_phase_of_clock[512];
  int current_change_at[512];
  int current_value_at[512];
  int hold_from;
  int hold_to;
  int apply_at;
  int stop_from;
  int stop_to;
  int reset_at;
  int restart_at[2];
  int restart_hold_to;
  int scenario;

  task automatic tick();
    @(posedge clk);
    #1;
    if (!rst_n) begin
      model_reset();
    end else begin
      model_edge();
      if (irq[1]) clip_irqs++;
      edge_count++;
      check_outputs();
    end
    @(negedge clk);
  endtask

  task automatic write_word(input int word, input logic [31:0] data);
    bus.write = 1'b1;
    bus.addr  = WindowBase + RegAddrW'(word);
    bus.wdata = data;
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic logic [31:0] random_config_word(input int word);
    unique case (word)
      WordCtrl: begin
        bit limit_enable;
        limit_enable = $urandom % 4 != 0;
        return bal_ctrl_word(.limit_enable(limit_enable), .enable($urandom % 5 != 0));
      end
      WordGain: begin
        unique case ($urandom % 4)
          0: return 32'(rand_range(0, 64));
          1: return 32'(rand_range(0, 4096));
          2: return 32'($urandom % 65536);
          default: return 32'(rand_range(1, 400));
        endcase
      end
      WordClip: return 32'(($urandom % 3 == 0) ? rand_range(0, 16) : rand_range(0, 16383));
      WordProp: begin
        unique case ($urandom % 4)
          0: return 32'd0;
          1: return 32'($urandom % 65536);
          default: return 32'(rand_range(0, 20000));
        endcase
      end
      default: begin
        int slope;
        slope = rand_range(0, 16);
        return bal_limit_word(.slope(slope), .limit(rand_range(4000, 14000)));
      end
    endcase
  endfunction

  // DIRECTED CASE: REMAINDER OF THE MEAN
  // One update at N = 7 from cleared integrators, with GAIN = 2^14 and
  // CLIP = 3, sets xd to [3, -3, 1, -3, 1, -3, 1]. Their sum is not a
  // multiple of 7, and the trims must still close at the last phase.
  task automatic directed_remainder();
    int pattern[7];
    longint expected_xd[7];
    pattern = '{2616, 3192, 2936, 3192, 2936, 3192, 2936};
    expected_xd = '{3, -3, 1, -3, 1, -3, 1};
    write_word(WordCtrl, bal_ctrl_word(.enable(1)));
    tick();
    write_word(WordGain, 32'd16384);
    tick();
    write_word(WordClip, 32'd3);
    tick();
    bus.write = 1'b0;
    tick();
    tb_count = 4'd7;
    for (int n = 0; n < 7; n++) current[n] = cur_t'(pattern[n]);
    switching = 1'b1;
    for (int c = 0; c < 2 * 80 + 50; c++) begin
      int k;
      k = c % 80;
      tb_period_start = (k == 0) && c < 2 * 80;
      iadc_strobe = (c < 80) && k >= 4 && k < 4 + 3 * 7 && (k - 4) % 3 == 0;
      iadc_valid = iadc_strobe;
      iadc_phase = phase_t'((k - 4) / 3);
      tick();
    end
    tb_period_start = 1'b0;
    iadc_strobe = 1'b0;
    iadc_valid = 1'b0;
    for (int n = 0; n < 7; n++) begin
      compare($sformatf("directed xd %0d", n), xd[n], expected_xd[n]);
      compare($sformatf("directed trim %0d", n), longint'(trim[n]), t[n]);
    end
    compare("directed last trim", longint'(trim[6]), 0);
    $display("directed trims %0d %0d %0d %0d %0d %0d %0d", longint'(trim[0]), longint'(trim[1]),
             longint'(trim[2]), longint'(trim[3]), longint'(trim[4]), longint'(trim[5]),
             longint'(trim[6]));
    switching = 1'b0;
    tb_count  = 4'd4;
    write_word(WordClip, 32'd1024);
    tick();
    bus.write = 1'b0;
  endtask

  // DIRECTED CASE: PERIODS CUT BY GRID RESTARTS
  // A full period at N = 2 ends at clock 80, and a restart ends the next
  // period after `second` clocks with N = 3. With `third` above zero a second
  // restart ends one more period there with N = 4, before the first update is
  // done. Samples land in each cut period, so an update that is dropped or
  // made from the wrong record shows in the integrators.
  task automatic directed_restart(input int second, input int third);
    int boundaries[$];
    int strobes[int];  // clock to phase
    int last;
    write_word(WordCtrl, bal_ctrl_word(.enable(1)));
    tick();
    write_word(WordGain, 32'd16384);
    tick();
    write_word(WordProp, 32'd1000);
    tick();
    bus.write = 1'b0;
    tick();

    boundaries = '{0, 80, 80 + second};
    strobes[10] = 0;
    strobes[20] = 1;
    strobes[70] = 1;
    strobes[74] = 0;
    strobes[80 + second - 2] = 0;
    if (second >= 3) strobes[80 + second - 3] = 2;
    if (third > 0) begin
      boundaries.push_back(80 + third);
      strobes[80 + third - 2] = 3;
      strobes[80 + third - 3] = 2;
    end
    last = boundaries[$];
    boundaries.push_back(last + 64);
    current[0] = cur_t'(3000);
    current[1] = cur_t'(2400);
    current[2] = cur_t'(2000);
    current[3] = cur_t'(2600);
    tb_count = 4'd2;
    switching = 1'b1;
    for (int c = 0; c < last + 64 + 50; c++) begin
      tb_period_start = c inside {boundaries};
      if (c == 80 + second) tb_count = 4'd3;
      if (third > 0 && c == 80 + third) tb_count = 4'd4;
      iadc_strobe = strobes.exists(c);
      iadc_valid = iadc_strobe;
      iadc_phase = strobes.exists(c) ? phase_t'(strobes[c]) : '0;
      if (third > 0 && c == 80 + second + 1) current[2] = cur_t'(2300);
      tick();
    end
    tb_period_start = 1'b0;
    iadc_strobe = 1'b0;
    iadc_valid = 1'b0;
    for (int n = 0; n < 4; n++) begin
      compare($sformatf("restart %0d %0d integrator %0d", second, third, n),
              longint'($signed(u_dut.integ_q[n])), x[n]);
      compare($sformatf("restart %0d %0d trim %0d", second, third, n), longint'(trim[n]), t[n]);
    end
    $display("restart after %0d and %0d clocks: corrections %0d %0d %0d %0d, trims %0d %0d %0d %0d",
             second, third, x[0] >>> 20, x[1] >>> 20, x[2] >>> 20, x[3] >>> 20, longint'(trim[0]),
             longint'(trim[1]), longint'(trim[2]), longint'(trim[3]));
    switching = 1'b0;
    tb_count  = 4'd4;
    write_word(WordProp, 32'd0);
    tick();
    bus.write = 1'b0;
    tick();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("periods=%d", periods)) periods = 2000;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    edge_count = 0;
    updates = 0;
    held_updates = 0;
    stale_phases = 0;
    added_phases = 0;
    clamps = 0;
    limit_events = 0;
    count_changes = 0;
    stops = 0;
    resets = 0;
    applies = 0;
    clip_irqs = 0;
    window_checks = 0;
    clip_irqs_expected = 0;
    uneven_updates = 0;
    waited_updates = 0;
    merged_records = 0;

    rst_n = 1'b0;
    switching = 1'b0;
    tb_period_start = 1'b0;
    tb_count = 4'd4;
    current = '0;
    iadc_strobe = 1'b0;
    iadc_valid = 1'b0;
    iadc_phase = '0;
    utok = '0;
    nlt_hold = 1'b0;
    bus = '0;
    model_reset();
    repeat (3) tick();
    rst_n = 1'b1;

    directed_remainder();
    directed_restart(1, 0);
    directed_restart(6, 0);
    directed_restart(1, 6);

    // enabled with a moderate gain at first, so the integrators move
    write_word(WordCtrl, bal_ctrl_word(.limit_enable(1), .enable(1)));
    tick();
    write_word(WordGain, 32'd300);
    tick();
    write_word(WordLimit, bal_limit_word(.slope(4), .limit(7000)));
    tick();
    bus.write = 1'b0;
    tick();
    switching = 1'b1;
    for (int n = 0; n < Phases; n++) current[n] = cur_t'(rand_range(2000, 4000));

    for (int p = 0; p < periods; p++) begin
      scenario = int'($urandom % 100);
      // the first periods run a high gain against a small clip
      if (p < 20) scenario = 50;
      period_length = rand_range(64, 120);

      // Grid restarts end a period early, and a second one can follow before
      // the first update is done. The next boundary is P or more after the
      // last restart.
      restart_at[0] = (scenario >= 29 && scenario < 40) ? rand_range(1, 40) : -1;
      restart_at[1] = (scenario >= 36 && scenario < 40) ? restart_at[0] + rand_range(1, 30) : -1;
      restart_hold_to = -1;
      if (restart_at[0] >= 0) begin
        int last;
        last = (restart_at[1] >= 0) ? restart_at[1] : restart_at[0];
        if (period_length < last + 64) period_length = last + rand_range(64, 90);
        if ($urandom % 2 == 0) restart_hold_to = restart_at[0] + rand_range(0, 6);
      end

      for (int c = 0; c < period_length; c++) begin
        strobe_phase_of_clock[c] = -1;
        current_change_at[c] = -1;
      end

      // samples, one strobe a clock, a few invalid or of shed phases
      for (int n = 0; n < Phases; n++) begin
        bit wanted;
        wanted = (n < int'(tb_count)) ? ($urandom % 100 < 88) : ($urandom % 100 < 10);
        strobe_at[n] = -1;
        if (wanted) begin
          for (int tries = 0; tries < 8; tries++) begin
            int c;
            c = rand_range(1, period_length - 4);
            if (strobe_phase_of_clock[c] < 0) begin
              strobe_phase_of_clock[c] = n;
              strobe_at[n] = c;
              strobe_valid[n] = ($urandom % 20 != 0);
              break;
            end
          end
        end
      end

      hold_from = -1;
      hold_to   = -1;
      if (scenario < 10) begin
        hold_from = rand_range(0, period_length - 1);
        hold_to   = hold_from + rand_range(0, 3);
      end
      apply_at = (scenario >= 10 && scenario < 25) ? rand_range(6, period_length - 2) : -1;
      if (p == 0) apply_at = 10;
      stop_from = (scenario >= 25 && scenario < 28) ? rand_range(0, period_length - 30) : -1;
      stop_to   = stop_from + rand_range(1, 25);
      reset_at  = (scenario == 28) ? rand_range(0, period_length - 6) : -1;
      if (apply_at >= 0) applies++;
      if (stop_from >= 0) stops++;

      for (int c = 0; c < period_length; c++) begin
        // all inputs change on the falling edge
        tb_period_start = (c == 0) || c == restart_at[0] || c == restart_at[1];
        if ((c == restart_at[0] || c == restart_at[1]) && $urandom % 2 == 0) begin
          tb_count = count_t'(rand_range(1, 8));
        end
        if (c == 0 && $urandom % 10 == 0) begin
          count_t next_count;
          next_count = count_t'(rand_range(1, 8));
          if (next_count != tb_count) count_changes++;
          tb_count = next_count;
        end
        iadc_strobe = 1'b0;
        iadc_valid  = 1'b0;
        if (strobe_phase_of_clock[c] >= 0) begin
          int n;
          n = strobe_phase_of_clock[c];
          iadc_strobe = 1'b1;
          iadc_valid = 1'(strobe_valid[n]);
          iadc_phase = phase_t'(n);
          if (c + 2 < 512) begin
            current_change_at[c+2] = n;
            current_value_at[c+2] = ($urandom % 6 == 0) ? rand_range(-500, 12000) :
                rand_range(1500, 6000);
          end
        end
        // The sense unit's value changes on the clock of the arrival
        if (c < 512 && current_change_at[c] >= 0 && c >= 2
            && strobe_valid[current_change_at[c]] != 0) begin
          current[current_change_at[c]] = cur_t'(current_value_at[c]);
        end
        utok.valid = (c % 16 == 5);
        utok.ontime = ontime_t'($urandom % (1 << OnTimeW));
        nlt_hold = (c >= hold_from && c <= hold_to)
                 || (restart_hold_to >= 0 && c >= restart_at[0] - 2 && c <= restart_hold_to);
        bus.write = 1'b0;
        bus.apply_done = 1'b0;
        // the words before an apply: CTRL, GAIN, CLIP, LIMIT and PROP
        if (apply_at >= 0 && c >= apply_at - 5 && c < apply_at) begin
          int word;
          word = c - (apply_at - 5);
          if (word == WordStatus) word = WordProp;
          write_word(word, random_config_word(word));
          if (p == 0) begin
            unique case (word)
              WordCtrl: bus.wdata = bal_ctrl_word(.limit_enable(1), .enable(1));
              WordGain: bus.wdata = 32'd65535;
              WordClip: bus.wdata = 32'd40;
              WordProp: bus.wdata = 32'd12000;
              default: ;
            endcase
          end
        end
        if (c == apply_at) bus.apply_done = 1'b1;
        if (stop_from >= 0) switching = !(c >= stop_from && c < stop_to);
        if (reset_at < 0) begin
          // no reset in this period
        end else if (c == reset_at) begin
          rst_n = 1'b0;
          resets++;
        end else if (c == reset_at + 2) begin
          rst_n = 1'b1;
          switching = 1'b0;
        end else if (c == reset_at + 3) begin
          // after a reset the unit starts with its defaults, so enable it again
          write_word(WordCtrl, bal_ctrl_word(.limit_enable(1), .enable(1)));
        end else if (c == reset_at + 4) begin
          write_word(WordGain, 32'(rand_range(1, 2000)));
        end else if (c == reset_at + 5) begin
          switching = 1'b1;
        end

        tick();
      end
    end

    bus.write = 1'b0;
    check_reads();

    $display("window checks %0d", window_checks);
    $display("checks %0d, updates %0d, with no fresh phase %0d, stale phases %0d", checks, updates,
             held_updates, stale_phases);
    $display("added phases %0d, clamps %0d, limit events %0d, N changes %0d", added_phases, clamps,
             limit_events, count_changes);
    $display("stops %0d, resets %0d, applies %0d, clip interrupts %0d of %0d", stops, resets,
             applies, clip_irqs, clip_irqs_expected);
    $display("updates with a remainder of the mean %0d", uneven_updates);
    $display("updates after a running one %0d, merged records %0d", waited_updates, merged_records);
    if (updates == 0 || held_updates == 0 || stale_phases == 0 || added_phases == 0
        || clamps == 0 || limit_events == 0 || count_changes == 0 || stops == 0 || resets == 0
        || applies == 0 || uneven_updates == 0 || waited_updates == 0 || merged_records == 0) begin
      fail("a special case was never reached");
    end
    if (clip_irqs == 0) fail("no clip interrupt was seen");
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d errors", errors);
    $finish;
  end

endmodule
