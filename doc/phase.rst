Phase manager and light load
============================

The phase manager (``wv_phase``) chooses the active phase count N from the
filtered total current, restarts the grid with every populated phase on an
undershoot, and runs the single remaining phase in diode emulation at light
load. It never touches a token. Every N it chooses reaches the loop in the
token's tag and in the timebase at a period boundary, exactly as an N from
the PHASE register does, so the compensator, comb, distributor and DPWM see
one N per subcycle and change it on the first token of the new grid.

Its registers sit in window 0x600 (``wv_regs_phase``). They are direct, not
staged, because the manager acts only at period boundaries and everything
it decides reaches the loop through the tag.

N selection
-----------

We filter the total current once per switching period and compare the
result with an add and a shed threshold for the N in force. The gap between
the add threshold of N and the shed threshold of N + 1 is the hysteresis, and
software must keep ``ADD[N-1]`` above ``SHED[N]``. A decision needs the same
comparison to hold at ``DWELL`` consecutive period starts, and it moves N by
one.

At every ``tb_period_start`` while switching, with ``i`` the total current
(``sense_total_current``, 1/16 I-ADC LSB) of the clock before and ``s`` the
``FILTER_SHIFT`` field::

   f     = f + (((i << 12) - f) >>> s)          f is 31 bits signed
   level = f >>> 12                             19 bits signed

``f`` is zero after reset and while switching is stopped. The current is
registered on its way in, because its select in the sense unit follows the
diode-emulation output of this unit, and that loop and the filter add do not
fit one clock together. On the clock after
the update, with N the count in force (``tb_count``), ``hi`` the legal
POPULATED value and ``lo = min(max(MIN_COUNT, 1), hi)``::

   up   = level > ADD[N-1]  and N < hi
   down = level < SHED[N-1] and N > lo

A counter of consecutive period starts counts ``up`` (or ``down``) and
clears when neither holds, when the direction changes and when N in force
changes. When it reaches ``max(DWELL, 1)`` the target becomes N + 1 (or
N - 1) and the counter clears. While the target differs from N in force, no
comparison is made. A target outside ``lo`` to ``hi`` is moved inside at the
next period start without waiting for the dwell. That clamp takes precedence
over a decision due in the same clock, which is then not taken or counted, so
a ``MIN_COUNT`` raised above N while an add completes moves N straight to
``lo``.

Decisions are taken only while automatic shedding is on (``PH_CTRL.AUTO``),
the regulator is switching, soft start has ended and the transient path is
not forcing the phases on. While AUTO is on and
switching is stopped, the target follows the legal COUNT field of PHASE,
clamped to ``lo`` and ``hi``, so COUNT is the starting N. While AUTO is on,
an apply carries the target, not COUNT. While AUTO is off, the target follows
N in force, and N is set by COUNT and an apply as before. Turning AUTO off
leaves N where it is until software applies a COUNT.

The N change
------------

The target reaches the loop through the V scheduler. At the end of every
period it compares the target with the N of its latest scheduled subcycle.
When they differ and no apply takes that boundary, it marks the subcycle-0
request of the next period as an N change. That token carries the new N and
bank in its tag but no apply mark, so no staging register is copied. The
timebase switches N at the period boundary that request belongs to, which
is at least one sample lead away. ``tb_apply_done`` does not pulse and
``STATUS.APPLY_PENDING`` is not touched. An apply and an N change never share
a boundary, because a pending apply takes the boundary first and carries the
target itself.

What happens at the boundary is the same as for an apply of COUNT:

* The phases keep their firing order. The distributor's chain rule decides
  which phases continue (see the distributor notes, N change), and the
  residue carries over unchanged.
* Subcycle j of the new grid starts at tick ``floor(j*P/N)``, so the
  active phases realign to 360/N degrees. No phase gets an extra edge,
  because a phase that is on continues in its new position and every other
  phase fires only as the newest of its own slot.
* A shed phase is Tri from the first plan of the new N. It finishes its
  present period low and is tri-stated at the tick where its next slot
  would have begun, P ticks after its latest on edge.
