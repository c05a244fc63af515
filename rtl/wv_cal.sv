// Background calibration of the delay-line scale and the clock high time.
module wv_cal
  import wv_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  cal_cfg_t               cfg,
    input  logic                   ring_out,          // asynchronous
    output logic                   ring_en,
    output logic        [TapW-1:0] ring_code,
    output cal_status_t            cal_status,
    output logic                   cal_reject_event,  // a value out of range
    output logic                   cal_stop_event     // the ring stopped
);

  localparam int unsigned TickCountW = 20;  // clocks per window
  localparam int unsigned PeriodW = CalWindowMax;  // ring periods within a window
  localparam int unsigned HighCountW = CalWindowMax + 2 + CalCyclesMax + 1;
  localparam int unsigned HighValueW = HighCountW + HighFracW;
  localparam int unsigned CycleW = CalCyclesMax;
  localparam int unsigned QuotW = ScaleW + 1;  // one bit below the scale for rounding
  localparam int unsigned HighShiftW = 5;  // window plus cycles reaches 18
  localparam int unsigned IdleW = 8;  // 256 clocks without a transition
  localparam int unsigned RestW = 4;  // ring held off for 16 clocks after a stop
  localparam int unsigned SettleEdges = 4;
  // Events seen in the two clocks after a code change come from transitions
  // sampled up to the edge of the change, so the settle count skips them.
  localparam logic [1:0] BlankClocks = 2'd2;

  typedef logic [TickCountW-1:0] ticks_t;

  typedef enum logic [2:0] {
    CalOff,
    CalRest,
    CalSettle,
    CalArm,
    CalCount,
    CalDivide,
    CalCheck
  } cal_state_e;

  // RING SAMPLES
  // The falling-edge synchronizer runs on the inverted clock, so a ring
  // transition is placed within the high or the low half of the clock.
  logic clk_inv;
  logic ring_rise_sync;
  logic ring_fall_sync;
  logic ring_prev_q;
  logic ring_mid_q;

  assign clk_inv = ~clk;

  wv_sync_2ff u_sync_rise (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(ring_out),
      .sync_out(ring_rise_sync)
  );

  wv_sync_2ff u_sync_fall (
      .clk     (clk_inv),
      .rst_n   (rst_n),
      .async_in(ring_out),
      .sync_out(ring_fall_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_prev_q <= 1'b0;
      ring_mid_q  <= 1'b0;
    end else begin
      ring_prev_q <= ring_rise_sync;
      ring_mid_q  <= ring_fall_sync;
    end
  end

  // A transition first sampled by clock edge m shows here one clock after
  // edge m + 1, with the falling-edge sample taken between m - 1 and m.
  logic ring_toggle;
  logic ring_rise;
  logic ring_high;

  assign ring_toggle = ring_rise_sync ^ ring_prev_q;
  assign ring_rise   = ring_rise_sync & ~ring_prev_q;
  assign ring_high   = ring_toggle & (ring_mid_q ^ ring_prev_q);

  // STATE
  cal_state_e                  state_q;
  logic                        ring_en_q;
  logic       [      TapW-1:0] ring_code_q;
  logic                        phase_lo_q;  // window at CODE_LO
  logic       [           1:0] blank_q;
  logic       [           1:0] settle_q;
  logic       [     IdleW-1:0] idle_q;
  logic       [     RestW-1:0] rest_q;

  // Block configuration
  logic       [      TapW-1:0] code_lo_q;
  logic       [      TapW-1:0] code_hi_q;
  logic       [CalWindowW-1:0] window_q;
  logic       [CalCyclesW-1:0] cycles_q;

  // Counts
  ticks_t                      tick_q;
  logic       [   PeriodW-1:0] periods_q;
  ticks_t                      count_hi_q;
  logic       [HighCountW-1:0] high_q;
  logic       [    CycleW-1:0] cycle_q;
  logic                        measure_ok_q;
  logic                        block_clean_q;

  // Results
  logic       [    ScaleW-1:0] scale_q;
  logic       [ HighTimeW-1:0] high_time_q;
  logic                        scale_seen_q;
  logic                        high_seen_q;
  logic                        fault_q;
  logic                        ring_stopped_q;
  logic       [ CalCountW-1:0] accepted_q;
  logic       [ CalCountW-1:0] rejected_q;

  // BLOCK CONFIGURATION
  logic       [CalWindowW-1:0] cfg_window;
  logic       [CalCyclesW-1:0] cfg_cycles;

  always_comb begin
    if (cfg.window < CalWindowW'(CalWindowMin)) begin
      cfg_window = CalWindowW'(CalWindowMin);
    end else if (cfg.window > CalWindowW'(CalWindowMax)) begin
      cfg_window = CalWindowW'(CalWindowMax);
    end else begin
      cfg_window = cfg.window;
    end
    cfg_cycles = (cfg.high_cycles > CalCyclesW'(CalCyclesMax)) ? CalCyclesW'(CalCyclesMax)
                                                                  : cfg.high_cycles;
  end

  // WINDOW EVENTS
  logic   blanked;
  logic   settle_done;
  logic   window_close;
  logic   tick_full;
  ticks_t tick_next;
  ticks_t count_lo;

  assign blanked = blank_q != 2'd0;
  assign settle_done = !blanked && ring_toggle && settle_q == 2'(SettleEdges - 1);
  assign window_close = ring_rise && periods_q == PeriodW'((1 << window_q) - 1);
  assign tick_full = tick_q == '1;
  assign tick_next = tick_full ? tick_q : tick_q + ticks_t'(1);
  assign count_lo = tick_q;

  // DIVISION
  // scale = round(2^(15+W) * (hi - lo) / (C_hi - C_lo)), taken as the
  // fraction ((hi - lo) << (W - 1)) / (C_hi - C_lo) with 17 quotient bits.
  logic               code_order_ok;
  ticks_t             numerator;
  ticks_t             divisor;
  logic               divide_ok;
  logic               div_start;
  logic               div_done;
  logic               div_busy;
  logic   [QuotW-1:0] div_quotient;

  logic   [ TapW-1:0] code_span;

  assign code_order_ok = code_hi_q > code_lo_q;
  assign code_span = code_hi_q - code_lo_q;
  assign numerator = ticks_t'(code_span) << (window_q - CalWindowW'(1));
  assign divisor = count_hi_q - count_lo;
  assign divide_ok = code_order_ok && count_hi_q != '1 && !tick_full
                   && count_hi_q > count_lo && numerator < divisor;
  assign div_start = state_q == CalCount && phase_lo_q && window_close && divide_ok;

  wv_cal_div #(
      .DivisorW(TickCountW),
      .QuotW   (QuotW)
  ) u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_start    (div_start),
      .div_numerator(numerator),
      .div_divisor  (divisor),
      .div_busy     (div_busy),
      .div_done     (div_done),
      .div_quotient (div_quotient)
  );

  // CHECK
  logic                  checking;
  logic                  block_end;
  logic [     QuotW-1:0] scale_round;
  logic                  scale_accept;
  logic                  scale_reject;
  logic [HighShiftW-1:0] high_shift;
  logic [HighValueW-1:0] high_round;
  logic [HighValueW-1:0] high_value;
  logic                  high_in_range;
  logic                  high_accept;
  logic                  high_reject;
  logic                  ring_stop;

  assign checking = state_q == CalCheck;
  assign block_end = cycle_q == CycleW'((1 << cycles_q) - 1);

  // A quotient of all ones rounds to 2^16, and bit 16 then rejects it.
  assign scale_round = QuotW'((ScaleW + 2)'(div_quotient) + (ScaleW + 2)'(1) >> 1);
  assign scale_accept = checking && measure_ok_q && !scale_round[ScaleW]
                      && scale_round[ScaleW-1:0] >= cfg.scale_min
                      && scale_round[ScaleW-1:0] <= cfg.scale_max;
  assign scale_reject = checking && !scale_accept;

  // high_time = round(8192 * n_high / (4 * W * 2^cycles)), in 1/16 fine LSB.
  // The limits are whole fine LSB, and HIGH_MAX below 512 keeps an accepted
  // value within HighTimeW.
  assign high_shift = HighShiftW'(window_q) + HighShiftW'(cycles_q) - HighShiftW'(7);
  assign high_round = HighValueW'(1) << (high_shift - HighShiftW'(1));
  assign high_value = ({high_q, HighFracW'(0)} + high_round) >> high_shift;
  assign high_in_range = high_value >= HighValueW'({cfg.high_min, HighFracW'(0)})
                       && high_value <= HighValueW'({cfg.high_max, HighFracW'(0)});

  // SCALE SPREAD OF THE BLOCK
  // A step of the tap delay changes the ring period in the middle of a block,
  // and the windows on either side sample the clock phase unevenly. The high
  // time of a block whose scales spread by more than 1/64 of the largest is
  // therefore dropped, neither accepted nor rejected, and the previous value
  // stays. The high time is a property of the clock, so the value from
  // before the step is still right.
  localparam int unsigned SpreadShift = 6;

  logic              scale_valid;
  logic              block_scale_seen_q;
  logic [ScaleW-1:0] block_scale_min_q;
  logic [ScaleW-1:0] block_scale_max_q;
  logic [ScaleW-1:0] block_scale_min;
  logic [ScaleW-1:0] block_scale_max;
  logic              block_steady;

  assign scale_valid = checking && measure_ok_q && !scale_round[ScaleW];
  assign block_scale_min = !block_scale_seen_q ? scale_round[ScaleW-1:0]
                         : (scale_round[ScaleW-1:0] < block_scale_min_q) ? scale_round[ScaleW-1:0]
                         : block_scale_min_q;
  assign block_scale_max = !block_scale_seen_q ? scale_round[ScaleW-1:0]
                         : (scale_round[ScaleW-1:0] > block_scale_max_q) ? scale_round[ScaleW-1:0]
                         : block_scale_max_q;
  assign block_steady = !(scale_valid || block_scale_seen_q)
                      || (scale_valid ? (block_scale_max - block_scale_min)
                                        <= (block_scale_max >> SpreadShift)
                                      : (block_scale_max_q - block_scale_min_q)
                                        <= (block_scale_max_q >> SpreadShift));

  assign high_accept = checking && block_end && high_in_range && block_steady;
  assign high_reject = checking && block_end && !high_in_range;

  assign ring_stop = ring_en_q && !ring_toggle && idle_q == '1;

  // SEQUENCE
  logic start_block;

  assign start_block = (state_q == CalOff && cfg.enable)
                     || (state_q == CalRest && rest_q == '1)
                     || (checking && block_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CalOff;
      ring_en_q    <= 1'b0;
      ring_code_q  <= '0;
      phase_lo_q   <= 1'b0;
      blank_q      <= '0;
      settle_q     <= '0;
      rest_q       <= '0;
      code_lo_q    <= '0;
      code_hi_q    <= '0;
      window_q     <= CalWindowW'(CalWindowMin);
      cycles_q     <= '0;
      tick_q       <= '0;
      periods_q    <= '0;
      count_hi_q   <= '0;
      high_q       <= '0;
      cycle_q      <= '0;
      measure_ok_q <= 1'b0;
    end else if (!cfg.enable) begin
      state_q     <= CalOff;
      ring_en_q   <= 1'b0;
      ring_code_q <= '0;
    end else if (ring_stop) begin
      state_q     <= CalRest;
      ring_en_q   <= 1'b0;
      ring_code_q <= '0;
      rest_q      <= '0;
    end else begin
      if (blanked) begin
        blank_q <= blank_q - 2'd1;
      end

      unique case (state_q)
        CalOff: ;

        CalRest: rest_q <= rest_q + RestW'(1);

        CalSettle: begin
          if (!blanked && ring_toggle) begin
            settle_q <= settle_q + 2'd1;
          end
          if (settle_done) begin
            state_q <= CalArm;
          end
        end

        CalArm: begin
          if (ring_rise) begin
            state_q   <= CalCount;
            tick_q    <= ticks_t'(1);
            periods_q <= '0;
          end
        end

        CalCount: begin
          tick_q <= tick_next;
          if (ring_high) begin
            high_q <= high_q + HighCountW'(1);
          end
          if (ring_rise) begin
            periods_q <= periods_q + PeriodW'(1);
          end
          if (window_close && !phase_lo_q) begin
            state_q     <= CalSettle;
            count_hi_q  <= tick_q;
            phase_lo_q  <= 1'b1;
            ring_code_q <= code_lo_q;
            blank_q     <= BlankClocks;
            settle_q    <= '0;
          end else if (window_close) begin
            state_q      <= divide_ok ? CalDivide : CalCheck;
            measure_ok_q <= divide_ok;
          end
        end

        CalDivide: begin
          if (div_done) begin
            state_q <= CalCheck;
          end
        end

        // Next cycle, or a new block when start_block is set below
        CalCheck: begin
          state_q     <= CalSettle;
          cycle_q     <= cycle_q + CycleW'(1);
          phase_lo_q  <= 1'b0;
          ring_code_q <= code_hi_q;
          blank_q     <= BlankClocks;
          settle_q    <= '0;
        end

        default: state_q <= CalOff;
      endcase

      // New block: take the configuration and start at CODE_HI
      if (start_block) begin
        state_q     <= CalSettle;
        ring_en_q   <= 1'b1;
        ring_code_q <= cfg.code_hi;
        phase_lo_q  <= 1'b0;
        blank_q     <= BlankClocks;
        settle_q    <= '0;
        code_lo_q   <= cfg.code_lo;
        code_hi_q   <= cfg.code_hi;
        window_q    <= cfg_window;
        cycles_q    <= cfg_cycles;
        high_q      <= '0;
        cycle_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_scale_seen_q <= 1'b0;
      block_scale_min_q  <= '0;
      block_scale_max_q  <= '0;
    end else if (start_block) begin
      block_scale_seen_q <= 1'b0;
    end else if (scale_valid) begin
      block_scale_seen_q <= 1'b1;
      block_scale_min_q  <= block_scale_min;
      block_scale_max_q  <= block_scale_max;
    end
  end

  // RING WATCHDOG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (!ring_en_q || ring_toggle || ring_stop) begin
      idle_q <= '0;
    end else begin
      idle_q <= idle_q + IdleW'(1);
    end
  end

  // RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q      <= '0;
      scale_seen_q <= 1'b0;
    end else if (scale_accept) begin
      scale_q      <= scale_round[ScaleW-1:0];
      scale_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_time_q <= '0;
      high_seen_q <= 1'b0;
    end else if (high_accept) begin
      high_time_q <= high_value[HighTimeW-1:0];
      high_seen_q <= 1'b1;
    end
  end

  // FAULT
  // A stop abandons its block, so only a block that reaches its check clean
  // clears the fault.
  logic any_reject;

  assign any_reject = scale_reject || high_reject || (ring_stop && cfg.enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_clean_q <= 1'b1;
    end else if (start_block) begin
      block_clean_q <= 1'b1;
    end else if (any_reject) begin
      block_clean_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q        <= 1'b0;
      ring_stopped_q <= 1'b0;
    end else if (any_reject) begin
      fault_q        <= 1'b1;
      ring_stopped_q <= ring_stop;
    end else if (checking && block_end && block_clean_q) begin
      fault_q        <= 1'b0;
      ring_stopped_q <= 1'b0;
    end
  end

  // COUNTERS
  function automatic logic [CalCountW-1:0] count_up(input logic [CalCountW-1:0] count,
                                                    input logic [1:0] step);
    logic [CalCountW:0] sum;
    sum = {1'b0, count} + (CalCountW + 1)'(step);
    count_up = sum[CalCountW] ? '1 : sum[CalCountW-1:0];
  endfunction

  logic [1:0] reject_step;

  assign reject_step = 2'(scale_reject) + 2'(high_reject) + 2'(ring_stop && cfg.enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else if (scale_accept) begin
      accepted_q <= count_up(accepted_q, 2'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rejected_q <= '0;
    end else if (any_reject) begin
      rejected_q <= count_up(rejected_q, reject_step);
    end
  end

  // The events are registered, because the range checks behind them fill the
  // clock and the interrupt logic follows in the register file
  logic reject_event_q;
  logic stop_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_event_q <= 1'b0;
      stop_event_q   <= 1'b0;
    end else begin
      reject_event_q <= scale_reject || high_reject;
      stop_event_q   <= ring_stop && cfg.enable;
    end
  end

  // OUTPUTS
  assign ring_en                 = ring_en_q;
  assign ring_code               = ring_code_q;
  assign cal_reject_event        = reject_event_q;
  assign cal_stop_event          = stop_event_q;

  assign cal_status.valid        = scale_seen_q && high_seen_q;
  assign cal_status.fault        = fault_q;
  assign cal_status.ring_stopped = ring_stopped_q;
  assign cal_status.busy         = ring_en_q;
  assign cal_status.scale        = scale_q;
  assign cal_status.high_time    = high_time_q;
  assign cal_status.accepted     = accepted_q;
  assign cal_status.rejected     = rejected_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The divider's busy flag is implied by the Divide state, and the override
  // acts at the top level
  logic unused_inputs;
  assign unused_inputs = ^{div_busy, cfg.reg_override};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
