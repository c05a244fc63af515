Formal proofs
=============

We prove the two-edge rule, residue conservation and realignment of the
distributor, and the subcycle grid of the timebase, with SymbiYosys at N of
2 and 3 and small periods. The output stage is proved on its own, with the
timebase and a free plan stream that keeps the distributor's proved plan
properties, and the same rules are checked at the phase pins with the
distributor, the DPWM and the timebase together. The harnesses are in
``dv/formal``. The engine is ``smtbmc`` with Yices. The distributor and
timebase proofs and the guard rules of the output stage close by
k-induction. The edge rules of the output stage and the pin check are
bounded, their depths are given below, and cover runs show which cases those
depths reach. ``make formal`` runs every task and fails if any proof fails or
stays undecided, or if a cover is not reached, unless the task is listed as a
known issue.

Each property is written twice. The proof form is an immediate assertion,
which is what Yosys takes. The simulation form is a concurrent assertion in a
checker bound to the unit (``wv_dist_edge_chk``, ``wv_timebase_chk``) or to
``wv_top`` (``wv_pins_chk``), which runs in the unit tests and in every
top-level test. The output-stage harness checks the pins with
``wv_pins_chk`` as well, so its properties share those twins. Two proof
properties have no twin of their own: the restart count of the timebase, and the
conservation identity of the distributor harness, which in simulation follows
from the residue read below and from the check of r against c - delivered in
``wv_dist_chk``.

The grid rule is defined once, in ``dv/checkers/wv_grid.svh``: the start
floor(j*P/N) of subcycle j, the subcycle lengths and the shortest subcycle
over a range of N. The timebase checker and the four harnesses include it.

Timebase
--------

The harness ``wv_formal_timebase`` drives ``wv_timebase`` with a fixed period
and free inputs: reset in any clock, enable, N from 1 to 8, apply arms with
any N, and grid restarts at any time. It proves:

* while the counter runs, subcycle j of the N in force starts at tick
  floor(j*P/N) and at no other tick, with ``tb_subcycle`` equal to j,
* the start table holds floor(j*P/N) for every N from 2 to 8 once it is
  ready, and the counter never runs without it,
* ticks count up by one and wrap at P - 1, or restart the grid,
* N changes only at a period start, and a restart takes its own N,
* while the counter is stopped, N is the phase manager's N in the clock
  before, so an arm from before the stop, or one taken while stopped, never
  shows its N.

The table build takes about 340 clocks, far beyond any unrolled check. The
proof closes instead with helper invariants on the restoring divider (the
partial quotient and remainder of j*P at each step) and on the entries built
so far.

Distributor
-----------

The harness ``wv_formal_dist`` drives ``wv_dist`` with one token at a time,
at least 5 clocks apart. Tags follow the grid that the timebase proof
establishes: subcycle k+1 of the same N, or subcycle 0 of a new N after the
last subcycle, with length floor((k+1)*P/N) - floor(k*P/N). N is 2 or 3 and
may change at every period boundary. The comb is modelled as c = y + r, with
r read one clock before the token. The free inputs are:

* the comb output y of each token, from 0 to (P - min_off) ticks in fine
  LSB, the range of the compensator clamp,
* every balance trim, over the whole ``trim_t`` range, in every clock,
* min_on and min_off, constant, at least 3 ticks each, and together at most
  the shortest subcycle,
* the token times and the N of each new period.

The scale is fixed at 42 taps per tick.