* An added phase enters Tri and leaves tri-state at its first on edge.
* The coefficient bank follows the tag's N. The compensator rewrites its
  integrator on the first token of the new bank, the comb refills its
  history with its last output, and the ripple table restarts.

Immediate add on undershoot
---------------------------

An undershoot does not wait for a boundary. On the one-clock pulse
``nlt_phase_undershoot`` from the transient path, while switching,
``PH_CTRL.UNDERSHOOT_ADD`` set and N in force below the POPULATED value in
force, the manager raises ``phase_restart`` for one clock on the next edge.
In that clock:

* The timebase restarts the grid. Its tick and subcycle index return to zero
  with a period start, and N in force becomes the POPULATED value. The
  target follows.
* The V scheduler drops every scheduled subcycle and every mark it has not
  yet handed to the timebase, and toggles the epoch bit of the tag. It locks
  to the new grid at the restart's own period start, so its first request
  is one lead before subcycle 0 of the second period of the new grid. That
  is the first unforced subcycle. The subcycles before it have no plan and
  take the transient path's forced pattern, and without one every phase is
  Off in them.
* A token requested before the restart is still planned, but its plan never
  reaches the output stage, which takes only plans whose epoch is the
  present one. The output stage also drops its pending plans at the
  restart. Such a token therefore gives no pending edge write.
* The first token of the new epoch restarts the distributor (its
  ``restart`` input, raised when that token enters the comb), so it is
  planned from a cleared machine with r = 0 and fp = 0, and the comb adds
  no residue of the old grid to it. Its subcycle is 0, so fp = 0 names its
  slot.
* The output stage keeps the two-edge rule. After a restart a phase passes
  over every slot that starts less than P ticks after its latest on edge.
  Because the first planned slot of phase j lies P + floor(j*P/N) ticks
  after the restart, this only matters for edges the transient path adds.
  A shed phase leaves tri-state at its first on edge.
* An apply armed in the timebase takes effect at the restart, with the
  restart's N. An apply whose mark had not reached the timebase is marked
  again on the new grid. An N change on its way is dropped.

The target becomes the POPULATED value in the restart clock, and the dwell
counter starts again.

A restart, like a decision of the manager, changes N without software. The
bound on ``v_lead`` in the sense notes (a plan must not arrive before the
subcycle two ahead of its own has started) must therefore hold at
N = POPULATED whenever ``UNDERSHOOT_ADD`` or ``AUTO`` is set. At P = 64 and
eight populated phases that is a lead of 30 ticks at most with an ADC
latency of 3, less the largest blanking advance. A longer lead is legal at
N = 2 but overfills the DPWM pending queue once the restart has made N = 8. The restart sets ``IRQ_STATUS.PH_COUNT`` and counts in
``PH_RESTARTS``.

Light load
----------

Diode emulation is on while ``PH_CTRL.DIODE`` is set and either soft start
is running (at any N, so a pre-biased output is never pulled down) or N in
force is 1 and the filtered level is low. It is decided at every period
start, from the level of the previous update and the N in force from that
start:

* enter when N is 1 and ``level < DIODE_ENTER`` at ``DWELL`` consecutive
  period starts;
* leave at the first period start with ``level > DIODE_EXIT``, at the
  period start after one whose token planned an on-time that delivers more
  than ``DIODE_EXIT`` (Entry and exit, below), or at once when N is above 1.

A ``DWELL`` of 0 acts as 1, so entry then comes at the first period start
that sees the level below ``DIODE_ENTER``. ``DIODE_EXIT`` above
``DIODE_ENTER`` is the hysteresis. The entry dwell keeps a short dip in the
load from changing the mode, because a mode change is itself a load step
for the loop. An N change or a restart to N above 1 ends diode emulation at
the boundary where it takes effect.

The diode-emulation decision reads ``DIODE_ENTER``, ``DIODE_EXIT`` and
``DWELL`` as they stood one clock before. For one clock after
``PH_DIODE_LEVEL`` or ``PH_TIMING`` changes, a period start and
``phase_comp_light`` therefore still use the old values. The copies keep
the register port out of the path to ``phase_comp_light``, which the
compensator reads in logic. N selection reads ``DWELL`` without the delay.

