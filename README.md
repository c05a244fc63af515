# Wehrlite-VR

Wehrlite-VR is an eight-phase digital voltage-regulator controller for a
0.6 to 1.2 V core rail, written in SystemVerilog for IHP SG13G2 on a single
64 MHz clock. It drives up to eight smart power stages at 250 kHz to 1 MHz per
phase (P = 256 to 64 ticks), closes the loop once per subcycle and places
every off edge with 15-bit effective resolution through an external delay
line.

```
             fast command ──► wv_ref ──────────────┐ reference
                                                    ▼
 V ADC ──► wv_sense ──► trimmed V token ──► wv_comp ──► wv_comb ──► wv_dist ──► wv_dpwm ──► pwm, pwm_oe,
 I ADC ──►    │  ▲           │              (PID)       (1/N,    ▲  (plan,      (dither,     stage_en,
 slow  ──►    │  │           ▼                           residue)─┘   residue)    edges)      fine_code
              │  │        wv_nlt (undershoot, overshoot) ──► force levels to wv_dist and wv_dpwm
              │  └──── pending and active edges ◄──────────────────────────────────┘
              ├──────► wv_phase (N, grid restart, diode emulation) ──► wv_timebase (ticks, subcycle starts)
              └──────► wv_bal (phase currents) ──► trims to wv_dist, limit cuts to wv_dpwm
 ring_out ──► wv_cal (replica ring windows, ring_en, ring_code) ──► scale and high time to wv_dist
 APB4 ──► wv_regs (staging copies, apply, status, irq, unit windows)   wv_reset_ctrl (rst_n hold, core reset)
 stage_fault_n, V, I, Vin, temp ──► wv_prot (fault sequence, fault log) ──► stop to wv_timebase and wv_ref,
                                     stop, low and block to wv_dpwm; fault, alert_n
 trimmed V token, total current, reference ──► wv_telem (averages, extremes, energy) ──► power_good
```

## Features

- One loop token per subcycle carries the sample with its subcycle index,
  phase count, bank, length and apply mark from the strobe to the edge
  register, 11 clocks in all.
- V sensing with blanking around every switching edge, offset and gain trim
  and a learned ripple table that lets the loop regulate the ripple mean
  (on at reset, and learned again after every start of switching, change of
  N and grid restart). A programmed ADC latency sets the strobe time-out,
  and a missed conversion is closed early enough for its plan to be in place
  when its subcycle starts. Per-phase current
  sampling at every on-time midpoint, each sample moved to the pulse
  midpoint at the pin with the inductor current slope from the sensed Vin
  and Vout and a programmed 1/L (`I_SLOPE`), slow-channel averages of Vin and
  temperature, and the diode-emulation average current at light load, with
  the power stage's freewheel drop taken into account.
- Reference with a fast command port, eight slew rates, clamping, load line
  and soft start into a pre-biased output.
- Positional PID with one bank of 18-bit coefficients per phase count, a
  zero-error bin, a settled band that stops a one-code limit cycle,
  anti-windup, an output clamp tied to the period and the minimum off time,
  and a bumpless bank switch.
- Comb over one switching period with 1/N built from shifts and adds
  (relative error at most 2.9e-6).
- Duty distributor after the reference paper on multi-phase DPWM with
  duty-cycle distribution (section III), with serial division, an exact
  residue, slot rotation on skipped pulses and per-phase trims on the Mod
  edge.
- DPWM with rising or falling coarse launch chosen against the measured
  clock high time, a 5-bit delay-line code, 4-bit sigma-delta dither and a
  last guard on the minimum on and off times.
- Background delay-line calibration against the replica ring: taps per tick
  from the difference of two window counts and one serial division, the
  clock high time from the share of ring transitions in the high half of the
  clock (kept to 1/16 fine LSB up to the falling-edge delay), plausibility
  limits and a stopped-ring watchdog. Switching starts once the first
  measurement is valid, or at once when software overrides it with the
  SCALE and HIGH_TIME registers.
- Active balance: one proportional-integral loop per phase against the
  mean of the fresh phase currents, with the zero on the inductor pole,
  handed to the distributor as a running sum that closes to zero. A
  per-phase cycle-by-cycle current limit ends a pulse early in the output
  stage without an extra edge. Both are off at reset.
- Transient path: undershoot and overshoot events with thresholds, release
  levels, a consecutive-sample count, a bounded length and a lockout. It
  forces the phases on or off at once and holds the residue and the
  integrator, while the compensator's output keeps entering the comb. A
  forced On ends where the loop's plan of the same token would have ended
  it, and recommended settings are given for each N and period.
- Phase manager: N chosen from the filtered total current with add and shed
  thresholds per N, a dwell and limits, carried to the loop in the token's
  tag. An undershoot restarts the grid with every populated phase. Diode
  emulation at one phase and light load, with a compensator bank of its own
  and an entry at the on-time for the filtered current.
- APB4 register file with one wait state per transfer, staging copies
  applied at a period boundary by the loop token, a 64-word window for each unit, and a clock-aligned core reset
  that first lets every pulse finish its minimum on time.
- Protection: phase and total overcurrent, the balance unit's limit events
  over consecutive periods, OVP and UVP against the reference, OTP and input
  UVLO with hysteresis, the eight stage-fault pins (synchronized and
  deglitched), sense, residue and calibration faults, with warning levels.
  Phase overcurrent counts samples in a row. Each source is reported only or
  acts by shutdown, hiccup with a retry limit, or latch. Pulses end at their
  minimum on time, OVP holds every phase low until it is released, a soft
  start after that low drive waits until the output is at rest, and a 16-entry fault log keeps kind,
  phase, value and timestamp. The stage-fault pins latch at reset, and OVP
  is reported only until software gives it an action.
- Telemetry: block averages of Vout, Iout and Pout over a programmed power
  of two of samples, Pout from one 18 by 18 multiplier, peak and minimum of
  each with level interrupts, a 64-bit energy accumulator (4.07 hours at
  1.2 V and 1024 A before it wraps) read through a snapshot, and
  `power_good` from a window around the reference with a programmed delay.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL and the file list rtl/wv_top.f |
| doc/ | microarchitecture, interface and registers, unit notes, formal proofs, design review |
| sw/ | wv_regs.h, the register header |
| dv/ | unit and top-level testbenches, checkers, formal harnesses, C reference model, buck plant, mutants |
| syn/ | elaboration check, OpenROAD flow configuration, constraints and timing script |

