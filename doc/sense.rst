Sense front end
===============

The sense front end (``wv_sense``) asks the V ADC for one Vout sample per
subcycle, pairs each result with the tag of its request and trims it into the
loop token ``sense_comp_vtok``. It also samples every active phase's current
at its on-time midpoint, trims the results per phase and sums them, and
averages the slow channel (Vin and stage temperature). Everything runs on
``clk`` and is reset by ``rst_n`` (the core reset).

It is split into seven modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - wv_sense_edges
     - map of the switching edges near the present tick
   * - wv_sense_vsched
     - V request timing, blanking, ripple offsets, tag and apply mark
   * - wv_sense_vpair
     - pairing of requests and strobes, time-out, miss counting
   * - wv_sense_vtrim
     - V trim and the ripple table
   * - wv_sense_isample
     - current requests from the on edges, I trim, midpoint correction, total
       current
   * - wv_sense_slope
     - inductor current slopes and the delay of one tap
   * - wv_sense_slow
     - slow-channel requests and averages

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - cfg
     - in
     - staging configuration (``cfg_t``)
   * - run
     - in
     - switching enabled and start table ready
   * - regs_apply_req
     - in
     - an apply is pending in the register file
   * - sense_tb_apply_arm, sense_tb_apply_count
     - out
     - one-clock arm of the timebase with the N of the marked period
   * - sense_tb_apply_full
     - out
     - the arm carries an apply, not only an N change of the phase manager
   * - phase_sense_follow, phase_sense_restart
     - in
     - N follows the phase manager without an apply, and a grid restart
   * - sense_epoch
     - out
     - grid epoch, toggled at a restart, for the DPWM's plan check
   * - phase_sense_diode, regs_sense_diode_drop
     - in
     - diode emulation in force, and ``PH_DIODE_DROP`` for the light-load
       average
   * - dpwm_sense_on_edge
     - in
     - registered on edge of each phase, one clock after the on decision. It
       starts every current sample, and that of phase 0 a light-load average
   * - tb_tick, tb_subcycle, tb_sub_start, tb_period_start, tb_count, tb_starts
     - in
     - timebase (see the DPWM and timebase notes)
   * - tb_period
     - in
     - P in force
   * - tb_current_count, tb_light_count
     - in
     - copies of N for the total current and for the light-load select
   * - tb_edges_count_next, tb_edges_row_next
     - in
     - N of the next clock and its start table row (N - 1), from which the
       edge map registers its own copies
   * - dpwm_sense_pending, dpwm_sense_active
     - in
     - pending and active edge registers
   * - dpwm_sense_last_ontime
     - in
     - latest completed on-time of each phase, whole ticks
   * - dpwm_sense_last_shaped
     - in
     - that pulse was shaped by a force level, a forced plan or a cut
   * - cal_sense_scale
     - in
     - taps per tick that the distributor uses (calibrated, or ``SCALE``
       under override)
   * - learn_freeze
     - in
     - ripple learning frozen (ramp or soft start)
   * - vadc_req, vadc_strobe, vadc_valid, vadc_data
     - out, in
     - V ADC
   * - iadc_req, iadc_req_phase, iadc_strobe, iadc_valid, iadc_phase, iadc_data
     - out, in
     - current ADC
   * - sadc_req, sadc_req_channel, sadc_strobe, sadc_valid, sadc_channel, sadc_data
     - out, in
     - slow ADC (channel 0 is Vin, 1 is temperature)
   * - sense_comp_vtok
     - out
     - trimmed V token, one per subcycle
   * - sense_phase_current, sense_total_current, sense_current_update
     - out
     - trimmed per-phase currents, their sum and its change strobe
   * - sense_light_current, sense_light_update
     - out
     - light-load average of phase 0 and its update strobe
   * - sense_vin, sense_temp
     - out
     - slow-channel averages
   * - sense_v_unblanked, sense_v_unexpected, sense_v_missed, sense_i_unblanked
     - out
     - event counters
   * - sense_fault
     - out
     - sense fault, sticky until reset

Every output is a flop except ``sense_total_current`` and
``sense_current_update``, which select between two flops (the midpoint sum or
the light-load average) under a registered select (Light-load average,
below).

V request scheduling
--------------------

Requests are issued only while ``run`` is high. The scheduler keeps a target
subcycle, its phase count, its length and its distance in ticks from the
present clock to the target's start. The first target is taken in the first
clock with ``run`` and ``tb_period_start`` high. It is subcycle 0 of the next
period, P ticks away, with N equal to ``tb_count``. Each clock the distance
falls by one. When the target's request is decided, the target moves to the
next subcycle (k+1, or 0 of the next period after N-1) and the distance grows
by the present target's length S.

The request leaves through a register, so it is decided in the clock before
it appears on ``vadc_req``. Below, "the request at tick t" means ``vadc_req``
is high in the clock where ``tb_tick`` reads t, and its decision clock is
t-1. The target's length and then its nominal instant are registered too,
so no request is decided in the two clocks after the target moves.

For target subcycle k the values used are:

* N is the count of the period that contains k. It is ``tb_count`` at the
  start and changes only at an apply mark (below).
* S = ``tb_starts[N-1][k+1] - tb_starts[N-1][k]``, or P minus
  ``tb_starts[N-1][N-1]`` for k = N-1 (S = P at N = 1).
* The ripple offset index o is 0 for the first request after ``run`` rises
  and for every marked request, and otherwise the previous request's index
  plus one, taken modulo M = 2^``ripple_steps``.
* The ripple cycle is one subcycle, which is one period at N = 1. The offset
  is ``(o * S) >> ripple_steps`` ticks.