Exit takes no dwell. A load step out of diode emulation makes the
light-load bank raise the on-time past the boundary of continuous
conduction, and on that plant the bank's gain makes the loop oscillate. With
a dwell on exit the oscillation lasted the whole dwell, and a level that
swung back below ``DIODE_EXIT`` started the count again. The filtered level
also trails the step by several periods, so the on-time exit, which follows
the loop's own command, usually comes first.

While diode emulation is on, a phase drives low at its off edge as usual,
with its fine code, and is tri-stated on the next tick. It leaves tri-state
at its next on edge, which still waits for the minimum off time.

Pulse skipping needs no mode of its own. A newest pulse shorter than the
minimum on time is not emitted, its on-time stays in the residue, and slot
ownership rotates, so at any N every phase takes its turn.

Light-load loop
~~~~~~~~~~~~~~~

In diode emulation the inductor current starts from zero in every period,
so the on-time sets the charge of one pulse rather than a duty cycle. With a
freewheel drop Vd the pulse delivers the average current::

   I = t_on^2 * (Vin - Vout) * (Vin + Vd) / (2 * L * T * (Vout + Vd))

The gain from on-time to current, 2 I / t_on, grows with the square root of
the load, and the inductor is no longer a state of the plant. Current
falls with Vout at 0.76 S per ampere of load (at 12 V, 0.8 V and Vd of
0.7 V), which with 2 mF puts a single pole near 60 Hz, far below the loop.
The ESR zero (0.4 us) lies above the sample rate. For the loop the plant is
therefore an integrator with one sample of delay, with ``a`` the change of
the V sample in ADC LSB for one fine LSB of u held for one period::

   y[k+1] = y[k] + a * u[k]        a = (2 I / t_on) * t_fine * T / (C * 0.5 mV)

The compensator takes a bank of its own while diode emulation is on
(``PH_LIGHT_KP`` to ``PH_LIGHT_INT_MAX``, laid out as a compensator bank and
direct). The arithmetic is that of the compensator notes in the
microarchitecture, with this bank in place of the tag's. With ``kp = a * Kp``
and ``ki = a * Ki`` in fine LSB per ADC LSB, the closed loop has the
characteristic polynomial ``z^2 + (kp + ki - 2) z + (1 - kp)``.

We took the plant of the tests (150 nH, 2 mF with 0.2 mOhm ESR, a 0.7 V body
diode, 12 V in, 0.8 V out) and set ``kp = 1`` and ``ki = 0.1`` at its
largest gain, 5 A at P = 256, where the poles are 0.90 and 0. That gives
Kp = 206 and Ki = 20.6, which are the reset values with a post-shift of 8.
Across the range of diode emulation the poles stay inside a radius of 0.92:

.. list-table::
   :header-rows: 1

   * - P
     - load
     - a
     - kp
     - poles
   * - 64
     - 0.5 A
     - 7.7e-4
     - 0.16
     - 0.913 +- 0.091j
   * - 64
     - 1 A
     - 1.09e-3
     - 0.22
     - 0.877 +- 0.085j
   * - 64
     - 3 A
     - 1.88e-3
     - 0.39
     - 0.868, 0.706
   * - 256
     - 1 A
     - 2.17e-3
     - 0.45
     - 0.880, 0.629
   * - 256
     - 5 A
     - 4.85e-3
     - 1.00
     - 0.900, 0
   * - 256
     - 7.46 A
     - 5.93e-3
     - 1.22
     - 0.902, -0.245

The last row is ``DIODE_EXIT`` at P = 256 (Thresholds, below), the highest
load the bank is left to run at that period.

