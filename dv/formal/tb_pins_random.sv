// Random run of the pin harness far past the bound of its proof.
module tb_pins_random;
  import wv_pkg::*;

  localparam longint Clocks = 200000;

  logic clk = 1'b0;
  int   seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  always #5 clk = !clk;

  // ONE HARNESS PER PERIOD
  for (genvar k = 0; k < 2; k++) begin : g_run
    localparam int unsigned Period = k == 0 ? 19 : 24;
    localparam int unsigned Shortest = k == 0 ? 6 : 8;

    ontime_t                    command;
    trim_t       [         2:0] trim;
    logic                       next_three;
    logic                       count_three;
    logic                       arm_full;
    logic                       enable;
    logic                       regulate;
    logic                       prot_stop;
    logic                       prot_block;
    logic                       force_on;
    logic                       force_off;
    logic                       restart;
    logic        [         2:0] cut;
    logic        [MinTimeW-1:0] min_on;
    logic        [MinTimeW-1:0] min_off;
    logic        [         3:0] lead;
    int                         event_left;
    int                         event_gap;
    int                         stop_left;
    longint                     clocks;
    int unsigned                events;
    int unsigned                restarts;
    int unsigned                stops;
    int unsigned                changes;

    wv_formal_pins #(
        .Period(Period)
    ) u_pins (
        .lead_in       (1'b0),
        .command_in    (command),
        .trim_in       (trim),
        .next_three_in (next_three),
        .count_three_in(count_three),
        .arm_full_in   (arm_full),
        .enable_in     (enable),
        .regulate_in   (regulate),
        .prot_stop_in  (prot_stop),
        .prot_block_in (prot_block),
        .force_on_in   (force_on),
        .force_off_in  (force_off),
        .restart_in    (restart),
        .cut_in        (cut),
        .min_on_in     (min_on),
        .min_off_in    (min_off),
        .clk           (clk),
        .lead_base_in  (lead)
    );

    // Constants of the run, inside the limits the harness assumes
    initial begin
      #1;
      min_on = MinTimeW'(3 + $urandom_range(0, Shortest - 6));
      min_off = MinTimeW'(3 + $urandom_range(0, Shortest - 3 - int'(min_on)));
      lead = 4'(4 + $urandom_range(0, Shortest - 1));
      command = '0;
      trim = '0;
      {next_three, count_three, arm_full, regulate, prot_stop, prot_block} = '0;
      {force_on, force_off, restart, cut} = '0;
      enable = 1'b1;
      event_left = 0;
      event_gap = 100;
      stop_left = 0;
      $display("P = %0d min_on %0d min_off %0d lead %0d", Period, min_on, min_off, lead);
    end

    // INPUTS
    // Inputs change in the low half of the clock, away from both edges.
    always @(negedge u_pins.clk) begin
      clocks  <= clocks + 1;
      command <= ontime_t'($urandom_range(0, (Period - int'(min_off)) * 512));
      for (int n = 0; n < 3; n++) trim[n] <= trim_t'($signed($urandom_range(0, 4000)) - 2000);
      next_three <= 1'($urandom_range(0, 1));
      count_three <= 1'($urandom_range(0, 1));
      arm_full <= 1'($urandom_range(0, 1));
      regulate <= $urandom_range(0, 7) == 0;
      prot_block <= 1'($urandom_range(0, 1));
      cut <= $urandom_range(0, 60) == 0 ? 3'($urandom_range(1, 7)) : 3'd0;
      restart <= $urandom_range(0, 3) != 0;

      // stops of switching by enable or by protection
      if (stop_left > 0) begin
        stop_left <= stop_left - 1;
        if (stop_left == 1) begin
          enable <= 1'b1;
          prot_stop <= 1'b0;
        end
      end else if ($urandom_range(0, 3000) == 0) begin
        stop_left <= $urandom_range(1, 60);
        if ($urandom_range(0, 1) != 0) enable <= 1'b0;
        else prot_stop <= 1'b1;
        stops <= stops + 1;
      end

      // transient events, two of three undershoots
      if (event_left > 0) begin
        event_left <= event_left - 1;
        if (event_left == 1) begin
          force_on  <= 1'b0;
          force_off <= 1'b0;
          event_gap <= $urandom_range(1, 120);
        end
      end else if (event_gap > 0 || $test$plusargs("no_events")) begin
        event_gap <= event_gap - 1;
      end else begin
        event_left <= $urandom_range(1, 40);
        if ($urandom_range(0, 2) != 0) force_on <= 1'b1;
        else force_off <= 1'b1;
        events <= events + 1;
      end

      if (u_pins.restart_q) restarts <= restarts + 1;
      if (u_pins.arm) changes <= changes + 1;
    end

    initial begin
      clocks = 0;
      events = 0;
      restarts = 0;
      stops = 0;
      changes = 0;
    end
  end

  // END
  // Any assertion of the harness or the checker stops the run before this.
  initial begin
    wait (g_run[0].clocks == Clocks);
    for (int k = 0; k < 2; k++) begin
      $display("run %0d events %0d restarts %0d stops %0d N changes %0d", k,
               k == 0 ? g_run[0].events : g_run[1].events,
               k == 0 ? g_run[0].restarts : g_run[1].restarts,
               k == 0 ? g_run[0].stops : g_run[1].stops,
               k == 0 ? g_run[0].changes : g_run[1].changes);
    end
    if ((g_run[0].restarts > 0 && g_run[1].restarts > 0 || $test$plusargs(
            "no_events"
        )) && g_run[0].changes > 0 && g_run[1].changes > 0) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL no restart or N change reached");
    end
    $finish;
  end

endmodule
