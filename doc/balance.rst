Active balance
==============

The balance unit (``wv_bal``) evens out the phase currents and limits each
phase's current pulse by pulse. Once per switching period it compares every
active phase's midpoint current with the mean of the active phases and moves
a per-phase integrator against the error and against its change, which makes
a proportional-integral loop. The integrators become trims that
the distributor adds to the Mod edge, and the residue takes each trim back,
so the total on-time delivered is unchanged. Independently of the trims,
every current sample is compared with a programmed limit, and a sample above
it ends that phase's pulse early in the output stage.

Both functions are off at reset (``BAL_CTRL``), so the trims are zero and no
pulse is cut until software enables them.

Trim and residue
----------------

The distributor adds the trim t[n] of phase n only when phase n is the Mod
phase, and the residue of that plan carries -t[n] into the next command. The
next Mod phase in firing order is phase n+1 (phase 0 after phase N-1), so in
steady state the on-time of phase n moves by t[n] - t[n-1], not by t[n]. A
trim made of one integrator per phase would couple every phase to its
neighbour, and at N = 8 that coupling costs 67 degrees of the loop's phase
margin.

We therefore keep one integrator x[n] per phase, which is the on-time shift
that phase n should get, and hand the distributor its running sum less the
matching part of the sum over all active phases::

   S[n] = xd[0] + xd[1] + ... + xd[n]
   t[n] = S[n] - round((n + 1) * S[N-1] / N)

with xd the integer part of x (dithered, as below). Then t[N-1] = 0, so
phase 0 gets t[0] and the ring closes for every set of integrators. Phase n
moves by xd[n] less its share of the sum, and the shares are the mean of xd
rounded down or up, adding up to exactly S[N-1]. Each phase's loop is
therefore a plain integrator around its own inductor. The same holds along
a chain, because the Mod phase of consecutive subcycles also follows firing
order, and after a skip, because slot rotation keeps the order.

The mean must not be rounded once and taken from every term. The last
trim would then be S[N-1] less N times the rounded mean, up to N/2 away
from zero, and the residue would hand that remainder to phase 0 in every
period. Phase 0
would then move by a shift set by the other phases alone, and its own
integrator would have no effect on it.

The trim a phase gets is still clipped by the distributor to the subcycle and
the minimum times. A clipped trim is taken back only in part, which the
integrators then see as an ordinary current error.

Balance update
--------------

Every period boundary (``tb_period_start``) while the regulator is
switching and ``ENABLE`` is in force gets an update, made from the record of
the period that ends there:

* N, the phase count in force (``tb_count``) at the boundary. Phases n < N
  are active, every other phase is shed.
* i[n], the trimmed current of phase n from the sense unit at the boundary.
* the set F of active phases whose current is fresh. Phase n is fresh when a
  sample of phase n arrived since the previous boundary, no limit event of
  phase n was decided since then, and ``nlt_bal_hold`` was low on every
  clock since then. The boundary clock itself belongs to the period it ends.

A current result of phase n (``iadc_strobe`` and ``iadc_valid`` with
``iadc_phase`` = n) arrives two clocks after its strobe, which is the clock
in which the sense unit's trimmed current of that phase takes the new value.

An update runs from its start clock s to its last clock s + 30. It starts
in the clock of its boundary if no update runs or the running one is in its
last clock. Otherwise the record waits, and its update starts in the last
clock of the running one. Updates are therefore made in the order of their
boundaries, and a record never waits for more than 29 clocks. Boundaries
that close together come only from grid restarts (see below).

The update works in exact integers. ``>>>`` is an arithmetic shift (floor),
recip(n) is the shared constant round(2^20/n), and round(a) is
floor(a + 1/2) taken on the exact quotient::

   for every active n with n >= N_prev:   x[n] = 0, ep[n] = 0  (phase added)

   if F is not empty:
     mean = ((sum of i[n] over F) * recip(|F|) + 2^19) >>> 20
     for n in F:
       e[n]  = i[n] - mean
       x[n]  = clamp(x[n] - e[n] * GAIN - (e[n] - ep[n]) * PROP * 16,
                     -(CLIP << 20), CLIP << 20)
       ep[n] = e[n]

   for n < N:
     xi[n]  = x[n] >>> 20
     s[n]   = d[n] + ((x[n] >>> 12) & 255)
     xd[n]  = xi[n] + (s[n] >> 8)
     d[n]   = s[n] & 255
   for n < N:
     S[n] = S[n-1] + xd[n]                (S[-1] = 0)
     t[n] = S[n] - round((n + 1) * S[N-1] / N)