The table is for the reset Kp and Ki at every P, and one bank serves every
P: ``PH_LIGHT_KP`` 52736, ``PH_LIGHT_KI`` 5274, ``PH_LIGHT_KD`` 39552, a
shift of 8 and limits of 0 and 131071. All but Kd are the reset values, and
Kd resets to zero (Reset values, below). Scaling Kp and Ki by
sqrt(256 / P), which keeps the poles of P = 256, does not work at P = 64,
because there the on-time for 1 A (about 1840 fine LSB) lies just above the
minimum on time of 3 ticks (1536 fine LSB), below which a pulse is skipped
and the next one carries its residue, so the charge per period jumps by a
factor of two across it. The scaled bank (105472 and 10548) moved u by 412
fine LSB per LSB of error, u hopped across that jump and past the exit
on-time, and the loop left and entered diode emulation during the steady
state. Kd, three quarters of Kp, has no part in the model above, but in the
simulated loop it makes the 1 to 8 A exit step shallower at both periods.
Without it that step at P = 64 came out close to the same step in continuous
conduction, and deeper at some plant draws. The suite measures the bank
at P = 64 and 256 only, and P = 100 and 128 take the same bank. The
integrator limits of the bank reset to 0 and 131071 (a whole period at
P = 256), and the output clamp of the token's period applies as always.

The settled band of the compensator applies here too, but a quiet token of
this bank keeps P, at 1/32 of its gain and on the error filtered over about
8 tokens, and I at 1/512 (microarchitecture notes, Compensator). The reason
is the plant. With P out, the integrator alone acts on an integrator, and
that pair rings slowly. In diode emulation one fine LSB of u also moves the
output by more than one ADC LSB at 1 A (about 1.4 LSB at P = 256 and 2.9
LSB at P = 64), so u cannot rest on one value and the mean output depends
on how u alternates between neighbouring values. The settled P damps that
motion, and the filter keeps code flicker from reaching u. The settled P
moves u by Kp / 32 fine LSB per LSB of filtered error, which is 6.4 with
the bank above. At P = 64 and 1 A the loop can settle on either side of the
minimum on time, with u near 1850 and a pulse in every period or with u near
1310 and every second pulse skipped, and both deliver the load. In
``test-top_phase_light_loop`` at 1 A the mean output is within 0.08 mV of
the reference at P = 256 and 0.07 mV at P = 64, with u constant at
P = 256 and at 1306 or 1307 at P = 64, the skipping side.

DC accuracy in diode emulation needs ripple learning. The output ripple at
1 A is about 0.5 mV at P = 64 and 2 mV at P = 256, and without the ripple
table the loop holds the sample instant, which lies 20 ticks before the
next pulse near the bottom of the ripple.

Thresholds
~~~~~~~~~~

Both levels are set from the boundary of continuous conduction, the average
current at which the inductor current ripple just reaches zero at the end
of the period::

   I_bound = (Vin - Vout) * D * T / (2 * L)        D = Vout / Vin,  T = P / 64 MHz

Below the boundary a stage in continuous conduction carries reverse current
for part of every period, and that is the loss diode emulation removes.
Above it, a stage that freewheels through its low-side FET (Vd = 0) stays in
continuous conduction even in diode emulation. The plant is then the LC
filter again, and the light-load bank, which is set for the integrator plant
of discontinuous conduction, must not run it.
A body diode keeps the current discontinuous up to
Vin (Vout + Vd) / (Vout (Vin + Vd)) times the boundary (1.77 at 12 V, 0.8 V
and 0.7 V), so the boundary at Vd = 0 is the lower one and we use it for
every stage.

In register units, with ``I_lsb`` the amperes per I-ADC code
(sense notes), the boundary is ``B = I_bound * 16 / I_lsb`` and::

   DIODE_ENTER = floor(B / 2)
   DIODE_EXIT  = floor(3 * B / 4)

``DIODE_EXIT`` sits a quarter below the boundary because the light-load
average may read 10% low (Light-load current, below) and the filtered level
trails a rising load by several periods. The gap of B / 4 between the two
levels is the hysteresis. It is more than twice the reading error, so the
change of current estimate at entry and exit never carries the level across
the other threshold.

For 12 V in, 0.8 V out, 150 nH and 0.125 A per code, B = 4.978 * P:

.. list-table::
   :header-rows: 1

   * - P
     - I_bound
     - B
     - DIODE_ENTER
     - DIODE_EXIT
   * - 64
     - 2.49 A
     - 318.6
     - 159 (1.24 A)
     - 238 (1.86 A)
   * - 100
     - 3.89 A
     - 497.8
     - 248 (1.94 A)
     - 373 (2.91 A)
   * - 128
     - 4.98 A
     - 637.2
     - 318 (2.48 A)
     - 477 (3.73 A)
   * - 256
     - 9.96 A
     - 1274.3
     - 637 (4.98 A)
     - 955 (7.46 A)

The reset values are the row of the reset period, P = 64. Both levels grow
with P and L and fall with the current scale, so software sets them again
whenever it changes one of these. Every test that turns diode emulation on
takes the row of its own P.

Entry and exit
~~~~~~~~~~~~~~

Entering diode emulation with the on-time of continuous conduction would
deliver several times the load current (5.7 A at 1 A and P = 256), and that
is what made the loop ring after entry. The compensator therefore hands over
in the way of a bank switch, but to a different on-time. On the first token
of diode emulation it rewrites the integrator so that u equals the entry
on-time::

   u_entry = sqrt(max(level, 0) * P * PH_LIGHT_GAIN / 16)      rounded down

which is the on-time that delivers the filtered current ``level`` in diode
emulation. From the formula above::

   PH_LIGHT_GAIN = 16 * 2 L (Vout + Vd) / ((Vin - Vout) (Vin + Vd)) / (128 * 64 MHz * t_fine^2)

with t_fine = 1/512 tick, 6635 for the plant of the tests (the reset value).
A stage that freewheels through its low-side FET has Vd = 0 and needs 3744
at the same point. The manager computes the root once per period, starting
on the clock after the filter update, with two products and one bit of the
root per clock, so ``PH_LIGHT_ONTIME`` holds the new value 22 clocks after
the period start. The result saturates at 2^18 - 1.

The same formula gives the exit on-time, the on-time that delivers
``DIODE_EXIT``. The manager compares squares, so it needs no second root::

   u^2 > (DIODE_EXIT * P * PH_LIGHT_GAIN) >> 4

It squares the u of the latest token (``comp_phase_ontime``) in every clock
and takes the comparison at each period start at N = 1 outside soft start.
At that clock the latest token is the one that planned the starting period.
A comparison that passed ends diode emulation at the next period start, so
the light-load bank plans at most one more period after the token that
passed. The comparison is taken from registered products and changes only
at period starts, so ``phase_comp_light`` still holds still between them.
The radicand follows ``DIODE_EXIT``, ``PH_LIGHT_GAIN`` and P two clocks
after a write.

On the first token after diode emulation the integrator is set to the
on-time of continuous conduction for the present reference and Vin, and P
and D act on the present error at once. The manager computes that on-time
once per period, off the loop path, with the division of the soft-start
preset (reference notes, Soft start)::

   u_resume = floor(R * P * 4 / vin)      saturated to 2^18 - 1, zero for vin = 0

``R`` is the reference (``ref_comp_reference``, 1/16 ADC LSB), ``vin`` the
averaged Vin code (4 mV) and ``P`` the period in ticks, all three taken on
the clock after a period start while switching, the clock that also takes
the level comparisons. The dividend is formed on that clock, the division
runs one quotient bit per clock over 27 clocks, and ``phase_comp_resume``
holds the new value from the 29th clock after the period start. When a restart
brings the next period start early, its following clock starts the
division again and the old value stays, unless that clock is the 28th after
the first period start, the division's last, where the result still lands. The value is zero after reset and is kept while switching is
stopped. The compensator
takes ``phase_comp_resume`` with each token on the clock the token enters,
as it takes ``phase_comp_entry``, and uses it only on the first token after
diode emulation, clamped to the integrator limits of that token's bank.

The on-time therefore fits the present reference and Vin, whatever came
before entry and whatever a DVID ramp or a change of Vin did during diode
emulation. The u before entry does not. When soft start runs in diode
emulation and the mode never leaves, that u is the on-time with which soft
start held the output in discontinuous conduction, well below the on-time
of continuous conduction, and an exit resumed from it delivered too little
charge for periods after a load step. The ideal duty leaves out the
resistive drop, which at 8 A and 0.5 mOhm is 0.5% of the on-time, and the
integrator takes that up.