The testbenches address registers by name through dv/top/wv_tb_regs_pkg.sv,
which dv/scripts/gen_reg_pkg.py generates from sw/wv_regs.h. It holds every
address, the shift, width and mask of every field and one function per
register that packs its fields (`ph_timing_word(.dwell(4), .min_count(1))`).
The package is committed, and `make lint` fails when it no longer matches the
header, so the script is run again after every change to the header.

## Use

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped file list, and the register package against the header |
| `make elab` | Yosys elaboration: no latch, initial value, loop, undriven or multiply driven net, then `make unit-ports` |
| `make unit-ports` | which end of every unit-to-unit path is registered, the port delay budget of every unit and the feedthroughs, failing on a feedthrough over the budget or on a stale `syn/unit_budget.tcl` or `doc/unit_ports.rst` |
| `make unit-ports-update` | writes `syn/unit_budget.tcl` and `doc/unit_ports.rst` again |
| `make test` | unit and top-level tests, then a summary line |
| `make mutants` | the planted-fault table against its tests |
| `make formal` | SymbiYosys proofs of the distributor and the timebase, a bounded check of both with the DPWM at the pins, and a cover run of what that bound reaches (doc/formal.rst) |
| `make coverage` | merged line, branch and cover-point coverage of the tests last run with `COVERAGE=1` |
| `make ci` | all six at once, the command CI runs through `.ci/run` |
| `make synth`, `make pnr` | OpenROAD flow on IHP SG13G2, outside CI (needs FLOW_HOME) |
| `make sta` | setup timing of the synthesized netlist at the slow corner, before placement, as synthesized and after fanout repair |
| `make pnr-report` | one table of every `make pnr` run under build/pnr |
| `make pnr-retime` | the final timing of a finished `make pnr` run again under the present SDC |
| `make gl` | gate-level reset from X (Icarus) and one regulation point (Verilator) on the whole-design synthesis netlist, outside CI |

