Duty distributor
================

The distributor (``wv_dist``) turns the subcycle command c from the comb into
one plan per subcycle for the DPWM. It follows the duty-cycle distribution
scheme of the reference paper on multi-phase DPWM with duty-cycle
distribution (section III, distribution rule (1), the input logic and the
phase state machine). The command goes first to the newest phase, and an
older phase is extended only while it was on for the whole previous
subcycle. What the plan does not deliver is kept as a signed residue and
added back by the comb to the next command.

We keep one Off/On/Mod machine per phase (``wv_dist_phase``), a firing
pointer that plays the part of the paper's cyclic counter, a serial divider
(``wv_dist_div``) for the normalization by the subcycle length, and the fine
fraction products (``wv_dist_fine``). The residue, the flags and the active
configuration sit in ``wv_dist``.

Pipeline
--------

The token on ``comb_dist_ctok`` is valid for one clock at the end of loop
clock 7. The plan leaves on ``dist_dpwm_plan`` at the end of clock 10, three
register stages later, with the token's own tag.

.. list-table::
   :header-rows: 1

   * - clock
     - work
   * - 8
     - quotient bits 3 and 2, the fraction products, taking
       the trims and the active configuration
   * - 9
     - quotient bits 1 and 0 and the remainder m, positions, caps and
       trim limits per phase, the age compare, tap counts for every
       candidate fraction
   * - 10
     - Mod select, trim add and clip, state of every machine, on-edge
       ages, firing pointer, plan registers
   * - 11
     - delivered sum, residue, bound check, saturation flag

The residue is registered one clock after the plan, because the trim clip and
the delivered sum do not fit in clock 10 together. The comb reads it at clock
7 of the next token, which is clock 12 of this one at the minimum token
spacing of 5 ticks, so the extra clock adds no latency. Every stage is a
plain register stage, and the machines read their own state from the plan
before, so a new token can be taken every second clock.

The data registers of clocks 8 and 9 have no enable. They load in every
clock, and only the clock after a token reads them, under ``valid_s8`` or
``valid_s9``. With enables, each of the two valid bits would drive well over
a thousand flops, which does not time at 64 MHz before placement. The
registers that hold state between tokens (the plan, the machines, the
on-edge ages, the firing pointer, the residue and the active configuration)
keep their enables.

Plan rule
---------

Amounts are in fine LSB (1/512 tick). For a token with command c, phase
count N and subcycle length S ticks, using the active copies of min_on,
min_off and P::

   Sf = S << 9       on_f = min_on << 9       off_f = min_off << 9

The state kept between plans is the residue r, the firing pointer fp, and for
each phase n its state st[n] (Off, On, Mod or Tri), a bit last[n] that is
set when phase n held the last position (N-1) in the plan before, and its
on-edge age age[n]. The age is the number of ticks from the start of the
subcycle in which phase n last turned on to the start of the subcycle being
planned, saturating at 511. Reset leaves r, fp and every last[n] at zero,
every st[n] at Off and every age[n] at 511.

Division
~~~~~~~~

::

   cp = max(c, 0)
   q  = min(N, floor(cp / Sf))
   m  = cp - q*Sf                      (used only when q < N)

Because Sf is a whole tick count times 512, the divider works on
``cp >> 9`` against S with a 4-bit quotient, and m keeps the 9 fraction bits
of c. A quotient that would exceed 15 is taken as 15 before the clamp to N.

Positions and the firing pointer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The firing pointer names the newest phase, the one that turns on at the start
of the subcycle. If fp is not below the token's N (the first token after N
falls), it is taken as 0 before it is used. Then every phase n < N has the
position::

   i = (fp - n) mod N

so i = 0 is the newest phase and i = N-1 the oldest.

Per-phase machine
~~~~~~~~~~~~~~~~~

Each phase n < N computes its amount from its position, its state in the
plan before and the quotient. Position i corresponds to the paper's CAP and q
to its number of fully loaded phases::

   cap   = (i == N-1) ? Sf - off_f : Sf
   ready = (i == 0) or (st[n] == On)
   base  = !ready ? 0 : (i < q) ? cap : (i == q) ? min(m, cap) : 0

The newest phase (i = 0) is skipped when it is not already on and its pulse
would break a minimum time or come less than a period after its latest on
edge::

   skip = (st[fp] != On) and (base < on_f or (st[fp] == Mod and !last[fp])
                              or age[fp] < P)

