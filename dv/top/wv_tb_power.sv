// Delay-line macro, power stages and buck plant, with the pin monitors.
module wv_tb_power
  import wv_pkg::*;
(
    input  logic                           clk,
    input  logic [NumPhases-1:0]           pwm,
    input  logic [NumPhases-1:0]           pwm_oe,
    input  logic [NumPhases-1:0]           stage_en,
    input  logic [NumPhases-1:0][TapW-1:0] fine_code,
    input  logic                           ring_en,
    input  logic [     TapW-1:0]           ring_code,
    output logic                           ring_out
);

  timeunit 1ps; timeprecision 1ps;

  import "DPI-C" function void wvp_config(
    input int  phases,
    input real cap,
    input real esr,
    input real vin,
    input real vout
  );
  import "DPI-C" function void wvp_phase(
    input int  phase,
    input real inductance,
    input real dcr
  );
  import "DPI-C" function void wvp_set_vin(input real vin);
  import "DPI-C" function void wvp_set_short(
    input int phase,
    input int shorted
  );
  import "DPI-C" function void wvp_set_load(input real amps);
  import "DPI-C" function void wvp_ramp_load(
    input real amps,
    input real ticks
  );
  import "DPI-C" function real wvp_load();
  import "DPI-C" function real wvp_load_current();
  import "DPI-C" function void wvp_tick(
    input real high_from[8],
    input real high_to  [8],
    input int  tristate [8]
  );
  import "DPI-C" function real wvp_vout();
  import "DPI-C" function real wvp_current(input int phase);
  import "DPI-C" function void wvp_stats_clear();
  import "DPI-C" function real wvp_stats_mean();
  import "DPI-C" function real wvp_stats_min();
  import "DPI-C" function real wvp_stats_max();
  import "DPI-C" function real wvp_stats_phase_mean(input int phase);
  import "DPI-C" function real wvp_stats_high_ticks(input int phase);
  import "DPI-C" function real wvp_stats_current_min(input int phase);
  import "DPI-C" function real wvp_stats_total_mean();
  import "DPI-C" function real wvp_stats_load_mean();
  import "DPI-C" function real wvp_stats_tri_ticks(input int phase);

  localparam real TickPs = 15625.0;
  localparam int QueueDepth = 16;

  typedef enum int {
    LevelLow  = 0,
    LevelHigh = 1,
    LevelTri  = 2
  } level_e;

  // SETTINGS
  real tap_ps = 372.0;  // delay of one tap, nominal times the drift factor
  real nominal_tap_ps = 372.0;
  int min_on = 3;  // ticks, for the pin monitors
  int min_off = 3;
  int period = 64;
  bit monitor_period = 1'b1;  // two-edge rule against P, off across N changes
  bit plant_on = 1'b0;
  bit monitor_on = 1'b0;  // pin checks, set once the block has been reset

  // RESULTS
  real vout;  // Vout at the latest rising clock edge
  real phase_current[NumPhases];
  longint unsigned ticks;
  int errors;
  int checks;
  int pulses[NumPhases];
  int pulse_window = 1 << 30;  // pulses summed after a clear
  real pulse_sum_ticks[NumPhases];
  int pulse_rises[NumPhases];
  real last_pulse_ticks[NumPhases];  // latest high time at the stage, ticks
  real min_pulse_ticks[NumPhases];
  real min_gap_ticks[NumPhases];
  real high_ticks_total[NumPhases];  // delivered on-time since time zero
  real high_ticks_mark[NumPhases];  // high_ticks_total at the last clear

  // DELAYED LEVEL TIMELINE PER PHASE
  realtime event_time[NumPhases][QueueDepth];
  level_e event_level[NumPhases][QueueDepth];
  int event_head[NumPhases];
  int event_count[NumPhases];
  level_e level_now[NumPhases];
  realtime tick_start;
  realtime last_rise[NumPhases];
  realtime last_fall[NumPhases];
  realtime last_code_change[NumPhases];
  realtime last_coarse_edge[NumPhases];
  logic [NumPhases-1:0] pwm_seen;
  logic [NumPhases-1:0][TapW-1:0] code_seen;

  initial begin
    tick_start = 0;
    ticks = 0;
    errors = 0;
    checks = 0;
    vout = 0.0;
    for (int n = 0; n < NumPhases; n++) begin
      event_head[n] = 0;
      event_count[n] = 0;
      level_now[n] = LevelTri;
      last_rise[n] = -1.0e12;
      last_fall[n] = -1.0e12;
      last_code_change[n] = -1.0e12;
      last_coarse_edge[n] = -1.0e12;
      pulses[n] = 0;
      pulse_rises[n] = 0;
      pulse_sum_ticks[n] = 0.0;
      last_pulse_ticks[n] = 0.0;
      min_pulse_ticks[n] = 1.0e9;
      min_gap_ticks[n] = 1.0e9;
      high_ticks_total[n] = 0.0;
      high_ticks_mark[n] = 0.0;
      phase_current[n] = 0.0;
    end
  end

  function automatic void fail(input string what);
    errors++;
    $display("ERROR %0t power: %s", $time, what);
  endfunction

  task automatic clear_measurements();
    for (int n = 0; n < NumPhases; n++) begin
      pulses[n] = 0;
      pulse_rises[n] = 0;
      pulse_sum_ticks[n] = 0.0;
      min_pulse_ticks[n] = 1.0e9;
      min_gap_ticks[n] = 1.0e9;
      high_ticks_mark[n] = high_ticks_total[n];
    end
    wvp_stats_clear();
  endtask

  // MACRO AND STAGE
  // Every pin change is turned into a level event at the stage input. A pwm
  // transition is delayed by the code the phase shows at that moment, and
  // an output-enable change acts at once.
  for (genvar g = 0; g < NumPhases; g++) begin : g_phase
    always @(pwm[g] or pwm_oe[g] or stage_en[g]) begin
      level_e level;
      realtime at;
      int slot;
      if (!(pwm_oe[g] === 1'b1 && stage_en[g] === 1'b1)) level = LevelTri;
      else if (pwm[g] === 1'b1) level = LevelHigh;
      else level = LevelLow;
      at = $realtime;
      if (pwm[g] !== pwm_seen[g]) begin
        at = at + real'(fine_code[g]) * tap_ps;
        last_coarse_edge[g] = $realtime;
        if ($realtime - last_code_change[g] < TickPs - 1.0 && monitor_on) begin
          checks++;
          fail($sformatf(
               "phase %0d fine code changed %0.0f ps before its coarse edge",
               g,
               $realtime - last_code_change[g]
               ));
        end else if (monitor_on) begin
          checks++;
        end
      end
      pwm_seen[g] = pwm[g];
      if (event_count[g] > 0) begin
        slot = (event_head[g] + event_count[g] - 1) % QueueDepth;
        if (event_time[g][slot] == at) begin
          event_level[g][slot] = level;
          slot = -1;
        end
      end else begin
        slot = 0;
      end
      if (slot != -1) begin
        if (event_count[g] == QueueDepth) begin
          fail($sformatf("phase %0d stage event queue full", g));
        end else begin
          slot = (event_head[g] + event_count[g]) % QueueDepth;
          event_time[g][slot] = at;
          event_level[g][slot] = level;
          event_count[g]++;
        end
      end
    end

    // Code stability after the edge
    always @(fine_code[g]) begin
      if (fine_code[g] !== code_seen[g]) begin
        if ($realtime - last_coarse_edge[g] < TickPs - 1.0 && monitor_on) begin
          fail($sformatf(
               "phase %0d fine code changed %0.0f ps after its coarse edge",
               g,
               $realtime - last_coarse_edge[g]
               ));
        end
        last_code_change[g] = $realtime;
      end
      code_seen[g] = fine_code[g];
    end
  end

  // No pwm high with the output disabled, checked on both clock edges
  always @(clk) begin
    if (monitor_on) begin
      for (int n = 0; n < NumPhases; n++) begin
        if (pwm[n] === 1'b1 && pwm_oe[n] !== 1'b1) begin
          fail($sformatf("phase %0d pwm high while pwm_oe is low", n));
        end
      end
    end
  end

  // PULSE MONITOR
  // Min on and off times and the two-edge rule at the stage input. The
  // tolerance of two taps covers the rounding of the fine delay. On edges
  // leave at subcycle starts with 0 or LateCode taps, so two of them may
  // come up to LateCode taps closer than a period.
  function automatic void stage_edge(input int n, input level_e from, input level_e to,
                                     input realtime at);
    real width;
    if (!monitor_on) return;
    if (from != LevelHigh && to == LevelHigh) begin
      if (last_fall[n] > last_rise[n] && last_fall[n] > 0) begin
        width = (at - last_fall[n]) / TickPs;
        if (width < min_gap_ticks[n]) min_gap_ticks[n] = width;
        checks++;
        if (width * TickPs < min_off * TickPs - 2.0 * tap_ps) begin
          fail($sformatf("phase %0d off for %0.3f ticks, minimum %0d", n, width, min_off));
        end
      end
      if (monitor_period && last_rise[n] > 0) begin
        checks++;
        if (at - last_rise[n] < real'(period) * TickPs - real'(LateCode) * tap_ps - 1.0) begin
          fail($sformatf(
               "phase %0d turned on again after %0.3f ticks, period %0d",
               n,
               (at - last_rise[n]) / TickPs,
               period
               ));
        end
      end
      last_rise[n] = at;
      pulse_rises[n]++;
    end
    if (from == LevelHigh && to != LevelHigh) begin
      width = (at - last_rise[n]) / TickPs;
      last_pulse_ticks[n] = width;
      if (width < min_pulse_ticks[n]) min_pulse_ticks[n] = width;
      if (pulses[n] < pulse_window && pulse_rises[n] > 0) pulse_sum_ticks[n] += width;
      if (pulse_rises[n] > 0) pulses[n]++;
      checks++;
      if (width * TickPs < min_on * TickPs - 1.0) begin
        fail($sformatf("phase %0d on for %0.3f ticks, minimum %0d", n, width, min_on));
      end
      last_fall[n] = at;
    end
  endfunction

  // PLANT STEP
  // The tick that ends at this edge is integrated here. Every event inside
  // it was launched before this edge, because a delayed edge never lands
  // more than one tick after its launch.
  always @(posedge clk) begin
    realtime now;
    real from[8];
    real to[8];
    int tri_flag[8];
    now = $realtime;
    for (int n = 0; n < NumPhases; n++) begin
      realtime high_start;
      bit high;
      from[n] = 0.0;
      to[n] = 0.0;
      tri_flag[n] = (level_now[n] == LevelTri) ? 1 : 0;
      high = (level_now[n] == LevelHigh);
      high_start = tick_start;
      while (event_count[n] > 0 && event_time[n][event_head[n]] < now) begin
        realtime at;
        level_e  level;
        at = event_time[n][event_head[n]];
        level = event_level[n][event_head[n]];
        event_head[n] = (event_head[n] + 1) % QueueDepth;
        event_count[n]--;
        if (at < tick_start) at = tick_start;
        if (level == LevelTri) tri_flag[n] = 1;
        if (!high && level == LevelHigh) begin
          high = 1'b1;
          high_start = at;
        end else if (high && level != LevelHigh) begin
          if (at > high_start) begin
            from[n] = (high_start - tick_start) / TickPs;
            to[n]   = (at - tick_start) / TickPs;
          end
          high = 1'b0;
        end
        if (level != level_now[n]) stage_edge(n, level_now[n], level, at);
        level_now[n] = level;
      end
      if (high) begin
        from[n] = (high_start - tick_start) / TickPs;
        to[n]   = 1.0;
      end
      high_ticks_total[n] += to[n] - from[n];
    end
    if (plant_on) begin
      wvp_tick(from, to, tri_flag);
      vout = wvp_vout();
      for (int n = 0; n < NumPhases; n++) phase_current[n] = wvp_current(n);
    end
    tick_start = now;
    ticks++;
  end

  // RING OSCILLATOR
  // Replica line of 2 * (code + 8) taps per half cycle, divided by 16. The
  // code and the tap delay are read at the start of every half cycle, so
  // the ring follows tap_ps as it drifts. A stuck ring holds its level, and
  // a stretched one runs slow by that factor, as a broken replica would.
  // With ring_exact set, every toggle is placed at the exact sum of the half
  // periods since the enable, rounded once to the picosecond, so a tap that
  // divides the clock period keeps its transitions on that lattice.
  longint ring_half_ps;
  bit ring_stuck = 1'b0;
  real ring_stretch = 1.0;
  bit ring_exact = 1'b0;
  real ring_time_ps = 0.0;  // exact time of the next toggle

  initial ring_out = 1'b0;
  always begin
    if (ring_en === 1'b1) begin
      if (ring_exact) begin
        ring_time_ps += (real'(ring_code) + 8.0) * tap_ps * 16.0 * ring_stretch;
        ring_half_ps = longint'(ring_time_ps + 0.5) - longint'($realtime);
      end else begin
        ring_half_ps = longint'((real'(ring_code) + 8.0) * tap_ps * 16.0 * ring_stretch + 0.5);
      end
      #(ring_half_ps);
      if (ring_en === 1'b1 && !ring_stuck) ring_out = ~ring_out;
    end else begin
      @(ring_en);
      ring_time_ps = $realtime;
    end
  end

endmodule
