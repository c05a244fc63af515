DPWM and timebase
=================

The timebase (``wv_timebase``) counts ticks within the switching period and
marks the subcycle starts. The DPWM (``wv_dpwm``) takes one plan per subcycle
from the distributor, dithers its tap codes, holds it in a pending edge
register until its subcycle starts and then drives the eight output stages.
Each output stage launches its coarse edges on the rising clock edge through
the launch cell (``wv_pwm_edge_cell``) and drives the tap code of the
external delay line, which places every edge, on edges included, within the
tick. Both units run on ``clk`` and are reset by the core
reset.

Timebase
--------

Counters
~~~~~~~~

While it runs, the timebase counts ``tb_tick`` from 0 to P-1 and wraps. The
counter outputs are registered and describe the same clock.

* ``tb_period_start`` is high in the clock in which ``tb_tick`` is 0.
* ``tb_sub_start`` is high in the clock in which ``tb_tick`` equals the start
  of a subcycle, ``tb_starts[N-1][j]``. It is also high with
  ``tb_period_start``.
* ``tb_subcycle`` is the index j of the subcycle that contains ``tb_tick``.
* ``tb_count`` is the phase count N of the present period.

The timebase starts when ``enable`` and ``tb_ready`` are both high. The
first clock with both high is followed by a clock with ``tb_tick`` at 0 and
both strobes high. Once started it runs until ``enable`` falls. While it is
stopped the counters are held at zero, the strobes are low and ``tb_count``
follows the ``count`` input. A count of 0 is taken as 1 and a count above 8
as 8.

Start table
~~~~~~~~~~~

``tb_starts[N-1][j]`` holds floor(j*P/N) for j below N and zero for j at or
above N. The table is computed by a restoring serial divider, one quotient bit
per clock, after reset and whenever ``period`` differs from the period of the
present table while the timebase is stopped. ``tb_ready`` is low while the
table is computed (about 340 clocks) and high otherwise. A change of
``period`` while running is ignored until the timebase stops, so the table
and ``tb_ready`` never change under a running counter. P must lie in 64 to
256.

Apply boundary
~~~~~~~~~~~~~~

The sense unit raises ``sense_tb_apply_arm`` for one clock with the new count
on ``sense_tb_apply_count`` when it marks the V request of subcycle 0 of the
next period. The timebase keeps the request and applies it at the next
period wrap: in the first clock of the new period ``tb_count`` shows the new
N and ``tb_apply_done`` is high for that one clock. An arm in the last clock
of a period (``tb_tick`` at P-1) is too late for that wrap and waits for the
following one. A second arm before the boundary replaces the count of the
first.

While the timebase is stopped an arm is taken in the next clock, with
``tb_apply_done`` high for that clock if the arm is an apply, but its count
is not used. ``tb_count`` keeps following ``count``, so N changes only at a
period boundary while running, at a grid restart and at the start of
switching. This matters for an arm made just before a stop, whose count
is stale by the time the stopped timebase takes it.

Edge registers
--------------

Pending and active
~~~~~~~~~~~~~~~~~~

``dist_dpwm_plan`` is valid for one clock (end of loop clock 10). On the next
rising edge (loop clock 11) the DPWM writes the plan after dither, with its
``tag.subcycle`` and ``tag.period``, into a two-entry pending queue of
per-phase edge registers (``edge_t``). ``dpwm_edge_write`` equals
``dist_dpwm_plan.valid``, so it is high when sampled on exactly the edge that
writes the queue, or that drops a late plan (below). The dither steps on
every plan that is written. While ``switching`` is low a plan still lands in
the head but stays invalid, and the queue is emptied in every such clock, so
a plan written before a stop is never used after the restart.

A plan names its subcycle by the index k and a period number p. The sense
scheduler and the DPWM each count the ``tb_period_start`` clocks since the
core reset modulo 4, and the period that starts in a clock already carries
its new number in that clock. The scheduler stamps every request with the
number of the period that contains its subcycle. Within the queue bounds
below a plan arrives at most one period behind and two ahead of the present
one, and the pair (p, k) tells all of these apart at every N.

A plan is late when it arrives in or after the ``tb_sub_start`` clock of its
own subcycle, that is when its period is the previous one, or the present
one with k at or below ``tb_subcycle``. A late plan is dropped on arrival. It
does not enter the queue, does not step the dither and adds one to
``dpwm_late_plans`` (``LATE_PLANS``), which saturates at 65535. Plans that
arrive while ``switching`` is low are not counted.

In the clock in which ``tb_sub_start`` is high for subcycle k of period p,
the output stages use the head of the queue if it holds the plan for (p, k),
and the active register takes it on the edge that ends that clock. A head
taken this way leaves the queue. A head for a later subcycle stays. A head
for an earlier subcycle leaves and is counted in ``dpwm_late_plans``, which
only happens to a plan whose index its period never reached. If the second
entry then holds the plan for (p, k), the output stages use it and both
entries leave.