The resume is not a bumpless switch. After a load step the error and its
difference are large at the exit, and solving for the integrator that keeps
u would write the D term into the integrator, where Ki needs tens of
periods to remove it, and the output would go on rising for that long after
the exit. A preset clears the light-load state, so soft start never leaves
diode emulation through this path.

``test-top_phase_light_loop`` compares each step in diode emulation with
the same step with diode emulation off, on the same plant, at N = 1 with
ripple learning at its reset value and the bank above. The entry step
starts from 4 A at P = 64 and from the boundary current of 9.96 A at
P = 256, because 4 A lies below ``DIODE_ENTER`` there.

.. list-table::
   :header-rows: 1

   * - P
     - step
     - diode emulation
     - off
   * - 64
     - 4 to 1 A (entry)
     - 5.9893 mV
     - 5.9893 mV
   * - 64
     - 1 to 8 A (exit)
     - 12.97 mV
     - 13.48 mV
   * - 256
     - 9.96 to 1 A (entry)
     - 35.6619 mV
     - 35.5676 mV
   * - 256
     - 1 to 8 A (exit)
     - 13.31 mV
     - 32.33 mV

The figures at P = 64 move with the clock on which a run starts. With
each run started one register write later, the diode-emulation run gave
5.73 mV on entry and 7.46 mV on exit, and the run with diode emulation off
gave the same figures as above.

The entry at P = 256 misses by 0.094 mV. Its peak comes before the entry
and does not move with the light-load bank. The two runs differ there only
in their soft start, which the run with diode emulation holds in diode
emulation, and Vout before the step already lies 0.1 mV apart.

The compensator must know the mode of the period each token plans. The
manager gives it ``phase_comp_light``, the value that the diode-emulation
state will take at the next period start, which the level and the dwell
count fix from the first clock after the previous period start. A token
entering the compensator at N = 1 plans the next period, so it sees exactly
the mode of its own period, as long as it enters after the first clock of
the period before its own. A ``V_LEAD`` of at most P at N = 1 guarantees
this. A token whose tag carries N above 1 always uses the bank of its N, and
an N change out of diode emulation resumes the integrator at ``u_resume``
in the same way. In continuous conduction u is the on-time of one phase in
its period at every N, so the same value serves.
During soft start the flag is low, so soft start runs on the bank of its N
whatever the diode-emulation state, and a light load met at its end is
handed over at the first token after it.
A write that clears ``PH_CTRL.DIODE`` ends diode emulation at the pins at
once, and the loop follows with the next token.

Light-load current
~~~~~~~~~~~~~~~~~~

In discontinuous conduction the midpoint current is half the peak, not the
average. The sense unit (``wv_sense_light``) rebuilds the average of phase 0
once per pulse, at its next on edge, from the current sampled near the
midpoint of the pulse, its planned on-time, Vin, Vout and the time T between
the two on edges. The sample lies up to half a tick off the midpoint, and it
is first scaled to the midpoint as a ramp from zero. The formula is given
under Bit-exact arithmetic in the microarchitecture notes. A stage that
freewheels through a body diode while it is tri-stated drops Vd on the
diode, so the current falls at (Vout + Vd) / L and the conduction ratio is
t_on * (Vin + Vd) / ((Vout + Vd) * T). ``PH_DIODE_DROP`` holds Vd in Vin
codes. Its reset value of 175 is the 0.7 V body diode of the stage in these
notes, and a stage whose diode emulation conducts through its low-side FET
needs zero. A drop of zero with a 0.7 V body diode makes the average read
high by Vin * (Vout + Vd) / (Vout * (Vin + Vd)), about 1.8 at 12 V and
0.8 V. The drop is used only for a pulse that started in
diode emulation. Outside it the low-side FET carries the freewheel current,
so a drop there would scale a continuous-conduction sample down (to 0.56 of
the average at 12 V, 0.8 V and 0.7 V).

Two serial dividers produce the result within 20 clocks of the on edge, far
off the loop path. If no on edge comes within 4095 ticks, the average is set to
zero.