GAIN, PROP and CLIP are the values in force at the boundary. N_prev is the
N of the previous update, or 0 after a stop, so the first update after a
start clears every active integrator. The clear of an added phase also
clears its dither accumulator d[n] and its previous error ep[n]. A phase
that is not fresh keeps x[n] and ep[n], so its trim holds while its sample is
stale, during a transient event and while it is shed. The proportional path
acts through the change of the error, so x[n] carries both paths and the
clamp bounds the whole trim without winding up. The products with recip are sums of shifted copies,
as in the comb, and use no multiplier.

The trims need no divider. With xbar = (S[N-1] * recip(N) + 2^19) >>> 20 and
the remainder r = S[N-1] - N * xbar, which lies within plus or minus 4 for
every reachable sum, t[n] = S[n] - (n + 1) * xbar - round((n + 1) * r / N),
and the last term comes from a small table.

For example, at N = 7 with xd = [3, -3, 1, -3, 1, -3, 1] the trims are
[3, 1, 2, 0, 1, -1, 0], and the phases move by [3, -2, 1, -2, 1, -2, 1].

One fine LSB of on-time moves a phase current by 0.73 A at P = 64 in the
plant of the tests, several percent of a phase current. The trims therefore
carry the top eight fraction bits of x through a first-order sigma-delta
(d[n]), so a phase's on-time shift averages to x[n] over 256 periods, and
the inductor filters the one-LSB steps.

Shed phases (n >= N) keep x[n], ep[n], d[n] and t[n] frozen. Their trims are not used by
the distributor, which plans a shed phase as Tri.

While ``ENABLE`` is not in force, or the regulator is not switching, every
x[n] and t[n] is zero and ``bal_dist_trim`` is zero. Stopping drops a
waiting record. The trims change only in the 32 clocks after an update
starts, and the distributor samples them with each token
(``comb_dist_ctok.valid``).

An update in which the clamp of any integrator acts (the unclamped value
lies outside the bounds) sets ``IRQ_STATUS.BAL_CLIP``.
``BAL_STATUS.AT_CLIP`` shows the phases whose x is at a bound after the
latest update.

Boundaries during an update
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grid restart for an undershoot ends the present period at once (phase
notes, Immediate add on undershoot). The timebase raises
``tb_period_start`` in the clock after ``phase_restart``, and the restart can
come in the clock after a natural boundary, so two boundaries can be one
clock apart. The timebase and the phase manager bound what follows:

* A restart sets N to POPULATED, and a restart needs N below POPULATED. The
  boundary after a restart is therefore the natural one, P clocks later (64
  or more).
* The exception is an apply that raises POPULATED and takes effect at the
  restart, because N is then still below POPULATED. A second restart can
  follow on the next V sample, 5 clocks or more after the first. It sets N
  to the new POPULATED, so a third one cannot follow.

The closest boundaries are thus T, T + 1 and T + 65 for a single restart,
and T, T + 1 and T + 6 followed by T + 70 or later for two. In both cases
the update of T runs in clocks T to T + 30 and the next one in clocks
T + 30 to T + 60, with its trims written by T + 62. In general a record
waits at most 29 clocks and the trims are written in the 32 clocks after
the start, so every update is done 61 clocks after its boundary, and a
boundary that comes 64 or more clocks after the previous one finds the unit
idle.

Only one record waits. A boundary that comes while an update runs and a
record waits merges its period into the waiting record. The waiting update
then takes N, the currents and the gains of the later boundary, and a phase
is fresh when it was sampled in either period with no limit event of that
phase and no hold in either. This happens only at the second restart above,
so the period between the two restarts, which lasted less than 30 clocks,
gets no update of its own. Its samples still count.

Choosing the gains
~~~~~~~~~~~~~~~~~~

A load step or the soft start leaves a difference between the phase currents,
because the phases that switch first after the step take more of it, and the
plant itself removes that difference only with the time constant L/R of each
phase (0.3 ms in the tests). An integral path alone cannot settle much faster
than 2L/R without ringing. The proportional path puts a zero on
the inductor pole, so the loop becomes a plain integrator of loop gain g per
period and settles in about 1/g periods at every P.

``BAL_GAIN`` is in fine LSB of on-time per 1/16 I-ADC LSB of error per
period, with 20 fraction bits. ``BAL_PROP`` is in fine LSB per 1/16 I-ADC
LSB of change of the error, with 16 fraction bits. For a phase with
inductance L and total series resistance R, at input voltage Vin, period P
ticks of T = 15.625 ns and A amperes per 1/16 I-ADC LSB::

   GAIN = 2^20 * g * 512 * A * P * R / Vin
   PROP = 2^16 * g * 512 * A * L / (Vin * T)

