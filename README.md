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
| `make sta` | setup timing of the synthesized netlist at the slow corner, before placement |

The whole design synthesizes to about 129,000 cells, above the 40,000 cells
that one layout run is sized for, so `make pnr` takes it one unit at a time
(`make pnr PNR_TOP=wv_sense`, then `wv_comp`, `wv_dist` and so on), each
from the same `syn/config.mk` and `syn/constraint.sdc`. `make synth` and
`make sta` take the whole design. The distributor alone is just at the
limit (see Measured results).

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
| latency of every token with late, missing, doubled and invalid strobes, N = 8, P = 64, ADC latency 3, `V_LATENCY` at its reset value 6 | 12 clocks or less | 12 clocks or less (the scoreboard fails any token above 12) | `test-top_review_5` |
| token after a missed, late or invalid strobe, ADC latency 1, 2, 3 and 6 with `V_LATENCY` equal, `V_TIMEOUT` within its bound, N = 8 at P = 64 (M = 1, 4, 8) and N = 4 at P = 100 | 12 clocks or less | 11 clocks, no token waits | `test-top_strobe_latency` |
| the same with `V_TIMEOUT` of 7, beyond its bound, N = 8, P = 64 | 15 - L clocks after a miss at ADC latency L below 4, 14 at most (interface notes) | 12, 12, 12 and 11 clocks after a miss at ADC latency 1, 2, 3 and 6, 14 after a late strobe | `test-top_strobe_latency` |
| token of a strobe that comes in the clock after the next request, ADC latency 1, 2, 3 and 6, N = 8, P = 64, `V_TIMEOUT` of 4 | 12 clocks or less | 11, 12, 13 and 14 clocks (unmet at 3 and 6) | `test-top_strobe_stale` |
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

Current balance within 2% is a target of the active balance unit, which is
not in this release, so it is not measured.

Synthesis and timing of the whole design, IHP SG13G2, before placement. The
slow corner is the platform's 1.08 V, 125 C library. Only data pins are
timed, because the reset trees are unbuffered until placement.

| quantity | target | measured | make target |
|---|---|---|---|
| cells | (none stated) | 128,703 | `make synth` |
| cell area | (none stated) | 1.643 mm2 | `make synth` |
| worst setup slack at 64 MHz, slow corner | 0 ns or more | +1.98 ns (`vadc_strobe` to the V trim), +3.31 ns between registers | `make sta` |

Each unit synthesized alone, as `make pnr` takes it, with `make synth
PNR_TOP=<module>`:

| module | cells |
|---|---|
| wv_dist | 40,239 |
| wv_sense | 20,123 |
| wv_comp | 14,869 |
| wv_regs | 7,342 |
| wv_ref | 5,974 |
| wv_dpwm | 5,593 |
| wv_comb | 5,024 |
| wv_timebase | 3,912 |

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
- Tokens are 4 clocks apart at least, because of the residue recurrence.
  With `V_LATENCY` equal to the ADC latency and `V_TIMEOUT` within the bound
  of the interface notes, no token waits after a missed, late or invalid
  strobe (`test-top_strobe_latency`). A strobe that comes after the next
  request pairs with it, and its token waits behind the previous close. At
  N = 8 and P = 64 it takes 13 and 14 clocks at ADC latencies of 3 and 6
  (`test-top_strobe_stale`). Beyond the `V_TIMEOUT` bound the token after a
  miss can take 15 - L clocks at an ADC latency L below 4. The
  other top-level tests keep `V_LATENCY` at its reset value 6 with the ADC at
  a latency of 3.
- The DPWM pending queue tells a late plan apart only by its subcycle index.
  At N of 3 or more a late plan is dropped and the on-time plan behind it is
  taken, but at N = 1 and 2 a late plan is used one subcycle or one period
  late. Only a token that waits, with `v_lead` at its minimum, makes a
  plan late.
- Timing was checked before placement only. `make pnr` was not run on this
  version, so routed timing at the slow and fast corners, hold slack and the
  gate-level test are not measured. The distributor alone is 40,239 cells,
  just above the 40,000 cells that one layout run is sized for.
- Formal proofs and the coverage target are not set up yet. They join CI
  once every unit runs at the top level.
- Not built: nonlinear transient path, active balance, phase manager,
  protection, full telemetry, background delay-line calibration, and the
  diode-emulation current average. Their ports are held inactive.