A skipped phase gets an amount of zero. The second term of ``skip`` extends
the rule of the microarchitecture notes, and this rule overrides it. Outside
an N change the newest phase either held the last position of the plan
before, where its off edge was capped to leave min_off, or it was skipped and
is Off. After an N change it can come from the middle of a chain with an off
edge up to one tick before the subcycle start, so it waits for one subcycle.
The phase is then Off for a whole subcycle, which is longer than min_off
under the limits below.

The third term keeps on edges of one phase at least P ticks apart, counted
from the subcycle starts that asked for them. Without an N change a phase's
slots never come closer than P, because N consecutive subcycles make one
period and a skip only moves slots later, so the term acts only across an N
change (below).

The state follows from the amount a (base, or zero when skipped)::

   a == Sf   On
   a == 0    Off
   else      Mod

In terms of transitions this gives:

.. list-table::
   :header-rows: 1

   * - from
     - position
     - condition
     - to
   * - any
     - 0
     - a == Sf
     - On
   * - any
     - 0
     - 0 < a < Sf, not skipped
     - Mod
   * - any
     - 0
     - skipped or c <= 0
     - Off
   * - On
     - 1 to N-1
     - i < q and i < N-1
     - On
   * - On
     - 1 to N-1
     - i == q with m > 0, or i == N-1 and i < q
     - Mod
   * - On
     - 1 to N-1
     - otherwise
     - Off
   * - Off, Mod or Tri
     - 1 to N-1
     - always
     - Off
   * - any
     - n >= N
     - always
     - Tri

A phase in the last position can never be On, so every chain ends with an
off edge at least min_off before the oldest phase becomes newest again. At
most one phase is Mod in any plan, which the checker asserts.

Trims
~~~~~

Only the Mod phase takes its balance trim (``bal_dist_trim``, signed fine
LSB, sampled with the token). It is clipped so that the phase stays Mod and
keeps the minimum times::

   lo = (i == 0 and st[n] != On) ? on_f : 1
   hi = (cap == Sf) ? Sf - 1 : cap
   a  = clamp(a + trim[n], lo, hi)

Trims of On, Off and Tri phases are ignored.

Residue, pointer and flags
~~~~~~~~~~~~~~~~~~~~~~~~~~

::

   delivered = sum of a over all phases, a' for a rounded Mod amount
   d         = c - delivered
   bound     = P << 11                  (four periods)
   r         = clamp(d, -bound, bound)
   reached   = (d >= bound) or (d <= -bound)
   saturated = r > Sf
   fp        = skip ? fp : (fp + 1) mod N
   st[n]     = state of phase n, Tri for n >= N
   last[n]   = (n < N) and (i == N-1)
   on[n]     = (i == 0) and (plan state of n is On or Mod) and (st[n] != On)
   age[n]    = on[n] ? S : min(511, age[n] + S)
   rec[n]    = on[n] ? late bit of phase n in the plan (0 when forced)
             : (forced On and st[n] is Off or Tri) ? 0 : rec[n]

A skip therefore rotates slot ownership by one subcycle. The skipped phase
stays newest, every later phase fires one subcycle later, every phase still
takes its turn, and no phase period is shortened. The age update uses the
states of the plan as it leaves, so a forced On of the newest phase counts
as an on edge, and the st[n] of the plan before.

``dist_comp_saturated`` is the saturated flag of the latest plan. A plan with
``reached`` set raises ``dist_residue_error``, which stays high until reset,
and adds one to ``dist_residue_errors``, which saturates at 65535. Note that
``reached`` holds exactly when the stored residue equals plus or minus the
bound.

Fine fraction
~~~~~~~~~~~~~

Every edge leaves the DPWM on the rising clock edge. An on edge carries a
tap code of 0 or ``LateCode`` (31 taps), chosen by the plan that asks for it,
and the off edge of the Mod phase carries the tap count that places it from
that on edge. An off edge therefore depends on the scale alone and never on
the clock high time. Each phase keeps a late bit rec[n], set when its latest
planned on edge carried 31 taps, zero after reset.

With ``scale`` the active copy of the delay-line scale, the tap counts of a
fraction f (0 to 511) in 1/16 tap are::

   x(f) = floor(f*scale/2^15 + 1/2)
   w(f) = floor((f - 512)*scale/2^15 + 1/2) + 496

From an on edge with code 0, x(f) places the off edge f after a whole tick.
From an on edge with 31 taps (496/16), w(f) places it in the next tick, so
that it lands 512 - f before that tick plus 31 taps.

