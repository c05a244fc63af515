DPWM and timebase
=================

The timebase (``wv_timebase``) counts ticks within the switching period and
marks the subcycle starts. The DPWM (``wv_dpwm``) takes one plan per subcycle
from the distributor, dithers its tap codes, holds it in a pending edge
register until its subcycle starts and then drives the eight output stages.
Each output stage launches its coarse edges through the edge-combining cell
(``wv_pwm_edge_cell``) on either clock edge and drives the fine code of the
external delay line. Both units run on ``clk`` and are reset by the core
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
following one. While the timebase is stopped an arm is applied in the next
clock. A second arm before the boundary replaces the count of the first.

Edge registers
--------------

Pending and active
~~~~~~~~~~~~~~~~~~

``dist_dpwm_plan`` is valid for one clock (end of loop clock 10). On the next
rising edge (loop clock 11) the DPWM writes the plan after dither, with its
``tag.subcycle``, into a two-entry pending queue of per-phase edge registers
(``edge_t``). ``dpwm_edge_write`` equals ``dist_dpwm_plan.valid``, so it is
high when sampled on exactly the edge that writes the queue. The dither
steps on every valid plan. While ``switching`` is low a plan still lands in
the head but stays invalid, and the queue is emptied in every such clock, so
a plan written before a stop is never used after the restart.

In the clock in which ``tb_sub_start`` is high for subcycle k, the output
stages use the head of the queue if it holds a plan for k, and the active
register takes it on the edge that ends that clock. If no plan for k is at
the head, every phase is taken as Off for subcycle k. A head that is taken
leaves the queue. A head that is neither for k nor for the subcycle after k
leaves it too, because it came too late for its own start. A head for the
subcycle after k stays. The active register shows the plan of subcycle k from
the second tick of k up to and including the start tick of k+1.
``dpwm_sense_pending`` shows the head, which keeps its fields after it is
taken until the next plan arrives.

The queue holds two plans, so the plan for k must be written no earlier than
the edge that ends the ``tb_sub_start`` clock of k-2 and no later than the
edge at which ``tb_tick`` enters the start of k. The loop pipeline meets the
late bound with two ticks to spare. A write into a full queue replaces its
second entry, and the checker flags it.

``dpwm_sense_last_ontime[n]`` is the on-time in whole ticks of the latest
completed pulse of phase n (off tick minus on tick as decided by the output
stage), zero after reset.

Dither
~~~~~~

Every phase has a 4-bit accumulator ``sd``, zero after reset. When a plan is
written, each phase whose plan is Mod steps it with the plan's ``taps``::

   s    = sd + taps[3:0]
   code = min(31, taps[8:4] + s[4])
   sd   = s[3:0]

Phases with any other state get code 0 and keep their accumulator. Over any
16 consecutive Mod plans of a phase with the same taps the code is rounded up
exactly taps[3:0] times.

Output stage
------------

Timing
~~~~~~

The output stage decides in the clock in which ``tb_tick`` reads t what the
phase does at tick t, and the pin follows two clocks after the timebase
enters tick t. We run the pins this far behind so that the fine code can be
loaded one clock ahead of its coarse edge without looking ahead in the plan. A rising-edge launch for tick t switches ``pwm`` on the rising
edge at which ``tb_tick`` changes from t+1 to t+2, and a falling-edge launch
switches it on the falling edge half a clock later. The delay-line macro then
adds ``fine_code`` taps to every transition. ``pwm_oe`` and ``stage_en``
change on rising edges together with a rising-edge launch.

Each phase's pin is the AND of a rising-edge flop and a falling-edge flop in
``wv_pwm_edge_cell``. An on edge and a rising-edge off edge switch the
rising-edge flop. A falling-edge off edge drops the falling-edge flop for one
clock, and the rising-edge flop follows on the next rising edge, so the two
flops never switch in opposite directions at the same time.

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

The off edge of a Mod plan launches on the falling clock edge when
``falling`` is set and carries the plan's dithered code. Every other edge
launches on the rising clock edge with code 0. A phase whose plan asks for an
on edge that has not launched by the next subcycle start drops the request.

Fine code
~~~~~~~~~

``fine_code[n]`` is 0 except around an off edge of phase n. It takes the code
on the rising edge at which the off edge is decided, which is one clock
before the coarse edge, and returns to 0 three clocks later. The code is
therefore stable from one tick before to one tick after every coarse edge,
both for the rising and for the falling launch. Minimum on and off times of
at least 3 ticks keep these windows apart from the code-0 window of the
neighbouring on edges.

Guards
~~~~~~

The distributor plans edges that respect the minimum on and off times. We
check them again in the output stage against its active copies, with values
below 3 taken as 3, because a restart, an N change or a reset can still meet
a pulse in flight.

* An on edge waits until the phase has been low for at least ``min_off``
  ticks, counted from the decision tick of the off edge, plus one tick if that
  off edge had a fine part (falling launch or nonzero code).
* An off edge waits until the phase has been high for at least ``min_on``
  ticks, counted from the decision tick of the on edge. A delayed Mod off
  edge keeps its launching edge and code.
* An on edge whose Mod off edge is already due when it could launch is
  dropped.

Every edge that is delayed or dropped this way adds one to
``dpwm_guard_corrections``, which saturates at 65535. Off edges held back by
the reset hold or by switching low are not counted.

Tri-state
~~~~~~~~~

A phase leaves tri-state only at an on edge, where ``pwm_oe`` rises with
``pwm``. This covers the first pulse after switching starts and an added
phase.

A phase whose plan is Tri, or whose index is at or above the active
populated count, gets no on edge, turns off as any other off edge would and
is then tri-stated once both hold:

* it has been low for at least ``min_off`` ticks (with the extra tick for a
  fine off edge), and
* P ticks have passed since its latest on edge, which is where its next slot
  would have begun.

A phase that has not switched on within the last P ticks is tri-stated at the
first tick that meets the low-time condition.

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
  then turns off with a rising-edge launch and code 0,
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
   * - dpwm_edge_write
     - out
     - pending registers written on this edge
   * - dpwm_rst_safe
     - out
     - every phase tri-stated under rst_req
   * - dpwm_guard_corrections
     - out
     - edges delayed or dropped by the guards
   * - pwm, pwm_oe, stage_en, fine_code
     - out
     - per phase pin, output enable (low is tri-state), stage enable, tap code

.. list-table:: wv_pwm_edge_cell
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - rise_d
     - in
     - D of the rising-edge flop
   * - fall_d
     - in
     - D of the falling-edge flop
   * - pwm_out
     - out
     - AND of the two flops

Verification
------------

The checkers ``wv_timebase_chk`` and ``wv_dpwm_chk`` are bound to the units in
every testbench. The DPWM checker asserts at most one on edge per phase per
period, the minimum on and off times at the pins, a stable code around every
coarse edge, no change on a tri-stated phase other than its first on edge, no
``pwm`` high while ``pwm_oe`` is low, and no pending plan overwritten before
use.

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
     - pins (both clock halves), ``pwm_oe``, ``stage_en``, ``fine_code``, the
       edge registers, last on-times, the guard counter and ``dpwm_rst_safe``
       every clock against a clock-accurate output-stage model, with dither
       codes from the C model. Plans come from the C distributor model at
       P = 64, 100, 200, 256 with N changes, and from a random generator that
       ignores the minimum times. Also the chain Mod edge at c = S + 0.2 tick
       (N = 8, P = 64), carries per 16 Mod plans, switching low, ``rst_req``
       one clock into a pulse, core reset in mid-traffic and a plan in the
       first clock after reset
     - pass (seeds 3 and 41)