A subcycle with no plan runs as if its plan were Off for every phase: the
active register is cleared to zero (state Off, ``off_tick`` 0, code 0). A
phase that is high gets its off edge at the start of k, with the code of
its on edge and subject to the minimum on time, and a phase that is
low or tri-stated stays so. Once a plan of the present run has been taken
(or dropped as late), the chains that a missing plan would have continued
are unknown, so from that start up to the next period start no phase takes
a planned on edge at a subcycle start. Without this a phase that lost its
slot would turn on as a chain in the next subcycle, less than a period
before its next slot.

Before the first plan of a run is taken, a start without a plan belongs to
a token that reached the distributor while ``switching`` was low. The
distributor plans such a token all Off and charges nothing, so no chain is
unknown and the start holds nothing back. With a long V lead the first two
or more starts after switching rises are of this kind, and the first plan
of the run, which the distributor plans from a restart with phase 0
newest, is taken at a later subcycle start as planned. ``switching`` low
ends the run.

The active register shows the plan of subcycle
k, or zero, from the second tick of k up to and including the start tick of
k+1. ``dpwm_sense_pending`` shows the head, which keeps its fields after it
is taken until the next plan is written.

The queue holds two plans, so the plan for k must be written no earlier than
the edge that ends the ``tb_sub_start`` clock of k-2 and no later than the
edge at which ``tb_tick`` enters the start of k. The loop pipeline meets the
late bound with two ticks to spare. A miss is closed at least 13 ticks
before its subcycle, and the sense unit keeps every token within 12 clocks
at every setting (sense notes), so no plan is late on that account. Only a
token held behind a late strobe can be late. Neither a restart nor an N change makes one: a restart empties the
queue and drops every plan of the old epoch, and the first token of a new
grid or a new N is requested one lead ahead of its subcycle like any other.
A write into a full queue replaces its second entry, and the checker flags
it.

``dpwm_sense_last_ontime[n]`` is the on-time in whole ticks of the latest
completed pulse of phase n (off tick minus on tick as decided by the output
stage), zero after reset. ``dpwm_sense_last_shaped[n]`` changes with it and
is high when something other than the loop's plans shaped that pulse: its on
edge was a force-on edge, force-on or force-off was up or a forced plan was
active in any clock from its on decision to its off decision, or a
current-limit cut was pending at its off decision. It is zero after reset.

Dither
~~~~~~

Every phase has a 4-bit accumulator ``sd``, zero after reset. When a plan is
written, each phase whose plan is Mod steps it with the plan's ``taps``::

   s    = sd + taps[3:0]
   code = min(31, taps[8:4] + s[4])
   sd   = s[3:0]

Phases with any other state get code 0 and keep their accumulator. The
distributor never plans more than 496 (31 taps), so the clamp at 31 never
drops a carry, and over any 16 consecutive Mod plans of a phase with the
same taps the code is rounded up exactly taps[3:0] times.

Output stage
------------

Timing
~~~~~~

The output stage decides in the clock in which ``tb_tick`` reads t what the
phase does at tick t, and the pin follows two clocks after the timebase
enters tick t. We run the pins this far behind so that the tap code can be
loaded one clock ahead of its coarse edge without looking ahead in the plan.
An edge decided for tick t switches ``pwm`` on the rising edge at which
``tb_tick`` changes from t+1 to t+2, and the delay-line macro then adds
``fine_code`` taps to the transition. ``pwm_oe`` and ``stage_en`` change on
the same rising edges. Each phase's pin is the output of the flop in
``wv_pwm_edge_cell``, which the integration places next to the input of
the delay line.

Levels
~~~~~~

Every tick of subcycle k the plan of k sets the level that phase n wants.

.. list-table::
   :header-rows: 1

   * - state
     - phase low or tri-stated at the subcycle start
     - phase high at the subcycle start
   * - On
     - on edge at the subcycle start
     - stays high
   * - Mod
     - on edge at the subcycle start, off edge at start + off_tick
     - off edge at start + off_tick
   * - Off
     - stays low or tri-stated
     - off edge at the subcycle start
   * - Tri
     - low, then tri-stated by the shed rule
     - off edge at the subcycle start, then the shed rule

A Mod off tick of 0 falls on the subcycle start. A Mod off tick equal to the
subcycle length falls on the start of the next subcycle, and the stage takes
that off edge in the start clock from the plan it is leaving, ahead of the
new plan, which has that phase Off or Tri. A phase whose plan asks for an on
edge that has not launched by the next subcycle start drops the request.

Tap codes
~~~~~~~~~

* An on edge asked for by a plan whose ``late`` bit is set carries
  ``LateCode`` (31 taps), unless the plan is forced or force-on is up in
  the clock that decides the edge. Every other on edge (force-on, a forced
  plan, a released forced On) carries code 0. A delayed on edge keeps its
  code.
* The off edge of a Mod plan that is not forced carries the plan's dithered
  code, which the distributor computed from the same late bit.