The Mod phase's final amount a (trim and clip included) has t = a >> 9 and
f = a & 511. Its late bit r is:

* rec[n] when the phase was On in the plan before, so a chain ends from the
  on edge it began with,
* 1 when the phase is newest and held the last position of the plan before
  with an off edge at S - min_off and a nonzero tap count (below),
* f[8] for every other newest phase, so a newest Mod with f of 256 or more
  starts late.

The plan then carries::

   r = 0, x(f) <= 496:    off_tick = t      taps = x(f)
   r = 0, x(f) >  496:    off_tick = t + 1  taps = 0           a' = (t + 1) << 9
   r = 1, w(f) >= 0:      off_tick = t + 1  taps = w(f)
   r = 1, otherwise:      off_tick = t      taps = 496         a' = t << 9

No row carries more than 496 (31 taps), because a tap count of 31 taps and a
fraction would need code 32 whenever the dither carries, and the carry
would be lost (DPWM notes, Dither). Where the delay line cannot reach the
fraction from the on edge, the rows marked a' round the amount to a whole
tick. The plan then delivers a' instead of a, and the residue carries the
difference. A newest phase chooses its own late bit, and at every scale up
to 62 taps per tick (the macro reaches 56) x(f) <= 496 for f < 256 and
w(f) >= 0 for f >= 256, so only the end of a chain and a newest phase whose
late bit is forced can round.

An off tick of t + 1 can equal S, and the DPWM then takes that off edge in
the start clock of the next subcycle. In the last position an r = 0 off edge
with a nonzero code lies at most at S - min_off - 1, so it keeps min_off + 1
ticks before the next subcycle start. A late end can lie at S - min_off with
up to 31 taps, which leaves less than min_off before an on edge with code 0.
The phase held the last position, so it is newest in the next plan, and
that plan starts it late whatever its fraction, which keeps the low time at
min_off at the pins and needs no extra tick in the DPWM guards (DPWM notes,
Guards). This keeps the whole range up to the cap exact at N = 1, where a
command in the last tick below the cap has a fraction that only a late end
reaches at the fast extreme.

The late bit of a plan is r for a Mod. A newest phase that turns on with an
On plan (not forced) takes 1 under the same condition, and otherwise the bit
that the end of its chain is most likely to need. While the command and the
trim hold, the chain ends in the Mod of the same position with the same
fraction as the phase's latest chain end, so the phase keeps hint[n], bit 8
of the amount a (before any rounding) of its latest chain end in a plan that
was not forced, and takes it. Before its first chain end after reset, a
restart or a stop it takes bit 8 of (frac(c) + frac(trim[n])) mod 512, where
frac is the low 9 bits. The command itself is a worse guess, because the
residue it carries differs from subcycle to subcycle, and at N = 2 a guess
from it settles into a cycle of roundings.

A phase that was On in the plan before and stays On carries rec[n], newest
or not, and Off and Tri phases carry 0. rec[n] takes the late bit of every
plan that gives phase n an on edge (``on[n]`` of the age update, below). The DPWM
launches a forced On with code 0, so a forced on edge sets rec[n] to 0. A
forced On of a phase that was Off or Tri in the plan before does too,
because only force-on can have turned that phase on. The late bit of a
forced On carries instead whether the loop's own plan was
On (forced plans, microarchitecture notes).

On, Off and Tri phases carry zero in off_tick and taps. The tap counts are
computed from the final amount, trim and clip included, but without a
multiplier after the clip. Clock 8 forms the products of scale with the
fraction of c and with the fraction of every trim (at most 10 by 16 bits
each). Clock 9 adds them into x and w of every fraction that the Mod phase
can end with (the fraction of c plus the trim fraction, the trim fraction
alone for a capped amount, and the clip values 0, 1 and 511), and clock 10
selects the row.

Active configuration
--------------------

The distributor keeps active copies of min_on, min_off and P from ``cfg``
and of the scale from ``cal_dist_scale``. They are copied when a token with ``tag.apply``
arrives, and that token already uses the new values. They are also copied in
every clock in which ``switching`` is low, so the first token after a start
sees the programmed values. While ``cal_dist_track`` is high the scale is
also copied with every token of subcycle 0, which is how
the measured values of the calibration engine reach the plan at a period
boundary.

