Transient path
==============

The transient path (``wv_nlt``) watches the trimmed V sample of every token.
When the output falls too far below the reference it forces every phase on,
and when it rises too far above it forces every phase off. Either event is
bounded in time and followed by a lockout. During an event the compensator
keeps running on its samples with its integrator held, its output keeps
entering the comb, and at the end the distributor takes over again from the
loop's own trajectory.

The unit sits beside the token path and adds no clock to it. It reads the
token at the end of loop clock 1, next to the compensator, and sets the
token's hold bit in the same clock. The forced pattern itself is applied by
the output stage at once and by the distributor in every plan of the event.

Its registers sit in window 0x500 (``wv_regs_nlt``) and are listed in
interface.rst. The path is off after reset.

Detection
---------

A token is evaluated when it is valid with ``sample_ok`` set, the regulator is
switching and soft start has ended. With ``v`` the trimmed sample and ``R``
the reference on the same clock (both 1/16 ADC LSB)::

   d     = R - v
   under = d >  (UNDER_THRESHOLD << 4)
   over  = d < -(OVER_THRESHOLD << 4)

Each direction counts its consecutive evaluated samples that are beyond the
threshold, up to 4. A sample that is not beyond clears the count, and a token
that is not evaluated leaves it. Both counts are cleared while the regulator
is not switching or is in soft start. An event starts on a sample after
which the count is at least ``COUNT + 1`` (1 to 4 samples), if that
direction is enabled and neither an event nor a lockout is running on that
clock. An undershoot and an overshoot can never qualify on the same
sample.

Event timing
------------

The event is active from the clock after its starting sample. We call that
level ``nlt_active`` and its direction ``nlt_over``. It ends at the first of:

* a sample that crosses back over the release level. For an undershoot that
  is ``d <= (UNDER_RELEASE << 4)``, for an overshoot ``d >= -(OVER_RELEASE << 4)``.
  The event ends on the clock after that sample, as it started;
* ``MAX`` clocks of activity, so an event is never active for more than
  ``max(MAX, 1)`` clocks. MAX is UNDER_MAX for an undershoot and OVER_MAX
  for an overshoot, because force-on raises the phase currents far faster
  than force-off lowers them (Vin against Vout across the inductor);
* switching stopping, soft start, or its direction being disabled by an
  apply. These end it on the next clock.

A lockout of ``LOCKOUT`` clocks then follows, in which no event starts.
MAX and LOCKOUT are compared with the values in force on each clock,
so an apply during an event or a lockout acts on the one in progress. The
consecutive counts keep running through an event and a lockout, so a
sample beyond the threshold right after the lockout starts a new event if
the count is already reached. A release level at or above the threshold
ends the event on its next sample.

Force patterns
--------------

The output stage acts on the levels ``nlt_force_on`` (active undershoot) and
``nlt_force_off`` (active overshoot), which equal the event level and its
direction, and decides its first forced edge in the first clock of the
event.

Under force-on:

* A phase that is high stays high. Its planned off edge, an Off plan and a
  Tri plan are ignored.
* A phase that is low or tri-stated turns on at once if its plan is not Tri,
  its latest on edge is at least P ticks ago and its minimum off time has
  passed. Otherwise it waits, and it turns on at the first clock where all
  three hold.
* Every other rule of the output stage still holds: switching low, the reset
  hold and a phase that is not populated still drive the phase off.

Under force-off every phase that is high turns off as soon as its minimum on
time has passed, and no phase turns on.

A forced on edge opens a period of its own, and the plans made during an
event no longer match the pins. From the first clock of a force level until
its next on edge, a phase therefore passes over every planned on edge that
comes less than P ticks after its latest on edge. Taking a forced plan at a
subcycle start marks every phase in the same way. This matters when the
event ends before all its forced plans are used, because a phase can turn on
at its own slot in between, and a forced plan behind that slot would still
hold it On from a stage state sampled during the event. The delivered
on-time then differs from the plan, which the residue does not see. The minimum on and off times hold
through the event and its end. On the
present grid, a phase that turned on at its slot and has already turned off
waits for its next slot. Only a phase that has not switched for a whole
period (a skipped newest phase at light load) turns on at once. The
immediate add of the phase manager restarts the grid, and the rule above
then turns on every populated phase that is allowed to.

