Formal proofs
=============

We prove the two-edge rule, residue conservation and realignment of the
distributor, and the subcycle grid of the timebase, with SymbiYosys at N of
2 and 3 and small periods. Both harnesses are in ``dv/formal``. The engine is
``smtbmc`` with Yices, and every proof closes by k-induction, so none of them
is bounded. ``make formal`` runs every task and fails if any proof fails or
stays undecided.

Each property is written twice. The proof form is an immediate assertion,
which is what Yosys takes. The simulation form is a concurrent assertion in a
checker bound to the unit (``wv_dist_edge_chk``, ``wv_timebase_chk``), which
runs in the unit tests and in every top-level test. Two proof properties have
no twin of their own: the restart count of the timebase, and the
conservation identity of the distributor harness, which in simulation follows
from the residue read below and from the check of r against c - delivered in
``wv_dist_chk``.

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

At P = 19 the subcycles are 9 and 10 ticks at N = 2 and 6, 6 and 7 at N = 3,
so unequal subcycle lengths occur at both N, and min_on and min_off are 3.
P = 64 is the shortest period in the specification.

``make formal`` took 5.7 minutes of processor time in all, 4.5 of them for
``dist p19``.

What is left out
----------------

* The DPWM is not in the proof. The properties hold on the plan, and the
  output stage with its guard on the minimum times is outside it.
* The distributor and the timebase are proved apart. The distributor harness
  builds its tags from the grid rule that the timebase proof establishes,
  because the table build would put every distributor trace beyond reach.
* Transient events, grid restarts, stops of switching, applies of new
  minimum times and the calibration inputs are held off in the distributor
  harness. The simulation twins see restarts, stops and applies in
  ``dist_directed`` and ``dist_random``, and transient events in the
  top-level tests.
* The proof does not show that the residue stays below its bound. The
  distributor alone cannot keep it there, because a command held at the
  clamp never pays back the residue that a forming chain adds. The
  compensator's hold on the saturation flag and the closed loop keep it
  down, and the top-level test ``top_review_6`` measures the peak.
* The design keeps its eight phases. N is limited to 2 and 3 by the
  harness, so the logic of phases 3 to 7 only shows its shed outputs.