* The nominal instant is ``v_lead + ((o * S) >> ripple_steps)`` ticks before
  the start of k.

The request goes at its nominal instant unless blanking moves it earlier. It
never follows the previous request by less than H = max(5, ``v_latency`` + 1)
ticks, with the ``v_latency`` in force in its decision clock, and a nominal
instant that comes sooner waits until then (the request is held). The
strobe of the previous request has then come, so the issue of a request
never closes the one before while its strobe is still due. A request is held
in two cases:

* Where a nominal spacing D(k, o) (Request spacing) is below H, which takes
  two or more sampling offsets and short subcycles. At S = 8 and M = 2
  every second request is held by H - 4 ticks.
* After an apply that raises ``v_lead`` by more than the spacing less H.
  The request after the marked one is then held by the excess, and when
  the raise is larger than the spacing, several requests in a row go H
  ticks apart until their nominal instants catch up.

Every subcycle is at least 8 ticks long, longer than H, so a held request
goes with more lead than the request before it. No request therefore goes
with less than ``v_lead``, or after a raise with less than the lead before
the raise.

While no request has been issued since ``run`` rose, a target whose nominal
instant has passed when it is first decided is skipped, so the first token
belongs to the first subcycle the scheduler can still meet. That first
request may go at its nominal instant where blanking would have moved it
earlier, because the scheduler may still be moving its target at the earlier
clear tick. After that, a target whose nominal instant has already passed
(which only a larger ``v_lead`` applied while running can cause) is requested
at once.

``v_lead`` must be at least 13 plus the ADC latency. No request then goes
with less than 13 plus the ADC latency, held requests included. The request
may belong to a subcycle two or more ahead, and the tag names that subcycle.

The DPWM queues two pending plans, so a plan must not arrive before the
subcycle two ahead of its own has started. With L the ADC latency and S the
shortest subcycle, software must keep ``v_lead`` plus the largest ripple
offset ``((M - 1) * S) >> ripple_steps`` plus the largest blanking advance
at or below ``11 + L + 2 * S``. At P = 64 and N = 8 that is
``v_lead <= 17 + L`` with M = 8. A hold only makes a request later, so a
held request stays within this bound.

When ``run`` falls the scheduler drops its target and a pending arm. The next
rise of ``run`` starts again as above.

Request spacing
~~~~~~~~~~~~~~~