* Every other off edge (Off, Tri, a released forced On, a cut, force-off, a
  stop, the reset hold) carries the code of the pulse's own on edge, so that
  pulse lasts a whole number of ticks.

Each stage keeps the code of its latest on edge for this. The distributor
keeps its own record of the late bits, and the two agree for every pulse
that the plans alone shaped.

A phase whose plan in the subcycle before was On continues its chain, and in
normal operation it is high at the subcycle start. If it is low there, it
missed the on edge of its own slot, because a guard dropped the request, a
current-limit cut ended the pulse, or it passed over the slot after a force
level or a grid restart. It then stays low until its next slot, because an
on edge inside the chain would be its second in the period. Up to the
first plan of a run that is taken there is no plan of the run before a
start, so the rule does not apply there. At N = 1 every start is the
phase's own slot, and the distributor plans no loop On, so an On there is
a forced one. If its
late bit is clear, the loop's own plan was a Mod, which ended the pulse
inside that subcycle once force-on had fallen, and the rule does not hold
back the next on edge. At higher N the next plan continues a forced On as a
chain whatever its late bit, so the rule holds there.

Fine code
~~~~~~~~~

``fine_code[n]`` is 0 except around an edge of phase n with a code. It takes
the code on the rising edge at which the edge is decided, which is one clock
before the coarse edge, and returns to 0 three clocks later unless the next
edge is decided first. The code is therefore stable from one tick before to
at least one tick after every coarse edge. Minimum on and off times of at
least 3 ticks keep these windows apart.

Guards
~~~~~~

The distributor plans edges that respect the minimum on and off times. We
check them again in the output stage against its active copies, with values
below 3 taken as 3, because a restart, an N change or a reset can still meet
a pulse in flight.

* An on edge waits until the phase has been low for at least ``min_off``
  ticks, counted from the decision tick of the off edge, plus one tick if the
  code of that off edge exceeds the code of the on edge.
* An off edge waits until the phase has been high for at least ``min_on``
  ticks, counted from the decision tick of the on edge, plus one tick if the
  code of the on edge exceeds the code of the off edge. A delayed Mod off
  edge keeps its code until it launches, across a subcycle start too,
  unless a stop ends the pulse first.

Both codes are below one tick, so the extra tick keeps the time at the pins
at or above the minimum. This needs a scale of at least 31 taps per tick,
which is the reset value of ``SCALE_MIN`` (the macro gives 33.6 at its slow
extreme). Software that writes ``SCALE`` under override keeps to it too. The distributor plans edges that never need it
(distributor notes, Fine fraction).
* An on edge whose Mod off edge is already due when it could launch is
  dropped.

A delayed on edge still belongs to the period of the slot that asked for
it, so the phase's next on edge, at its next slot, may follow it by P less
the delay (P - 1 ticks after a delay of one tick).

Every edge that is delayed or dropped this way adds one to
``dpwm_guard_corrections``, which saturates at 65535. Off edges held back by
the reset hold or by switching low are not counted.

On edges of one phase also stay a period apart. Each phase counts the ticks
since the subcycle start that asked for its latest on edge, or since the edge
itself when force-on made it, and a planned on edge at a subcycle start is
passed over while that count is below P. The phase then waits for a later
slot. The count is cleared while ``switching`` is low. The distributor
already passes over every such slot when it plans (distributor notes, N
change), so this guard acts only on plans that break that rule and is not
counted in ``dpwm_guard_corrections``.

Tri-state
~~~~~~~~~

A phase leaves tri-state only at an on edge, where ``pwm_oe`` rises with
``pwm``. This covers the first pulse after switching starts and an added
phase.

A phase whose plan is Tri, or whose index is at or above the active
populated count, gets no on edge, turns off as any other off edge would and
is then tri-stated once both hold:

* it has been low for at least ``min_off`` ticks (with the extra tick when
  its off edge had a nonzero code), and
* P ticks have passed since its latest on edge, which is where its next slot
  would have begun.

A phase that has not switched on within the last P ticks is tri-stated at the
first tick that meets the low-time condition.

In diode emulation (``phase_dpwm_diode``) a low phase is tri-stated once two
ticks have passed since the decision tick of its off edge. ``pwm_oe`` then
falls on the second clock after the clock that launched the off edge, when
the delay line has passed the low level on, whatever the code.

When ``switching`` is low no on edge starts. Every phase turns off once it
has been on for its minimum on time and is tri-stated once it has been low
for its minimum off time, without waiting for its slot. ``stage_en[n]`` is high while switching for every phase
below the populated count, shed phases included, so a phase can be added
without waiting for its stage. Outside switching it stays high only while the
phase is still driving.

Reset hold
----------

``wv_reset_ctrl`` raises ``rst_req`` while ``rst_n`` is low and keeps the core
out of reset until ``dpwm_rst_safe`` is high. While ``rst_req`` is high the
output stage behaves as with ``switching`` low:

* no new on edge starts,
* a phase that is high stays high until it has been on for its ``min_on``,
  then turns off with the code of its on edge,