The tests use g = 1/16. For their plant (L = 150 nH, R = 0.5 mOhm,
Vin = 12 V, A = 1/128 A) that is GAIN = 699 at P = 64 and 2796 at P = 256,
and PROP = 13107 at every P. A mismatch of L/R between the phases moves the
zero off the pole and leaves a tail of the same relative size, which decays
with L/R. ``CLIP`` must cover the largest on-time shift needed. A 10%
resistance mismatch needs a few fine LSB, but the chain bias at N = 5 and 7
(below) needs up to 512.

The loop equalizes the midpoint samples, not the mean currents. What the
samples miss stays in the result: the I-ADC quantization (one code, 0.125 A
in the tests, when no noise spreads it) and the distance of the sampling
instant from the true midpoint, which an inductance mismatch turns into a
different error for each phase. At 10 A per phase these two can take up a
large part of a 2% budget.

Cycle-by-cycle limit
--------------------

The limit sits in its own module, ``wv_bal_limit``, inside the balance unit.
It hands the update sequence the arrivals and limit events of each clock.

A limit event of phase n is decided in the clock in which a current sample of
phase n arrives, while ``LIMIT_ENABLE`` is in force, the regulator is
switching and n < N::

   ripple = min(32767, SLOPE * (u >> 10))
   event  = i[n] + ripple > LIMIT

where i[n] is the new trimmed current and u the compensator output
(``comp_comb_utok.ontime``) of the latest token before that clock, so
u >> 10 is half the on-time per period in ticks and ripple the rise from the
midpoint to the end of the pulse. Because
ripple is never negative, a midpoint sample above ``LIMIT`` is an event by
itself, and ``SLOPE`` = 0 compares the midpoint alone.

The event leaves the unit one clock later as a one-clock pulse on
``bal_dpwm_cut[n]`` and ``bal_prot_limit[n]``. On that clock it sets
``IRQ_STATUS.BAL_LIMIT`` and adds one to ``BAL_LIMIT_EVENTSn``.

Cut in the output stage
~~~~~~~~~~~~~~~~~~~~~~~

The output stage arms a cut for phase n on ``bal_dpwm_cut[n]``. An armed cut
acts on the phase's present pulse if the phase is high, and otherwise on its
next pulse:

* The pulse ends at the first clock at which the phase has been high for its
  minimum on time, or at once if it already has. The off edge carries the
  code of the pulse's own on edge, so the pulse lasts whole ticks. If the
  planned off edge comes first, the pulse ends there as planned.
* The first off edge of the phase while the cut is armed disarms it. Each
  event therefore shortens at most one pulse.
* After an off edge taken under a cut, the phase takes no on edge at a
  subcycle start whose previous plan for it was On. Those are the subcycles in
  which the distributor continues the chain, and a new edge there would be a
  second on edge in the phase's period. This is the output stage's rule for
  every low phase, not only after a cut (DPWM notes), so the phase waits for
  the first subcycle start whose previous plan was not On, which comes before
  the phase is newest again, because the last position is never On.
* Stopping the outputs (switching low or the reset request) disarms every
  cut.

A cut never adds an edge, so the two-edge rule and the minimum on and off
times hold as without it.

Conservation, residue and integrators
-------------------------------------

The distributor does not learn of a cut. Its arithmetic, its residue and the
plan are exactly as specified for the distributor, and the residue is never
charged with the on-time a cut removes. For the conservation invariant the
commanded on-time is the command c, the planned on-time is the plan's
delivered sum, and the on-time at the pins is the planned sum minus what the
cuts removed. A subcycle in which a phase was cut is therefore exempt from
the check of planned against pin on-time for that phase, and nothing else
changes. A cut removes on-time on purpose, as a fault action does, so the
residue cannot wind up through it.

Two integrators could wind up through a cut, and both are held:

* The balance integrator of a cut phase is held for the period of the event
  (the phase is not fresh), because its sample is above the limit and its
  trim does not act while the pulse is cut.
* The compensator's integrator is held while ``bal_comp_hold`` is high. It
  rises on the clock after a limit event and falls at the second period
  boundary after the latest event. The compensator sees it ORed with the
  distributor's saturation flag, on the same clock.

Chain bias at N = 5 and 7
-------------------------

When N does not divide P the subcycles differ by one tick, and a phase that
is newest in subcycle k-1 and chained in subcycle k gets
u + S(k-1) - S(k), up to one tick away from u. The bias is fixed for each
phase, so the balance integrators absorb it as they absorb a resistance
mismatch, provided ``CLIP`` is at least 512. At P = 64 and 12 V this needs
duty above one subcycle, so the tests run it at a lower Vin.