A plan is read as the waveform of its subcycle at the pins. An on edge lies
at the subcycle start, 31 taps later when the plan's late bit is set. A Mod
off edge lies off_tick ticks and its taps after the start, and a pulse that
ends at a subcycle start ends with the code of its own on edge. Tri counts
as low. Consecutive plans are consecutive subcycles, so times across
subcycles are sums of their lengths, with the tap codes converted by the
scale.
The firing order is the checker's own model: the newest phase owns the
subcycle start, and the order advances by one per plan, except that a newest
phase that was low and stays Off keeps its slot.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - two-edge rule
     - a phase turns on only at the start of a subcycle in which it is the
       newest phase, so at most once per switching period, and turns off at
       most once before its next slot
   * - one period per slot
     - on edges of one phase are at least P apart, across N changes too
       (proved at P = 19 only)
   * - minimum on time
     - every pulse, across any number of On subcycles, lasts at least min_on
       ticks in time, tap codes included
   * - minimum off time
     - every gap between an off edge and the next on edge lasts at least
       min_off ticks in time, tap codes included
   * - Mod off tick
     - a Mod off edge is decided at most S ticks after its subcycle start
   * - residue conservation
     - for every token k, delivered(k) + r(k) - r(k-1) = y(k) exactly in
       fine LSB, where r(k-1) is the residue added to token k and r(k) the
       one added to token k+1, unless the residue error is set
   * - residue read
     - the next token reads c - delivered of the latest plan, clamped to the
       bound
   * - residue bound
     - a clamped residue sets ``dist_residue_error``
   * - realignment
     - the rules above hold across every change of N, with the firing order
       kept as the distributor notes describe, so after a change each phase
       turns on only in its own slot of the new grid, with no extra edge and
       no lost on-time

The late bits and tap counts enter the minimum times, so the products of
``wv_dist_fine`` stay in the proof. The check that a Mod off edge lies its
delivered amount after its on edge multiplies by the scale and runs in
simulation only. Helper invariants tie the checker's copies of the machine
states, the firing pointer, the residue and the active scale to the
design, keep every on code at 0 or 31 taps and every off code at most 31
taps, bound the high and low times of each phase by its state, tie a low
time short of min off and a tick to the late start of the phase's next on
edge (distributor notes, Fine fraction), and, for the period
rule, equate the checker's time since each phase's on edge with the
distributor's on-edge age. The period rule and its invariant are compiled in with ``FORMAL_PERIOD``,
which only the P = 19 run sets, because they make that run several times
slower.

Pins
----

The harness ``wv_formal_pins`` connects ``wv_timebase``, ``wv_dist`` and
``wv_dpwm`` as ``wv_top`` does, with a populated count of 3, and checks the
pins with ``wv_pins_chk``, the checker that ``wv_top`` binds in every
top-level test. Each solver step is one clock, because every pin comes from
a rising-edge flop. The harness stands in for
the other units:

* Tokens come from the token model ``wv_formal_tokens``. A token reaches the
  distributor a constant lead before its subcycle start, from 4 ticks up to
  the shortest subcycle plus 3. At 4 ticks every plan arrives in the start
  clock of its subcycle and is dropped as late, and at every other lead the
  plans keep the bounds of the pending queue. Its tag follows the grid in
  force, and past the period end the grid of the next period. The N of each
  period (2 or 3) is chosen freely with its first token and armed in the
  timebase. Tokens are at least five clocks apart.
* The comb output y of every token is free from 0 to P - min_off ticks, and
  the comb adds the residue it reads in the clock before the token, or zero
  when ``run`` is low in that clock, as ``wv_comb`` does. Trims
  are free over the whole ``trim_t`` range.
* Switching is enabled and stopped at any clock, and so is protection's
  stop, with block only under stop. ``ref_switching`` falls in the clock
  after ``run`` and rises at any clock while ``run`` is high.
* Force-on and force-off are free levels, never both at once, and only after
  a clock with switching on.
* The immediate add restarts the grid in the clock after the first clock of
  an undershoot event, while switching and with N below the populated count.
  The epoch then toggles, plans of the old epoch are dropped before the DPWM,
  and the first new tokens are those of the second period of the new grid.
* Limit cuts of phases 0 to 2 come in any clock.
* min_on and min_off are constants of at least 3 ticks that fit in the
  shortest subcycle. The reset hold, diode emulation, the OVP low drive, the
  calibration inputs and the rest of the configuration are constant.