* a phase that is low is tri-stated once it has been low for its ``min_off``
  (a phase that was never high is tri-stated at once).

``dpwm_rst_safe`` is registered and high when ``rst_req`` is high and every
phase is tri-stated. It rises at most min_on + min_off + 1 clocks after
``rst_req`` (63 clocks with both at 31), so the reset controller must wait at
least that long before it gives up on it. The core reset then clears
everything, with ``pwm`` low, ``pwm_oe`` low, ``stage_en`` low and
``fine_code`` 0 while it is asserted.
Every flop that the output stage reads is reset only by the core reset, so
nothing it reads changes asynchronously in the middle of a pulse.

Active configuration
--------------------

The output stage keeps active copies of ``min_on``, ``min_off``,
``populated`` and ``period``. They are copied from ``cfg`` on
``tb_apply_done`` and in every clock in which ``switching`` is low. In those
clocks the output stage already uses the ``cfg`` values, so the edges of
subcycle 0 of a new period are decided under the new configuration.

Delay-line calibration
----------------------

The calibration engine (``wv_cal``) measures the delay-line scale in taps per
tick and the clock high time in fine LSB, with 4 fraction bits, against the
replica ring of the macro. It runs in the background from reset, whether the
regulator switches or not, and hands its latest accepted values to the distributor. Its
registers sit in the window at 0x400 (``wv_regs_cal``, see the interface
notes).

Replica ring
~~~~~~~~~~~~

While ``ring_en`` is high the replica line runs as a ring oscillator at
``ring_code`` behind a divide-by-16, so ``ring_out`` changes level once per
16 passes through the line. With a tap delay t_tap and a fixed loop delay
t_ring, its period is::

   T_ring(code) = 32 * (code * t_tap + t_ring)

A new code takes effect within one ``ring_out`` half period. While
``ring_en`` is low, ``ring_out`` holds its level. ``ring_out`` is
asynchronous to ``clk`` and enters through two synchronizers, one clocked on
the rising and one on the falling edge of ``clk``. The engine needs every
``ring_out`` level to last at least 2 clocks. The testbench macro has
t_ring = 8 taps, so at code 0 and the fast extreme a level lasts 2.3 ticks.

Sampling rule
~~~~~~~~~~~~~

We number the rising edges of ``clk`` and call t_m the time of edge m and H
the clock high time. A ring transition at time t is first sampled by edge m
when t_(m-1) < t <= t_m. It fell in the high half of the clock when, in
addition, t <= t_(m-1) + H. Every count below follows from this rule, and
the synchronizers add a fixed latency that cancels in every difference.

Measurement cycle
~~~~~~~~~~~~~~~~~

Let W = 2^WINDOW. One cycle runs these steps and then starts the next.

1. ``ring_code`` changes to CODE_HI. The engine lets 4 ring transitions pass,
   counting only transitions first sampled after the clock edge that changed
   the code. The window opens at the next rising transition of ``ring_out``
   and closes at the W-th rising transition after it. C_hi is the number of
   clock edges between the two, m(close) - m(open).
2. ``ring_code`` changes to CODE_LO and C_lo is counted the same way.
3. The scale is computed by one serial division (17 clocks) and checked.

With 10 fraction bits and rounding half up::

   scale = floor(2^(15+WINDOW) * (CODE_HI - CODE_LO) / (C_hi - C_lo) + 1/2)

The fixed delay t_ring is the same in both windows and cancels in the
difference.

The high time is counted in the same windows. Each window holds exactly 2W
ring transitions, the closing one included and the opening one not, and for
each of them the engine records whether it fell in the high half. A block is
2^HIGH_CYCLES cycles. At its end, with n_high the transitions that fell in
the high half and n = 4 * W * 2^HIGH_CYCLES all transitions of the block,
the high time in 1/16 fine LSB is::

   high_time = floor(8192 * n_high / n + 1/2)

n is a power of two, so this is a shift of n_high with rounding half up, and
it is exact while WINDOW + HIGH_CYCLES is at most 11.

The share approaches the high-time fraction only as far as the ring
transitions spread over the clock period. A ring whose half period is close
to a small ratio of whole clock periods keeps its transitions on a few clock
phases. The change of code between windows does not break this up when the
tap itself is such a ratio, and the engine cannot tell such a case from a
good one. The accuracy at every setting is given in the error budget below.

Acceptance
~~~~~~~~~~

* A scale is accepted when CODE_HI > CODE_LO, C_hi > C_lo, no count
  reached its limit (2^20 - 1 clocks per window) and SCALE_MIN <= scale <=
  SCALE_MAX. An accepted scale moves into ``CAL_SCALE`` at once and adds one
  to ``CAL_ACCEPTED``.
* A high time is accepted when 16 * HIGH_MIN <= high_time <= 16 * HIGH_MAX and the
  scales of its block spread by no more than 1/64 of the largest
  (max - min <= max >> 6, over every cycle whose division completed without
  overflow, before the scale limits). It moves into ``CAL_HIGH_TIME`` at the
  end of its block. The limits are its only check, so a high time off by as
  much as the error budget allows is accepted without a fault.