Registers
---------

The registers of window 0x700 are listed in the interface specification.
Every configuration field is a staging copy. It moves into force when an
apply takes effect (``bus.apply_done``) and in every clock in which the
regulator is not switching.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - clk, rst_n
     - in
     - logic
     - clock and core reset
   * - switching
     - in
     - logic
     - outputs enabled
   * - tb_period_start
     - in
     - logic
     - period boundary strobe
   * - tb_count
     - in
     - count_t
     - N in force
   * - sense_bal_current
     - in
     - cur_t x 8
     - trimmed phase currents
   * - iadc_strobe, iadc_valid, iadc_phase
     - in
     - logic, logic, phase_t
     - current ADC result port, to see which phase got a sample
   * - comp_bal_utok
     - in
     - utok_t
     - compensator output, for the ripple estimate
   * - nlt_bal_hold
     - in
     - logic
     - transient event in progress
   * - regs_bal_bus
     - in
     - regbus_t
     - register bus
   * - bal_regs_rsp
     - out
     - regrsp_t
     - register window response
   * - bal_regs_irq
     - out
     - 2 bits
     - BAL_LIMIT and BAL_CLIP interrupt sets
   * - bal_dist_trim
     - out
     - trim_t x 8
     - trims, fine LSB, signed
   * - bal_dpwm_cut
     - out
     - 8 bits
     - one-clock limit event per phase, to the output stage
   * - bal_prot_limit
     - out
     - 8 bits
     - the same events, for protection
   * - bal_comp_hold
     - out
     - logic
     - compensator integrator hold after limit events

Verification
------------

The checker ``wv_bal_chk`` is bound to the unit and asserts:

* trims are zero while balance is off or the regulator is stopped,
* every trim equals the rule above applied to the dithered integrators, the
  last active trim is zero, and every xd is the integer part of its
  integrator or one more,
* trims change only within 32 clocks of an update start,
* an update starts at a boundary that finds the sequence free and no record
  waiting, a boundary that finds the sequence busy leaves a record waiting,
  a waiting update starts in the first free clock, and no update starts
  without a boundary,
* the sequence is busy for less than 30 clocks after a start, and a
  boundary 64 or more clocks after the previous one finds the unit idle,
* a shed phase keeps its integrator and its previous error,
* a limit event only for an active phase, one clock after its sample
  arrives, and never while the limit is off,
* ``bal_comp_hold`` is high on the clock after every event.

The unit test ``bal_random`` drives ``wv_bal`` with period strobes, current
samples and register writes, and compares every trim, integrator, clip
flag, event, compensator hold, interrupt and register read with a model of
the equations above written in the testbench. It covers every N from 1 to 8,
stale and invalid samples, samples of shed phases, holds, N changes up and
down, clip at both bounds, applies of random GAIN and PROP, stops, limit events with and without
slope, reset in the middle of an update, and grid restarts 1 to 40 clocks
after a boundary, alone or followed by a second one 1 to 30 clocks later. It
fails if any of these cases is never reached, including an update that
waited and a merged record. It begins with the N = 7 example above, reached
through one clamped update, and checks that the trims close there. Three
directed cases follow, each printing its corrections and trims: a restart
one clock after a boundary and one six clocks after it, with N going from 2
to 3 and samples in the cut period, and a restart one clock after a
boundary followed by a second one five clocks later with N = 4, which
merges the two cut periods.

The unit test ``bal_cut`` drives ``wv_dpwm`` with plans from the reference
distributor and one-clock cuts, and measures every cut pulse at the pins: a
newest Mod pulse cut inside and before its minimum on time, a cut while the
phase is low that shortens its next pulse to the minimum on time, and cuts
of a full-subcycle On pulse and of a chained Mod pulse at N = 2 and 4,
after which the phase must take no on edge until its next slot. The DPWM
checker asserts the two-edge rule and the minimum times at the pins
throughout.

At the top level the following cases are the plan, each in the buck plant
with plus and minus 10% L and DCR mismatch:

* per-phase mean current within 2% of the phase average at N = 2 to 8 and
  P = 64, 100 and 256, worst seed of several (``make test-top_balance``),
* convergence from the worst mismatch at every N,
* balance through a phase-count change and through a load step,
* undershoot restarts that land while an update runs, with an update for
  every boundary,
* a limit cut of a newest Mod pulse, of a chained Mod pulse and of a phase
  that is On for the whole subcycle, with the two-edge rule and the minimum
  times checked at the pins,
* a limit event during a load step,
* the chain bias at N = 5 and 7 absorbed by the balance loop.