While diode emulation is on at N = 1, the light-load average replaces the
midpoint sum as the total current, so the filter, the load line and the
CURRENT register all see it. We require it to be within 10% of the plant's
mean inductor current, or 32 (2 I-ADC LSB) in 1/16 I-ADC LSB, whichever is
larger. Both are averaged over the same 16 pulses in steady state, from an on
edge of phase 0 to the 16th after it, with each rebuilt value weighted by
its T.

Status and interrupts
---------------------

``PH_STATUS`` gives the N in force, the target and the diode-emulation
state. Four counters count adds, sheds, restarts and diode-emulation entries.
They stop at 65535 and are cleared only by rst_n. The manager sets two
interrupt bits:

* IRQ_STATUS bit 12 (``PH_COUNT``), one clock after N in force changes by a
  decision of the manager or after a restart;
* IRQ_STATUS bit 13 (``PH_DIODE``), when diode emulation is entered or left.

Reset values
------------

The light-load fields reset to one setting, for the stage of these notes
(150 nH per phase, 2 mF, 0.125 A per I-ADC code and a 0.7 V body diode) at
12 V in, 0.8 V out and the reset period P = 64:

.. list-table::
   :header-rows: 1

   * - field
     - reset
     - from
   * - ``DIODE_ENTER``, ``DIODE_EXIT``
     - 159, 238
     - the row of P = 64 (Thresholds)
   * - ``PH_DIODE_DROP``
     - 175
     - 0.7 V in Vin codes (Light-load current)
   * - ``PH_LIGHT_KP``, ``PH_LIGHT_KI``, ``PH_LIGHT_SHIFT``
     - 52736, 5274, 8
     - the bank of every P (Light-load loop)
   * - ``PH_LIGHT_KD``
     - 0
     - a safe value, see below
   * - ``PH_LIGHT_INT_MIN``, ``PH_LIGHT_INT_MAX``
     - 0, 131071
     - a whole period at P = 256 (Light-load loop)
   * - ``PH_LIGHT_GAIN``
     - 6635
     - Vd of 0.7 V (Entry and exit)

``PH_LIGHT_KD`` resets to zero rather than to the 39552 of the bank. Kd
makes the 1 to 8 A exit step shallower, but on a slow load ramp it drives a
token past the exit on-time long before the level reaches ``DIODE_EXIT``.
With Kd at 39552, a ramp from 1 A to 4.5 A over 64 periods at P = 256
leaves diode emulation at a filtered level of 468 against a ``DIODE_EXIT``
of 955, and back in continuous conduction the level reads 640 against a
``DIODE_ENTER`` of 637, so diode emulation does not return at 4.5 A. With
Kd at zero the same ramp stays in diode emulation
(``test-top_phase_light_current``), and the P = 64 steps of
``test-top_phase_light_reset`` meet their targets. Software that wants the
shallower exit step writes 39552 and accepts the early exit on a ramp.

The manager's copies of ``DIODE_ENTER``, ``DIODE_EXIT`` and ``DWELL`` reset
to the same values as the registers. Setting ``PH_CTRL.DIODE`` alone is
therefore enough for diode emulation at that point, and
``test-top_phase_light_reset`` runs it so, with ``DWELL`` and
``FILTER_SHIFT`` also at their reset values of 16 and 4. For another stage
or period, software sets the levels, the drop and the gain again from the
formulas above.

Every mode of the manager is off after reset, and the manager then leaves N
to the PHASE register:

* ``DIODE`` is off because the reset levels fit only the stage and period
  above. With levels above the boundary of continuous conduction, a stage
  that freewheels through its low-side FET would be run by the light-load
  bank in continuous conduction.
* ``AUTO`` is off because the add and shed thresholds depend on the current
  that each phase of the board is sized for. ``PH_ADDn`` resets to 0x3FFFF,
  which no level exceeds, so it never adds. ``PH_SHEDn`` resets to 0, so it
  sheds only at a negative filtered level.
* ``UNDERSHOOT_ADD`` is off because it acts only on undershoot events of the
  transient path, which are off after reset, and the ``V_LEAD`` bound at
  N = POPULATED (Immediate add on undershoot) must hold once it is on.

Tests
-----