* A block whose scales spread further saw a step of the tap delay, and its
  ring sampled the clock phase unevenly on either side of the step. Its high
  time is dropped. This is neither an acceptance nor a rejection, so
  ``CAL_HIGH_TIME``, the counters and ``CAL_STATUS.FAULT`` stay as they were.
  The high time depends on the clock alone, so the value from before the
  step still holds. A drift of 1.5e-3 per ms moves the scale by less than
  1% over the longest block.
* The ring has stopped when no transition is seen for 256 clocks while
  ``ring_en`` is high. The engine then drops ``ring_en`` for 16 clocks and
  starts a new block. The scale of the cycle in progress and the high time
  of the block in progress are lost.
* Every rejected scale, every rejected high time and every stopped ring adds
  one to ``CAL_REJECTED``, sets ``CAL_STATUS.FAULT`` and sets its interrupt
  bit (IRQ_STATUS bit 8 for a value out of range, bit 9 for a stopped ring).
  The values in ``CAL_SCALE`` and ``CAL_HIGH_TIME`` stay as they were.
* ``CAL_STATUS.FAULT`` clears at the end of the next block in which nothing
  was rejected and the ring did not stop. The top level carries it to the
  protection unit as ``cal_prot_fault``.
* ``CAL_STATUS.VALID`` is set once a scale and a high time have both been
  accepted since reset, and stays set until ``rst_n``.

The engine takes ``CAL_CODE`` and ``CAL_WINDOW`` at the start of every block
and reads the limits when it checks a value. ``ring_en`` falls on the
clock edge after a write that clears ``CAL_CTRL.ENABLE``, and the cycle and
the block in progress are abandoned. The accepted values stay. Setting it again starts a new block.

Use of the values
~~~~~~~~~~~~~~~~~

The distributor uses ``cal_dist_scale``. No edge is placed from the clock
high time, which the engine measures and publishes in ``CAL_HIGH_TIME`` for
software, and whose limits still gate VALID and FAULT.

* With ``CAL_CTRL.OVERRIDE`` low it carries ``CAL_SCALE``. The distributor
  copies it with the token of subcycle 0 of every period, and in every clock
  while switching is stopped. Every plan of one period therefore uses one
  scale, and a new value first places the off edges of subcycle 0 of a
  period.
* With ``CAL_CTRL.OVERRIDE`` high it carries the staging register
  ``SCALE``. The distributor copies it only with an applied token or while
  switching is stopped. Software that sets OVERRIDE while switching follows
  it with an apply. The staging register ``HIGH_TIME`` is not used.

Switching does not start before ``CAL_STATUS.VALID`` or ``CAL_CTRL.OVERRIDE``
is set. Until then ``CTRL.ENABLE`` is held off at the timebase and the
reference, so the timebase does not run and ``STATUS.SWITCHING`` stays low.
VALID never falls while switching, but clearing OVERRIDE while VALID is low
stops switching as clearing ``CTRL.ENABLE`` does.

Error budget
~~~~~~~~~~~~

The scale must stay within a relative error of 1.5e-3 of t_clk / t_tap
while it is in use, drift between measurements included. At the reset
settings (codes 0 and 31, W = 512) and a macro between 0.75 and 1.25 of its
nominal delay:

.. list-table::
   :header-rows: 1

   * - term
     - bound
   * - window counts, each less than one clock off, so 2 / (C_hi - C_lo),
       and C_hi - C_lo >= 9070 at the fast extreme
     - 2.2e-4
   * - rounding of the quotient, 0.5 / (1024 * scale)
     - 1.5e-5
   * - drift while a value is in use, up to 0.57 ms after the middle of its
       CODE_HI window at the slow extreme, at a drift of 1.5e-3 per ms
     - 8.6e-4
   * - drift between the two windows of a cycle, t_ring up to 8 taps
     - 7e-5
   * - total
     - 1.17e-3

A cycle lasts W * (T_ring(CODE_HI) + T_ring(CODE_LO)) plus about 40 clocks:
18,300 ticks (0.29 ms) with the nominal macro, 13,800 at the fast and 22,900
at the slow extreme. A block of 16 cycles, and so the first valid
measurement after reset, takes 4.6 ms nominal and at most 5.7 ms. The budget
holds for a tap delay that drifts by at most 1.5e-3 of its value per ms. After
a step of the tap delay the cycle in progress can return a scale off by up to
1.3 times the step, and the budget holds again once the next full cycle has
been accepted, at most two cycles, one period and the V lead after the step
(0.72 ms at the slow extreme).