The timebase starts stopped with the start table of its period built and is
not reset, because the build takes about 340 clocks. The distributor and the
DPWM are reset in the first clock. The scale is fixed at 42 taps per tick
as in the distributor proof, so every Mod edge carries the code of its row.

The checker counts the pins in clocks, two clocks after the decisions of the
output stage. Simulation also samples each pin in the first half of the
clock and asserts that it never moves on the falling edge.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - one on edge per period
     - each phase has at most one on edge in each period of the timebase
   * - one period per slot
     - on edges of one phase are at least P ticks apart, counted from its
       slot start for an edge that the guard delayed, across N changes and
       grid restarts, except the first one after switching was stopped,
       blocked or held low
   * - realignment
     - an on edge comes alone and at a subcycle start of the grid in force,
       unless force-on is up or the output stage counted a guard correction
       since that start. With the timebase proof, the phases of a new N turn
       on at floor(j*P/N) only.
   * - minimum on time
     - every pulse at the pin lasts at least min_on clocks, plus one where
       the code of its on edge exceeds that of its off edge
   * - minimum off time
     - every gap before an on edge lasts at least min_off clocks, plus one
       where the code of the off edge exceeds that of the on edge
   * - no on edge when stopped
     - every on edge at the pins was decided with switching on and no stop,
       block or reset hold
   * - shed phase
     - ``pwm_oe`` falls while switching only when P ticks have passed since
       the phase's latest on edge and it has been low for min_off clocks,
       plus one after an off edge with a code, and a phase
       whose active plan is Tri is tri-stated within a clock of both
   * - on-time as planned
     - in a subcycle that starts at least three periods after the latest
       force level, restart, stop or guard correction, and after the latest
       cut of the phase, each pin is high for S clocks under an On plan,
       off_tick clocks under Mod (an off tick of S ends at the next start)
       and not at all otherwise
   * - tap codes
     - an on edge carries 0 or LateCode, an off edge other than a Mod plan's
       carries the code of its own on edge, and in the same quiet subcycles
       an on edge carries LateCode exactly when its plan's late bit is set
       and a Mod off edge carries its plan's code
   * - residue conservation
     - delivered(k) + r(k) - r(k-1) = y(k) for every unforced token that
       finds switching on, unless the residue error is set. A forced token
       keeps r, a restarted token is added none, and a token that finds
       switching off stores none.

The on-time and residue rows give conservation at the pins, because the
pins deliver the whole ticks of each quiet plan, and each plan
delivers c less the change of the residue. The delay-line code is not
compared. The residue row has no twin in ``wv_pins_chk``, and in simulation
it is the residue read of ``wv_dist_chk`` and ``wv_dist_edge_chk``.

Output stage
------------

The harness ``wv_formal_dpwm`` drives ``wv_dpwm`` and ``wv_timebase`` as
``wv_top`` does and checks the pins with ``wv_pins_chk``, as the pin harness
does. The distributor is left out. Its place is taken by a plan stream whose
tags and timing come from the token model of the pin harness
(``wv_formal_tokens``, with each plan three clocks after its token) and
whose content is a free input. The force levels, limit cuts, grid restarts,
stops, blocks and N changes, and with them the shedding of phase 2 at
N = 2, are free within the interface rules listed for the pin harness. The
timebase again starts stopped with its start table built.

Composition
~~~~~~~~~~~

The proofs fit together as follows:

* The timebase proof establishes the grid (subcycle j of N starts at
  floor(j*P/N), N changes only at a period start or a restart). The
  distributor harness builds its tags from that grid, and the output-stage
  harness runs the timebase itself and asserts the grid as helper
  invariants.