The checker ``wv_phase_chk`` is bound to the manager. It checks that the
target stays between ``lo`` and ``hi``, moves by one per decision and only
after the dwell, that a restart is one clock after an undershoot pulse and
only with UNDERSHOOT_ADD set, that diode emulation is never on at N
above 1 outside soft start, that the diode-emulation state taken at a
period start is the one ``phase_comp_light`` gave in the clock before, and
that diode emulation ends at a period start that sees the level above
``DIODE_EXIT`` of the clock before or a passed on-time comparison. It also
checks that
``phase_comp_resume`` on the 29th clock after a period start equals
``u_resume`` of the reference, Vin and P taken on the clock after that
start. The checker ``wv_comp_chk`` checks that the first token after diode
emulation leaves the integrator at ``phase_comp_resume`` of its entry clock,
within the limits of its bank.

The unit test (``test-phase_random``) runs the manager against a cycle model
of these notes, including a ``MIN_COUNT`` raised above N in the clock an add
decision completes. It also steps the total current between full scale of either
sign at filter shifts 0, 1, 2 and 4, and expects the level to move toward the
new current every period without passing it and to settle within one LSB.
It compares ``phase_comp_light`` and the entry on-time with the model in
every clock, checks with a ``DWELL`` of 4 that exit comes at the first
period start above ``DIODE_EXIT`` and entry at the fourth below
``DIODE_ENTER``, expects an exit level and a ``DWELL`` written in the clock
of a period start to take effect at the next period start, and checks the
reset values, widths and access of the
light-load registers, with the reset values of ``PH_DIODE_LEVEL``
computed from the boundary formula. With ``DIODE_EXIT`` at 238 it holds u
at 2513 and 2514 on either side of the exit on-time, and expects diode
emulation to stay at 2513, to end at the third period start after u moved
to 2514, and not to end on an on-time seen during soft start. It drives the
reference and Vin to fixed values, among them a saturating quotient and a
Vin of zero, and expects ``phase_comp_resume`` to equal ``u_resume``
computed in the testbench from the formula above, from the 29th clock after
the next period start. The random traffic moves u
between 0 and 3000. The compensator's unit tests (``test-comp_random``
and its two other seeds) switch the light-load flag at random and expect u
to equal the entry on-time on the first light-load token, and the
integrator to equal the resume on-time given with the token, within the
bank's limits, on the first token after it. A directed case leaves diode
emulation after a soft-start preset with the resume on-time computed in the
testbench from ``u_resume`` at 12 V, 0.8 V and P = 64 and 256, where the
last u before entry is the preset. They also settle, creep and
leave the band in the light-load bank, so its quiet tokens are checked
against the model with a nonzero filtered error.

At the top level the immediate add is taken from real undershoot events,
with the transient path's undershoot threshold at 40 LSB and a load step
that pulls the output past it by the next V sample:

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - top_phase_restart
     - restarts at N = 2, P = 64 about 7 ticks after an on edge, at N = 1,
       P = 256 after the pulse, and at N = 4, P = 100: N as programmed
       before the load step, N = POPULATED after the restart, every phase
       fires, no residue error, ``PH_RESTARTS``, and the pin monitors
   * - top_phase_restart_sweep
     - restarts at N = 2, P = 64 with V leads of 20 to 30 ticks, landing 7 to
       17 ticks after phase 0's on edge, with the pin monitors
   * - top_phase_undershoot_n1
     - N = 1, P = 256, a load step just after the pulse: first on edge within
       4 ticks of the event
   * - top_phase_light_loop
     - N = 1 at P = 256 and 64 with a 0.7 V body diode: a step from 4 A to
       1 A that enters diode emulation, mean Vout and the spread of u at 1 A,
       and a step to 8 A that leaves it, each deviation against the same run
       with diode emulation off. The entry on-time against the model and the
       compensator's mode of every token against the pins, at every period
       start
   * - top_phase_light_reset
     - the same steps and checks at P = 64 on the reset values, with
       ``PH_CTRL`` the only register of the window written, the light-load
       average at 1 A against the plant, and the light-load fields read
       after reset against the setting above