Edges that wait for a minimum time under a force level are not counted in
``GUARD_CORRECTIONS``.

Plans during an event
~~~~~~~~~~~~~~~~~~~~~

The distributor samples ``nlt_force_on``, ``nlt_force_off`` and the stage
state ``dpwm_dist_high`` on the clock its token arrives. A token that sees a
force level is planned without the chain rule:

* force-off: every active phase is Off;
* force-on: the newest phase, and every active phase that is high, is On.
  The others are Off.

Such a plan has no skip, so the firing pointer advances as usual. The
residue and the saturation flag keep their values. The states of the forced
plan are the ones the next plan starts from, so a phase the event left on
counts as On for the chain. Each forced On entry also carries where the loop
would have ended that pulse, from the plan the same token gets without the
event: the whole tick of its Mod edge, tick 0 if the loop had the phase Off,
or a mark for a full subcycle. The exact rule is in the distributor part of
the bit-exact arithmetic in architecture.rst.

How a forced On ends
~~~~~~~~~~~~~~~~~~~~

A forced plan is taken at its subcycle start, at least 13 ticks after its
sample, and an event is often over by then. A forced On that held its phase
for the whole subcycle would then add up to a period of on-time that neither
the event nor the loop asked for. At N = 1 and P = 64 that drove the phase
current 70 A past a 22 A load and turned a 37 mV undershoot into a 155 mV
swing. The output stage therefore honours a forced On only while
``nlt_force_on`` is high:

* while force-on is up the entry holds its phase high as before;
* once force-on has fallen, or when the plan is taken after the event, the
  entry acts as the loop's plan. A Mod end turns the phase off at that tick
  (whole ticks, rising clock edge, no fine code), an Off end turns it off at
  once, and a full subcycle keeps it on;
* the minimum on and off times and the pass-over rule below still hold, so
  a phase turned on by force is never turned on again within P ticks.

The pulse a released forced On gives is never longer than the loop's own
plan for that token. The residue keeps its value across the event as
before, so the whole-tick rounding of such an edge is not taken back.

Hold and hand-back
------------------

``nlt_token_hold`` is the event level as it will be after the clock in which
a token is presented, so the token that starts an event is held and the one
that ends it is not. It is ORed into the token's hold bit between the sense
unit and the compensator, and ``sense_comp_vtok`` carries the result. A held
token:

* holds the compensator's integrator, exactly as saturation does, while P
  and D still follow the sample;
* enters the comb like any other token. The comb does not read the hold bit,
  and the forced pattern never reaches it, so the comb carries the
  compensator's response to the event and the residue stays as it was;
* freezes the learning of the ripple table (the freeze input of the sense
  unit also takes ``nlt_active``).

The plans of the event end their forced On entries where the loop would
have ended them for the same token, and that end now includes the
proportional and derivative response to the event. At release the first
token without hold is planned from the comb as it ran through the event,
from the residue as it was when the event began and from the states of the
last forced plan. u itself has no step at release, because only the
integrator was held, and the comb output has none either.

An event that ends by MAX or by a stop can leave held tokens in
flight. They go through the comb held and are planned by the force level
they see at the distributor, which has then fallen, so the hand-back occurs
at the first of them. The same holds for a token whose sample released the
event at a token spacing below 6 ticks.

Recommended settings
--------------------

The settings below are the ones the load-step tests run with, for steps of
2 A to 22 A per phase and back at Vin = 12 V and Vout = 0.8 V. Both
directions are enabled, a single sample beyond the threshold starts an event
(``COUNT`` 0), and every N and period uses:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - UNDER_THRESHOLD, OVER_THRESHOLD
     - 40 LSB (20 mV)
   * - UNDER_RELEASE, OVER_RELEASE
     - 10 LSB (5 mV)
   * - LOCKOUT
     - 4095 clocks

The event lengths depend on N and the period:

.. list-table::
   :header-rows: 1

   * - period
     - N
     - UNDER_MAX (clocks)
     - OVER_MAX (clocks)
     - make target
   * - 64
     - 1 to 4, 6 to 8
     - 40
     - 256
     - ``test-top_nlt_steps``, ``test-top_transient``
   * - 64
     - 5
     - 40
     - 128
     - ``test-top_nlt_steps``
   * - 256
     - 1 to 7
     - 40
     - 256
     - ``test-top_nlt_steps_p256``
   * - 256
     - 8
     - 64
     - 256
     - ``test-top_nlt_steps_p256``

The undershoot event ends by UNDER_MAX in these runs. The sample lags the
phase currents, so a release on the voltage alone comes long after the
currents have passed the load, and UNDER_MAX is the setting that sizes the
forced charge. The long lockout keeps the loop's own rebound after a load
edge, about 30 periods later at P = 64, from starting an event of the other
direction. It is needed: with a LOCKOUT of 64 clocks and the other values
unchanged, top_nlt_steps at N = 4 and P = 64 (``+nlt_case_count=4
+nlt_lockout=64``) alternated between undershoot and overshoot events for
the whole record, 43 of each after the load step. Other load steps, input voltages and load-line settings have not
been run with these values.

With these settings each load edge starts exactly one event, in its own
direction, and the path gives the figures below (path off, then on, on the
same draw of phase mismatch). The deviation is that of Vout from its mean
over the last 32 periods of the record, and the recovery is the last tick
at which the mean over one period lies more than 2 mV from that mean.

.. list-table::
   :header-rows: 1

   * - period
     - N
     - step deviation (mV)
     - step recovery (ticks)
     - release deviation (mV)
     - release recovery (ticks)
     - make target
   * - 64
     - 1
     - 36.9 to 26.0
     - 7012 to 5440
     - 34.7 to 26.7
     - 7080 to 4266
     - ``test-top_nlt_steps``
   * - 64
     - 2
     - 62.0 to 35.3
     - 6388 to 2285
     - 63.2 to 43.7
     - 6655 to 1797
     - ``test-top_nlt_steps``
   * - 64
     - 3
     - 92.4 to 60.0
     - 7408 to 6993
     - 91.9 to 65.0
     - 7456 to 4990
     - ``test-top_nlt_steps``
   * - 64
     - 4
     - 119.9 to 35.3
     - 4162 to 2883
     - 125.5 to 85.7
     - 4232 to 3058
     - ``test-top_nlt_steps``
   * - 64
     - 5
     - 139.7 to 39.9
     - 3059 to 2368
     - 143.8 to 103.0
     - 3064 to 2956
     - ``test-top_nlt_steps``
   * - 64
     - 6
     - 179.2 to 45.9
     - 5130 to 2744
     - 188.0 to 113.5
     - 5152 to 2835
     - ``test-top_nlt_steps``
   * - 64
     - 7
     - 200.9 to 51.1
     - 4502 to 2097
     - 210.6 to 135.9
     - 4578 to 3693
     - ``test-top_nlt_steps``
   * - 64
     - 8
     - 221.3 to 66.0
     - 5228 to 3572
     - 235.5 to 147.3
     - 5205 to 3410
     - ``test-top_nlt_steps``
   * - 256
     - 1
     - 70.4 to 67.0
     - 6983 to 6878
     - 66.4 to 37.9
     - 6955 to 5818
     - ``test-top_nlt_steps_p256``
   * - 256
     - 2
     - 85.4 to 82.2
     - 8157 to 8064
     - 79.5 to 50.5
     - 8253 to 4854
     - ``test-top_nlt_steps_p256``
   * - 256
     - 3
     - 124.8 to 115.3
     - 5211 to 5188
     - 120.2 to 66.4
     - 5241 to 3973
     - ``test-top_nlt_steps_p256``
   * - 256
     - 4
     - 159.2 to 147.6
     - 3712 to 3695
     - 152.9 to 81.0
     - 3767 to 2546
     - ``test-top_nlt_steps_p256``
   * - 256
     - 5
     - 183.2 to 168.5
     - 2794 to 2778
     - 176.9 to 87.8
     - 2824 to 2669
     - ``test-top_nlt_steps_p256``
   * - 256
     - 6
     - 220.1 to 204.6
     - 3960 to 3957
     - 216.6 to 143.3
     - 3982 to 3547
     - ``test-top_nlt_steps_p256``
   * - 256
     - 7
     - 202.6 to 195.5
     - 7183 to 6121
     - 224.5 to 155.3
     - 6370 to 4995
     - ``test-top_nlt_steps_p256``
   * - 256
     - 8
     - 221.1 to 191.5
     - 4188 to 4122
     - 265.0 to 164.3
     - 4537 to 4086
     - ``test-top_nlt_steps_p256``