A token takes the new scale straight from the inputs only
with ``tag.apply`` or as a tracked token of subcycle 0, never because
``switching`` is low. A token that arrives while stopped plans every phase
Off and reads no tap count, so its plan is the same either way. This keeps
``switching``, which drives a few hundred loads, off the path through the
scale select into the multipliers of clock 8.

Limits
~~~~~~

The plan keeps the minimum times only when the configuration leaves room for
them. Software must program min_on + min_off <= S for the shortest subcycle
of every N in use (at P = 64 and N = 8 that is 8 ticks). The RTL is not
checked outside this range.

N change
--------

An N change is the first token whose ``tag.count`` differs from the token
before. The residue is kept, so nothing commanded is lost.

* The firing order of the remaining phases is kept. When N grows, fp is
  unchanged and the added phases (N_old to N-1) take the positions just
  before the newest in firing order, so they fire next after the present
  rotation. When N falls and fp names a shed phase, the next remaining phase
  in firing order is phase 0, so fp becomes 0.
* Phases n >= N are Tri from the first plan of the new N and deliver nothing.
  The DPWM keeps a shed phase low from the start of that subcycle and
  tri-states it at the point where its next slot would have begun.
* An added phase enters with st = Tri, which is not On, so it only fires as
  the newest phase. It leaves tri-state at that first on edge (the DPWM does
  this).
* A remaining phase that was On continues in its new position under the
  ordinary chain rule.
* The new grid can bring the slot of a remaining phase closer than P to its
  latest on edge, for example when slot rotations had moved that edge late
  into the old period. The age term of ``skip`` passes over such a slot. The
  phase stays newest for the next subcycle, every later phase fires one
  subcycle later, and the command of the passed-over subcycle stays in the
  residue. This repeats until the phase's age reaches P, so the pass-overs
  at one N change last at most P ticks.

Restart and switching low
-------------------------

The ``restart`` input ends every phase's present period. A clock with
``restart`` high or ``switching`` low marks a restart as pending. The next
token to arrive (a token arriving in that same clock included) takes it and
is planned as if r, fp and every last[n] were zero and every st[n] were Off.
A token already in the pipeline when the restart comes is planned and stored
as usual.

At the top level a grid restart reaches ``restart`` only with the first token
of the new epoch, in the clock that token enters the comb, two clocks before
it arrives here. Tokens of the old grid that arrive before it are planned as
usual with the old residue added. Tokens are at least 4 clocks apart, so no
token of the old grid can take the restart meant for that first token.

The comb adds the residue it reads in the clock before a token arrives, and
a token that takes a restart must carry none of the old residue. So
``dist_comb_residue`` reads zero in these clocks:

* every clock with ``restart`` high or ``switching`` low,
* every clock in which a restart is pending,
* every clock in which a restarted token is in clocks 8 to 10.

The last two terms come from a register loaded from the next state of the
pending flag and of the restart bits of clocks 8 to 10, so no valid bit of
the distributor's pipeline reaches the comb. ``dist_comp_saturated`` is low
in the clocks of that register.

The token whose command is formed in the last clock before a stop arrives
while stopped, and it must also get c = y. The comb masks that clock itself
with ``run``, which is low one clock before ``switching`` falls (see the
comb in the microarchitecture notes). The distributor does not read
``run``, because a gate on its residue output would join ``run`` to the
comb through this unit, which the unit port budget cannot meet.

A token that takes a restart and is forced stores r = 0 and saturated low.
It was planned with r = 0, and a forced token otherwise holds r, so without
this the residue from before the restart would reach the next token.

A token that arrives while ``switching`` is low gets a plan with every phase
n < N Off and every other phase Tri. It stores r = 0, fp = 0, every phase
Off and every age at 511, and it never sets the residue error. A token that
takes a restart is planned with every age at 511.

The hold bit of the tag is not used by the distributor.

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
   * - cfg
     - in
     - cfg_t
     - min_on, min_off and period are read
   * - switching
     - in
     - logic
     - low while switching is stopped
   * - restart
     - in
     - logic
     - grid restart, one clock
   * - comb_dist_ctok
     - in
     - ctok_t
     - command c with its tag, end of clock 7
   * - bal_dist_trim
     - in
     - trim_t x 8
     - balance trims, fine LSB
   * - cal_dist_scale
     - in
     - 16 bits
     - taps per tick, 10 fraction bits
   * - cal_dist_track
     - in
     - logic
     - also copy the scale with every token of subcycle 0
   * - dist_dpwm_plan
     - out
     - plan_t
     - plan, valid one clock at the end of clock 10
   * - dist_dpwm_forced
     - out
     - logic
     - the plan comes from a forced token, with dist_dpwm_plan
   * - dist_comb_residue
     - out
     - residue_t
     - residue of the latest plan, from clock 11
   * - dist_comp_saturated
     - out
     - logic
     - residue above one subcycle, from clock 11
   * - dist_residue_error
     - out
     - logic
     - residue reached its bound, sticky until reset
   * - dist_residue_errors
     - out
     - 16 bits
     - number of plans that reached the bound, saturating