An off edge is placed from the code of its own on edge and the scale alone.
Over 16 periods the dither leaves the tap rounding of 1/32 tap (0.48 LSB at
the slow extreme), and the scale error acts on the distance that the taps
span: f for x(f) and 512 - f for w(f). A newest phase chooses its on code so
that this distance is at most 256 fine LSB, and a chain end spans at most
283 at the fast extreme, so at the budget limit of 1.17e-3 the scale adds
0.30 and 0.33 LSB (0.05 LSB at a constant drift). The on code itself is a
whole number of taps and carries no scale error. The total stays within the
1 LSB linearity target at every tap delay, whatever its ratio to the clock,
and at every clock duty.

The high time below is reported only. Its error depends on the ratio of the
ring to the clock. Within a
window the code c is fixed, so consecutive transitions step by the same
phase, in clock periods T::

   alpha_c = 16 * (c * t_tap + t_ring) / T

We take any whole q >= 1 and the whole p nearest q * alpha_c, with p and q
coprime. Every q consecutive transitions then lie within |q * alpha_c - p|
periods of a comb of q phases T/q apart, so a window of N = 2^(WINDOW+1)
transitions places H within::

   E_c = min over q = 1 .. N of 512 * (1/q + |q * alpha_c - p| + (N mod q) / N)

fine LSB. Every window of a block counts N transitions, so the high time of
a block is within (E_hi + E_lo) / 2 plus 1/32 LSB of rounding. This holds at
every legal CAL_CODE, CAL_WINDOW and HIGH_CYCLES. HIGH_CYCLES does not enter,
because the ring starts once, on the rising clock edge that raises
``ring_en``, and nothing ensures that the windows of a block start at
different clock phases. For a drifting tap the largest |q * alpha_c - p| of
the window is taken and q times the change of alpha_c within it is added. Where alpha_c
is a whole number the window sees one clock phase and E_c is 512 LSB. At the
reset codes this happens at taps of k * T/624 for code 31 (300.5, 325.5,
350.6, 375.6, 400.6, 425.7 and 450.7 ps) and at 3T/128 = 366.2 ps for code
0, all inside the drift range of a 372 ps macro.

When 16 * t_tap is exactly p0/q0 of T and t_ring is a whole number of taps,
every transition lies on a comb of q0 phases fixed by the edge that started
the ring, whatever the codes. Each turn of the comb then reads
floor(q0 * H / T) or ceil(q0 * H / T) transitions in the high half, so the
count can be off by up to T/q0, and no count of such a ring started from
clock edges places H closer than T/(2 q0). With the testbench macro
(t_ring = 8 taps) at the reset settings:

.. list-table::
   :header-rows: 1

   * - tap
     - 16 * t_tap
     - E_hi (code 31)
     - E_lo (code 0)
     - bound
     - best any count
     - read in ``cal_cases``, 45% to 55%
   * - exactly 0.75 of 1/42 tick (T/56)
     - 2T/7
     - 74.1
     - 74.1
     - 74.2 LSB
     - 36.6 LSB
     - 11.0 to 62.2 LSB
   * - exactly 1/42 tick
     - 8T/21
     - 74.1
     - 28.9
     - 51.5 LSB
     - 12.2 LSB
     - 11.0 and 12.7 LSB
   * - exactly 1.25 of 1/42 tick (T/33.6)
     - 10T/21
     - 73.6
     - 24.9
     - 49.3 LSB
     - 12.2 LSB
     - 11.0 and 37.9 LSB

At WINDOW 8 to 12 the bounds are 73.3 to 74.2, 48.9 to 53.3 and 48.9 to
51.3 LSB. Away from such ratios the bound is loose. The macro-shaped rings
of ``cal_random`` (372.0 ps times 0.75 to 1.25) read within 0.30 LSB, with
bounds of 6.0 and 9.9 LSB at 0.75 and 1.25, the tap of 1.0515 of 1/42 tick at a 50.5% clock
reads 0.12 LSB (bound 8.8) and the short block (WINDOW 9, HIGH_CYCLES 0,
codes 5 and 22, 281.2 ps, 7858 ps high) 1.24 LSB (bound 11.2). At the
whole-clock taps of 400.6 ps (code 31) and 366.2 ps (code 0) the reset
settings read up to 9.2 and 25.6 LSB (bounds 263.6 and 288.0).

A real ring has jitter, which moves the comb against the clock edges. Once
the jitter accumulated over a block reaches about T/q0 (2.2 ns at 0.75 and
0.74 ns at 1.25) the windows of a block see different comb positions and
the error falls towards that of an incommensurate ratio. With less it stays
near the figures above. The budget relies on no jitter, and the testbench
rings have none.

Rules for verification
~~~~~~~~~~~~~~~~~~~~~~

* Expected C_hi, C_lo and n_high follow from the ring's own transition times
  and the sampling rule, so a test that models the ring can predict
  ``CAL_SCALE`` and ``CAL_HIGH_TIME`` exactly. Transitions closer than 1 ps
  to a clock edge are left to either side.
* Every accepted high time must lie within the bound of the error budget,
  computed from the ring's own delays.
* Linearity after calibration is measured at both extremes with the
  372.0 ps macro model and with a model whose transitions keep the exact
  lattice of a tap of exactly 1/42 tick times the drift.
