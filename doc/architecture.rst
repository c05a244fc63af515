Microarchitecture
=================

Wehrlite-VR is one synchronous block on a single 64 MHz clock, so one tick is
15.625 ns. The regulator turns one output-voltage sample per subcycle into one
distribution plan per subcycle. Every switching instant and every sample
instant is a whole number of ticks, refined below one tick only by the
delay-line code of an off edge. All state is held in flops.

The distributor follows the duty-cycle distribution scheme of the reference
paper on a multi-phase DPWM with duty-cycle distribution (section III, the
modulation scheme and its implementation).

Time base
---------

* The switching period P is a tick count from 64 (1 MHz) to 256 (250 kHz).
  P changes only while switching is stopped.
* The active phase count N runs from 1 to the number of populated stages.
* Subcycle j of a period (j = 0 to N-1) starts at tick floor(j*P/N). The
  timebase computes the start table for every N whenever P changes, with a
  serial divider, before it reports ready. Subcycle lengths differ by at most
  one tick.
* The newest phase of subcycle k is the phase whose slot is k, tracked by a
  firing pointer. Position i = (fp - n) mod N of phase n, so i = 0 is the
  newest phase and i = N-1 the oldest.
* A phase's switching period runs from one of its slot starts to its next.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - unit
   * - on-time, command u
     - 18 bits unsigned
     - fine LSB, 1/512 tick (30.5 ps)
   * - subcycle command c
     - 22 bits signed
     - fine LSB
   * - residue r
     - 21 bits signed
     - fine LSB
   * - V sample (ADC)
     - 12 bits unsigned
     - 0.5 mV
   * - trimmed V, reference
     - 18 bits signed, 16 bits unsigned
     - 1/16 ADC LSB (31.25 uV)
   * - error
     - 14 bits signed
     - ADC LSB
   * - gains (V and I trim)
     - 16 bits unsigned, 14 fraction bits
     - 
   * - trimmed phase current
     - 16 bits signed
     - 1/16 I-ADC LSB
   * - total current
     - 19 bits signed
     - 1/16 I-ADC LSB
   * - Vin code
     - 12 bits
     - 4 mV
   * - delay-line scale
     - 16 bits unsigned, 10 fraction bits
     - taps per tick
   * - clock high time
     - 13 bits unsigned, 4 fraction bits
     - fine LSB
   * - tap count before dither
     - 9 bits, 4 fraction bits
     - taps

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - reset control
     - wv_reset_ctrl
     - reset synchronizers, output hold at rst_n, core reset
   * - registers
     - wv_regs
     - APB4 slave, staging copies, apply, status, interrupt
   * - timebase
     - wv_timebase
     - tick and subcycle counters, start tables, apply boundary
   * - sense front end
     - wv_sense
     - ADC requests, blanking, trims, ripple table, currents, slow channel
   * - reference
     - wv_ref
     - target, DVID ramp, soft start, load line, fast command port
   * - compensator
     - wv_comp
     - banked PID, anti-windup, clamp, bumpless bank switch
   * - comb
     - wv_comb
     - moving sum over one period, 1/N, residue add
   * - distributor
     - wv_dist
     - division, plan, residue, rotation, trims, fine fraction
   * - DPWM
     - wv_dpwm
     - dither, pending and active edge registers, output stages
   * - active balance
     - wv_bal, wv_regs_bal
     - per-phase trim integrators, cycle-by-cycle current limit
   * - transient path
     - wv_nlt
     - undershoot and overshoot events, force levels, token hold
   * - phase manager
     - wv_phase
     - N selection, immediate add, diode emulation

Common pieces are the package wv_pkg (widths, the loop token, the plan and
edge structs, the configuration and status structs, the 1/N constants) and
the wrappers wv_sync_2ff, wv_reset_sync and wv_pwm_edge_cell.

Loop token
----------

One token travels through sense, compensator, comb and distributor for every
subcycle. Its tag (``tag_t``) carries the subcycle index k, the phase count
N, the coefficient bank (N-1), the subcycle length S in ticks, the ripple
offset index, a sample-valid bit, an apply mark, a hold bit and an epoch bit
that toggles at every grid restart. A missing or
invalid ADC result still produces a token, with sample-valid low, so every
stage sees one token per subcycle and an apply mark is never lost. Every
stage uses the tag's N and bank, never the live register.

An apply works as follows. Software sets the apply bit and the registers
raise a pending request. The sense unit marks the V request for subcycle 0 of
the next period (the first one issued while the request is pending) and tells
the timebase, which applies N and acknowledges the registers at that period
boundary. Each stage copies its own fields from the staging registers when
the marked token reaches it. Units outside the token path (reference, DPWM
output stage) copy theirs at the boundary.