* The distributor proof asserts the plan properties of ``wv_dist_edge_chk``
  on every loop plan. The output-stage harness assumes exactly those
  properties on the free plan stream, with a model of the plan waveform
  that mirrors the checker's (previous states, firing pointer, high, low
  and on-edge times). Each assumption carries the name of the property it
  mirrors.
* The output-stage proof then shows the pin rules for every plan stream
  that keeps them.

The checker states its times in fine LSB, and the output-stage model states
them in whole ticks. A Mod amount of off_tick ticks and a fraction meets
every tick bound that the amount meets in fine LSB, so each assumption
admits every plan that the distributor can send.

.. list-table::
   :header-rows: 1

   * - assumption
     - mirrors
   * - ``plan_slot``
     - two-edge rule (``slot_ok``), a phase turns on only as the newest phase
   * - ``plan_min_on_time``
     - minimum on time (``on_time_ok``)
   * - ``plan_min_off_time``
     - minimum off time (``off_time_ok``)
   * - ``plan_period``
     - one period per slot (``period_ok``)

Three more assumptions are not proved by the distributor proof, and we list
them here so that the composition is read with them:

* ``plan_off_edge_inside``: the off edge of a Mod plan lies inside its
  subcycle. This is the reading of a plan under which the distributor proof
  states its properties, and the clamp of ``wv_dist_phase`` keeps every Mod
  amount below the subcycle length, but no assertion checks it.
* ``plan_stopped_low``: a token that found switching low plans every phase
  Off or Tri, as ``wv_dist_phase`` does. The distributor harness never
  stops switching.
* Forced plans are free, because the distributor proof holds the force
  levels off. A plan is forced only when a force level was up in the
  clock its token entered the distributor.

The guard count of the output stage is assumed below its saturation at
65,535 corrections. Past it the pin checker no longer sees a delayed edge
excused, so the slot rule would fail in the checker and not in the design.
In simulation ``wv_pins_chk`` asserts instead that the count stays below
65,535 (``pin_guard_count_below_saturation``, and an immediate twin in
``test-pins_random``), so a run that reaches it fails there rather than
judging later edges without their excuse.

What each proof assumes:

.. list-table::
   :header-rows: 1

   * - proof
     - assumes
   * - timebase
     - a fixed P, free enable, N, applies and restarts
   * - distributor
     - tags on the grid, tokens 5 clocks apart, y within the clamp, constant
       minimum times that fit the shortest subcycle, no force levels,
       restarts or stops
   * - output stage
     - the plan properties above, the start table built at the start, the
       interface rules of the pin harness, constant minimum times that fit
       the shortest subcycle, the guard count below saturation
   * - pins
     - the interface rules of the pin harness, with the real distributor

Properties and result
~~~~~~~~~~~~~~~~~~~~~

The properties are the rows of the pin table above that ``wv_pins_chk``
checks, except on-time as planned, the tap codes and the shed-phase
deadline, which compare the pins with the plan itself and are left to the
pin harness and to simulation. We split them in two groups.

The guard rules are the minimum on and off times with their extra clock,
no on edge when stopped, and the tri-state of a phase only a period after
its latest on edge with its minimum off time passed. They close by
k-induction at depth 4 at P = 19 and 24 (tasks ``p19`` and ``p24``). Each
solver step is one clock. The pin follows the stage state by two clocks, so
the helper invariants tie each populated stage of ``wv_dpwm_stage`` to its
launch flop and to the pin checker by the age of the latest edge decision:

* the launch flop and the checker's previous pin sample as functions of the
  stage state and age, and no held on request while the stage is high,
* the checker's high and low counts against that age, the on-time of the
  latest pulse and the age at the latest on decision,
* the tap code and its hold count in the two clocks after an edge decision,
  the checker's latest on code against the stage's late flag and its latest
  off code against the stage's nonzero-code flag,
* the checker's time since the latest on edge against the stage's count,
* the output enable of the last two clocks, with the low time and the time
  since the latest on edge that a tri-state decision met,