Two requests in a row, for subcycles k and k+1 with offset indices o and
o' = (o + 1) mod M, have nominal instants D(k, o) ticks apart. The shortest
spacing the scheduler gives is the least of these, and never below 5::

   D(k, o) = S(k) + ((o * S(k)) >> ripple_steps) - ((o' * S(k+1)) >> ripple_steps)
   D_min   = max(5, min of D(k, o) over k < N and o < M)

S(N) is S(0) of the next period. A request follows the previous one by
D_min or more, with N that of the previous request's subcycle and M the one
the later request is placed with, and by H or more in any case. A marked
request has o = 0, so this also holds across an apply that changes N or
``ripple_steps``. A held request brings the next one nearer by the ticks it
was held. Without a lead raise that spacing still meets D_min, because a
request is then held only where D_min is below H. After a raise it can fall
below. For example, at N = 8, P = 64, M = 1, ``v_latency`` of 4 (H = 5) and
a raise of ``v_lead`` from 19 to 24, the marked request goes at clock R,
the next is held from R + 3 to R + 5, and the one after goes at its nominal
instant R + 11, 6 ticks later with D_min at 8. We keep that spacing rather
than hold the following requests as well, because at M = 1 the nominal
spacing is D_min itself, and a request held to D_min after a held one would
pass its hold on to every later request and shorten every later lead.

D_min is reached wherever its pair of subcycle and offset occurs and
blanking leaves the first request of the pair in place. Which pairs occur
depends on the subcycle of the first request after a start or a mark, so
the rule takes every pair. These requests may come sooner:

* A request moved earlier by blanking. It goes only 4 or more ticks after
  the previous request closed (Blanking), and then as little as H ticks
  after that request.
* The request after an apply that raises ``v_lead``, which comes earlier by
  the raise.
* The request after a held request, which comes earlier by the ticks of the
  hold.
* The first request after ``run`` rises or after a grid restart, which
  keeps only the spacing H.

The settings of the strobe tests give:

.. list-table::
   :header-rows: 1

   * - N
     - P
     - M
     - D_min
     - D_bound (Token timing)
   * - 8
     - 64
     - 8
     - 7
     - 6
   * - 8
     - 64
     - 4
     - 6
     - 5
   * - 8
     - 64
     - 2
     - 5
     - 5
   * - 8
     - 100
     - 2
     - 6
     - 5
   * - 5
     - 64
     - 2
     - 6
     - 5
   * - 4
     - 64
     - 2
     - 8
     - 7

Tag
~~~

The request tag is stamped when the request is decided and travels with the
request to its token.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - subcycle
     - target index k
   * - count
     - N of the period that contains k
   * - bank
     - N - 1
   * - sublen
     - S of subcycle k
   * - ripple_offset
     - o
   * - apply
     - 1 on the marked request, else 0
   * - hold
     - 0 (set by later stages)
   * - sample_ok
     - set at pairing, 1 for a strobe with ``vadc_valid`` high

Blanking
--------

An edge is every subcycle start and every off edge of a phase whose plan is
Mod, at ``off_tick`` after its subcycle start. On edges always fall on
subcycle starts. The edge map is registered, so a decision in clock d sees
the ticks before d as they were known in their own tick (7 ticks back), and
tick d and later as they were known in clock d-1. The edges known in a clock
are:

* The present subcycle start and the next three starts, all on the grid of
  ``tb_count`` (a new N in the next period is not seen before it applies).
* The Mod off edges of the present subcycle, read from ``dpwm_sense_active``,
  or from ``dpwm_sense_pending`` in the clock where ``tb_sub_start`` is high
  (the active register still holds the previous plan then).
* The Mod off edges of the next subcycle, read from ``dpwm_sense_pending`` in
  every clock where ``tb_sub_start`` is low. Until the distributor writes the
  next plan, the pending register still holds the present one, and that
  stands in for it.

A tick t is blanked when a known edge lies in t - ``v_blank`` to
t + ``v_blank``.

The request may move earlier by A ticks at most, where A = min(S_min - 5, 15)
and S_min = floor(P/N) is the shortest subcycle of the target's N. One edge
blanks at most 15 ticks, which sets the second limit. A request at tick t,
with t no more than A ticks before the nominal instant and after the previous
request, is issued early when all of these hold in its decision clock:

* Tick t is not blanked.
* Every tick after t up to and including the nominal instant is blanked.
* No request is outstanding at t, t is at least H ticks after the previous
  request, and at least 4 ticks after the previous request closed (strobe or
  miss), so that two conversions never overlap and tokens stay 4 ticks apart.

The request therefore goes at the latest clear tick before the nominal
instant, judged by what is known in its decision clock. If no tick qualifies,
the request goes at the nominal instant (or later by the hold H), and
``sense_v_unblanked`` counts it when that tick is blanked.

Apply
-----

The scheduler marks the request for subcycle 0 of a period when, in the clock
where it moves its target to that subcycle (the decision clock of the
previous request), all of these hold:

* ``regs_apply_req`` is high.
* No arm has been sent for this apply request and none is waiting.
* A request has been issued since ``run`` rose.

The marked request has ``tag.apply`` = 1 and o = 0. The marked period and
every later one take N = ``cfg.count`` (0 read as 1, above 8 read as 8), and
S of the marked subcycle 0 comes from that N. The marked request's nominal
instant still uses the old ``v_lead`` and ``ripple_steps``.

``sense_tb_apply_arm`` pulses once with ``sense_tb_apply_count`` = that N. It
is high together with the marked request when the marked period start is at
most P - 1 ticks away, and otherwise in the clock where it is exactly P - 1
ticks away. The arm therefore always falls in the period that ends at the
marked boundary and never in its ``tb_period_start`` clock, so the timebase
applies the count exactly there. The arm is sent once per apply request and
may be sent again only after ``regs_apply_req`` has fallen.

While ``run`` is low, a high ``regs_apply_req`` is armed in the next clock
with ``cfg.count``, because the stopped timebase applies an arm at once.

Configuration copies
~~~~~~~~~~~~~~~~~~~~

The sense unit keeps its own copy of its configuration fields. The copy
follows ``cfg`` in the first clock after reset and in every clock with
``run`` low. While ``run`` is high it is taken at the apply:

* ``v_lead``, ``v_blank``, ``ripple_steps`` (for offsets), ``v_latency``,
  ``v_timeout``, ``v_miss_limit``, ``i_blank``, ``i_offset``, ``i_gain`` and
  ``slow_avg_log2`` are taken in the decision clock of the marked request.
  They act from the marked request's own time-out and from the next request's
  timing on. The one exception is the time-out limit of the marked request,
  which keeps the ``ripple_steps`` of its own placement (Pairing and
  time-out, below).
* ``v_offset``, ``v_gain``, ``ripple_steps`` (for the table), ``ripple_shift``
  and ``ripple_enable`` are taken in clock 0 of the marked token, so the
  marked token is the first one trimmed with them.

Pairing and time-out
--------------------

The V ADC answers after a fixed latency of 1 to 6 clocks, and ``v_latency``
holds it. Values 0 and 7 act as 6. Requests and strobes pair in order, at
most one request is outstanding, and a request is outstanding from the clock
after it is issued.

* A strobe in a clock where a request is outstanding pairs with it and
  closes it, unless the close is held off (below). ``tag.sample_ok`` is
  ``vadc_valid``.
* A request issued at clock R times out at clock R + a if no strobe has
  come by then, and closes as a miss in that clock, or in the first clock
  after a hold-off. The age a is
  ``v_latency`` + ``v_timeout``, or ``v_lead`` - 14 or D_bound - 2 if either
  is smaller, but never below ``v_latency``. The ``v_lead`` is the one the
  request was placed with, which for the marked request is the value before
  the apply, or the request's own lead where that is less (a held request).
  D_bound is taken for the N of the request's subcycle (Token timing).
* If the next request is issued while one is still outstanding, the
  outstanding one closes as a miss in that clock. The spacing H (V request
  scheduling) lets this happen only to a request whose strobe is missing or
  late.
* A strobe while no request is outstanding is ignored and counted in
  ``sense_v_unexpected``. A doubled strobe, or one late past its time-out,
  that comes before the next request is therefore ignored. One that comes
  after the next request cannot be told apart and pairs with that request.
* Closes are held off in the two clocks after a token's clock 0 and while a
  token waits in the hold. Only the issue of the next request closes a
  request then. A strobe in those clocks is ignored and counted in
  ``sense_v_unexpected``, even with a request outstanding.

Every closed request produces one token, so every requested subcycle gets
exactly one token. A miss (a time-out, an early close, or a strobe with
``vadc_valid`` low) produces a token with ``sample_ok`` = 0 and ``volt`` = 0,
counts in ``sense_v_missed`` and in the consecutive-miss count. A strobe with
``vadc_valid`` high clears the consecutive-miss count. When that count
exceeds ``v_miss_limit`` (a limit of 0 means the first miss), ``sense_fault``
is set and stays set until reset. Protection decides what the fault does, and
we do not clear it on a good sample so that a flickering ADC cannot hide.

Token timing
~~~~~~~~~~~~

The clock of the strobe (or of the miss) is clock 0. The trim runs in
clock 1 and ``sense_comp_vtok.valid`` is high in the clock after it, for one
clock. Tokens are at least 4 clocks apart, because the residue written at
clock 10 of one token is read at clock 7 of the next, and the ripple table
update of a learning token ends at its clock 3. A closing event less than 4
clocks after the previous token's clock 0 waits in a one-entry hold until 4
clocks have passed.

The two limits on the time-out serve two purposes:

* A request that is not held goes ``v_lead`` ticks or more before its
  subcycle start. A held request goes with less, and then its own lead
  (the ticks from the request to its subcycle start) replaces ``v_lead`` in
  the limit. Either way a miss closes at least 13 ticks before the start,
  because no request goes with less than 13 plus the ADC latency (V
  request scheduling). Its token writes the pending edge register by the clock before
  the start, as a strobe at ``v_latency`` does, and the previous command is
  in force for that subcycle.
* A strobe late past the time-out that pairs with the next request comes no
  sooner than the clock after that request. D_bound - 2 keeps such a strobe
  far enough from the close before it that its token waits at most one
  clock.

Take D as the spacing of a request from the previous one, L as the ADC
latency and a as the time-out age above. The previous request closes by its
age a, so the next closing event, which is at least one clock after the next
request, is at least D - a + 1 clocks later. With D_min the shortest spacing
(Request spacing):

* a + 2 at most D_min keeps every wait to one clock, so every token meets
  the 12-clock target. The D_bound - 2 limit gives this at every
  ``v_timeout`` and ``v_lead`` wherever D_min is at least ``v_latency`` + 2,
  which includes one sampling offset at every N and P.
* With ``v_latency`` = L a strobe that is not late comes L clocks after its
  request, so the gap to a miss before it is at least D - a + L. Nothing
  waits when that is 4 or more and no strobe comes late past its time-out.

The scheduler works out the limit D_bound - 2 for each request from the N
of its target subcycle, S_min = ``tb_starts[N-1][1]`` (P at N = 1) and the
``ripple_steps`` in force, and passes it to the pairing with the request,
saturated at 15::

   D_bound = S_min                                  for M = 1
   D_bound = max(5, S_min - ceil(S_min / M) - 1)    for M of 2 or more

D_bound never exceeds D_min. We form it from S_min alone because D_min
takes a search over subcycles and offsets, and the limit then closes a miss
up to 2 clocks sooner than D_min would allow. The limit follows an N change
of the phase manager as well as an apply. The request after an apply that
raises ``v_lead`` comes earlier by the raise, so the marked request's limit
is lowered by the raise. An apply that lowers ``ripple_steps`` is not
allowed for in this way. The marked request keeps the limit of the old M
while the next request is spaced by the new one, so that one request may
time out later than 2 clocks before the next.

The shorter spacing after a held request changes none of this. The close
rule below keeps every wait to one clock for any requests 5 or more ticks
apart, so every token still meets the 12-clock target. Where a + 2 is above
that spacing, a strobe late past its time-out can fall in the clocks after a
token start and is dropped, as where D_min is below ``v_latency`` + 2.

A token that waited once is never followed by another that waits in the
first case, because a 3-clock gap needs a strobe in the clock after its own
request, and the next request is at least 5 ticks later. The scheduler never
lets a request advanced by blanking follow an outstanding request, and it
places such a request at least 4 ticks after the previous close, so an
advanced request never brings its token nearer.

The limit never takes the age below ``v_latency``. Where D_min is below
``v_latency`` + 2, which takes two or more sampling offsets and short
subcycles (D_min is 7 at N = 8, P = 64 and M = 8), a late strobe taken by the
next request could otherwise close 1 or 2 clocks after the previous token's
clock 0 and wait 2 or 3 clocks. The hold-off drops it instead, so every
close other than an early close by the next request comes 3 or more clocks
after the previous token's clock 0 with the hold empty, and waits at most
one clock. An early close needs no hold-off. The request before it closed
by the request's own issue at the latest and its token started at most one
clock later, so the early close, at least 5 ticks after that issue, comes 4
or more clocks after that token's clock 0. Where a + 2 is at most D_min
every wait is one clock or none without the hold-off, so it never acts
there.

Where only D_bound is below ``v_latency`` + 2 the age stays at
``v_latency``, a + 2 is still at most D_min, and no close is held off. N = 4,
P = 64 and M = 2 with ``v_latency`` of 6 is such a setting (D_bound 7,
D_min 8). At ``v_latency`` of 6 the hold-off can act only at N = 5 or more,
for example N = 5, P = 64, M = 2 (D_min 6), and never at N of 4 or less for
any P. ``test-top_strobe_corner`` therefore runs its M = 2 case at N = 5 and
P = 64, since a case at N = 4 cannot hold a strobe off.

V trim
------

The arithmetic is the one in the microarchitecture notes (V trim). Clock 0
forms ``d0 = (adc << 4) - v_offset`` and ``d = d0 - ripple[o]`` from the
strobe data, clock 1 the product, rounding and saturation. The ripple table
update runs in the three clocks after clock 0 and finishes before the next
token can read the table. A token learns when ``sample_ok`` is 1,
``ripple_enable`` is set and ``learn_freeze`` is low in its clock 0.

The table, the raw history and its written marks restart at zero at the
first token that meets any of these:

* ``run`` was low in some clock since clock 0 of the previous token, or in
  its own clock 0. Every start of switching (soft start after an enable or
  after a protection stop) therefore begins with an empty table.
* Its ``tag.count`` differs from the previous token's (a change of N).
* Its ``tag.epoch`` differs from the previous token's (a grid restart after
  an undershoot).
* It is the first token trimmed with a changed ``ripple_steps``.

That token is trimmed with the restarted (zero) table. The restart is as if
``wvm_vtrim_restart`` were called before the token's step.

Learning is frozen during soft start, so after a start the first learning
tokens come once soft start has ended. Each writes its raw value, and the
table stays at zero until every offset below M has one. Only then does a
learning token move its entry, by a 2^-``ripple_shift`` share of its
distance from the average, rounded to the nearest 1/16 LSB with halves
rounded up. A truncated step would stop every entry up to
2^``ripple_shift`` - 1 sixteenths of an LSB below its value, and the loop
would then regulate the mean that much low (0.22 mV at a shift of 3). We do it this way because an average over
offsets that still hold zero lies far below the output, and the first
steps would push every entry to its saturation limit (about 64 mV), which
the loop would then follow until the table settled. With the entries moving
together from zero, their sum stays near zero, so the mean that the
integrator regulates does not move while the table learns.

The entries are not seeded from the first raw values. Those are taken while
the loop still settles after soft start, and the drift of Vout across the M
samples would enter the table as a ripple pattern at full size, which the
loop then follows until the filter has worked it out again.

Each entry is updated once in M samples, so the table settles with a time
constant of about M * 2^``ripple_shift`` samples. At N = 1 and P = 256 with
M = 8 and a shift of 2 that is 32 periods (8,192 clocks), and with a shift
of 3 it is twice as long. Until the table has settled, the ripple it has not
learned reaches P and D and spreads the command.

DC accuracy (mean Vout within 0.5 mV of the reference minus the load line)
needs learning on. The reset value of RIPPLE has it on, with M = 8 and a
shift of 2. With ``ripple_steps`` at 0 every sample is taken at the same
instant and the table stays at zero, so the loop regulates the output at
that instant and not its mean. At N = 1 and P = 256 the instant lies near
the valley of a ripple of about 7 mV, and the mean settles about 3 mV above
the reference. A reset clears the table with the rest of the unit.

Current sampling
----------------

Every pulse that the output stage makes is sampled once, at the midpoint of
its on-time at the pin. We take the pulses from ``dpwm_sense_on_edge[n]``
rather than from the plans, because the stage can pass a planned on edge
over, delay it, or take no plan at a subcycle start, and force-on turns
phases on between starts. The DPWM decides an on edge in clock c and
registers it, so ``dpwm_sense_on_edge[n]`` is high in clock c + 1 and the pin
rises on the edge that ends clock c + 1. In that clock ``dpwm_sense_active``
holds the plan the stage ran in clock c. The sense unit counts the ticks d
from the latest ``tb_sub_start`` to clock c (0 for an on edge decided at a
subcycle start).

The ADC samples on the edge that ends the clock of its request. The request
is therefore placed in clock c + 1 + m, so that the sample falls ``m`` ticks
after the on edge at the pin:

* For a pulse whose plan is Mod with ``off_tick`` above d (a newest pulse,
  whose end is planned), W = ``off_tick`` - d and m = (W + 1 + h) >> 1,
  where h is 1 when f + g (below) is 4096 or more. The midpoint lies
  (W + (f + g) / 4096) / 2 ticks after the coarse on edge, so m is the
  whole tick nearest to it.
* For every other pulse, m = (T + 1) >> 1. This covers On plans (a chained
  pulse, or one that stays on for the whole subcycle) and force-on pulses
  between starts, whose end is not planned. T is the latest value of
  ``dpwm_sense_last_ontime[n]`` since ``run`` rose that the DPWM did not
  mark as shaped (``dpwm_sense_last_shaped[n]`` low) and that is at most
  P - ``min_off``, or 0 if there is none, with P from ``tb_period`` and
  ``min_off`` (read as 3 below 3) from the configuration copy, taken with
  ``i_blank``. A pulse that force-on stretched or started, that force-off
  or the current limit cut short, or that ran under a forced plan is passed
  over, so the request samples at the midpoint of an ordinary pulse
  whatever happened to the pulse before it. The length limit passes over
  the long pulse of a phase that stays high across its slot start, which
  keeps m below P/2.
* A value below 2 is raised to 2, because the earliest request is in the
  clock after ``dpwm_sense_on_edge``. Pulses are at least 3 ticks long, so
  this only acts where T is 0.

An on edge at a subcycle start has d = 0. The off edge follows the plan by
the same two clocks, and both edges add their tap codes, so a request that
does not wait samples within half a tick of the midpoint of the planned
on-time at the pin, late on edges included. A pulse that force-off or the current limit ends early keeps
this request, which may then come after its off edge. A phase that does not turn on is not sampled and keeps its last
value. That includes a planned on edge that the stage passes over and a
subcycle start where it takes no plan.

The current ADC accepts one request per clock. Requests that fall due in the
same clock wait in a pending set and go out one per clock, lowest phase
first, each with its phase on ``iadc_req_phase``. A sample is always taken,
however short the pulse. When its request tick is within ``i_blank`` ticks of
an edge in the map of its decision clock (the same map as for V), it counts
in ``sense_i_unblanked`` and is still used.

A new on edge restarts the phase's midpoint timer. On edges of one phase
are at least a period apart and m is at most half a period, so every pulse
gets its request before the next. While ``run`` is low no timer runs and
nothing waits. A phase that stays high across its slot start has no new on
edge and is not sampled in that period, so it keeps its last value.

Results come back in order, each with its phase. A result with
``iadc_valid`` high is trimmed (microarchitecture notes, I trim) with that
phase's ``i_offset`` and ``i_gain``, corrected to the midpoint (below) and
replaces that phase's current two clocks after its strobe. A result with
``iadc_valid`` low is dropped and the phase keeps its value. Currents are
zero after reset.

The offset and the gain are the ones the configuration copy holds in the
clock of the strobe, where a copy taken in that clock acts from the next
result on. The phase's gain and correction are selected in the strobe clock
and multiplied in the next, to keep the 8-way select out of the multiplier's
clock.

Midpoint correction
~~~~~~~~~~~~~~~~~~~

The pulse ends on a sub-tick edge while the ADC samples on a whole tick, so
a request that did not wait samples up to half a tick from the midpoint of
the pulse at the pin. On a rising ramp that reads the current low or high by
up to half a tick of its slope, which at 12 V, 0.8 V and 150 nH is 0.58 A
per phase. We move each result to the midpoint with the slope of the
inductor current. With W the on-time at the pin and s the sample's ticks
after the on edge::

   i_mid = i(s) + a * (W/2 - s) + (a + b) * max(0, s - W)

where a = (Vin - Vout) / L is the rise while the stage is on and
b = Vout / L the fall after the off edge, so a + b = Vin / L. The last term
is only nonzero for a request that waited in the pending set past the off
edge. A pulse without a planned end (the second case above) is not
corrected.

``I_SLOPE`` holds 1/L as the rise in one tick for 31.25 uV (one trimmed V
LSB) across the inductor, in 2^-24 trimmed current LSB::

   I_SLOPE = 2^24 * 15.625 ns * 31.25 uV / (L * I_lsb)

with I_lsb the trimmed current LSB in amperes (1/16 of an I-ADC code at the
board's scale). For 150 nH and 0.125 A per code it is 6991. An ``I_SLOPE`` of
0, the reset value, leaves every sample as taken. The field is copied with
``i_offset`` and ``i_gain``.

All times below are in 2^-12 tick unless stated. The arithmetic is:

* Tap delay t_tap = floor(2^24 / ``cal_sense_scale``) in 2^-14 tick, or 4095
  for a scale of 4096 or less (4 taps per tick). It is recomputed one bit
  per clock whenever ``cal_sense_scale`` changes and holds from the 13th
  clock after the clock in which the change is seen, or from the next clock
  for a scale of 4096 or less. A change during the division starts it
  again. It is 4095 after reset.
* Off-edge fraction of a Mod pulse and the delay of its on edge, from
  ``dpwm_sense_active`` and the inputs in the clock of
  ``dpwm_sense_on_edge``: f = (``code`` * t_tap + 2) >> 2 and
  g = (``late`` ? 31 * t_tap + 2 : 0) >> 2, so that W + f is the off edge
  and (W + f + g) / 2 the midpoint, both counted from the coarse on edge.
* s is the number of clocks from the on decision (clock c above) to the
  decision clock of the request (the clock before ``iadc_req``), at most 511.
  For a request that did not wait, s = m.
* early = (W - 2 s) * 4096 + f + g, limited to -65536 to 65535, and
  late = (s - W) * 4096 - f, limited to 0 to 65535. Both are 0 for a pulse
  without a planned end.
* Slopes in 2^-8 current LSB per tick, limited to 2^18 - 1: a = (max(0,
  ``sense_vin`` * 128 - v) * ``I_SLOPE``) >> 16 and a + b = (``sense_vin`` *
  128 * ``I_SLOPE``) >> 16. The slopes in force in clock t use
  ``sense_vin`` of clock t - 2 and, as v, the ``volt`` of the latest token
  with ``sample_ok`` before clock t - 2 (0 if negative, 0 after reset).
* In the clock after the decision clock the correction of the request is
  c = ((a * early) >>> 7) + (((a + b) * late) >> 6) + 2^13, in 2^-14 current
  LSB with the rounding of the trim, with the slopes of that clock. The phase
  keeps c from the second clock after that.
* A result is corrected with the c that its phase keeps in the clock after
  its strobe, so a strobe in the clock after its request already takes the
  c of that request. A c written in the strobe clock is passed straight to
  the trim.
* The trimmed current is ((adc << 4) - i_offset) * i_gain + c, shifted right
  by 14 and saturated, where the uncorrected trim adds 2^13.

Each phase keeps only the correction of its latest request, so the result of
a request must come back before the next request of the same phase, which is
at least one subcycle later.

The error left after the correction of a request that did not wait is at
most::

   half an I-ADC code + 0.5 tick * |a - a_true| + 0.01 tick * a_true

where a_true is the actual slope of the inductor current. The second term covers the error of the
programmed inductance and of the sensed Vin and Vout, the third the placement
of the edges (the rounding of the tap delay and the calibration error of
the scale). At 12 V, 0.8 V, 150 nH programmed against
plant inductances within 10% of it and 0.125 A per code this is
0.0625 + 0.065 + 0.013 = 0.14 A per phase, and the total current is within N
times that. ``test-top_midpoint`` checks every pulse against the plant's
current at the pulse midpoint at the stage (0.108 A worst at N = 1, 4 and 8,
P = 64 and 256).

``sense_total_current`` is the sum of ``sense_phase_current[n]`` over n below
``tb_count``, three clocks after the last change. ``sense_current_update`` is
high for one clock when the total changes.

Light-load average
------------------

``wv_sense_light`` rebuilds the average current of phase 0 in
discontinuous conduction, once per pulse, at the next on edge. It takes the
trimmed sample of phase 0 without the midpoint correction, because its own
scaling below moves the sample to the midpoint of a ramp that starts at
zero. The
arithmetic is in the microarchitecture notes (Light-load current). The
sample of phase 0 lies m ticks after its on edge (above), up to half a tick
off the midpoint, so it is first scaled by t_on / (2 m) to the midpoint of a
ramp that starts at zero, then multiplied by the conduction ratio
t_on * Vin / (Vout * T). The two divisions run side by side in restoring
dividers, and ``sense_light_update`` is high 19 clocks after the clock of
the on edge of phase 0. The DPWM registers ``dpwm_sense_on_edge``, so that
is 18 clocks after the clock in which it is high. While
the phase manager reports diode emulation at N = 1, the average replaces the
midpoint sum on ``sense_total_current`` and ``sense_current_update``.

The select between the two is a register of ``phase_sense_diode`` and
``tb_light_count``, so it follows the mode one clock late. In the first clock
of diode emulation the outputs still carry the midpoint sum and its strobe,
and in the first clock after it ends they still carry the average. The diode
flag is a decode in the phase manager, and without the register it would
pass through this unit to the consumers of the total.

Slow channel
------------

The slow channel runs whenever the unit is out of reset, because Vin is
needed before switching starts. It issues one request at a time on ``sadc_req``
and alternates the channel (Vin first). The next request follows two clocks
after the strobe, or 65 clocks after the previous request when no strobe
comes. A strobe with
``sadc_valid`` high and ``sadc_channel`` equal to the requested channel adds
its data to that channel's sum. Any other strobe is dropped. After
2^``slow_avg_log2`` samples of a channel, ``sense_vin`` or ``sense_temp``
takes the sum shifted right by ``slow_avg_log2`` and the sum restarts. Both
sums also restart, dropping that clock's sample, when the copied
``slow_avg_log2`` changes, so no average mixes two sample counts. Both
outputs are zero until their first average.

Counters
--------

All counters are 16 bits, saturate at 65535 and are cleared only by reset.

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - sense_v_unblanked
     - V requests issued on a blanked tick
   * - sense_v_unexpected
     - V strobes with no request outstanding
   * - sense_v_missed
     - V tokens with ``sample_ok`` = 0
   * - sense_i_unblanked
     - I requests issued on a blanked tick

Checks
------

The checker ``wv_sense_chk`` is bound to every ``wv_sense`` and asserts:

* ``vadc_req`` only after a clock with ``run`` high, never within 4 clocks
  of the previous request, and no sooner after it than D_min with the
  exceptions of Request spacing. The checker keeps its own pairing to see
  whether the previous request closed 4 clocks before, takes the lead raise
  from the leads of the two requests, and works out the hold of the previous
  request from its tag, its lead and the timebase.
* At most two requests between issue and token (one outstanding, one in the
  hold), and the hold never overruns.
* Pairing as above, with the checker's own copy of ``v_latency`` and
  ``v_timeout`` and the lead of each request: a token in every clock where a request closes and the
  previous token is 4 clocks back, and a wait only after a strobe less than
  ``v_latency`` clocks after its request, a request less than
  ``v_timeout`` + 4 clocks after the previous one, or a token that waited
  itself. The last check starts at the second request issued under new
  values. No token waits more than one clock.
* Every request tag has N in 1 to 8, bank N - 1, a subcycle below N and the
  length of that subcycle on the grid floor(j*P/N).
* The correction that the trim stage holds in the clock after a valid
  strobe equals the one its phase keeps in that clock, so a correction
  written in the strobe clock is passed straight through.
* Tokens at least 4 clocks apart, ``volt`` zero on a missed token, and while
  ``run`` stays high each token for the subcycle after the previous one, with
  N changing only on a marked token.
* ``sense_tb_apply_arm`` one clock long with a count in 1 to 8.
* No current request falls due while the same phase still waits, none waits
  8 clocks or more, and ``iadc_req`` only after a clock with ``run`` high.
* A current request falls due only for a phase with an on edge that has no
  request yet, and every on edge gets its request by the phase's next on
  edge.

Tests
-----

The unit testbench (``dv/unit/sense``) drives the front end with its own
timebase and DPWM stand-ins and ADC models. Trimmed values and the
light-load average are checked against the C reference model
(``wvm_vtrim_*``, ``wvm_itrim``, ``wvm_itrim_corrected``, ``wvm_icorrect``
and ``wvm_light_average``). Request
timing, tags, pairing, blanking, current requests and slow averages are
checked against an independent reference in the testbench written from this
note. Every test runs with random initial state and a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - sense_sched
     - N = 1, 2, 3, 5, 8 at P = 64, 100, 256, leads inside a subcycle, past
       several subcycles and past the period, all ripple step settings
   * - sense_blank
     - Mod edges on and around the nominal instants, stacked edges that reach
       the advance limit (N = 8, P = 64), dense edges in short subcycles
       with off ticks from 0 to S, and subcycle starts alone at every
       position of an 8-tick subcycle. Plans carry random late bits.
   * - sense_faults
     - missing, invalid, late, doubled and unexpected strobes, early close
       with a 2-clock latency and ``v_latency`` of 6 or 2 (hold), ``v_latency``
       above the ADC latency and at 0 and 7, miss limits and a dead ADC, and
       late strobes at N = 8, P = 64, M = 8 and 2 with ``v_latency`` and the
       ADC latency at 6, where closes are held off. A close may be held off
       only after a time-out age that ``v_latency`` kept above D_bound - 2.
   * - sense_latency
     - ADC latencies 1 to 6 with ``v_latency`` equal to it, missed, late and
       invalid strobes at N = 8 and P = 64 with every ripple step setting and
       at random N and P, ``v_timeout`` at the bound of the interface notes:
       no token may wait
   * - sense_ripple
     - a sawtooth ripple at N = 1, 2, 4, 8 with learning, which the learned
       table must remove, and with learning frozen. Every start begins with
       an empty table, and no trimmed sample may leave the range of the
       untrimmed ripple while the table learns.
   * - sense_current
     - midpoint requests for newest and chained pulses at every N and P, the
       3.7-tick pulse at P = 64, 2-tick pulses at 8 to 16 taps per tick,
       requests that collide, invalid results, and every request that did
       not wait sampled within half a tick of the midpoint at the pin, tap
       codes included, where f + g is below two ticks. Mod plans carry random
       late bits and tap codes, and about one in twelve ends at tick 0 and
       as many at S where N is 2 or more, with random ``I_SLOPE`` and scales (some at or
       below 4 taps per tick). Every current is compared with
       ``wvm_itrim_corrected`` and ``wvm_icorrect``. Results come three
       clocks after their request, and one and two clocks after it at
       N = 8, P = 64 and N = 2, P = 100. The test fails unless more than 50
       corrections of pulses with a late on edge, more than 20 off ticks
       of 0 and of S, more than 20 requests with h = 1 at an even width for
       late and for on-time on edges, and more than 5 of them at a width of
       2 occur.
   * - sense_current_edges
     - on edges that the plans do not show, at N = 1, 3, 4 and 8 and P = 64
       and 128: subcycle starts where the stage takes no plan (the pending
       plan stays), planned on edges passed over or delayed by 1 to 3 ticks,
       and force-on edges between starts for phases that rested a period,
       with the random plans of sense_current and half the runs at 4 to 16
       taps per tick. Every request must follow a real on edge at its
       midpoint, with the correction of ``wvm_icorrect`` for the remaining
       width, and the test fails unless more than 25 corrections of late
       pulses and more than 20 requests with h = 1 at an even width for late
       and for on-time on edges occur.
   * - sense_current_forced
     - forced pulses at N = 1, 4 and 8 and P = 64, 100 and 256, from 3 ticks
       to P - ``min_off``, just over it, P to 2P, 2P to 4P and 512 to 4095
       ticks, from a slot start or between starts, each marked shaped and
       followed by ordinary pulses with On plans. Every request must come at
       half the latest on-time that is unshaped and at most P - ``min_off``,
       and the test fails unless every length class and more than 100
       pulses after a forced one occur.
   * - sense_light
     - light-load averages of phase 0 at N = 1: fixed pulses at P = 256 with
       and without the diode drop, with a late on edge and a tap code, late
       pulses of a quarter tick and of zero on-time (off tick 0), in
       continuous conduction, and after gaps of 15 and 18 periods (the second
       past 4095 ticks), then random Off, On and Mod plans (off ticks from 0,
       random late bits and tap codes), trims, Vin, V and drops at random P,
       every second run at 8 to 16 taps per tick. Each update must come 19
       clocks after its on edge, or within 20 clocks for a continuous or On
       pulse, and in diode emulation the total current must follow the
       average. The test fails unless more than 50 averages of late pulses,
       one of zero on-time, and more than 10 with h = 1 at an even off tick
       for late and for on-time on edges are compared.
   * - sense_slow
     - slow-channel averages over 1 to 8 samples with missing, invalid and
       wrong-channel strobes
   * - sense_apply
     - N changes by apply while running, with deferred arms (lead 120 at
       P = 100) and immediate arms, and an apply while stopped
   * - sense_apply_steps
     - applies that lower ``ripple_steps`` from 3 to 2 and to 1 at N = 8,
       P = 128 and at N = 4, P = 64, with ``v_latency`` 6, ``v_timeout`` 7
       and a lead of 31. The marked request gets no strobe, or one in the
       second clock after its time-out. It must close at the age 11 of the
       old M, one clock before the next request at M = 4, or at that
       request when it comes first at M = 2, and the late strobe must be
       dropped and counted in ``sense_v_unexpected``. The test fails unless
       every such apply reaches its case.
   * - sense_lead_raise
     - applies that raise ``v_lead`` while switching and lower it again:
       first N = 8, P = 64, M = 1, ADC latency 5 and 19 to 24, then every
       raise from the lowest lead to the highest the notes allow at N = 8
       and 4, P = 64, M = 1, 2 and 8 and ADC latencies 1, 2 and 5, with half
       the requests faulty. Every time-out that is not held off must close
       13 ticks or more before its subcycle start, and the test fails unless
       held requests, shorter spacings after them and their time-outs occur.
   * - sense_lead_raise_latency
     - the same raises with a fault-free ADC at every latency from 1 to 6,
       ``v_latency`` equal to it and ``v_miss_limit`` 2 after each raise,
       every case from reset: first N = 8, P = 64, M = 1 and 19 to 30, and
       N = 6, P = 256 and 33 to 84 and 23 to 82 at latency 6, then every
       raise from 13 + L to the highest lead the notes allow at N = 8,
       P = 64 with every M, and raises in steps at N = 4, P = 64 and N = 6,
       P = 256. No sample may be lost and no strobe ignored. Requests must
       be H or more apart, with leads from 13 + L to 11 + L + 2 * S, one
       token must come per subcycle, and each token must start at most one
       clock after its strobe and write its plan before its subcycle starts.
   * - sense_reset
     - reset in the middle of traffic, with faults and learning on
   * - sense_timebase
     - the apply test again, with the timebase RTL checked against the
       testbench timebase in every clock