An N chosen by the phase manager takes the same path with a mark that carries
no apply. The token brings the new N and bank in its tag, the timebase
switches N at that boundary, and no staging register is copied.

Pipeline and latency
--------------------

Clock 0 is the edge that captures the V strobe. The pending edge register of
the phase being modulated is written at clock 11, one clock inside the
12-clock target.

.. list-table::
   :header-rows: 1

   * - clock
     - unit
     - stage
   * - 0
     - sense
     - strobe, sample and tag captured
   * - 1
     - sense
     - offset and ripple subtract, gain multiply
   * - 2
     - comp
     - error against the reference, rounded, and its difference
   * - 3
     - comp
     - Kp, Ki and Kd products
   * - 4
     - comp
     - integrator update and sum
   * - 5
     - comp
     - clamp and anti-windup flags
   * - 6
     - comb
     - running sum
   * - 7
     - comb
     - 1/N shift-and-add tree with the residue as one more operand
   * - 8, 9
     - dist
     - division, two quotient bits a clock, fraction times scale
   * - 10
     - dist
     - plan, residue
   * - 11
     - dpwm
     - dither, tap code, pending edge register written

The V request leads the subcycle start by at least 13 ticks plus the ADC
latency, so the plan is in the pending register at least one tick before the
earliest off edge of the subcycle. The residue written at clock 10 of one
token is read at clock 7 of the next, so tokens are at least 4 clocks apart.
The scheduler keeps requests at least 5 ticks apart. A miss is closed at
least 13 ticks before its subcycle, so its plan is in place when the
subcycle starts. Only a late strobe taken by the next request can bring two
tokens closer, and then the later one waits in a hold of at most one clock
at the reset timing (see the sense notes).

Bit-exact arithmetic
--------------------

The reference model reproduces the following exactly. ``>>>`` is an
arithmetic shift (floor), ``sat`` saturates to the named width, and all
intermediate values are exact integers.

V trim
~~~~~~

For a sample ``adc`` taken at ripple offset ``o``::

   d0 = (adc << 4) - v_offset
   d  = d0 - ripple[o]
   v  = sat18((d * v_gain + 2^13) >>> 14)

The ripple table has M = 2^ripple_steps entries of 12 bits signed, reset to
zero. Learning is frozen while the reference ramps, during soft start and
while a transient event is active (``nlt_active`` on the clock the sample is
trimmed). While learning is enabled and not frozen, a valid sample updates
it::

   h[o]      = d0                                 (last raw value per offset)
   avg       = (h[0] + ... + h[M-1]) >>> ripple_steps
   ripple[o] = sat12(ripple[o] + ((d0 - avg - ripple[o] + 2^(ripple_shift-1)) >>> ripple_shift))

The rounding term is added only for a ``ripple_shift`` above 0. The last
line applies only once every h[0] to h[M-1] has been written since
the table last restarted, so the average never includes an offset that has
not been sampled. Before that the table stays zero. ``h``, its written marks
and the table restart at zero when N changes and at the other events listed
in the sense notes (V trim). With M = 1 the table stays zero.

I trim
~~~~~~

For phase n::

   i[n] = sat16((((adc << 4) - i_offset[n]) * i_gain[n] + 2^13) >>> 14)

The total current is the sum of the latest i[n] over the active phases.

Compensator
~~~~~~~~~~~

The bank b is the tag's bank. ``sh = 16 - min(shift, 16)``. For a token with
a valid sample, with the reference R held at clock 2::

   e   = sat14((R - v + 8) >>> 4)
   ef  = R - v                                  (14 bits, 1/16 LSB)

The compensator is tracking or settled (state ``settled``, with the run
counters ``run`` and ``rsum``). A token is quiet while the loop is settled
and the error stays in the settled band. D sees the error ``ep``, which is
zero on a quiet token. On a quiet token the integrator sees the unrounded
error ``ef`` instead of ``e``, and P sees zero, except in the light-load
bank (``light``), where it sees ``efilt``, a low-pass filtered ``ef``::

   if b differs from the previous token's bank:       (bank switch)
     settled = 0   run = 0   rsum = 0   quiet = 0
   else if settled:
     if |e| <= 2:  quiet = 1
     else:         settled = 0   quiet = 0
   else if |e| <= 1 and run + 1 < 32:
     run = run + 1   rsum = rsum + e   quiet = 0
   else:                                              (run ends)
     quiet   = |e| <= 1 and |rsum + e| <= 4
     settled = quiet   run = 0   rsum = 0

   efilt = quiet ? efilt + ef - (efilt >>> 3) : ef << 3      (14 bits, 1/128 LSB)

   ep  = quiet ? 0 : e
   pe  = quiet ? (light ? efilt : 0) : e
   ie  = quiet ? ef : e
   de  = sat14(ep - e_prev)
   P   = kp * pe       I = ki * ie       D = kd * de
   P16 = quiet ? (P << sh) >>> 12 : P << sh
   I16 = quiet ? (I << sh) >>> (light ? 13 : 9) : I << sh
   D16 = D << sh

   bank switch:
     integ = clamp((u_prev << 16) - P16 - D16, int_min << 16, int_max << 16)
   otherwise, unless held:
     integ = clamp(integ + I16, int_min << 16, int_max << 16)

   acc   = integ + P16 + D16
   keep  = quiet and -2^15 <= integ + P16 - (u_prev << 16) < 3 * 2^15
   u_raw = keep ? u_prev : acc >>> 16
   umax  = min(ontime_max, (P_period - min_off) << 9)
   u     = clamp(u_raw, 0, umax)
   sat_hi = u_raw > umax         sat_lo = u_raw < 0
   e_prev = ep    u_prev = u

