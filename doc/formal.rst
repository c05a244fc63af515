Formal proofs
=============

We prove the two-edge rule, residue conservation and realignment of the
distributor, and the subcycle grid of the timebase, with SymbiYosys at N of
2 and 3 and small periods, and check the same rules at the phase pins with
the distributor, the DPWM and the timebase together. The harnesses are in
``dv/formal``. The engine is ``smtbmc`` with Yices. The distributor and
timebase proofs close by k-induction. The pin check is bounded, its depth is
given below, and a cover run shows which cases that depth reaches. ``make
formal`` runs every task and fails if any proof fails or stays undecided, or
if a cover is not reached, unless the task is listed as a known issue.

Each property is written twice. The proof form is an immediate assertion,
which is what Yosys takes. The simulation form is a concurrent assertion in a
checker bound to the unit (``wv_dist_edge_chk``, ``wv_timebase_chk``) or to
``wv_top`` (``wv_pins_chk``), which runs in the unit tests and in every
top-level test. Two proof properties have
no twin of their own: the restart count of the timebase, and the
conservation identity of the distributor harness, which in simulation follows
from the residue read below and from the check of r against c - delivered in
``wv_dist_chk``.

The grid rule is defined once, in ``dv/checkers/wv_grid.svh``: the start
floor(j*P/N) of subcycle j, the subcycle lengths and the shortest subcycle
over a range of N. The timebase checker and the three harnesses include it.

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

A plan is read as the waveform of its subcycle at the pins. Off is low from
the subcycle start, On is high all through, Mod is high from the start for
its amount, and Tri counts as low. Consecutive plans are consecutive
subcycles, so times across subcycles are sums of their lengths in fine LSB.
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
     - while N is unchanged, on edges of one phase are at least P apart
       (proved at P = 19 only)
   * - minimum on time
     - every pulse, across any number of On subcycles, lasts at least min_on
   * - minimum off time
     - every gap between an off edge and the next on edge lasts at least
       min_off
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

The plan's tap count and launching edge do not enter any property, so the
products of ``wv_dist_fine`` are cut from the proof and the plan carries free
values there. Helper invariants tie the checker's copies of the machine
states, the firing pointer and the residue to the design, bound the high and
low times of each phase by its state, and, for the period rule, bound the
time since each phase's on edge by the distance to its next slot. The period
rule and its invariant are compiled in with ``FORMAL_PERIOD``, which only the
P = 19 run sets, because they make that run several times slower.

Pins
----

The harness ``wv_formal_pins`` connects ``wv_timebase``, ``wv_dist`` and
``wv_dpwm`` as ``wv_top`` does, with a populated count of 3, and checks the
pins with ``wv_pins_chk``, the checker that ``wv_top`` binds in every
top-level test. Each solver step is half a clock, so the falling-edge launch
of the edge-combining cell is seen at the pins. The harness stands in for
the other units:

* A token reaches the distributor a constant lead before its subcycle
  start, from 4 ticks up to the shortest subcycle plus 3. At 4 ticks every
  plan arrives in the start clock of its subcycle and is dropped as late,
  and at every other lead the plans keep the bounds of the pending queue. Its tag follows the grid in
  force, and past the period end the grid of the next period. The N of each
  period (2 or 3) is chosen freely with its first token and armed in the
  timebase. Tokens are at least five clocks apart.
* The comb output y of every token is free from 0 to P - min_off ticks, and
  the comb adds the residue it reads in the clock before the token. Trims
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
DPWM are reset in the first clock. The tap products of the distributor are
cut as in the distributor proof, so every Mod edge carries a free launching
edge and code.

The checker counts the pins in half clocks, from a sample in each half of
the clock, two clocks after the decisions of the output stage.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - one on edge per period
     - every on edge launches on a rising clock edge, and each phase has at
       most one in each period of the timebase
   * - one period per slot
     - on edges of one phase are at least P ticks apart, counted from its
       slot start for an edge that the guard delayed, except the first
       one after an N change at a period boundary or after switching was
       stopped, blocked or held low. A grid restart gets no exception.
   * - realignment
     - an on edge comes alone and at a subcycle start of the grid in force,
       unless force-on is up or the output stage counted a guard correction
       since that start. With the timebase proof, the phases of a new N turn
       on at floor(j*P/N) only.
   * - minimum on time
     - every pulse at the pin lasts at least 2 min_on half clocks
   * - minimum off time
     - every gap before an on edge lasts at least 2 min_off half clocks, plus
       1 after a falling-edge off launch and 2 after a rising-edge one with a
       nonzero code
   * - shed phase
     - ``pwm_oe`` falls while switching only when P ticks have passed since
       the phase's latest on edge and its low time is as above, and a phase
       whose active plan is Tri is tri-stated within a clock of both
   * - on-time as planned
     - in a subcycle that starts at least three periods after the latest
       force level, restart, stop or guard correction, and after the latest
       cut of the phase, each pin is high for 2S half clocks under an On
       plan, 2 off_tick + falling under Mod and not at all otherwise
   * - residue conservation
     - delivered(k) + r(k) - r(k-1) = y(k) for every unforced token that
       finds switching on, unless the residue error is set. A forced token
       keeps r, a restarted token is added none, and a token that finds
       switching off stores none.