* no stop in the decision clock of an on edge still on its way to the pin.

The harness keeps the age and the time since the previous on edge at each
on decision, and the tri-state of the last two clocks, in registers of its
own. Further invariants hold the unpopulated stages tri-stated and low, the
start table built, the grid of the timebase and the copies of the
configuration.

The edge rules are one on edge per period, on edges a period apart and on
edges only at a subcycle start, alone (realignment). They are checked to a
bound of 30 clocks in ``edges19`` and ``edges24``, and induction does not
close for them. Closing it needs, beyond the invariants above:

* the checker's subcycle count and guard flags against the stage's subcycle
  tick and correction registers,
* the pending queue and active register against the plan model (the plan
  states that each entry follows, the firing pointer, and the pass-over
  after a subcycle with no plan),
* the arrival time of every plan in flight against the grid, so that no
  plan goes missing inside a run.

At P = 19 and 24 the bound shows no N change, shed phase or second period,
as in the pin check, so realignment at N = 2 and 3 rests on the
distributor proof and on simulation. The open induction is listed in
``dv/known_issues.txt`` as ``formal_dpwm_induction``.

The ``reach`` task runs the P = 19 harness in cover mode to 26 clocks and
shows that the plan assumptions leave room for pulses. Each of phases 0, 1
and 2 turns on at the pins with no force level or restart in its decision
clock, and phase 0 turns on with LateCode, all by clock 13.

Runs
----

.. list-table::
   :header-rows: 1

   * - run
     - P
     - N
     - method
     - result
   * - ``timebase p19``, ``p25``, ``p64``, ``p256``
     - 19, 25, 64, 256
     - 1 to 8
     - k-induction, depth 4
     - proved
   * - ``dist p19``
     - 19
     - 2, 3
     - k-induction, depth 12
     - proved (0.8 min)
   * - ``dist p64``
     - 64
     - 2, 3
     - k-induction, depth 12
     - proved (0.7 min)
   * - ``pins p19``, ``p24``
     - 19, 24
     - 2, 3
     - bounded, 22 clocks
     - no failure within the bound (3.3 and 2.8 min), induction open
   * - ``pins reach``
     - 19
     - 2, 3
     - cover, 22 clocks
     - not all covers reached, listed as a known issue
   * - ``dpwm p19``, ``p24``
     - 19, 24
     - 2, 3
     - k-induction, depth 4
     - guard rules proved (6 s each)
   * - ``dpwm edges19``, ``edges24``
     - 19, 24
     - 2, 3
     - bounded, 30 clocks
     - no failure within the bound (2.2 and 2.0 min), induction open
   * - ``dpwm reach``
     - 19
     - 2, 3
     - cover, 26 clocks
     - 4 of 4 covers reached

At P = 19 the subcycles are 9 and 10 ticks at N = 2 and 6, 6 and 7 at N = 3,
so unequal subcycle lengths occur at both N, and min_on and min_off are 3.
P = 64 is the shortest period in the specification.

At P = 24 the subcycles are 8 ticks at N = 3 and 12 at N = 2, so min_on and
min_off can differ (3 to 5 ticks, 8 together).

The pin check is bounded. The ``reach`` task runs the P = 19 harness in
cover mode to the same 22 clocks, with one cover for each case that the pin
properties speak of, and fails unless every cover is reached. The covers are
written on the pins and on the decision clocks of ``wv_pins_chk``.