* The top-level testbench may read ``cal_dist_scale``, ``cal_status``,
  ``cal_valid`` and ``cal_prot_fault`` of ``wv_top`` by hierarchical name.
* The existing top-level tests set ``CAL_CTRL.OVERRIDE`` with their staging
  writes and write SCALE from the known drift.
  Tests of the calibrated loop leave OVERRIDE clear and wait for VALID.

Ports
-----

.. list-table:: wv_timebase
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - enable
     - in
     - switching enable from the registers
   * - period, count
     - in
     - P in ticks, N while stopped
   * - sense_tb_apply_arm, sense_tb_apply_count
     - in
     - apply request for the next period boundary, with its N
   * - tb_tick, tb_subcycle
     - out
     - tick in period, subcycle index
   * - tb_sub_start, tb_period_start
     - out
     - subcycle and period start strobes
   * - tb_count
     - out
     - N of the present period
   * - tb_count_next, tb_row_next
     - out
     - N that ``tb_count`` takes at the next clock, and that N less one,
       for the registers of the sense edge map
   * - tb_starts
     - out
     - start table, 8 x 8 ticks
   * - tb_ready
     - out
     - start table valid
   * - tb_apply_done
     - out
     - apply taken, high for one clock at the boundary

.. list-table:: wv_dpwm
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - cfg
     - in
     - min_on, min_off, populated and period are read
   * - switching, rst_req
     - in
     - stop new pulses and tri-state when low (switching) or high (rst_req)
   * - tb_*
     - in
     - timebase outputs
   * - dist_dpwm_plan
     - in
     - plan per subcycle, before dither
   * - dist_dpwm_forced
     - in
     - the plan comes from a forced token
   * - dpwm_sense_pending, dpwm_sense_active
     - out
     - edge registers after dither
   * - dpwm_sense_last_ontime
     - out
     - on-time of each phase's latest pulse, ticks
   * - dpwm_sense_last_shaped
     - out
     - that pulse was shaped by a force level, a forced plan or a cut
   * - dpwm_edge_write
     - out
     - pending registers written on this edge
   * - dpwm_rst_safe
     - out
     - every phase tri-stated under rst_req
   * - dpwm_guard_corrections
     - out
     - edges delayed or dropped by the guards
   * - dpwm_late_plans
     - out
     - plans dropped because their subcycle had started
   * - pwm, pwm_oe, stage_en, fine_code
     - out
     - per phase pin, output enable (low is tri-state), stage enable, tap code

.. list-table:: wv_cal
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - cfg
     - in
     - calibration registers (``cal_cfg_t``)
   * - ring_out
     - in
     - replica ring output, asynchronous
   * - ring_en, ring_code
     - out
     - ring enable and code
   * - cal_status
     - out
     - accepted scale and high time, VALID, FAULT, RING_STOPPED, BUSY and
       the two counters (``cal_status_t``)
   * - cal_reject_event, cal_stop_event
     - out
     - one clock per rejected check and per stopped ring, registered, so
       the interrupt bit is set with the counter

.. list-table:: wv_regs_cal
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - regs_ext_bus
     - in
     - register file bus, decoded for the window at 0x400
   * - regs_cal_rsp
     - out
     - mapped, read-only and read data for the registered transfer address
   * - regs_cal_cfg
     - out
     - the calibration registers
   * - cal_status
     - in
     - read-back of the engine

.. list-table:: wv_pwm_edge_cell
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - launch_d
     - in
     - next level of the pin
   * - pwm_out
     - out
     - pin, from a rising-edge flop

Verification
------------

The checkers ``wv_timebase_chk`` and ``wv_dpwm_chk`` are bound to the units in
every testbench. The DPWM checker asserts at most one on edge per phase per
period, on edges of one phase at least P apart (counted from the subcycle
start that asked for each, or from the edge itself under force-on, across
N changes and restarts alike), the
minimum on and off times at the pins, an on edge at N = 1 at the start
after an On with its late bit clear wherever the new plan asks for one,
the phase is low and a period and the minimum off time have passed since
its latest edges, a stable code around every coarse edge, no change on a
tri-stated phase other than its first on edge, no ``pwm`` high while
``pwm_oe`` is low, no fall of ``pwm_oe`` before the second clock after the
clock that launched the off edge and, in diode emulation, a fall exactly
there, no pending plan overwritten before
use, and, from its own count of the periods, that a subcycle start makes
active only the queued plan named for that subcycle or none, that a late
plan never enters the queue and that ``dpwm_late_plans`` counts every late
plan and every dropped earlier head. ``wv_pins_chk``, bound to ``wv_top``,
adds the tap codes at the pins: an on edge carries 0 or LateCode as its
plan's late bit says, every off edge other than a Mod plan's carries the
code of its own on edge, a quiet Mod off edge carries its plan's code (from
the leaving plan when it falls on the next start), and each minimum time
takes one more clock where the earlier edge has the larger code.
``wv_cal_chk`` asserts a ring code that stays put inside a
window and matches its phase, the ring off while the engine is disabled or
after a stop, the divider idle at every start, published values inside the
limits, a sticky VALID, and counters that move only with their events.