The last two rows give conservation at the pins, because the pins deliver
the whole ticks and falling half tick of each quiet plan, and each plan
delivers c less the change of the residue. The delay-line code is not
compared. The residue row has no twin in ``wv_pins_chk``, and in simulation
it is the residue read of ``wv_dist_chk`` and ``wv_dist_edge_chk``.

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
     - proved
   * - ``dist p64``
     - 64
     - 2, 3
     - k-induction, depth 12
     - proved
   * - ``pins p19``, ``p24``
     - 19, 24
     - 2, 3
     - bounded, 22 steps (11 clocks)
     - no failure within the bound
   * - ``pins reach``
     - 19
     - 2, 3
     - cover, 22 steps
     - 4 of 9 covers reached, listed as a known issue

At P = 19 the subcycles are 9 and 10 ticks at N = 2 and 6, 6 and 7 at N = 3,
so unequal subcycle lengths occur at both N, and min_on and min_off are 3.
P = 64 is the shortest period in the specification.

At P = 24 the subcycles are 8 ticks at N = 3 and 12 at N = 2, so min_on and
min_off can differ (3 to 5 ticks, 8 together).

The pin check is bounded. The ``reach`` task runs the P = 19 harness in
cover mode to the same 22 steps, with one cover for each case that the pin
properties speak of, and fails unless every cover is reached. The covers are
written on the pins and on the decision clocks of ``wv_pins_chk``.

.. list-table::
   :header-rows: 1

   * - case
     - cover
     - first reached (22 steps)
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
     - step 15
   * - force-off
     - an off edge at the pins two clocks after force-off
     - step 21
   * - current-limit cut
     - an off edge of a phase that a cut has armed
     - step 21
   * - grid restart
     - an on edge after a restart, with switching on
     - step 21
   * - stop
     - every phase tri-stated after a stop met a driving phase
     - no

The bound therefore shows force levels, a cut and a restart at the pins, but
no N change, no shed phase, no second period and no complete stop. An N
change at a running period boundary reaches the pins one period after the
first period start, and the next subcycle start of the new grid lies a third
of a period or more later, so at P = 19 a bound that shows realignment needs
at least 60 steps. Each step
past 18 takes 1.5 to 2 times as long as the one before, so such a bound does
not fit in the run time of ``make formal``. Induction would need invariants
that tie the output stage's own state (its pending queue, active register,
minimum-time counts and edge-cell flops) to the pins, and the harness has
none. The pin rules over several periods are therefore checked in simulation
only, by ``test-pins_random`` below and by ``wv_pins_chk`` in every
top-level test.

``formal_pins_reach`` is listed in ``dv/known_issues.txt``, so ``make
formal`` reports the task as KNOWN with its reason instead of failing. Any
other failed task fails the run, and a listed task that passes is reported.

The bounded pin tasks took 11 and 7 minutes of wall time (4.4 and 4.5
minutes of solver time) and ``reach`` 2 minutes. The whole of ``make formal``
took 29 minutes of wall time and 15 minutes of solver time, on a machine
shared with other runs.

The same harness also runs in Verilator on random inputs, with the proof
form of every assertion (``test-pins_random``, one harness at P = 19 and
one at P = 24, 200,000 clocks each). The testbench drives the harness inputs
within its assumptions, builds the start table after reset, and fails unless
both runs reach restarts and N changes. On its seed (5) it passes, with 2,447
and 2,425 transient events, 614 and 565 restarts, 75 and 60 stops, and 5,144
and 4,083 N changes in the two harnesses.

What is left out
----------------

* The DPWM is proved with the distributor and the timebase only to the
  bound above. The k-induction proofs hold on the plan.
* The distributor and the timebase are proved apart. The distributor harness
  builds its tags from the grid rule that the timebase proof establishes,
  because the table build would put every distributor trace beyond reach.
* Transient events, grid restarts, stops of switching, applies of new
  minimum times and the calibration inputs are held off in the distributor
  harness, and applies of new minimum times and the calibration inputs in
  the pin harness. The simulation twins see restarts, stops and applies in
  ``dist_directed`` and ``dist_random``, and transient events in the
  top-level tests.
* The proof does not show that the residue stays below its bound. The
  distributor alone cannot keep it there, because a command held at the
  clamp never pays back the residue that a forming chain adds. The
  compensator's hold on the saturation flag and the closed loop keep it
  down, and the top-level test ``top_review_6`` measures the peak.
* The design keeps its eight phases. N is limited to 2 and 3 by the
  harness, so the logic of phases 3 to 7 only shows its shed outputs.