At P = 256 the load step gains little. Its deviation is 3.5 to 13% smaller
than with the path off, and its recovery is shorter by 3 ticks at N = 6,
16 to 23 ticks at N = 3 to 5 and 66 to 1062 ticks elsewhere. With the
settled integrator gain of the present compensator the N = 6 step recovers
in 3961 ticks with the path on against 3957 off, so that point misses the
target of no longer recovery by 4 ticks (``test-top_nlt_steps_p256``).

Status and interrupts
---------------------

``NLT_STATUS`` shows the event and the lockout as they are. Three counters
count undershoot events, overshoot events and events whose length reached
their MAX on their last clock.
They stop at 65535 and are cleared only by rst_n. IRQ_STATUS bit 10
(``NLT_UNDER``) is set when an undershoot event starts and bit 11
(``NLT_OVER``) when an overshoot event starts.

Signals to other units
----------------------

.. list-table::
   :header-rows: 1

   * - signal
     - to
     - meaning
   * - nlt_token_hold
     - token path
     - hold bit for the token presented on this clock
   * - nlt_active, nlt_over
     - sense, testbench
     - event level and its direction (1 for overshoot)
   * - nlt_force_on, nlt_force_off
     - DPWM, distributor, phase manager
     - force levels, high while the event lasts
   * - nlt_phase_undershoot
     - phase manager
     - one-clock pulse in the first clock of every undershoot event
   * - nlt_bal_hold
     - active balance
     - high while an event lasts
   * - nlt_irq_set
     - registers
     - IRQ_STATUS bits 11 and 10

Verification
------------

``wv_nlt_chk`` is bound to the unit. It asserts that an event never lasts
longer than its MAX, that no event starts in a lockout, that the force
levels are exclusive and follow the event, and that the undershoot pulse
marks exactly the start of an undershoot event.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - nlt_random, nlt_random_b
     - event start, end, lockout, hold bit, force levels, status, counters,
       interrupt bits and register reads every clock against a cycle model
       written from this note, with random thresholds, counts, release
       levels, durations and lockouts, missing samples, applies and reset in
       mid-event
   * - top_nlt_steps, top_nlt_steps_p256
     - load steps of 2 A to 22 A per phase and back at N = 1 to 8, P = 64
       and 256, path off and on with the recommended settings and the same
       draw of phase mismatch: deepest deviation and recovery no worse than
       with the path off, and smaller at N = 1, 4 and 8, exactly one event
       in the direction of the load edge and none in the other, no on edge
       under force-off, u and every plan against the model, and the pin
       monitors
   * - top_transient
     - load steps of 1 A to 15 A per phase and back at N = 4 and 8 and of
       1 A to 20 A at N = 2 (P = 64), with the recommended settings and the
       same checks as top_nlt_steps, and besides: the lowest and highest
       Vout against the path off, no event and the mean Vout within 0.5 mV
       once settled, the residue unchanged and no Mod phase in every forced
       plan, and the step of u at release no larger than its largest step
       between the held tokens of an event

No run so far has taken a forced plan after the phase's own slot, so the
part of the pass-over rule that acts on queued forced plans is covered by
review only.

The load-step tests and top_transient take ``+nlt_under_threshold``,
``+nlt_under_release``, ``+nlt_under_max``, ``+nlt_over_threshold``,
``+nlt_over_release``, ``+nlt_over_max``, ``+nlt_lockout`` and
``+nlt_samples`` in place of the recommended values, and ``+nlt_dump``
prints the mean, lowest and highest Vout of every period after each load
edge. In the load-step tests ``+nlt_case_count`` runs one N, and
``+nlt_case_path`` runs only the path off (0) or on (1), and such a run fails,
because it compares nothing. In top_transient ``+nlt_count`` with
``+nlt_low_amps`` and ``+nlt_high_amps`` runs one load step at that N in
place of the three default cases.
