// Unit testbench of the comb against the C reference model.
module tb_comb;
  import wv_pkg::*;

  import "DPI-C" function void wvm_comb_reset();
  import "DPI-C" function int wvm_comb_step(
    input int ontime,
    input int count,
    input int residue
  );
  import "DPI-C" function int wvm_comb_last_output();
  import "DPI-C" function void wvm_comb_start(input int value);

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int OntimeMax = (1 << OnTimeW) - 1;
  localparam int ResidueMax = (1 << (ResidueW - 1)) - 1;
  localparam int ResidueMin = -(1 << (ResidueW - 1));

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic run;
  utok_t comp_comb_utok;
  logic ref_comb_start;
  ontime_t ref_comb_start_value;
  residue_t dist_comb_residue;
  ctok_t comb_dist_ctok;

  always #5 clk = ~clk;

  wv_comb dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run),
      .comp_comb_utok      (comp_comb_utok),
      .ref_comb_start      (ref_comb_start),
      .ref_comb_start_value(ref_comb_start_value),
      .dist_comb_residue   (dist_comb_residue),
      .comb_dist_ctok   (comb_dist_ctok)
  );

  // BOOKKEEPING
  typedef struct {
    longint due;
    int command;
    int output_value;
    tag_t tag;
  } expect_t;

  expect_t expected[$];
  utok_t token_s6;
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  string first_error = "";
  string test_name;
  int seed;

  // Traffic seen by the DUT
  int tokens_seen = 0;
  int holds_seen = 0;
  int refills_seen = 0;
  int resets_in_traffic = 0;
  int starts_seen = 0;
  int starts_with_token = 0;
  int stops_with_token = 0;
  int previous_count = 0;
  int count_seen[NumPhases+1];

  // Most recent output, for the directed property checks
  int last_command;
  int last_residue_used;
  bit output_seen;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
    if (first_error == "") first_error = message;
  endfunction

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  // MONITOR AND SCOREBOARD
  // Reads the values the DUT samples on this edge, so the residue seen with a
  // token at its clock 7 is the one the model gets.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("RESULT FAIL watchdog expired after %0d cycles", cycle);
      $finish;
    end

    if (!rst_n) begin
      check(!comb_dist_ctok.valid, "output valid during reset");
      previous_count = 0;
      expected.delete();
      token_s6.valid = 1'b0;
    end else begin
      if (comb_dist_ctok.valid) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          fail("output without a token two clocks earlier");
        end else begin
          check(int'(comb_dist_ctok.command) == expected[0].command, $sformatf(
                "command %0d, model %0d", int'(comb_dist_ctok.command), expected[0].command));
          check(comb_dist_ctok.tag == expected[0].tag, "tag not copied");
          check(int'(dut.last_output_q) == expected[0].output_value, $sformatf(
                "y_last %0d, model %0d", dut.last_output_q, expected[0].output_value));
          last_command = int'(comb_dist_ctok.command);
          output_seen  = 1'b1;
          expected.pop_front();
        end
      end else if (expected.size() != 0 && expected[0].due == cycle) begin
        fail("token produced no output two clocks later");
        expected.pop_front();
      end

      // With run low the comb adds no residue
      if (token_s6.valid) begin
        expect_t item;
        int residue_used;
        residue_used = run ? int'(dist_comb_residue) : 0;
        item.due = cycle + 1;
        item.command = wvm_comb_step(
          int'(token_s6.ontime),
          int'(token_s6.tag.count),
          residue_used
        );
        item.output_value = wvm_comb_last_output();
        item.tag = token_s6.tag;
        last_residue_used = residue_used;
        tokens_seen++;
        if (!run && dist_comb_residue != '0) stops_with_token++;
        if (token_s6.tag.hold) holds_seen++;
        if (int'(token_s6.tag.count) != previous_count) refills_seen++;
        previous_count = int'(token_s6.tag.count);
        count_seen[token_s6.tag.count]++;
        expected.push_back(item);
      end

      // A start sets y_last over the token in clock 6, and the token at the
      // input in the same clock takes the refill.
      if (ref_comb_start) begin
        wvm_comb_start(int'(ref_comb_start_value));
        if (token_s6.valid) expected[expected.size()-1].output_value = int'(ref_comb_start_value);
        starts_seen++;
        if (comp_comb_utok.valid) starts_with_token++;
      end
      token_s6 = comp_comb_utok;
    end
  end

  // DRIVER
  function automatic int draw_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int draw_residue();
    int pick = draw_range(0, 9);
    if (pick < 2) return 0;
    if (pick < 5) return draw_range(-4096, 4096);
    if (pick < 8) return draw_range(-(256 << 11), 256 << 11);
    if (pick == 8) return (draw_range(0, 1) != 0) ? ResidueMax : ResidueMin;
    return draw_range(ResidueMin, ResidueMax);
  endfunction

  function automatic int draw_ontime();
    int pick = draw_range(0, 9);
    if (pick == 0) return 0;
    if (pick == 1) return OntimeMax;
    if (pick < 6) return draw_range(0, (256 - 3) << 9);
    if (pick < 8) return draw_range(20000, 30000);
    return draw_range(0, OntimeMax);
  endfunction

  function automatic tag_t make_tag(input int count, input bit hold);
    tag_t tag;
    tag.sample_ok = 1'($urandom);
    tag.apply = 1'($urandom);
    tag.hold = hold;
    tag.count = count_t'(count);
    tag.bank = phase_t'(count - 1);
    tag.subcycle = phase_t'($urandom);
    tag.sublen = tick_t'($urandom);
    tag.ripple_offset = 3'($urandom);
    return tag;
  endfunction

  bit random_residue = 1'b1;
  bit random_start = 1'b0;
  bit random_run = 1'b0;

  // Starts of switching at random clocks, with a token or without
  always @(negedge clk) begin
    ref_comb_start <= random_start && draw_range(0, 63) == 0;
    ref_comb_start_value <= ontime_t'(draw_ontime());
  end

  // Clocks before a stop, with run low for one clock or several
  always @(negedge clk) begin
    if (!random_run) run <= 1'b1;
    else if (run) run <= draw_range(0, 15) != 0;
    else run <= draw_range(0, 3) == 0;
  end
  int fixed_residue = 0;

  // The residue changes on every clock so that reading it one clock early or
  // late shows up as a mismatch.
  always @(negedge clk) begin
    if (random_residue) dist_comb_residue <= residue_t'(draw_residue());
    else dist_comb_residue <= residue_t'(fixed_residue);
  end

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      comp_comb_utok <= '0;
      comp_comb_utok.ontime <= ontime_t'($urandom);
    end
  endtask

  // One token, then at least one idle clock
  task automatic send(input int ontime, input int count, input bit hold, input int gap);
    @(negedge clk);
    comp_comb_utok.valid <= 1'b1;
    comp_comb_utok.tag <= make_tag(count, hold);
    comp_comb_utok.ontime <= ontime_t'(ontime);
    idle(gap < 1 ? 1 : gap);
  endtask

  // Waits until the last token has been checked and returns its y
  task automatic settle(output int value);
    idle(3);
    value = last_command - last_residue_used;
  endtask

  task automatic apply_reset(input int cycles);
    #2 rst_n = 1'b0;
    wvm_comb_reset();
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // DIRECTED: EVERY N, STEADY INPUT, REFILL WITHOUT A STEP, HOLD
  task automatic directed_counts();
    int value;
    int previous;
    int level;
    int order[16] = '{1, 2, 3, 4, 5, 6, 7, 8, 7, 5, 3, 1, 8, 2, 6, 4};
    int levels[4] = '{0, 65000, (256 - 3) << 9, OntimeMax};

    foreach (levels[l]) begin
      foreach (order[o]) begin
        for (int t = 0; t < order[o] + 2; t++) send(levels[l], order[o], 1'b0, 2);
        settle(value);
        check(value >= levels[l] && value <= levels[l] + 1, $sformatf(
              "N=%0d steady output %0d for input %0d", order[o], value, levels[l]));

        // An N change with hold set refills and must not step the output
        previous = value;
        send(levels[l], order[(o+1)%16], 1'b1, 2);
        settle(value);
        check(
            value >= previous && value <= previous + 1, $sformatf(
            "step at N change %0d to %0d, %0d then %0d", order[o], order[(o+1)%16], previous, value
            ));

        // Held tokens enter the sum like any other
        level = draw_ontime();
        for (int t = 0; t < order[(o+1)%16]; t++) send(level, order[(o+1)%16], 1'b1, 2);
        settle(value);
        check(value >= level && value <= level + 1, $sformatf(
              "N=%0d held tokens of %0d gave %0d", order[(o+1)%16], level, value));
      end
    end
  endtask

  // ROUNDING EDGES
  // A small error in the rounding operand only shows when the fraction of
  // sum * recip(N) + 2^19 lies next to a multiple of 2^20, which random sums
  // almost never hit. Search for sums whose fraction is exactly 0 or 2^20 - 1.
  task automatic rounding_edges();
    localparam longint Unit = longint'(1) << RecipFracW;
    int value;
    int inputs[NumPhases];
    for (int n = 1; n <= NumPhases; n++) begin
      longint constant = longint'(recip(count_t'(n)));
      longint edge_sum[2] = '{-1, -1};
      longint fraction;
      for (
          longint s = longint'(n) * OntimeMax; s >= 0 && s > longint'(n) * OntimeMax - Unit; s--
      ) begin
        fraction = (s * constant + Unit / 2) % Unit;
        if (fraction == 0 && edge_sum[0] < 0) edge_sum[0] = s;
        if (fraction == Unit - 1 && edge_sum[1] < 0) edge_sum[1] = s;
        if (edge_sum[0] >= 0 && edge_sum[1] >= 0) break;
      end
      if (constant % 2 == 1) begin
        check(edge_sum[0] >= 0 && edge_sum[1] >= 0, $sformatf("no rounding edge found at N=%0d", n
              ));
      end
      foreach (edge_sum[e]) begin
        longint remaining;
        if (edge_sum[e] < 0) continue;
        remaining = edge_sum[e];
        for (int i = 0; i < n; i++) begin
          inputs[i] = int'(remaining / (n - i));
          remaining -= inputs[i];
        end
        for (int i = 0; i < n; i++) send(inputs[i], n, 1'b0, 2);
        settle(value);
        check(longint'(value) == (edge_sum[e] * constant + Unit / 2) / Unit, $sformatf(
              "N=%0d sum %0d at a rounding edge gives %0d", n, edge_sum[e], value));
      end
    end
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(input int tokens);
    int count = 1;
    for (int t = 0; t < tokens; t++) begin
      int gap;
      if (draw_range(0, 15) == 0) count = draw_range(1, NumPhases);
      gap = (draw_range(0, 3) == 0) ? draw_range(2, 12) : 1;
      send(draw_ontime(), count, draw_range(0, 7) == 0, gap);

      // Reset in the middle of traffic, then a token on the first clock after
      if (draw_range(0, 999) == 0) begin
        @(negedge clk);
        comp_comb_utok.valid <= 1'b1;
        comp_comb_utok.tag   <= make_tag(count, 1'b0);
        apply_reset(draw_range(1, 4));
        resets_in_traffic++;
        comp_comb_utok.valid <= 1'b1;
        comp_comb_utok.tag <= make_tag(draw_range(1, NumPhases), 1'b0);
        comp_comb_utok.ontime <= ontime_t'(draw_ontime());
        idle(1);
      end
    end
  endtask

  // 1/N ACCURACY
  // The exact 1/N is compared in integers, |N*recip - 2^20| <= 2^20 * 2^-16,
  // and in reals as a cross-check of the bound itself.
  task automatic recip_accuracy();
    longint scaled;
    longint deviation;
    real relative;
    int value;
    int total;
    int inputs[NumPhases];

    $display("N  recip     relative error");
    for (int n = 1; n <= NumPhases; n++) begin
      scaled = longint'(recip(count_t'(n))) * n;
      deviation = scaled - (longint'(1) << RecipFracW);
      if (deviation < 0) deviation = -deviation;
      relative = ($itor(recip(count_t'(n))) / 1048576.0 - 1.0 / $itor(n)) * $itor(n);
      if (relative < 0.0) relative = -relative;
      $display("%0d  %7d   %e", n, recip(count_t'(n)), relative);
      check((deviation << 16) <= (longint'(1) << RecipFracW), $sformatf(
            "recip(%0d) relative error above 2^-16", n));
      check(relative <= 1.0 / 65536.0, $sformatf("recip(%0d) real error %e", n, relative));
    end

    // The DUT's own constant. A sum of exactly 2^20 makes y equal to the
    // constant, which needs N of at least 5 with inputs below 2^18.
    random_residue = 1'b0;
    fixed_residue  = 0;
    for (int n = 5; n <= NumPhases; n++) begin
      total = 1 << RecipFracW;
      for (int i = 0; i < n; i++) begin
        inputs[i] = total / (n - i);
        total -= inputs[i];
      end
      for (int i = 0; i < n; i++) send(inputs[i], n, 1'b0, 2);
      settle(value);
      scaled = longint'(value) * n - (longint'(1) << RecipFracW);
      if (scaled < 0) scaled = -scaled;
      $display("N=%0d DUT constant %0d", n, value);
      check((scaled << 16) <= (longint'(1) << RecipFracW), $sformatf(
            "DUT constant for N=%0d is %0d", n, value));
    end

    // DC gain at every N with large sums: |y - sum/N| <= 1/2 + (sum/N) * 2^-16
    for (int n = 1; n <= NumPhases; n++) begin
      int level[3] = '{OntimeMax, (256 - 3) << 9, 99991};
      foreach (level[l]) begin
        longint input_total;
        for (int i = 0; i < n; i++) send(level[l], n, 1'b0, 2);
        settle(value);
        input_total = longint'(level[l]) * n;
        scaled = longint'(value) * n - input_total;
        if (scaled < 0) scaled = -scaled;
        check((scaled << 17) <= (longint'(n) << 16) + 2 * input_total, $sformatf(
              "DC gain at N=%0d input %0d gives %0d", n, level[l], value));
      end
    end
    random_residue = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    comp_comb_utok = '0;
    ref_comb_start = 1'b0;
    ref_comb_start_value = '0;
    run = 1'b1;
    dist_comb_residue = '0;
    output_seen = 1'b0;
    wvm_comb_reset();
    apply_reset(5);
    idle(2);

    if (test_name == "recip") begin
      recip_accuracy();
    end else begin
      directed_counts();
      rounding_edges();
      random_start = 1'b1;
      random_run = 1'b1;
      random_traffic(30000);
      random_start = 1'b0;
      random_run = 1'b0;
      apply_reset(3);
      idle(1);
      directed_counts();
      $display("%0d tokens, %0d held, %0d refills, %0d resets in traffic, %0d starts (%0d with a token)",
               tokens_seen, holds_seen, refills_seen, resets_in_traffic, starts_seen,
               starts_with_token);
      $display("%0d tokens with run low and a residue", stops_with_token);
      check(holds_seen > 0 && refills_seen > 0 && resets_in_traffic > 0,
            "traffic missed holds, refills or resets");
      check(starts_with_token > 0 && starts_seen > starts_with_token,
            "traffic missed starts with and without a token");
      check(stops_with_token > 0, "traffic missed tokens with run low and a residue");
      for (int n = 1; n <= NumPhases; n++)
      check(count_seen[n] > 0, $sformatf("N=%0d never seen", n));
    end

    idle(6);
    check(expected.size() == 0, "tokens still waiting for output at the end");
    check(output_seen, "no output was ever seen");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("RESULT PASS");
    else if (checks == 0) $display("RESULT FAIL no check ran");
    else $display("RESULT FAIL %s", first_error);
    $finish;
  end

endmodule