Coverage is taken with Verilator's own line and branch coverage and the
cover properties in `dv/checkers/wv_cover_chk.sv`, which hold the test
plan's corner cases. `make test COVERAGE=1` (or one test, `make
test-top_reset COVERAGE=1`) builds every Verilated test with coverage, and
each test writes its own `build/coverage/<test>.dat`. The binaries rebuild
whenever the setting changes. `make coverage` merges the files with
verilator_coverage and writes `build/coverage/report.txt`, one table with
the line and branch figures over the RTL and the hit count of every cover
point. Only the RTL is instrumented (`dv/coverage/testbench.vlt`), and the
lines left out are listed with their reasons in `dv/coverage/exclusions`.
`build/coverage/missed.txt` lists each point not hit, and
`build/coverage/annotated` holds the annotated sources. The figures are
Verilator's own points, one line point per block of statements and one
branch point per arm of every if and conditional operator, counted once per
source location over all tests. The target is 90% of the lines and of the
branches, and every cover point hit at least once. A test reaching an
excluded line fails `make coverage`, because every exclusion claims the
line cannot run.

A test that leaves no coverage file, a file that does not parse and a
failed merge fail `make coverage`. A missed target fails it too, unless it is
listed in `dv/known_issues.txt` as `coverage_lines`, `coverage_branches` or
`coverage_` followed by the cover point's name, in which case it is reported
the way a listed failing test is. `make ci` builds its tests with
`COVERAGE=1` and runs `make coverage` once they are done, so no binary is
built twice. COVERAGE_TESTS names the tests to merge when only some were
run.

Most cover points are reached on the way by the tests of their unit. A few
have tests of their own:

- `test-top_prot_none` raises phase and total overcurrent, UVP, OTP and
  the sense fault with the action None, and checks that each is logged and
  reported while switching goes on.
- `test-top_prot_positions` lands a stage fault a few ticks into a subcycle
  while a chained Mod pulse is high, cuts a phase by the current limit while
  its plan is On for the whole subcycle, and ends an undershoot and an
  overshoot event by their release level with MAX at its largest. An event
  counts as released when it ends before max(MAX, 1) clocks with switching
  on, no soft start and its direction still enabled.
- `test-top_telem_irq_clear` and `test-top_telem_irq_sweep` set interrupt
  sources in the clock of their W1C clear. The sweep raises one event per
  try under a stream of clearing writes, moves the stream and the stimulus
  by one clock from try to try, and stops at the first set that lands on a
  clearing edge. Every event must give its own rise of `irq`, so a set
  lost to the clear fails the test. The energy wrap is reached by a
  testbench preset of the energy accumulator about 100 clocks below its
  carry, because a carry out of 64 bits at full power is far beyond a
  simulated run. The design then produces the carry and the set.

The whole design is well above the 40,000 cells that one layout run is
sized for, so `make pnr` takes it one unit at a time (`make pnr
PNR_TOP=wv_sense`, then `wv_comp`, `wv_dist` and so on), each from the same
`syn/config.mk` and `syn/constraint.sdc`. `make synth` and `make sta` take the
whole design, or one unit with the same `PNR_TOP`. A unit laid out alone
has a maximum delay on each bit of a unit-to-unit port from a budget that splits
every path between its two units, so that units laid out alone compose. `make
unit-ports` derives the budget from which end of each path is registered and
writes it to `syn/unit_budget.tcl`, which the SDC reads through `WV_ROOT`
(doc/architecture.rst, Unit boundaries and timing). It takes about 6 s and
runs inside `make elab`, which fails on a feedthrough over the budget. `make pnr-retime PNR_TOP=wv_xxx` times a finished layout
again under the present SDC, and `make pnr-report` then reads its new
slacks.

`make ci` takes its job counts from the core count (`nproc`). Above four
cores it runs the tests on all but three cores (`CI_TEST_JOBS`) beside three
mutants (`CI_MUTANT_JOBS`) and three proofs (`CI_FORMAL_JOBS`); on two cores
it runs two test jobs, one mutant and one proof. Lint, elab and the proofs
run at a lower priority, and their output is printed after the tests'.
Every top-level test is in one Verilator binary, `build/top/tb`, and picks
its test at run time (`+test=NAME`). The binary is built first, with
`CI_TOP_VJOBS` compile jobs (all cores by default) of its own outside the
job server of the test run, and the top-level tests start as soon as it
exists, the slowest first (`TESTS_FIRST` in `dv/top/test.mk`). Each result
line gives the test's wall time, and the summary lists the ten slowest.

Three things keep the run short. The files that hold only the testbench's
initial-block coroutines, into which Verilator inlines every task they
call, are compiled at -O0 (`dv/scripts/verilated_opt.mk`). They were most
of the compile time at -O2 and take about 2% of the run time. The
Verilator runtime is compiled at -O2, because every assertion calls its
assertion-control check in every clock. The mutant copies share one ccache,
so a mutant recompiles only the files its line changes (a distributor
mutant in 17 s of CPU against 87 s in full). The top-level build fell from
45 to about 15 CPU minutes and a distributor unit build from 301 to 87 s.

| run | cores | wall | CPU (user + sys) | command |
|---|---|---|---|---|
| `.ci/run` on a clean clone, empty HOME | 2 (cores 0 and 1, the rest of the machine busy with other builds) | 66 minutes | 121 minutes | `taskset -c 0,1 bash .ci/run` |

No 8-core run was timed on this tree. The two-core run was taken on the tree before the output-stage proof, the
request spacing rule and the light-load resume were merged. Those add five
proof tasks of about 9 CPU minutes together and three top-level tests of a
few minutes. It gave the same results as the 8-core runs: 129 tests
passed and the 3 listed ones failed, 44 of 44 mutants killed, every proof
as listed, and coverage of 99.1% of lines, 99.2% of branches and 90 of 90
cover points. Its slowest top-level test took 224 s (`test-top_bal_share_p256`).

Tasks in the testbench wait on a change of a shared variable and test
their condition after it, because a wait on an expression of a
task's own variable gives each inlined call site its own trigger, which
the simulator evaluates in every pass of its scheduler. With one such
wait in the APB requester the testbench ran 15 times slower.

A top-level test is one `initial` process in `dv/top/tb_top.sv` or one of
its `.svh` files, which waits for `started` and runs only when `test_name`
is its own, with the name added to the list of known tests at the end of
`tb_top.sv` (the protection tests keep theirs in `prot_is_test`). Its target in `dv/top/test.mk` depends on `$(TOP_TB)` and runs
`$(call TOP_RUN,NAME,TIMEOUT,SEED)`. A monitor that calls a C model on every
clock is enabled only for the tests that need it, as the protection and
telemetry models are, so that it does not slow the other tests.

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices, gcc and
Python with SciPy are needed. `.ci/run` installs the packages it can and fails if a tool is
missing.

## Measured results

Figures come from the tests named beside them, run with `make test` on the
plant model in dv/plant (150 nH and 0.5 mOhm per phase with up to 10%
mismatch, 2 mF with 0.2 mOhm ESR, a 46.9% duty clock). Its load draws the
set current while Vout is at or above 0.5 V and acts as a resistor below
that knee (the set current times Vout / 0.5 V), so a collapsing rail draws
less and nothing at 0 V. Targets are the customer's.

| quantity | target | measured | make target |
|---|---|---|---|
| strobe to edge register latency, N = 1 to 8, P = 64, 100, 256 | 12 clocks or less | 11 clocks | `test-top_latency` |
| latency of the token after a missed, late or invalid strobe, from its wait in the sense unit, ADC latency 1 to 6 with `V_LATENCY` equal to it and `V_TIMEOUT` at its bound, N = 8, P = 64 and random N and P | 12 clocks or less | no wait, so 11 clocks (734 tokens after a miss, 338 of them at latency 1 and 2) | `test-sense_latency` |
| latency of the tokens after a missed, late and invalid strobe, N = 8, 3, 1, default V_TIMING, and the plan of a missed token in place at its subcycle start | 12 clocks or less | 11 clocks, every subcycle planned in time | `test-top_strobe_timeout` |
| latency of every token with late, missing, doubled and invalid strobes, N = 8, P = 64, ADC latency 3, `V_LATENCY` at its reset value 6 | 12 clocks or less | 12 clocks or less (the scoreboard fails any token above 12) | `test-top_review_5` |
| token after a missed, late or invalid strobe, ADC latency 1, 2, 3 and 6 with `V_LATENCY` equal, `V_TIMEOUT` within its bound, N = 8 at P = 64 (M = 1, 4, 8) and N = 4 at P = 100 | 12 clocks or less | 11 clocks, no token waits | `test-top_strobe_latency` |
| the same with `V_TIMEOUT` of 7, beyond its bound, N = 8, P = 64 | 12 clocks or less | 11 clocks after a miss and after a late strobe at every latency | `test-top_strobe_latency` |
| token of a strobe that comes in the clock after the next request, ADC latency 1, 2, 3 and 6, N = 8, P = 64, `V_TIMEOUT` of 4 | 12 clocks or less | 11, 11, 12 and 12 clocks | `test-top_strobe_stale` |
| token after a missed, late or invalid strobe with `V_TIMEOUT` of 7 and `V_LEAD` above S_min + 12 (ADC latency 1, 2, 3, 6 at N = 8, P = 64, 2 at N = 7, 6 at N = 8, P = 100), and with `V_LEAD` alone above it, time-out age clamped to D_bound - 2 | 12 clocks or less | 12 clocks worst (ADC latency 1, and after a late strobe at latency 2 and at P = 100), 11 elsewhere | `test-top_strobe_clamp` |
| token after a missed, late or invalid strobe where D_min is below `V_LATENCY` + 2, with the late strobe in the clock after the next request and `V_TIMEOUT` of 7 (N = 8, P = 64 at M = 8, 4 and 2, `V_LATENCY` and ADC latency 6, 5 or 4, and M = 2 at 6 for N = 8, P = 100 and N = 5, P = 64) | 12 clocks or less | 11 clocks, with a stale strobe held off in every case | `test-top_strobe_corner` |
| chain Mod on-time at N = 8, P = 64, c = S + 0.2 tick | within 1 LSB | 0.09 LSB | `test-top_review_1` |
| mean Vout against reference, steady state, ripple learning at reset (P = 64) | within 0.5 mV | 0.47 mV worst of 21 points (N = 1, P = 64), N = 1 to 8, Vin 10.8 to 13.2 V, 0.6 to 1.2 V at N = 2, P = 64 | `test-top_regulation_p64`, `_p100`, `_p256`, `_vin` |
| mean Vout after a load step, N = 1 to 8 | within 0.5 mV | 0.41 mV worst (N = 3) | `test-top_extremes` |
| mean Vout after the transient events, path on, N = 2, 4, 8, P = 64 | within 0.5 mV | 0.30 mV worst (N = 2) | `test-top_transient` |
| mean Vout after a restart at N = 1, P = 256 and at N = 8 | within 0.5 mV | +0.03 mV and -0.06 mV | `test-top_reset` |
| mean Vout after a restart at N = 1 and 4, P = 256 | within 0.5 mV | +0.07 mV and +0.01 mV | `test-top_review_8` |
| mean Vout against reference minus load line, N = 1, 4, 8, before and after a load step, `I_SLOPE` programmed | within 0.5 mV | 0.04 to 0.17 mV at five points, 0.39 mV at N = 1 after the step to 12 A | `test-top_loadline` |
| phase current against the plant's inductor current at the pulse midpoint, every pulse, N = 1, 4, 8, P = 64 and 256 | 0.14 A (sense notes) | 0.106 A worst, mean within 0.014 A | `test-top_midpoint` |
| light-load average against the plant's mean inductor current, diode emulation at N = 1 with a 0.7 V body diode, 1 and 4.5 A at P = 256, 1 A at P = 64 | within 10% or 0.25 A | 0.040 A worst (at 4.5 A), 0.016 A at 1 A | `test-top_phase_light_current` |
| mean Vout and u spread in steady diode emulation at N = 1, 1 A, P = 256 and 64, ripple learning at reset | within 0.5 mV, 2 LSB | -0.08 mV and 0 LSB at P = 256, 0.02 mV and 0 LSB at P = 64 | `test-top_phase_light_loop` |
| largest deviation after 4 to 1 A (diode emulation entered) and 1 to 8 A (left), N = 1, against the same steps with diode emulation off on the same plant | no deeper | 35.7334 against 35.7328 mV (from 9.96 A) and 13.24 against 32.06 mV at P = 256, 5.73 against 6.08 mV and 7.46 against 13.46 mV at P = 64 (unmet at the P = 256 entry) | `test-top_phase_light_loop` |
| steady-state duty command spread | within 2 LSB | 0.5 LSB worst of 42 regulation, load-step and restart points | `test-top_regulation_p64`, `_p100`, `_p256`, `_vin`, `test-top_review_2`, `_3`, `_8`, `test-top_extremes`, `test-top_reset` |
| DPWM mean on-time over 16 periods, drift 0.75 and 1.25 | within 1 LSB | 0.44 LSB worst | `test-top_review_4` |
| DPWM mean on-time over 16 periods after calibration, drift 0.75 and 1.25, clock 45% and 55%, P = 64 | within 1 LSB | 0.61 LSB worst | `test-top_cal_linearity_p64` |
| the same at P = 256 | within 1 LSB | 0.61 LSB worst | `test-top_cal_linearity_p256` |
| calibrated scale and high time against the macro and clock | 1.5e-3, 1 LSB | below 5e-5, 0.36 LSB | `test-top_cal_linearity_p64`, `_p256` |
| DPWM mean on-time while the macro drifts by 1.5e-3 per ms | within 1 LSB | 0.54 LSB worst | `test-top_cal_drift` |
| DPWM mean on-time 0.73 ms after a 10% step of the macro delay | within 1 LSB | 0.64 LSB worst | `test-top_cal_drift` |
| stopped and implausible ring: counted, flagged, last good scale kept | every case | both cases | `test-top_cal_faults` |
| first pulse after the first valid calibration, macro at 1.25 | after VALID | 131 ticks after | `test-top_cal_start` |
| core reset release after a 1- or 3-clock rst_n pulse in mid-switching | third edge after assertion | third edge | `test-top_short_reset` |
| core reset release after a 1-clock rst_n pulse at power-up from random state | third edge after assertion | third edge | `test-top_short_reset_powerup` |
| DVID ramp rate, eight slew codes | (none stated) | within 0.31% | `test-top_dvid` |
| soft start into 0.4 and 0.7 V pre-bias, largest dip | (none stated) | 0.01 mV | `test-top_softstart` |
| residue peak, full command then N = 4 to 8 at the limit | below the four-period bound | 12.7 subcycles | `test-top_review_6` |
| on-time imbalance with pulse skipping at N = 2 and 8 | every phase fires | 0.0% | `test-top_review_11` |
| deepest dip after a load step, path off and on (recommended settings), 1 A to 20 A per phase at N = 2 and 1 A to 15 A at N = 4 and 8, P = 64 | (none stated) | 62.1 to 24.4, 87.7 to 30.4, 163.3 to 42.7 mV | `test-top_transient` |
| highest peak after the load release, path off and on, N = 2, 4, 8 | (none stated) | 65.2 to 44.2, 87.2 to 48.4, 167.5 to 79.8 mV | `test-top_transient` |
| step of u at event release against the largest step inside events | no step | 1637 against 4214 fine LSB | `test-top_transient` |
| 1/N relative error, N = 1 to 8 | 2^-16 or less | 2.9e-6 | `test-comb_recip` |
| fixed-point against floating-point response, compensator and comb | 0.1 dB, 0.5 degree | 6.0e-4 dB, 7.2e-3 dB | `test-freq_response` |
| delay-line scale against the true tap delay, constant drift | within 1.5e-3 | 3.7e-4 worst | `test-cal_random` |
| delay-line scale while the tap drifts at 1.5e-3 per ms | within 1.5e-3 | 9.2e-4 worst | `test-cal_drift` |
| clock high time against the true value, macro-shaped ring, 45% to 55% duty | (none stated) | 0.30 fine LSB worst | `test-cal_random` |
| on-time at the pins against c - r, 64-subcycle windows across 14 N changes (8 to 1 and back), P = 64 and 256 | one fine LSB per Mod edge | 0.65 LSB per Mod edge worst, 14 windows across a change at each P | `test-top_phase_walk` |
| two-edge rule, shed at P after the last on edge, add at an on edge, on edges 360/N apart, at those 28 changes | no violation | none | `test-top_phase_walk` |
| deepest deviation and recovery after a 2 A to 22 A per phase step and its release, path off and on with the recommended settings, N = 1 to 8, P = 64 and 256 | (none stated) | with the path on smaller at every point but one, the recovery after the step at N = 6, P = 256 (3961 against 3957 ticks, listed); at N = 1, P = 64 the step gives 36.9 mV and 7017 ticks off, 26.2 mV and 5560 ticks on (doc/transient.rst gives every point for an earlier compensator setting) | `test-top_nlt_steps`, `_p256` |
| grid restart from an undershoot event at N = 2 of 8, P = 64, V lead 20 to 30 ticks: restart after phase 0's on edge, two-edge rule and on-edge alignment at the pins | no violation | none; restart 7 to 17 ticks after phase 0's on edge | `test-top_phase_restart_sweep` |
| telemetry readings (averages, extremes, energy snapshots) against the C telemetry model | equal | equal in every reading (4 averages at each of 3 points, 60 extremes, 12 energy words) | `test-top_telem_accuracy`, `_extremes`, `_energy` |
| VOUT_AVG against the plant's mean Vout over one block of 4096 samples, N = 2, 4, 8 | within 1 mV | 0.05 mV worst | `test-top_telem_accuracy` |
| IOUT_AVG against the plant's mean current, same points | within 3% plus 0.25 A per phase | -0.67, +2.90 and -0.79 A against bounds of 2.2, 5.0 and 0.95 A | `test-top_telem_accuracy` |
| POUT_AVG against the plant's mean power, same points | the matching bound | -0.53, +2.91 and -0.63 W against 1.76, 5.0 and 0.76 W | `test-top_telem_accuracy` |
| energy over 2 ms against the plant's, N = 4 and 8 | within the POUT_AVG bound times the interval | -1.07 and +6.0 mJ against 3.5 and 10.0 mJ | `test-top_telem_energy` |
| VOUT_PEAK and VOUT_MIN through a 10 to 60 A step against the plant's highest and lowest Vout | at most 1 mV outside | 2.0 mV and 2.2 mV inside | `test-top_telem_extremes` |
| interrupt sets that land on the edge of a W1C clear, four sources | none lost | none lost (24 clamps, 16 transient events, 1300 publications) | `test-top_telem_irq_clear` |
| PROT_FAULT sets from stage-pin pulses aimed at the edges of W1C clears | none lost | none lost (12 events, 4 on a clearing edge) | `test-top_telem_fault` |
| power_good after soft start, from Vout in the window, N = 4, P = 64, PG_DELAY 5 | one period plus 64 * PG_DELAY + 12 clocks | 320 clocks (bound 396) | `test-top_telem_power_good` |
| power_good after a stage-fault hiccup and a latch, fall and rise after the restart | at once, within 716 clocks | 0 and 641 clocks | `test-top_telem_fault` |
| the same at N = 2, P = 100, PG_DELAY 20 and N = 1, P = 256, PG_DELAY 100 | 1392 and 6668 clocks | 1280 and 6400 clocks | `test-top_telem_power_good` |
| power_good fall after Vout leaves a 5 mV window by 2 mV, five cases | one period plus 12 clocks | 5 to 242 clocks, each within its bound | `test-top_telem_power_good` |
| undershoot at N = 1, P = 256 just after the pulse, transient path alone | (none stated) | event 224 ticks after the step, at the next sample, first on edge 16 ticks after the event | `test-top_nlt_undershoot_n1` |
| overshoot with force-off, 22 A to 2 A per phase at N = 4 and 8, P = 64 | no on edge under force-off, minimum on time held | none, 3 ticks; peak 107 and 186 mV, within 2 mV again after 4243 and 4370 ticks | `test-top_nlt_overshoot` |
| u at every release of a transient event | the model's value | bit-exact at every release; the largest change across one is 8155 fine LSB, all from P and D | `test-top_nlt_overshoot` |
| current balance, per-phase mean against the phase average, plus and minus 10% L and DCR, N = 2 to 8, worst of 3 plants | within 2% | 0.18% at P = 64, 0.40% at P = 100, 0.72% at P = 256 | `test-top_bal_share_p64`, `_p100`, `_p256` |
| current balance before and after N = 4 to 6 and 6 to 3 with load steps, P = 64 and 256 | within 2% | 0.84% worst | `test-top_bal_change` |
| current balance with the chain bias of unequal subcycles, N = 5 and 7, Vin 5.5 V | within 2% | 1.23% and 1.27% | `test-top_bal_chain_bias` |
| periods until the balance stays within 2% from the worst mismatch, N = 2 to 8, P = 64 | (none stated) | 32 or fewer at every N | `test-top_bal_converge` |
| stage-fault pin to the stop request at the DPWM, `DEGLITCH` D of 0, 1, 4 and 7 (D + 3 clocks in the protection note) | (none stated) | D + 3 clocks at each | `test-prot_directed` |
| hiccup wait with `WAIT` of 2 (512 clocks in the protection note) | (none stated) | 512 clocks, every source | `test-prot_directed` |
| fault time of each hiccup with a stage-fault pin held low, WAIT of 1024 clocks, RETRY 3 | WAIT plus the stop, at most 40 clocks over | 1026 clocks at each of 3 restarts, then Hold at the fourth fault | `test-top_prot_hiccup` |
| shortest pulse at the pins with UVLO landing at every tick of a subcycle, N = 8 and 2, P = 64 | the minimum on time, 3 ticks | 3.0 ticks, 5 pulses cut | `test-top_prot_uvlo_cut` |
| timebase subcycle starts at floor(j*P/N) and an exact start table, N = 1 to 8, P = 19, 25, 64 and 256 | proved | proved, k-induction depth 4 | `make formal` |
| distributor two-edge rule, minimum on and off times and residue conservation across N changes, N = 2 and 3, P = 19 and 64 (on edges P apart at P = 19) | proved | proved, k-induction depth 12 | `make formal` |
| the same rules, tri-state of shed phases and on-time as planned at the pins, distributor, DPWM and timebase together with transient events, restarts, cuts and stops, N = 2 and 3, P = 19 and 24 | proved | no failure within 11 clocks (bounded, unmet), which reaches force levels, a cut and a restart but no N change, shed phase, second period or complete stop | `make formal` |
| planted faults caught, the whole table of 44 rows over 15 units | every row | 44 of 44, none waived | `make mutants` |
| light-load average against the C model, random and fixed pulses at N = 1 | equal | equal in 434 updates, zero after a gap past 4095 ticks | `test-sense_light` |

Synthesis and timing of the whole design, IHP SG13G2, before placement. The
slow corner is the platform's 1.08 V, 125 C library. Only data pins are
timed, because the reset trees are unbuffered until placement. `make sta`
times the netlist twice: as synthesized, where every high-fanout net still
hangs on one driver, and after the flow's `repair_design`, which buffers
those nets as the layout flow does before it times anything, here with the
wire-load model in place of placement. Neither is the routed figure. The
first overstates a net that drives a few hundred loads by 5 to 20 ns, and
the second builds some of its buffer trees as chains of 20 or more
buffers, about 0.1 ns each.

| quantity | target | measured | make target |
|---|---|---|---|
| cells | (none stated) | 341,778, of which 159,510 are single buffers | `make synth` |
| cell area | (none stated) | 3.707 mm2 | `make synth` |
| worst setup slack at 64 MHz, slow corner, as synthesized | 0 ns or more | -0.87 ns, total -13.1 ns (unmet) | `make sta` |
| the same after fanout repair | 0 ns or more | +1.33 ns | `make sta` |
| worst setup slack from an input port, after fanout repair | 0 ns or more | +1.33 ns | `make sta` |
| worst setup slack to an output port, after fanout repair | 0 ns or more | +2.21 ns | `make sta` |

These figures were taken just before the flop on the DPWM's on edge moved
from the sense unit into the DPWM, and have not been taken again. After fanout repair every path meets
the clock. The worst runs from the
current ADC's phase input into the first stage of the sense unit's current
sampler (`u_sense.u_isample.s1_diff_q`). As synthesized, before any net
with a few hundred loads is buffered, setup fails by 0.87 ns. Three
longer paths were removed in the RTL. The distributor selected the new
delay-line scale and high time with the reference's switching flag, so that
flag and the select, each with a few hundred loads, lay on one path into
the multipliers of its fine stage, which missed by 0.03 ns after fanout
repair. The select now leaves the switching flag out, because a token that
arrives while stopped reads no tap count (doc/distributor.rst), and that
path has +4.82 ns after fanout repair. The reference's switching, settled
and soft-start flags were decodes of its state and now leave the unit as
registers loaded from the next state. The total current reached the phase
manager's filter through the sense unit's light-load select, which follows
the manager's own diode-emulation output, and the manager now registers
that current on its way in (doc/phase.rst).

Taken alone under the unit port budget (`make sta PNR_TOP=wv_sense`), the
sense unit has +1.64 ns as synthesized and +1.87 ns after fanout repair,
with the worst path from the `tb_subcycle` input into the edge map's
upcoming starts. Its edge map reads the present row of the start table, like
the upcoming ones, from register copies of N and of the row, taken straight
from the timebase's next count and next row, so no path runs from a count
input through the table select. The voltage trim selects the stopped loop's
result after its two subtracts, because `run` arrives late from the other
units and went through both. That path had -1.39 ns.

The DPWM compares the plan's period number with its stored count
and that count's neighbours, takes the due test at a subcycle start from a
zero off tick, and compares against both copies of the guard times and the
period, so the timebase strobes only select results on their way to the
stage registers (`make sta PNR_TOP=wv_dpwm`: worst stage-register path
+7.31 ns before, +7.64 ns after).

The port delays of a unit laid out alone follow the unit port budget and
are taken from the clock at one of its own register clock pins, so that the neighbouring unit, on the same clock
tree, carries the same insertion delay; the minimum delays are 0 on both sides
of a unit boundary, and hold has an uncertainty of 0.1 ns against 0.3 ns for
setup (syn/constraint.sdc, doc/architecture.rst). Before the tree is built
this is the ideal clock.

Global routing keeps room on Metal2 and Metal3, which carry the cells' pin
access, and pushes long nets up to Metal4 and Metal5 (syn/fastroute.tcl).
The sense unit is spread over a larger core (28% utilization, density
0.45, syn/config.mk), because at the common density detailed routing
stalled on a few tiles. Every unit below routes with no DRC violation.

The rows marked "budget" come from `make pnr PNR_TOP=<unit>` on this
version of the unit, with the unit port budget as it stands. The other rows
come from earlier runs. "Budget, retimed" rows were laid out with 30% of the
period on every port and then timed again, as routed, under the budget of
their time (`make pnr-retime PNR_TOP=<unit>`, then `make pnr-report`). The
retime loads the routed database and runs the flow's final report with the
present SDC. A layout run under the budget from the start can resize and
buffer against it, so a retimed row is the worse of the two. "Earlier RTL"
marks a unit whose RTL has changed since its row was taken, and "earlier
budget" a layout run under the budget before the register file registered
the window responses, which left those response ports less of the period.

| unit | routed | router DRC violations | setup slow | hold slow | setup fast | hold fast | cells | cell area | port delays |
|---|---|---|---|---|---|---|---|---|---|
| wv_cal | yes | 0 | +1.47 ns | +0.51 ns | +2.26 ns | +0.16 ns | 4,023 | 0.054 mm2 | budget |
| wv_comb | yes | 0 | +1.69 ns | +0.64 ns | +2.34 ns | +0.20 ns | 5,946 | 0.073 mm2 | budget |
| wv_ref | yes | 0 | +0.13 ns | +0.57 ns | +1.25 ns | +0.15 ns | 7,050 | 0.095 mm2 | budget |
| wv_reset_ctrl | yes | 0 | +1.70 ns | +0.63 ns | +2.36 ns | +0.19 ns | 328 | 0.006 mm2 | budget |
| wv_timebase | yes | 0 | +0.51 ns | +0.31 ns | +1.45 ns | +0.07 ns | 3,417 | 0.068 mm2 | budget |
| wv_regs | yes | 0 | +0.57 ns | +0.51 ns | +1.43 ns | +0.15 ns | 12,869 | 0.215 mm2 | budget |
| wv_sense | yes | 0 | +0.89 ns | +0.36 ns | +2.21 ns | +0.09 ns | 48,078 | 0.636 mm2 | budget, earlier RTL |
| wv_dpwm | yes | 0 | +1.36 ns | +0.39 ns | +2.22 ns | +0.13 ns | 7,971 | 0.122 mm2 | budget |
| wv_nlt | yes | 0 | +1.20 ns | +0.63 ns | +2.31 ns | +0.19 ns | 1,330 | 0.017 mm2 | earlier budget |
| wv_comp | yes | 0 | +1.06 ns | +0.48 ns | +2.10 ns | +0.14 ns | 20,956 | 0.297 mm2 | budget, retimed |
| wv_prot | yes | 0 | -3.41 ns (unmet) | +0.55 ns | +0.09 ns | +0.16 ns | 23,660 | 0.338 mm2 | budget, retimed |
| wv_telem | yes | 0 | -1.77 ns (unmet) | +0.43 ns | +0.55 ns | +0.16 ns | 10,580 | 0.151 mm2 | budget, retimed |
| wv_dist | yes | 0 | -4.18 ns (unmet) | +0.46 ns | -2.79 ns (unmet) | +0.13 ns | 33,413 | 0.429 mm2 | budget, retimed, earlier RTL |
| wv_phase | yes | 0 | -2.60 ns (unmet) | +0.50 ns | +0.23 ns | +0.13 ns | 15,438 | 0.176 mm2 | budget, retimed, earlier RTL |
| wv_bal | yes | 0 | +1.67 ns | +0.70 ns | +4.26 ns | -0.04 ns (unmet) | 23,196 | 0.332 mm2 | earlier contract |

Every unit laid out under the present budget meets every figure. The sense
row was taken before the flop on the DPWM's on edge moved from the sense
unit's input into the DPWM. Its worst path, with +0.09 ns, ran from that
port into that flop, and the unit has not been laid out again since. Before
that move the DPWM missed setup at the slow corner by 0.18 ns, from
`rst_req` through the on-edge decision of a phase to `dpwm_sense_on_edge`.
The pair of port delays added up to 0.85 of the period and passed the
feedthrough check, but the gates between the two ports took 2.2 ns of the
2.0 ns left after the clock uncertainty. Clock tree synthesis inserted
1,264 hold buffers in the DPWM, 15.9% of its cells, where the flow stops at
20%. The timebase
drives its start table, several hundred port bits, straight from flops, and
at the common hold margin of 0.2 ns the flow stopped at clock tree
synthesis, because hold repair at those ports needed more buffers than its
limit of 20% of the cells. It is repaired to a margin of 0.05 ns
(syn/config.mk), and its fast-corner hold slack of +0.07 ns is above zero.

The distributor, phase manager, protection and telemetry rows fail setup
under the budget and have not been laid out again. The distributor's worst path ran from `run` to `dist_comb_residue`, a
feedthrough that the comb now masks. The telemetry unit's worst path was
the read of its register window, from `regs_ext_bus[84]` to
`regs_telem_rsp[26]`, with 3.8 ns of gates against 2.3 ns. The register file
now registers every window response straight from its port
(doc/architecture.rst, Register file), which gives that path 40% of the
period (6.25 ns). The phase manager's worst path ran from its configuration inputs to its light-load flag
for the compensator, `phase_comp_light`. The flag now compares the filtered
level with copies of the diode-emulation levels and dwell taken one clock
late, and the unit meets setup before placement under the present budget
(`make sta PNR_TOP=wv_phase`, +0.77 ns, from `tb_light_count` to
`phase_irq_diode`). The protection and telemetry units meet setup before
placement (+2.05 and +1.59 ns), and so does the distributor (+1.04 ns).
The protection unit's routed worst path has not been looked at again.
The balance row is from the earlier contract, whose delays were taken from
the ideal clock with a minimum input delay of 0.5 ns, and misses fast-corner
hold by 0.04 ns.

`make pnr-report` reads every `make pnr` run under build/pnr into one table
of routing, router DRC violations, worst setup and hold slack at the slow
and fast corners, cells and area. A missing report or an unparsed line
fails it. The slack of each corner comes from syn/corner_slack.tcl, which
the flow runs after its final report. `make gl` takes the whole-design
synthesis netlist through a reset from X in Icarus with the IHP cell
models, where every control output must be known for 512 clocks after
reset, and through one regulation point in Verilator (N = 4, P = 64, 8 A,
`RIPPLE` at reset, mean Vout within 0.5 mV), with the cells read from
Liberty. On the whole-design netlist of this version `make gl-reset`
passes in 33 s, with `rst_n` held 80 clocks at power-up.
With a 16-clock pulse the netlist of an earlier version left 82 output
bits X for all 512 clocks, because the reset request latch reads the core
reset, which is X until the first core reset, and four-state gates never
resolve it, where real flops take either value and reset. The short
power-up pulse runs in RTL from random state
(`test-top_short_reset_powerup`). `make gl-regulation` passes on the
same netlist in 16 minutes: the regulation point settles 0.16 mV low. Yosys
reads the cells from Liberty and flattens the netlist, and the Verilator
front end then grows to 8.4 GB, so nothing else large should run beside
it.

## Known issues

Failing tests stay in the suite and are listed, with their reasons, in
`dv/known_issues.txt`. `make test` reports them and does not fail on them.

- DC accuracy needs ripple learning, which is on at reset (`RIPPLE` 0x123,
  eight offsets), and the regulation tests run at that value. With learning
  off the loop regulates the output at the sample instant, so at N = 2,
  P = 64, where the ripple is about 1 mV, the mean settles up to 0.75 mV
  from the reference. With learning on the mean of the samples follows the
  output mean closely, and what is left comes from the compensator. While
  settled, its integrator works on the unrounded error, so the loop does
  not rest at the edge of the zero-error bin. It integrates at 1/32 of its
  tracking gain. The worst regulation point is N = 1, P = 64, which settles
  0.47 mV low in `test-top_regulation_p64`, inside the target by little.
  N = 1 after the step to 12 A in `test-top_loadline` settles 0.39 mV low,
  and N = 2 after the transient events in `test-top_transient` 0.30 mV low.
  Integrating a persistent error at the tracking gain removed the offset
  but let the settled loop leave the band and spread u at other points, so
  it is not in. The ripple table's learning step is rounded, because a
  truncated step left every entry up to 2^shift - 1 sixteenths of an LSB
  below its value.
- In `test-top_phase_light_loop` the step into diode emulation at P = 256
  starts from the boundary current of 9.96 A and deviates 35.7334 mV with
  diode emulation against 35.7328 mV without. Its peak comes before the
  entry and does not move with the light-load bank, so the two runs differ
  there only in their soft start. Every other target of the test is met
  with the light-load bank of doc/phase.rst. The bank scaled by
  sqrt(256 / P) left and entered diode emulation during the steady state at
  P = 64, because u crossed the minimum on time, where pulse skipping
  doubles the charge per period.
- Each phase current is moved to the midpoint of its pulse with `I_SLOPE`
  (sense notes). A pulse that starts with an On plan has no planned end and
  keeps its sample at half its previous on-time, uncorrected, and a phase
  keeps only its latest correction, so the current ADC must answer a
  request before the next request of the same phase. `I_SLOPE` is 0 at
  reset, which leaves the samples as taken, and only the load-line and
  midpoint tests program it.
- The recommended transient settings (doc/transient.rst) were found for one
  load step, 2 A to 22 A per phase and back at 12 V, by a few runs per point
  and not by a sweep. With them `test-top_nlt_steps` and
  `test-top_transient` pass, but at P = 256 the load step gains little,
  and at N = 6 its recovery with the path on is 4 ticks longer than with
  it off (3961 against 3957 ticks), so `test-top_nlt_steps_p256` fails
  there and is listed. Its deepest deviation is 3.7 to 14.5% smaller at
  every N. Other Vin and load-line
  settings were not run with the path on.
- The V time-out age is clamped to D_bound - 2 at every request, so a
  `V_TIMEOUT` past its bound or a `V_LEAD` above the shortest subcycle plus
  12 ticks keeps every token within 12 clocks (`test-top_strobe_clamp`).
  Where D_min is below `V_LATENCY` + 2 the clamp stops at `V_LATENCY`, and a
  strobe or time-out in the two clocks after a token starts is held off
  instead (`test-top_strobe_corner`). With M = 2, subcycles of 8 to 11 ticks
  and an ADC latency of 6, two requests can come 5 ticks apart, so the first
  is cut short, its strobe is dropped and one sample in two is lost. An
  apply that lowers `RIPPLE_STEPS` leaves the marked request with the limit
  of the old M, and no test runs such an apply with a short time-out
  limit. The top-level scoreboard models a miss with the staged `V_LEAD`, not the lead
  its request was placed with, and takes D_bound at the N of the present
  period.
- The top-level scoreboard and pin invariants model the DPWM queue by
  period number and subcycle, drop a late plan on arrival and compare
  `LATE_PLANS` with their own count, but no top-level test makes a plan
  late. The drop is exercised in the DPWM unit test and its checker
  (`test-dpwm_random`, N = 1, 2, 5 and 8).
- A dropped late plan leaves its subcycle with every phase Off, and no
  phase then takes a planned on edge at a subcycle start until the next
  period start, because the chains of the dropped plan are unknown (DPWM
  notes). The phases whose slots fall in that time lose their pulses. The
  case is tested only in the DPWM unit test (`test-dpwm_random`, a late
  plan inside a chain at N = 8, P = 64), because no top-level test makes a
  plan late.
- A calibration block that spans a step of the macro delay keeps the
  previous high time, but `test-top_cal_drift` ends before a whole block has
  been measured at the new delay, so the high time of the first whole block
  after a step is not checked at the top level.
- Setup timing of the whole design at 64 MHz at the slow corner before
  placement misses by 0.87 ns as synthesized, before fanout repair, and
  meets it after (`make sta`). The distributor, phase manager, protection
  and telemetry units miss setup at the slow corner in their last layouts, which are retimed rows from earlier runs, and the
  distributor also at the fast corner (Layout). Under the present budget
  the distributor, phase manager, protection and telemetry units meet
  setup before placement (`make sta PNR_TOP=<unit>`, +1.04, +0.77, +2.05
  and +1.59 ns). For the register file `make
  sta PNR_TOP=wv_regs` gives -14.74 ns, because fanout repair leaves its
  timed `core_rst_n` input, with 1,461 loads, unbuffered in that netlist,
  while its layout meets every figure. The balance
  unit's row, from the earlier contract, misses fast-corner hold by
  0.04 ns.
- `make formal` proves the distributor and the timebase separately by
  induction, and checks them together with the DPWM at the pins only to 11
  clocks. Its cover run shows that this bound reaches no N change, no shed
  phase, no second period and no complete stop, so `formal_pins_reach` is a
  known issue (doc/formal.rst). The pin rules over longer runs are the
  assertions of `wv_pins_chk` in `test-pins_random` and the top-level tests.
- The residue bound is shown only in the closed loop (`test-top_review_6`),
  because the distributor alone does not keep it.
- Diode emulation has its own compensator bank and enters at the on-time
  for the filtered current. It ends at the first period start with the
  level above `DIODE_EXIT`, or one period after a light-load token whose
  on-time delivers more than `DIODE_EXIT`, and the continuous-conduction
  bank then resumes its integrator at the continuous-conduction on-time for
  the present reference and Vin, with P and D on the present error. Both
  thresholds follow from the boundary of continuous conduction at each P
  (doc/phase.rst). A 1 to 8 A step in diode emulation at N = 1,
  with ripple learning at its reset value, deviates 7.46 mV at P = 64 and
  13.24 mV at P = 256, against 13.46 and 32.06 mV with diode emulation off
  on the same plant (`test-top_phase_light_loop`). When the exit waited for
  the filtered level and handed back to the u before entry without a step,
  the same step at P = 64 overshot by 87.1 mV.
- After OVP has held every phase low, a soft start waits until the output is
  at rest, because the current still circulating in the inductors would
  otherwise lift the output past the OVP level. Applied to every soft start,
  the check once deepened the dip below a pre-biased output (42 mV at 0.4 V
  and 19 mV at 0.7 V in `test-top_softstart`). The cause was the comb, which
  still held the compensator's outputs from the wait, computed against the
  reference from before the start. The comb is now refilled from the
  integrator preset at every start, and the same run then gave no dip at
  0.4 V and 0.01 mV at 0.7 V. The check stays limited to restarts after an
  OVP low drive, where alone current is left circulating.
- In `test-top_prot_ovp_priority` a shorted high side drives phase 0 from
  the bus for about 50 us while OVP holds the phases low, and the current it
  builds (about 1970 A in the plant) then decays only with the L/R of the
  low sides, about 0.3 ms. The test keeps the OVP latch 0.9 ms after the
  short is removed before it clears it under UVLO, so phase 0 carries 78 A
  at the release and the restart after UVLO reaches power good. Cleared
  62 us after the short, the latch released about 1860 A into the output,
  which rose past the V ADC range and raised OVP again.
- The top-level scoreboard checks the residue that the comb reads in every
  clock, in all 21 bits, against the model's residue of the latest plan or
  the zero of a stop or a restart. The restart input that the first token of
  a new epoch raises is not an observation point, so from that token's
  compensator output to its arrival at the distributor either zero or the
  held residue passes.