Verification
------------

The testbench ``tb_dist`` drives tokens straight into ``wv_dist`` and
compares every plan field (state, off_tick, late and taps), the residue, the
firing pointer and the flags with the reference model's distributor step.
The checker ``wv_dist_chk`` is bound to the unit and asserts:

* residue conservation, r = clamp(c - delivered) for every plan, with the
  delivered sum rebuilt from the plan states and the delivered Mod amount,
  and the saturation flag against it,
* at most one Mod phase per plan, with an off tick equal to the whole ticks
  of its amount or one more, and at most the subcycle length,
* the off tick and taps of every Mod against the rows of the fine fraction
  table, and the late bit of every plan against the record of late bits,
* Tri exactly for the phases at or above N, and no On or Mod while stopped,
* a newest pulse of at least min_on, or none,
* an off edge of the last position at least min_off before the subcycle end,
  one tick more when it carries taps, and never On in the last position,
* a phase that is On or Mod without being newest was On in the plan before,
  so it turns on only as the newest phase and has one on edge and one off
  edge per period,
* a newest phase that was Mod in the plan before held the last position,
* the firing pointer advances after every plan except a skip,
* one plan per token, three clocks after it,
* ``dist_comb_residue`` is zero in every clock with ``restart`` high,
  ``switching`` low or a restart pending, and a forced token that took a
  restart stores a zero residue.

A second checker, ``wv_dist_edge_chk``, reads the stream of plans as the
waveform at the pins. An on edge lies at its subcycle start, 31 taps later
when the plan's late bit is set and the plan is not forced. A Mod off edge
lies off_tick ticks and its taps after the start, and a pulse that ends at a
subcycle start ends with the code of its own on edge. The checker converts
taps with the scale the token planned with, which it keeps from the ports by
the copy rules above. It asserts:

* the two-edge rule against its own model of the firing order,
* the minimum on and off times in time at the pins across subcycles, high
  at least min_on and low at least min_off ticks with the tap codes
  included,
* on edges of one phase at least P apart across N changes, counted from the
  subcycle starts,
* a Mod off tick of at most S, and a Mod off edge that lies its delivered
  amount after its pulse's on edge, to half a 1/16 tap,
* the next token reads the residue of the latest plan.

The same rules, apart from the placement of the off edge, are proved at N of
2 and 3 (see the formal notes).

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - dist_directed
     - commands of 0 and of full N at every N from 1 to 8 and P of 64, 100
       and 256, the residue fed back at N of 5 and 7, min-on skipping with
       rotation at N of 2 and 8 (every phase must fire), trims at their clip
       limits, the residue bound and saturation, N changes with chains in
       flight, N changes at period boundaries with and without slot
       rotations at P of 128 and 64, chains of fixed length at N of 1 to 3
       with chosen chain-end fractions at 33.6, 31.5, 52.5, 56 and 64 taps
       per tick, restart at every clock offset from a token, switching low,
       tokens two and three clocks apart, apply of new minimum times and
       scales, reset at every clock offset from a token, followed by random
       traffic
   * - dist_random
     - 60000 random tokens mixing all of the above on a second seed

Scales are drawn from 31.5 to 52.5 taps per tick (42 plus or minus 25%),
with one draw in eight from 52.5 to 64 and one in eight at 65535, and the
scale input also moves between applies. One start in four tracks the scale
with the tokens of subcycle 0.

Both runs count the special cases they reach (skips, skips after an N
change, newest phases passed over for their on-edge age, low and high trim
clips, full chains, restarts, stopped tokens, N changes, saturation, bound,
each of the four rows of the fine fraction table, newest phases started
late after a late end at S - min_off, chain ends from an early and from a
late on edge, and tracked scales) and fail if any count is zero. The rows come from the model, which
reports the row of each Mod it plans.