So the loop settles after 32 consecutive tokens with ``|e| <= 1`` whose
errors sum to at most 4 in magnitude (a run that ends with a larger sum
starts a new run), and the token that completes the run is already quiet. It
leaves the settled state at the first token with ``|e| >= 3``, and that
token sees ``ep = e`` against ``e_prev = 0``. ``run`` counts 0 to 31 and
``rsum`` is at most 31 in magnitude. The previous token's bank is the one of
the integrator's bank switch (the last token with a valid sample, 0 after
reset). The state is updated by every token with a valid sample, whatever
its hold bit. ``ef`` and ``efilt`` keep their low 14 bits. They feed the
products only on quiet tokens, where ``|ef| <= 40`` and ``|efilt| <= 320``,
so nothing is lost there.

The integrator is held when the tag's hold bit is set, when the distributor
reports residue saturation or the balance unit a current limit
(``bal_comp_hold``, ORed with the saturation flag on the same clock), when
the previous token had sat_hi and I16 > 0, or when it had sat_lo and
I16 < 0. A token with an invalid sample outputs u_prev
and changes no state. A preset, accepted only while switching is stopped,
sets integ to ``preset << 16``, u_prev to the preset, e_prev to zero, clears
both saturation flags and sets settled, run, rsum and efilt to zero. Integrator
limits and umax are taken from the active
copies, which the marked token updates. While the outputs are stopped the
active copies follow the staging registers, because an apply then takes
effect without a marked token.

Zero-error bin and settled band
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The error is rounded to whole ADC LSBs, so a sample within half an LSB of the
reference gives ``e = 0`` and moves nothing. That bin alone does not stop a
limit cycle. The sample at a fixed instant carries content that u does not
control: with N > 1 the phases' L and DCR mismatch makes a pattern of period
N in the sampled ripple, and the DPWM dither adds content with a period of
up to 16 plans. Where that puts the sample within a fraction of an LSB of a
code boundary, the code flickers by one. In tracking, each flicker moves u
by ``kd`` plus ``kp`` (about 88 fine LSB with the banks of the tests) for one
token and by as much back on the next, so u takes two or three levels 88 to
176 apart while the mean Vout stays in the bin. A pattern of period N is
removed from the plant by the comb but not from u.

The settled state takes P and D out of the loop for errors of up to 2 LSB
once the error has stayed within 1 LSB, with a mean within 1/8 LSB, for 32
tokens. u then moves only with the integrator, at 1/32 of its tracking gain
per LSB of error. The band is left at 3 LSB, where P and D act on the full
error again, so the transient response is the tracking one.

While settled, the integrator works on the unrounded error ``ef`` (1/16
LSB). With the rounded error the integrator stops as soon as the sample
enters the bin, so the loop can rest at the edge of the bin, a quarter of a
millivolt from the reference, and that used up most of the DC budget. The
unrounded error drives the mean trimmed sample to the reference itself.