The output stage and the timebase are also checked at the pins with a free
plan stream (``make formal-dpwm-p19`` and ``formal-dpwm-p24``). The minimum
times, the tri-state timing, the absence of on edges while stopped and the
per-period edge rules hold there to a bound of 30 clocks, not for all time.
The formal notes give the details.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - result
   * - timebase_random
     - start tables for every N at P = 64, 100, 255, 256 and six random P
       against floor(j*P/N), tick, subcycle, strobes and N every clock
       against a cycle model, apply boundary, enable toggling, a period
       change while running, reset in mid-count
     - pass (seed 7)
   * - dpwm_random, dpwm_random_b
     - pins (which must not move on the falling clock edge), ``pwm_oe``,
       ``stage_en``, ``fine_code``, the edge registers, last on-times, the
       guard counter and ``dpwm_rst_safe`` every clock against a
       clock-accurate output-stage model, with dither codes from the C
       model. Plans come from the C distributor model at P = 64, 100, 200,
       256 with N changes, where no model plan may meet the period guard or
       need the extra tick of a guard, and from a random generator that
       ignores the minimum times and the period rule, with random late bits
       and Mod off ticks from 0 to S, where the guards and their extra tick
       must act in both directions (at N = 1 too). Directed cases: the chain
       Mod edge at c = S + 0.2 tick (N = 8, P = 64), a late newest Mod at
       c = 5.75 ticks whose off edge falls in the tick after its whole ticks,
       a Mod at off tick S taken at the next start (N = 2, P = 64, late bit
       clear and set), carries per 16 Mod plans, switching low, ``rst_req``
       one clock into a pulse, core reset in mid-traffic, a plan in the
       first clock after reset, and late plans followed by on-time plans at
       N = 8, 5, 2 and 1, each dropped and counted. Then without the model:
       a late pulse cut by the current limit, with LateCode at both edges,
       and the same pulse uncut, 16 ticks with its Mod code at the off
       edge; a force-on pulse, and a force-on pulse with a grid restart and
       a second one 18 ticks into the new grid (N = 8, P = 64, c = 1.5
       subcycles), where every phase must turn on a period apart and again
       in the period after next; at N = 1, P = 64 three forced plans taken
       after their event, with phase 0 on at every period start. Diode
       emulation at N = 1 with model plans and at N = 4 with random plans,
       with releases after off edges with and without a code counted
     - seed 41 passes. Seed 3 fails: 20 edges of the model's plans need
       the extra tick (a last-position Mod with 31 taps, min_off ticks
       before the next on edge with code 0). Both seeds match the output
       stage in every clock, with 34 late plans dropped, 18 of them at
       N = 1 and 2
   * - cal_random
     - ``CAL_SCALE``, ``CAL_HIGH_TIME``, the counters and every status bit
       in every clock against the sampling rule applied to the transitions
       of an independent ring model (random tap and fixed delay, random
       phase, random 45% to 55% clock, random codes, windows 2^8 to 2^10
       and blocks 2^0 to 2^3). Every scale within 2 / (C_hi - C_lo) plus
       its rounding of t_clk / t_tap. Then six rings shaped like the macro
       (t_ring = 8 taps, drift 0.75, 1.25 and random) at the reset settings,
       with the high time within 1 LSB of the true value. Register reset
       values, masks, read-only words and unmapped words
     - pass (seed 5). Worst scale error 3.7e-4, worst high-time error
       0.30 LSB on the macro-shaped rings and 2.3 LSB on the others
   * - cal_faults
     - scale above SCALE_MAX, high time below HIGH_MIN, CODE_HI below
       CODE_LO, a ring stopped in mid-window and restarted, ENABLE cleared in
       mid-window, reset in mid-measurement and a read in the first clock
       after it, FAULT cleared by the next clean block
     - pass (seed 6)
   * - cal_drift
     - tap delay drifting at 1.5e-3 per ms, both ways, at the slow extreme,
       with the scale held to 1.5e-3 of the true value in every clock. Then
       a 5% step, with the scale back within budget inside two cycles and
       400 clocks
     - pass (seed 7). Worst error 9.2e-4 while drifting, back within
       budget 42,400 clocks after the step (bound 45,400)
   * - cal_cases
     - the high time against the sampling rule and against its bound from
       the ring's own delays, with a valid result required, at taps of
       exactly 0.75 (45% to 55% clock), 1.0 and 1.25 (45% and 55%) of
       1/42 tick, 1.0515 of it at 50.5%, the short block of WINDOW 9,
       HIGH_CYCLES 0, codes 5 and 22 (281.2 ps, 7858 ps high), and the two
       whole-clock taps of the reset codes
     - pass (seed 8). Errors and bounds as in the error budget
