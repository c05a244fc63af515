// Unit testbench of the timebase against a cycle model written from the spec.
module tb_timebase;
  import wv_pkg::*;

  localparam longint WatchdogCycles = 400_000;
  localparam int TableTimeout = 400;  // clocks allowed for one table build

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  tick_t period = tick_t'(64);
  count_t count = count_t'(1);
  logic arm = 1'b0;
  count_t arm_count = '0;

  tick_t tb_tick;
  phase_t tb_subcycle;
  logic tb_sub_start;
  logic tb_period_start;
  count_t tb_count;
  tick_t [NumPhases-1:0][NumPhases-1:0] tb_starts;
  logic tb_ready;
  logic tb_apply_done;

  always #5 clk = ~clk;

  wv_timebase dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enable                (enable),
      .period                (period),
      .count                 (count),
      .sense_tb_apply_arm    (arm),
      .sense_tb_apply_count  (arm_count),
      .sense_tb_apply_full   (1'b1),
      .phase_tb_restart      (1'b0),
      .phase_tb_restart_count(count_t'(1)),
      .tb_tick               (tb_tick),
      .tb_subcycle           (tb_subcycle),
      .tb_sub_start          (tb_sub_start),
      .tb_period_start       (tb_period_start),
      .tb_count              (tb_count),
      .tb_count_copy         (),
      .tb_count_next         (),
      .tb_row_next           (),
      .tb_starts             (tb_starts),
      .tb_ready              (tb_ready),
      .tb_apply_done         (tb_apply_done),
      .tb_period             ()
  );

  // BOOKKEEPING
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  string first_error = "";
  int seed = 1;
  int applies_seen = 0;
  int wraps_seen = 0;
  int resets_in_traffic = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    if (first_error == "") first_error = message;
  endfunction

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  function automatic int sat_count(input int value);
    if (value < 1) return 1;
    if (value > NumPhases) return NumPhases;
    return value;
  endfunction

  // Start of subcycle j at N phases and period p
  function automatic int start_of(input int p, input int n, input int j);
    return (j * p) / n;
  endfunction

  // CYCLE MODEL
  bit model_running;
  int model_tick;
  int model_sub;
  bit model_sub_start;
  bit model_period_start;
  int model_count;
  bit model_armed;
  int model_armed_count;
  bit model_done;
  int model_period;  // P of the present table
  bit model_on;  // compare only once the model is in step with the DUT

  task automatic model_reset();
    model_running = 0;
    model_tick = 0;
    model_sub = 0;
    model_sub_start = 0;
    model_period_start = 0;
    model_count = 1;
    model_armed = 0;
    model_armed_count = 0;
    model_done = 0;
  endtask

  // One clock of the spec, from the inputs seen on the edge
  task automatic model_step(input bit en, input bit ready, input bit arm_in, input int arm_n,
                            input int cnt);
    bit wrap;
    bit apply;
    int next_sub;
    wrap = model_running && (model_tick == model_period - 1);
    apply = model_armed && (!model_running || wrap);
    model_done = apply;
    if (!model_running) model_count = sat_count(cnt);
    else if (apply) model_count = model_armed_count;
    if (arm_in) model_armed_count = sat_count(arm_n);
    model_armed = arm_in || (model_armed && !apply);
    if (!en) begin
      model_running = 0;
      model_tick = 0;
      model_sub = 0;
      model_sub_start = 0;
      model_period_start = 0;
    end else if (!model_running) begin
      model_running = ready;
      model_tick = 0;
      model_sub = 0;
      model_sub_start = ready;
      model_period_start = ready;
    end else if (wrap) begin
      model_tick = 0;
      model_sub = 0;
      model_sub_start = 1;
      model_period_start = 1;
      wraps_seen++;
    end else begin
      model_tick++;
      model_period_start = 0;
      model_sub_start = 0;
      next_sub = model_sub + 1;
      if (next_sub < model_count && start_of(
              model_period, model_count, next_sub
          ) == model_tick) begin
        model_sub = next_sub;
        model_sub_start = 1;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("RESULT FAIL watchdog expired");
      $finish;
    end
    if (rst_n && model_on) begin
      check(tb_tick == tick_t'(model_tick), $sformatf("tick %0d, model %0d", tb_tick, model_tick));
      check(tb_subcycle == phase_t'(model_sub), $sformatf(
            "subcycle %0d, model %0d", tb_subcycle, model_sub));
      check(tb_sub_start == model_sub_start, $sformatf(
            "sub_start %0b at tick %0d", tb_sub_start, model_tick));
      check(tb_period_start == model_period_start, "period_start");
      check(tb_count == count_t'(model_count), $sformatf(
            "count %0d, model %0d", tb_count, model_count));
      check(tb_apply_done == model_done, "apply_done");
      if (tb_apply_done) applies_seen++;
      model_step(enable, tb_ready, arm, int'(arm_count), int'(count));
    end
  end

  // STIMULUS HELPERS
  task automatic wait_clocks(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic check_table(input int p);
    for (int n = 1; n <= NumPhases; n++) begin
      for (int j = 0; j < NumPhases; j++) begin
        int want;
        want = (j < n) ? start_of(p, n, j) : 0;
        check(tb_starts[n-1][j] == tick_t'(want), $sformatf(
              "P %0d N %0d start %0d is %0d, expected %0d", p, n, j, tb_starts[n-1][j], want));
      end
    end
  endtask

  // Stop, program a period and wait for the table
  task automatic new_period(input int p);
    int waited;
    @(negedge clk);
    enable = 1'b0;
    period = tick_t'(p);
    wait_clocks(2);
    if (p != model_period) check(!tb_ready, $sformatf("ready stayed high after P %0d", p));
    waited = 0;
    while (!tb_ready && waited < TableTimeout) begin
      wait_clocks(1);
      waited++;
    end
    check(tb_ready, $sformatf("table for P %0d not ready in %0d clocks", p, TableTimeout));
    model_period = p;
    check_table(p);
  endtask

  // Random traffic: arms, count changes while stopped, enable toggles
  task automatic traffic(input int clocks, input bit toggles);
    for (int i = 0; i < clocks; i++) begin
      @(negedge clk);
      arm = 1'b0;
      if ($urandom_range(0, 99) < 3) begin
        arm = 1'b1;
        arm_count = count_t'($urandom_range(0, 15));
      end
      if (!enable) count = count_t'($urandom_range(0, 10));
      if (toggles && $urandom_range(0, 999) < 4) enable = !enable;
    end
    @(negedge clk);
    arm = 1'b0;
  endtask

  task automatic do_reset(input bit in_traffic);
    int offset;
    offset = $urandom_range(1, 9);
    @(posedge clk);
    #(offset);
    rst_n = 1'b0;
    model_on = 0;
    #1;
    check(!tb_sub_start && !tb_period_start && !tb_ready && !tb_apply_done && tb_tick == '0,
          "outputs not idle in reset");
    if (in_traffic) resets_in_traffic++;
    wait_clocks(3);
    enable = 1'b0;
    arm = 1'b0;
    rst_n = 1'b1;
    model_reset();
    model_period = -1;
    model_on = 1;
  endtask

  // STOP WITH AN ARMED N
  // Run at N = 2, arm N = 3 a few clocks before the stop, then stop with the
  // manager's N still 2 and arm again while stopped. The N in force must stay
  // 2 in every clock while stopped, whatever the arms ask.
  int stopped_count_checks = 0;

  task automatic stop_with_arm(input int offset);
    new_period(64);
    count = count_t'(2);
    @(negedge clk);
    enable = 1'b1;
    wait_clocks(64 * 3 + 10);
    arm = 1'b1;
    arm_count = count_t'(3);
    @(negedge clk);
    arm = 1'b0;
    wait_clocks(offset);
    enable = 1'b0;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      arm = (i == 10) || (i == 20);
      arm_count = count_t'(i == 10 ? 5 : 3);
      if (i > 1) begin
        stopped_count_checks++;
        check(tb_count == count_t'(2), $sformatf(
              "N %0d while stopped, arm %0d clocks before the stop", tb_count, offset + 1));
      end
    end
    arm   = 1'b0;
    // the first period after the start takes the manager's N
    count = count_t'(4);
    @(negedge clk);
    enable = 1'b1;
    wait_clocks(3);
    check(tb_count == count_t'(4), $sformatf("N %0d at the start, manager's N 4", tb_count));
    traffic(64 * 4, 1'b0);
  endtask

  // SEQUENCE
  int periods[] = '{64, 100, 255, 256, 64, 256};

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    model_period = -1;
    wait_clocks(3);
    rst_n = 1'b1;
    model_on = 1;

    // tables and running at the required periods
    foreach (periods[i]) begin
      new_period(periods[i]);
      count = count_t'($urandom_range(1, NumPhases));
      @(negedge clk);
      enable = 1'b1;
      traffic(periods[i] * 12, 1'b0);
    end

    // random periods with enable toggling
    for (int i = 0; i < 6; i++) begin
      new_period($urandom_range(64, 256));
      count = count_t'($urandom_range(1, NumPhases));
      @(negedge clk);
      enable = 1'b1;
      traffic(3000, 1'b1);
    end

    // a period change while running is ignored until stopped
    new_period(128);
    @(negedge clk);
    enable = 1'b1;
    traffic(300, 1'b0);
    @(negedge clk);
    period = tick_t'(200);
    traffic(600, 1'b0);
    check_table(128);
    new_period(200);

    // reset in the middle of counting, then run again at once
    for (int i = 0; i < 3; i++) begin
      count = count_t'($urandom_range(1, NumPhases));
      @(negedge clk);
      enable = 1'b1;
      traffic($urandom_range(100, 900), 1'b0);
      do_reset(1'b1);
      new_period($urandom_range(64, 256));
      @(negedge clk);
      enable = 1'b1;
      traffic(1500, 1'b0);
    end

    // an arm that meets a stop, and arms while stopped, never show their N
    for (int offset = 0; offset < 4; offset++) stop_with_arm(offset);
    check(stopped_count_checks > 100, $sformatf("only %0d stopped N checks", stopped_count_checks));

    check(applies_seen > 20, $sformatf("only %0d applies seen", applies_seen));
    check(wraps_seen > 100, $sformatf("only %0d period wraps seen", wraps_seen));
    check(resets_in_traffic == 3, "resets in traffic not done");
    $display("checks %0d errors %0d applies %0d wraps %0d", checks, errors, applies_seen,
             wraps_seen);
    if (errors == 0 && checks > 0) $display("RESULT PASS");
    else if (checks == 0) $display("RESULT FAIL no checks ran");
    else $display("RESULT FAIL %s", first_error);
    $finish;
  end

endmodule
