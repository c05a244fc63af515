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
 I ADC ──►    │  ▲                          (PID)       (1/N,    ▲  (plan,      (dither,     stage_en,
 slow  ──►    │  │                                       residue)─┘   residue)    edges)      fine_code
              │  └──── pending and active edges ◄──────────────────────────────────┘
              └──────► wv_timebase (ticks, subcycle starts, apply boundary)
 APB4 ──► wv_regs (staging copies, apply, status, irq)      wv_reset_ctrl (rst_n hold, core reset)
```

## Features

- One loop token per subcycle carries the sample with its subcycle index,
  phase count, bank, length and apply mark from the strobe to the edge
  register, 11 clocks in all.
- V sensing with blanking around every switching edge, offset and gain trim
  and a learned ripple table that lets the loop regulate the ripple mean.
  Per-phase current sampling at every on-time midpoint, slow-channel
  averages of Vin and temperature.
- Reference with a fast command port, eight slew rates, clamping, load line
  and soft start into a pre-biased output.
- Positional PID with one bank of 18-bit coefficients per phase count, a
  zero-error bin, anti-windup, an output clamp tied to the period and the
  minimum off time, and a bumpless bank switch.
- Comb over one switching period with 1/N built from shifts and adds
  (relative error at most 2.9e-6).
- Duty distributor after the reference paper on multi-phase DPWM with
  duty-cycle distribution (section III), with serial division, an exact
  residue, slot rotation on skipped pulses and per-phase trims on the Mod
  edge.
- DPWM with rising or falling coarse launch chosen against the measured
  clock high time, a 5-bit delay-line code, 4-bit sigma-delta dither and a
  last guard on the minimum on and off times.
- APB4 register file with staging copies applied at a period boundary by the
  loop token, and a clock-aligned core reset that first lets every pulse
  finish its minimum on time.

Not in this release: the nonlinear transient path, active balance, phase
manager, protection, telemetry beyond the live values, and the background
delay-line calibration. Their ports are present and held inactive, as
doc/interface.rst states.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL and the file list rtl/wv_top.f |
| doc/ | microarchitecture, interface and registers, unit notes, design review |
| sw/ | wv_regs.h, the register header |
| dv/ | unit and top-level testbenches, checkers, C reference model, buck plant, mutants |
| syn/ | elaboration check, OpenROAD flow configuration and constraints |

## Use

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the shipped file list |
| `make elab` | Yosys elaboration: no latch, initial value, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests, then a summary line |
| `make mutants` | the planted-fault table against its tests |
| `make ci` | all four, the command CI runs through `.ci/run` |
| `make synth`, `make pnr` | OpenROAD flow on IHP SG13G2, outside CI (needs FLOW_HOME) |

Verilator 5.052, slang, Yosys with read_slang, gcc and Python with SciPy are
needed. `.ci/run` installs the packages it can and fails if a tool is
missing.

## Measured results

Figures come from the tests named beside them, run with `make test` on the
plant model in dv/plant (150 nH and 0.5 mOhm per phase with up to 10%
mismatch, 2 mF with 0.2 mOhm ESR, a 46.9% duty clock). Targets are the
customer's.

| quantity | target | measured | make target |
|---|---|---|---|
| strobe to edge register latency, N = 1 to 8, P = 64, 100, 256 | 12 clocks or less | 11 clocks | `test-top_latency` |
| chain Mod on-time at N = 8, P = 64, c = S + 0.2 tick | within 1 LSB | 0.09 LSB | `test-top_review_1` |
| mean Vout against reference, steady state | within 0.5 mV | 0.29 mV worst of 20 regulation points, N = 1 to 8 | `test-top_regulation_p64`, `_p100`, `_p256`, `_vin` |
| mean Vout after a load step at N = 2, after a restart at N = 1 | within 0.5 mV | 2.8 mV and 3.4 mV (unmet) | `test-top_extremes`, `test-top_reset` |
| steady-state duty command spread | within 2 LSB | 0 LSB at some points, up to 180 LSB at others (unmet) | `test-top_regulation_p64` and others |
| DPWM mean on-time over 16 periods, drift 0.75 and 1.25 | within 1 LSB | 0.44 LSB worst | `test-top_review_4` |
| DVID ramp rate, eight slew codes | (none stated) | within 0.31% | `test-top_dvid` |
| soft start into 0.4 and 0.7 V pre-bias, largest dip | (none stated) | 0.5 mV | `test-top_softstart` |
| residue peak, full command then N = 4 to 8 at the limit | below the four-period bound | 20.8 subcycles | `test-top_review_6` |
| on-time imbalance with pulse skipping at N = 2 and 8 | every phase fires | 0.0% | `test-top_review_11` |
| 1/N relative error, N = 1 to 8 | 2^-16 or less | 2.9e-6 | `test-comb_recip` |
| fixed-point against floating-point response, compensator and comb | 0.1 dB, 0.5 degree | 6.0e-4 dB, 7.2e-3 dB | `test-freq_response` |
| planted faults caught | every row | 30 of 30 | `make mutants` |
| on-time at the pins against c - r, 64-subcycle windows across 14 N changes (8 to 1 and back), P = 64 and 256 | one fine LSB per Mod edge | 0.41 LSB per Mod edge worst, 14 windows across a change at each P | `test-top_phase_walk` |
| two-edge rule, shed at P after the last on edge, add at an on edge, on edges 360/N apart, at those 28 changes | no violation | none | `test-top_phase_walk` |
| undershoot at N = 1, P = 256 just after the pulse, transient path alone | (none stated) | event 224 ticks after the step, at the next sample, first on edge 16 ticks after the event | `test-top_nlt_undershoot_n1` |
| overshoot with force-off, 22 A to 2 A per phase at N = 4 and 8, P = 64 | no on edge under force-off, minimum on time held | none, 3 ticks; peak 106 and 199 mV, within 2 mV again after 3941 and 4412 ticks | `test-top_nlt_overshoot` |
| u at every release of a transient event | the model's value | bit-exact at every release; the largest change across one is 4684 fine LSB, all from P and D | `test-top_nlt_overshoot` |

Current balance within 2% is a target of the active balance unit, which is
not in this release, so it is not measured.

## Known issues

Failing tests stay in the suite and are listed, with their reasons, in
`dv/known_issues.txt`. `make test` reports them and does not fail on them.

- The steady-state duty command spread target (2 LSB) is unmet at many
  operating points. The error is rounded to whole ADC LSBs, but a one-code
  flicker of the sample still moves u by the proportional and derivative
  terms (`test-top_regulation_*`, `test-top_review_2`, `test-top_review_3`).
- Mean Vout after a load step at N = 2 (2.8 mV) and after a restart at N = 1
  (3.4 mV) is outside 0.5 mV in the window the tests allow
  (`test-top_extremes`, `test-top_reset`, `test-top_review_8`).
- After a missed V strobe the next token can wait up to 4 clocks to keep the
  5-clock token spacing, so its latency is 13 clocks (`test-top_review_5`).
- `rst_n` must stay low for at least 72 clocks. A shorter pulse may end
  before the core reset is asserted, and the block is then not reset.
- The pending plan queue in the DPWM keeps a head that belongs to the next
  subcycle. A late plan followed by an on-time plan in the same queue is not
  handled, which the latency of the loop rules out in normal operation.
- Timing was checked once by synthesis and placement of an earlier
  snapshot of the RTL, which failed 64 MHz at the slow corner on the sense
  scheduling path (about -7.6 ns after placement without repair). The sense
  unit has since registered its edge map, and the design has not been timed
  again. `make synth` and `make pnr` were not run on this version.
- At N = 3, P = 64 a phase that turned on at a subcycle start during an
  undershoot event turns on again at its own slot 21 ticks later, after
  the event, which breaks the two-edge rule (`test-top_nlt_steps`). At
  N = 1 the transient path makes the peak deviation of a 2 A to 22 A step
  worse, 98 mV against 45 mV without it.
- The balance and phase-manager top-level tests (`TOP_BAL_TESTS`,
  `TOP_PHASE_TESTS` in dv/top/test.mk) are built from the specification
  and stay out of `make test` until their units are in this build.
- Formal proofs and the coverage target are not set up yet. They join CI
  once every unit runs at the top level.
- Not built: nonlinear transient path, active balance, phase manager,
  protection, full telemetry, background delay-line calibration, and the
  diode-emulation current average. Their ports are held inactive.