The rounding of u is itself a quantizer inside the loop. An integrator that
rests on a rounding boundary moves u by one fine LSB each time the error
changes sign, which at P = 64 is 0.73 LSB at the output, and those steps come
a quarter of a cycle behind the output and feed the LC resonance. A quiet
token therefore keeps u_prev while the integrator (plus the light-load
bank's settled P) stays within half a fine LSB of the cell
[u_prev, u_prev + 1), so u moves by one only after the integrator has
travelled a whole fine LSB.

The light-load bank keeps a proportional term while settled. In diode
emulation the output integrates the on-time (phase notes, Light-load loop),
so an integrator alone makes a double integrator that rings slowly. P
restores the damping. On the raw error it would move u by
``kp / 32`` at every flicker of the code, so it works on ``efilt``, whose
time constant of 8 tokens is short against the settled loop and cuts that
flicker by 8. Quiet tokens of this bank see P at 1/32 and I at 1/512 of
their tracking gain per LSB.

No-limit-cycle conditions
^^^^^^^^^^^^^^^^^^^^^^^^^

With G0 = Vin / (P_period * 512 * 0.5 mV), the change of the mean output in
ADC LSB for one fine LSB of u, a bank's settled behaviour has no limit cycle
when:

* DPWM step. One fine LSB of u moves the output by less than the bin,
  ``G0 < 1``. At Vin = 13.2 V this holds for P_period >= 52, so for every
  period in range. The DPWM realises the fine LSB on average over at most 16
  plans; the dither content this leaves is at or above f_sub / 16, where
  f_sub is the subcycle rate, and must reach the sample at well below one LSB.
* Integral gain while tracking. The integrator step for a one-LSB error is
  below one bin, ``G0 * ki * 2^-shift < 1``.
* Integral gain while settled (banks other than the light-load bank). With P
  and D out, the integrator alone must not excite the output filter,
  ``G0 * ki * 2^-shift / 32 < w0 / (Q * f_s)``, with w0 the LC resonance
  (rad/s), Q its quality factor and f_s the token rate (N * 64 MHz /
  P_period). For the plant of the tests (w0 = 5.8e4 * sqrt(N) rad/s, Q near
  12) this is ``G0 * ki * 2^-shift < 0.155 * (P_period / 64) / sqrt(N)``.
  Every bank of the tests meets it at the Vin it runs at. The closest is
  N = 5, P_period = 100 at 12 V, with 0.100 against 0.108. The same bank
  would reach 0.110 at 13.2 V and miss the condition, but no test runs it
  there. The next closest are N = 7, P_period = 256 (0.200 against 0.234 at
  12 V) and N = 1, P_period = 64 (0.100 against 0.155).
* Band. The error content that u does not control (ripple pattern and dither
  content at the sample) must stay within plus or minus 2 LSB, so that it
  does not leave the settled band, and within 1 LSB with a mean near the bin
  centre, so that the loop settles.

Comb
~~~~

The comb keeps the last eight commands h[0] (newest) to h[7] and the sum of
the last N::

   if N differs from the previous token's N:
     h[0..7] = y_last      sum = N * y_last
   sum    = sum + u - h[N-1]
   shift u into h[0]
   y      = (sum * recip(N) + 2^19) >> 20
   c      = y + (run ? r : 0)
   y_last = y

recip(N) is round(2^20/N), held in wv_pkg. The product is formed as a sum of
shifted copies of ``sum``, one per nonzero digit of the constant's canonical
signed-digit form, in a carry-save tree that also takes the rounding constant
and ``r << 20``. The largest relative error of recip(N) against 1/N is
2.9e-6 (N = 7), below 2^-16. The comb comes out of the core reset with h,
sum and y_last at zero.

r is the distributor's ``dist_comb_residue`` in the clock where the token is
in clock 7. ``run`` is low one clock before ``ref_switching`` falls, so a
command formed in that clock reaches the distributor while stopped, and the
comb adds no residue to it. The comb reads ``run`` itself and masks the
residue in front of its tree, because the same gate at the distributor's
output would be a path from ``run`` through that unit to the comb.

Every start of switching goes through a soft start, and at each one the
comb is refilled from the value the integrator is preset to. The reference
gives ``ref_comb_start`` for one clock with the preset on
``ref_comb_start_value``, two clocks before ``ref_switching`` rises::

   y_last = preset
   the previous token's N is cleared

The next token therefore takes the refill of an N change, h[0..7] = preset
and sum = N * preset, before its own u enters. A token at the comb input in
the clock of the start already takes it, and the start also overwrites the
y_last of a token in clock 6. The first token that reaches the distributor
while switching is thus ``((N-1) * preset + u) / N`` rounded (the preset
itself for a held token), and the first period of commands starts from the
preset without a step.

We refill at the start because the compensator runs on every token while
the soft start waits, against the reference held from before the start, and
the preset resets its integrator but not the comb. Without the refill the
first commands averaged the preset with those outputs, which can lie
anywhere between zero and umax (reference notes, Soft start, give the dip
this caused). ``wv_start_chk`` asserts the first command after every start
against the rule above, and the top-level scoreboard checks every command
after a start against the model.

The comb ignores the hold bit. A token of a transient event enters it like
any other, because its u is the compensator's own output with the integrator
held, and the forced pattern itself never reaches the comb. The plans of the
event then end their forced On entries, and the first plan after it resumes,
from the loop's own trajectory rather than from the command held before the
event.

Distributor
~~~~~~~~~~~

Amounts are in fine LSB. For token k with command c, N and S ticks::

   Sf = S << 9       on_f = min_on << 9       off_f = min_off << 9

Every phase n < N has a position i = (fp - n) mod N and a state st[n] from
the previous plan. For each phase::

   cap_i = (i == N-1) ? Sf - off_f : Sf
   i == 0:     a = min(cap_i, max(0, c))
               skip when st[n] is not On and a < on_f (a pulse too short
               or no pulse); then a = 0
   i >= 1:     a = min(cap_i, max(0, c - i*Sf))  if st[n] == On
               a = 0                            otherwise

   state = On   when a == Sf
           Off  when a == 0
           Mod  otherwise

A phase in the Mod state takes its balance trim, clipped::

   lo = (i == 0 and st[n] is not On) ? on_f : 1
   hi = cap_i == Sf ? Sf - 1 : cap_i
   a  = clamp(a + trim[n], lo, hi)

Then::

   delivered = sum of a over all phases
   r         = clamp(c - delivered, -(P << 11), P << 11)
   fp        = skip ? fp : (fp + 1) mod N
   saturated = r > Sf

Reaching either residue bound sets the sticky residue error and counts it.
Phases n >= N are Tri.

A token is forced when ``nlt_force_on`` or ``nlt_force_off`` is high on the
clock where it is valid on ``comb_dist_ctok``. On that clock ``high[n]`` is
``dpwm_dist_high[n]``. A forced token replaces the rules above for every
phase n < N::

   force_off:   state = Off
   force_on:    state = (i == 0 or high[n]) ? On : Off
   a = 0, no trim, skip = 0

A forced On entry also carries the end the loop gives that phase, taken from
the plan the rules above would have made for the same token (trim and skip
included), so that the output stage can end the pulse there once force-on
has fallen::

   loop Mod:   off_tick = a_loop >> 9, late = 0
   loop Off:   off_tick = 0,           late = 0
   loop On:    off_tick = 0,           late = 1
   taps = 0

A forced token leaves r and saturated unchanged and the bound unchecked. fp moves on as
for a plan without skip, and st[n] and last[n] are written as for any plan.
The compensator rules are unchanged, because the transient path acts on
them only through the tag's hold bit, and the comb does not read that bit. While switching is stopped or at a restart, r and fp
are zero and every phase is Off. A token that arrives while switching is
stopped, or that takes a restart, therefore has c = y, and a forced one
keeps r at zero. An N change is described in the
distributor's own section below.

Every edge launches on the rising clock edge. An on edge carries 0 or 31
taps (the plan's ``late`` bit), and the Mod phase's off edge carries the
taps that place it from that on edge, with the scale alone. The rule, the
late bit of every plan and the rounding of an amount that the delay line
cannot reach are given in the distributor notes (Fine fraction). On, Off
and Tri phases carry off_tick and taps of zero.

Dither
~~~~~~

Each phase has a 4-bit sigma-delta accumulator ``sd``, reset to zero, stepped
only when the phase's plan is Mod::

   s    = sd + taps[3:0]
   code = min(31, taps[8:4] + s[4])
   sd   = s[3:0]

Over any 16 consecutive Mod plans with the same taps the number of carries is
exactly taps[3:0].

Light-load current
~~~~~~~~~~~~~~~~~~

At each on edge of phase 0 the previous pulse of phase 0 gives its average
current. ``i_s`` is the latest trimmed current of phase 0, sampled ``m``
ticks after that pulse's on edge. ``off_tick``, ``late`` and ``code`` come
from the pulse's plan (the active plan of phase 0 on the clock after its on
edge), ``T`` is the tick count from the previous on edge to this one (at most
4095), ``vin`` the averaged Vin code, ``d`` the stage's freewheel drop
(``PH_DIODE_DROP``, Vin code) when ``phase_diode`` was high on the clock
after the pulse's on edge and zero otherwise, and ``v`` the latest trimmed V
sample::

   ton8  = max(0, (off_tick << 3) + ((code * 3) >> 4) - 6 * late)   1/8 tick
   m     = max(2, (off_tick + 1 + h) >> 1)
   num   = ton8 * (vin + d) * 16
   den   = (clamp(v, 16, 65535) + (d << 7)) * T
   ratio = (num << 14) / den                                     (floor)
   scale = (ton8 << 14) / (32 * m - 24 * late)                   (floor)
   mid   = (min(max(i_s, 0), 32767) * ratio + 2^13) >> 14
   avg   = min(32767, (mid * scale + 2^12) >> 13)

``ratio`` is t_on * (Vin + Vd) / ((Vout + Vd) * T) and ``scale`` is t_on / (4 m'),
with m' the ticks from the start of the ramp to the sample, so ``avg`` is the
sample scaled to the midpoint of a ramp that starts at zero, times the
conduction ratio. ``h`` is the rounding bit of the same pulse's current
request (sense notes, Current sampling), taken with the calibrated tap delay,
so m is the tick of the sample. The tap codes count at their nominal 1/42
tick, and the 31 taps of a late on edge as 6/8 tick, which delay the ramp by
that much. When ``num >= den`` the conduction is
continuous and ``avg = min(max(i_s, 0), 32767)``, and a pulse whose plan was
On gives the same. When 4095 ticks pass with no on edge, ``avg`` becomes
zero. Both divisions are restoring dividers of 14 quotient bits, one per
clock, run side by side.

DPWM and the delay line
-----------------------

Each phase's output stage launches every coarse edge on the rising clock
edge through the launch-cell wrapper. On edges are always at a subcycle
start, with code 0 or, when the plan's ``late`` bit is set, 31 taps. An off
edge launches at tick ``start + off_tick`` (which may be the next subcycle
start), and the delay-line macro adds ``code`` taps. The code is stable from
one tick before to one tick after its coarse edge.

The external delay-line macro has 32 taps, a nominal tap of 1/42 tick
(372 ps) and a tap that drifts by plus or minus 25% (279 to 465 ps). It delays
every transition of a phase's PWM by that phase's code. Its replica line runs
as a ring oscillator through a divide-by-16 when ring_en is high, at
ring_code, and its output returns asynchronously. The calibration engine
measures the scale (and reports the clock high time) against that ring in
the background, and switching starts only once its first measurement is valid
(see the DPWM notes).

A limit event of the balance unit arms a cut in a phase's output stage. The
cut ends the phase's present or next pulse once its minimum on time has
passed, with a coarse off edge, and adds no edge. The balance unit's note
gives the exact rule and how a cut stands against the residue.

Observation points
------------------

The top-level testbench may read these signals of ``wv_top`` by hierarchical
name. They are part of the specification and keep their names.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - sense_comp_vtok
     - vtok_t
     - trimmed V token, valid for one clock per subcycle (end of clock 1),
       with the transient path's hold bit
   * - ref_comp_reference
     - ref_t
     - reference after ramp and load line, sampled by the compensator
   * - comp_comb_utok
     - utok_t
     - compensator output u (end of clock 5)
   * - comb_dist_ctok
     - ctok_t
     - command c = y + r (end of clock 7)
   * - dist_dpwm_plan
     - plan_t
     - plan before dither (end of clock 10)
   * - dist_comb_residue
     - residue_t
     - residue after the latest plan, zero while switching is low and
       until the plan of the first token after a stop or restart
   * - observe.residue
     - residue_t
     - residue the comb adds in this clock, which is also what RESIDUE
       reads (zero while ``run`` is low)
   * - dpwm_edge_write
     - logic
     - high on the clock edge that writes the pending edge registers
   * - dpwm_sense_pending, dpwm_sense_active
     - edge_t per phase
     - pending and active edge registers after dither
   * - tb_tick, tb_subcycle, tb_sub_start, tb_period_start
     - timebase
     - tick in period, subcycle index, subcycle and period start strobes
   * - tb_apply_done
     - logic
     - one-clock pulse at the period boundary where an apply took effect
   * - run
     - logic
     - switching enabled and timebase ready, tokens flowing
   * - core_rst_n
     - logic
     - clock-aligned core reset
   * - ref_switching, ref_soft_start, ref_ramping
     - logic
     - outputs enabled, soft start ramp, any ramp in progress
   * - ref_comp_preset, ref_comp_preset_value
     - logic, ontime_t
     - integrator preset strobe and value at soft start
   * - ref_comb_start, ref_comb_start_value
     - logic, ontime_t
     - comb refill from the integrator preset at a start of switching
   * - bal_dist_trim
     - trim_t per phase
     - balance trims, sampled by the distributor on the clock of
       ``comb_dist_ctok.valid``
   * - bal_dpwm_cut
     - logic per phase
     - one-clock limit event, arms a cut in the output stage
   * - bal_prot_limit
     - logic per phase
     - the same limit events, for protection
   * - bal_comp_hold
     - logic
     - compensator integrator hold after limit events
   * - sense_nlt_vtok
     - vtok_t
     - trimmed V token as the sense unit gives it, before the transient
       path sets its hold bit
   * - nlt_active, nlt_over
     - logic
     - transient event level and its direction (1 for overshoot)
   * - nlt_force_on, nlt_force_off
     - logic
     - force levels read by the output stage and the distributor
   * - nlt_phase_undershoot
     - logic
     - one-clock pulse in the first clock of an undershoot event
   * - nlt_lockout
     - logic
     - lockout after an event is running
   * - dpwm_dist_high
     - logic per phase
     - output stage of the phase is high, sampled by the distributor with
       each token
   * - tb_count
     - count_t
     - N in force
   * - phase_count
     - count_t
     - N the phase manager asks for, the count given to the timebase and
       the V scheduler
   * - phase_level
     - cur_total_t
     - filtered total current of the phase manager
   * - phase_restart
     - logic
     - one-clock grid restart for an immediate add
   * - phase_diode
     - logic
     - diode emulation as the output stage applies it
   * - sense_light_current, sense_light_update
     - cur_t, logic
     - light-load average of phase 0 and its one-clock update strobe
   * - dist_dpwm_forced
     - logic
     - the plan on ``dist_dpwm_plan`` comes from a forced token, kept with
       it in the pending queue

Every token, including one whose sample is missing, produces exactly one
pending edge write, 11 clocks after its strobe is captured (or after its
time-out expires), or later by the wait of a token held behind a miss (see
the sense notes). The only exception is a token requested before a grid
restart, whose plan is dropped.

Protection and telemetry
------------------------

Protection (``wv_prot``) and telemetry (``wv_telem``) sit beside the loop.
Each is one instance in ``wv_top`` that holds its own register blocks, so
the top level only routes the signals below. Protection owns the ``fault``
and ``alert_n`` pins and reads ``stage_fault_n``. Telemetry owns
``power_good``. Their register windows are 0x800 (protection), 0x900 (fault
log) and 0xA00 (telemetry), and their interrupt sources are ``IRQ_STATUS``
bits 23 to 16 and 31 to 24.

Protection stops the loop through the path a cleared enable takes. Its stop
request gates the switching enable, so the reference drops
``ref_switching`` and the DPWM ends every pulse at the earliest point its
minimum on time allows. A hiccup releases the request after its wait, and
the reference then runs a soft start into the present output as it does
after any enable. The output stage is gated in the DPWM, which reports when
every phase is low or tri-stated.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - signal
     - type
     - meaning
   * - prot_stop
     - logic
     - protection holds switching off (fault sequence, latched fault, UVLO,
       hiccup wait)
   * - prot_dpwm_stop
     - logic
     - end every pulse at its minimum on time and start none
   * - prot_dpwm_low
     - logic
     - OVP has acted, every phase drives low (``pwm_oe`` and ``stage_en``
       high, ``pwm`` low) until OVP is cleared
   * - prot_dpwm_block
     - logic
     - latched fault or UVLO, ``pwm`` is held low whatever the loop asks
   * - dpwm_prot_safe
     - logic
     - every phase is low or tri-stated and no pulse is in progress
   * - ref_prot_ramp_down
     - logic
     - a downward reference ramp is in progress (UVP is masked)
   * - prot_fault_kind, prot_fault_phase
     - prot_fault_e, phase_t
     - first fault of the present sequence, for the log and telemetry
   * - prot_telem_fault
     - logic
     - a fault is in its sequence or latched, power-good drops at once
   * - prot_ref_rest
     - logic
     - OVP has held the phases low, so the next soft start waits for the
       output to come to rest
   * - prot_telem_warning
     - logic
     - a warning level is exceeded

Protection takes the trimmed V token and the reference (OVP, UVP), the
phase currents with their update strobe and the total current
(overcurrent), the balance unit's limit events (``bal_prot_limit``), the
averaged Vin and temperature (UVLO, OTP), the sense fault, the residue error
and the calibration fault. Telemetry takes the trimmed V token, the total
current with its update strobe, the reference, ``ref_switching``,
``ref_soft_start`` and ``prot_telem_fault``.

The rules that other units and the tests must respect are these.

* OVP has priority over the output state. Once OVP has acted and every phase
  drives low, the outputs stay low until OVP itself is cleared, whatever
  other fault follows (UVLO, UVP, a stage-fault pin). Every other fault
  drives tri-state only while no OVP is latched.
* No ``pwm`` is high while a latched fault or UVLO is active, and every
  pulse cut by a fault, by UVLO or by ``rst_n`` keeps its minimum on time.
* At an immediate restart for an undershoot, the shed phases turn on at
  once. A phase that turned on less than P ticks earlier passes over its new
  slots until P ticks have passed since its last on edge, so no phase has
  two on edges within one period.

The test plan for them holds these cases:

* OVP on a shorted stage, followed by UVLO, by that stage's fault pin and by
  UVP. Every phase stays low until OVP is cleared.
* UVLO, each fault class and ``rst_n`` asserted one tick after an on edge.
  Every pulse keeps its minimum on time and no ``pwm`` is high after the
  latch.
* An undershoot at N = 2, P = 64 one tick after phase 0 turns off. Phase 0
  has no second on edge within P ticks of its first, and the shed phases
  turn on within a few ticks.

Register file
-------------

``wv_regs`` is the APB4 completer. It holds the local registers (control,
staging copies, counters and observed values) and reaches the registers of
the other units through one 64-word window per unit. Each window is a
module of its own (``wv_regs_cal``, ``wv_regs_phase`` and so on) that sits
with its unit, and it answers on a ``regrsp_t`` port with mapped, read-only,
staging and the read data. A transfer taken in its setup phase runs in three
clocks:

* Setup phase. We register the address, write data and strobes, and one copy
  of the word address per window (``regs_ext_bus.setup_hit`` and
  ``setup_word``), so no single flop drives the read decode of every unit.
* Wait state. Each window decodes its own copy and drives its response from
  its registers and the status of its unit. ``wv_regs`` reads its local word
  from its own copy of the address. On the edge that ends the wait state we
  register the local word with its decode and, beside it, every window
  response as it arrives.
* Last access clock. The registered response of the selected window is
  ORed with the local word into the read data and the error terms, which
  drive ``prdata``, ``pslverr`` and the write. A write acts on the edge that
  ends this clock.

The window responses go into flops with no gate between the port and the
flop and no enable, so they load on every clock and only the value taken at
the end of the wait state is used. A read therefore returns the register as
it was in the wait-state clock, for a window as for a local register, and
the select behind the flops adds no wait state.

We register the responses at this end for the unit port budget. A window
that reads a status bit from logic of its unit into its response would
otherwise be a feedthrough between two logic ends (0.55 + 0.55 of the
period). With the response registered at ``wv_regs`` every response port
gets 70% of the period, so such a path sums to 0.85, and the window read
from ``regs_ext_bus`` to the response port keeps 40% of the period
(6.25 ns) for its gates. The price is one flop per response bit, 35 for
each of the eight windows with the spare one included, and the read select
sits in the last access clock between these flops and ``prdata``,
``pslverr`` and the write bus.

Unit boundaries and timing
--------------------------

``make pnr`` lays out one unit at a time with ``syn/constraint.sdc``, so the
delays on a unit's ports stand for the neighbouring unit's part of each
unit-to-unit path. The contract is this.

* Every delay on a synchronous port is taken from the clock at one register
  clock pin of the unit itself (``-reference_pin``), not from the ideal clock
  at the ``clk`` port. The neighbour sits on the same clock tree, so its
  launch and capture carry the insertion delay that this unit's registers
  see. Before the tree is built the pin has no latency, and the delays are
  those of the ideal clock.
* Maximum: every bit of a unit-to-unit bus is split at a time A after the
  clock, by which the source unit must drive it. A is 20% of the period when
  the bit comes from a register, 70% when the source has logic and every
  destination registers the bit, and 45% when both ends have logic. The
  source bit gets an output delay of 1 - A and every destination bit an
  input delay of A plus 10%, which is kept for the gates of ``wv_top`` and
  the wire between the units. An input bit fed by several source bits
  through gates of ``wv_top`` takes the largest of their delays. Bits that
  reach only top-level pins keep 30%, and so does every port of ``wv_top``
  laid out whole.
* Minimum: 0 on both sides. No unit output may change before the clock edge
  at the registers, and no unit input is counted on to hold after that
  edge. Hold uncertainty is 0.1 ns (setup 0.3 ns); it covers the variation
  inside a unit and the skew between two units on the tree.

``syn/unit_budget.tcl`` is kept by hand. It lists every port with a bit that
differs from 30%, and ``syn/constraint.sdc`` reads it for the unit named by
the current design. A port whose bits share one delay has that delay, and any
other port has a list of bit ranges, each with its delay, which the SDC sets
bit by bit. A bit that no path can time (an input without a load, an output
tied to a constant) takes the delay of the bit below it, so that it does not
split a range. The ends are read from the RTL as follows.

* A unit output is registered when a flop drives it with no gate between.
* A unit input is registered when every load is the data, enable or
  synchronous reset pin of a flop. SG13G2 has no enable flop, so an enable
  or a synchronous reset later becomes one gate in front of the flop.
* A unit output that is a plain wire from one of its inputs counts as
  logic.

A change to the RTL that moves a register to or from a unit port must come
with an edit of the budget for that port and for the ports at the other end
of its bus. No script checks this. The units compose only when the budget
follows the rules above, and the whole-design ``make sta`` is the run that
times every unit-to-unit path in one netlist.

The pairwise budget does not cover a unit with a path through gates from an
input bit to an output bit, because that path joins three units. The two bit
delays must leave the unit at least 10% of the period. ``make unit-ports``,
which ``make elab`` runs, asks Yosys for these paths with each unit kept
whole and flattened below it, and fails when the two delays add up to more
than 90% for any such pair of bits. It prints one line per pair of ports
with the worst sum. It also fails on a unit without an entry in the budget,
on an entry for a unit or port that does not exist, and on bit ranges that
do not cover their port from bit 0 to the last.