.. list-table::
   :header-rows: 1

   * - case
     - cover
     - first reached (22 clocks)
   * - two whole periods
     - the third period start at the pins since switching last started, not
       counting restarts
     - no
   * - realignment to N = 3
     - phase 2 turns on after N changed from 2 to 3 at a period boundary
       while switching ran, in the same period and with no force level or
       restart in its decision clock
     - no
   * - realignment to N = 2
     - phase 1 turns on after N changed from 3 to 2 in the same way
     - no
   * - shed phase
     - phase 2 is tri-stated at N = 2 while switching runs, two periods into
       switching and with no force level or restart in its decision clock
     - no
   * - force-on
     - an on edge at the pins while force-on is up
     - clock 8
   * - force-off
     - an off edge at the pins two clocks after force-off
     - clock 11
   * - current-limit cut
     - an off edge of a phase that a cut has armed
     - clock 11
   * - grid restart
     - an on edge after a restart, with switching on
     - clock 11
   * - stop
     - every phase tri-stated after a stop met a driving phase
     - clock 14

The bound therefore shows force levels, a cut, a restart and a complete
stop at the pins, but no N change, no shed phase and no second period. An N
change at a running period boundary reaches the pins one period after the
first period start, and the next subcycle start of the new grid lies a third
of a period or more later, so at P = 19 a bound that shows realignment needs
at least 30 clocks, and a second N change more. The edge rules of the
output stage above are bounded as well. The edge rules over several periods are therefore
checked in simulation only, by ``test-pins_random`` below and by
``wv_pins_chk`` in every top-level test.

``formal_pins_reach`` is listed in ``dv/known_issues.txt``, so ``make
formal`` reports the task as KNOWN with its reason instead of failing. Any
other failed task fails the run, and a listed task that passes is reported.

The bounded pin tasks find no failure within 22 clocks. The runs took 3.3
and 2.8 minutes of wall time and ``reach`` 27 s.

The pin harness also runs in Verilator on random inputs, with the proof
form of every assertion (``test-pins_random``, one harness at P = 19 and
one at P = 24, 200,000 clocks each). The testbench drives the harness inputs
within its assumptions, builds the start table after reset, and fails unless
both runs reach restarts and N changes. On its seed (5) it passes with
2,447 and 2,425 transient events, 614 and 565 restarts, 75 and 60 stops, and
5,144 and 4,083 N changes in the two harnesses.

The output-stage tasks ``p19`` and ``p24`` took 6 s of wall time each,
``edges19`` and ``edges24`` 2.2 and 2.0 minutes and ``reach`` 10 s, run one
per core. The stage helpers are compiled only into ``p19`` and ``p24``
(``PINS_GUARDS``), because they make the bounded edge runs about three
times slower.

What is left out
----------------

* The edge rules of the output stage are checked only to the bounds above,
  with the distributor and on its own. The guard rules are proved for all
  time on the output stage alone, and the k-induction proofs of the
  distributor hold on the plan.
* The output-stage proof rests on three assumptions that no proof checks
  (the Mod off edge inside its subcycle, stopped plans Off or Tri, forced
  plans only with a force level), and the composition holds at P = 19,
  where both the distributor and the output-stage proofs run. At P = 24 the
  plan properties are assumed as the distributor proof states them, but
  that proof runs at P = 19 and 64.
* The distributor and the timebase are proved apart. The distributor harness
  builds its tags from the grid rule that the timebase proof establishes,
  because the table build would put every distributor trace beyond reach.
* Transient events, grid restarts, stops of switching, applies of new
  minimum times and the calibration inputs are held off in the distributor
  harness, and applies of new minimum times and the calibration inputs in
  the pin harness. The simulation twins see restarts, stops and applies in
  ``dist_directed`` and ``dist_random``, and transient events in the
  top-level tests.
* The distributor proof places every edge at 42 taps per tick. The rows of
  the fine fraction table at other scales, from 31.5 to 64 taps per tick,
  are checked in simulation only.
* The proof does not show that the residue stays below its bound. The
  distributor alone cannot keep it there, because a command held at the
  clamp never pays back the residue that a forming chain adds. The
  compensator's hold on the saturation flag and the closed loop keep it
  down, and the top-level test ``top_review_6`` measures the peak.
* The design keeps its eight phases. N is limited to 2 and 3 by the
  harness, so the logic of phases 3 to 7 only shows its shed outputs.
