Protection
==========

Protection (``wv_prot``) watches the regulator's measurements and the
power-stage fault pins, stops switching when a fault is found, keeps the
output stage in a safe state until the fault is released, and records every
fault in a 16-entry log. It also drives the ``fault`` and ``alert_n`` pins
and sets ``IRQ_STATUS`` bits 23 to 16.

The unit sits beside the loop and adds no clock to it. It stops the loop the
way a cleared ``CTRL.ENABLE`` does. Its stop request gates the switching
enable, so the reference leaves soft start or regulation and the DPWM ends
every pulse at the earliest point its minimum on time allows. A restart after
a fault is an ordinary soft start into the present output.

Its registers are direct (in force on the clock after the write) and sit in
window 0x800 (``wv_regs_prot``). The log sits in window 0x900. Both are
listed in interface.rst.

Sources
-------

Every source has a fault kind, which is its bit in ``PROT_ENABLE``, its
field in ``PROT_ACTION`` and its code in the log. A source that is not
enabled never raises a fault or a warning.

.. list-table::
   :header-rows: 1
   :widths: 6 14 80

   * - kind
     - source
     - condition
   * - 0
     - phase overcurrent
     - The latest current sample of a phase below N exceeds
       ``PROT_OC_PHASE.FAULT`` while switching, and so did the
       ``PROT_OC_COUNT.SAMPLES`` - 1 samples of that phase before it.
   * - 1
     - total overcurrent
     - The total current exceeds ``PROT_OC_TOTAL.FAULT`` while switching.
   * - 2
     - OVP
     - A trimmed V sample exceeds the reference by more than
       ``PROT_VOLT.OVP``.
   * - 3
     - UVP
     - A trimmed V sample is more than ``PROT_VOLT.UVP`` below the
       reference, outside soft start and downward ramps.
   * - 4
     - OTP
     - The averaged temperature code exceeds ``PROT_TEMP.FAULT``, until it
       falls below ``PROT_TEMP.RELEASE``.
   * - 5
     - UVLO
     - The averaged Vin code is below ``PROT_UVLO.FALL``, until it exceeds
       ``PROT_UVLO.RISE``.
   * - 6
     - stage fault
     - A ``stage_fault_n`` pin is low for ``PROT_STAGE.DEGLITCH`` clocks in
       a row after its synchronizer.
   * - 7
     - sense fault
     - ``STATUS.SENSE_FAULT`` is set.
   * - 8
     - residue error
     - ``STATUS.RESIDUE_ERROR`` is set.
   * - 9
     - calibration fault
     - ``CAL_STATUS.FAULT`` is set.
   * - 10
     - current limit
     - The balance unit's cycle-by-cycle limit acted on one phase in
       ``PROT_OC_COUNT.LIMIT`` consecutive periods.

Measures and levels
~~~~~~~~~~~~~~~~~~~

Voltages are compared on every token that is valid with ``sample_ok`` set,
with ``v`` the trimmed sample and ``R`` the reference after the load line on
the same clock (both 1/16 ADC LSB)::

   ovp  = v >  R + (OVP << 4)
   uvp  = v <  R - (UVP << 4)

The result is held until the next such token, and cleared while the
regulator is not switching (``STATUS.SWITCHING`` low). UVP and its warning
are also cleared and not evaluated during soft start and while the reference
ramps downward, because the output then lags the reference by design.

Currents are in 1/16 I-ADC LSB after trim, as the balance unit reads them.
A phase's condition compares its latest sample with the level on every
clock, so it changes only when a new sample of that phase arrives. Phases at
or above the N in force and every phase while the regulator is not switching
count as below the level. The total current is the sum that the reference's
load line uses.

The current registers keep their values across a stop, so a sample counts
only once it was taken since switching last started. A phase counts from
the clock its first such sample is written (two clocks after its
``iadc_strobe`` with ``iadc_valid``), and the total counts from two clocks
after every phase below N has one. A current from before a stop therefore
never raises a fault or a warning after the restart.

A single sample above the phase level is not always a fault, because one
sample per period is taken near the on-time midpoint and a switching spike
can land on it. Each phase therefore keeps a count of the samples in a row
before its latest one that were above ``PROT_OC_PHASE.FAULT``. A sample is
judged in the clock before the next sample of its phase is written (one
clock after that sample's ``iadc_strobe``), so a level changed between
samples counts from then on. It is still the latest sample in that clock,
so its result joins the count in the clock where the next sample is
written. A sample below the level, or one from before
switching started, sets the count to 0, and the count saturates at 15. The
condition of a phase is present while its latest sample is above the level
and the count is at least ``SAMPLES`` - 1 (``SAMPLES`` of 0 acts as 1, so at
reset a single sample raises the fault, as the warning always does).

The current limit counts, for each phase, the periods in a row in which the
balance unit reported a limit event for it. A period start (subcycle 0)
without an event of that phase since the previous period start resets its
count. The count rises in the clock of the first event of the phase in a
period, and the condition is a level that holds from the next clock while
the count is at or above ``PROT_OC_COUNT.LIMIT`` (0 acts as 1). A clock
without switching clears every count, so a count never survives a stop.

OTP and UVLO read the slow-channel averages (``TEMP`` and ``VIN``) on every
clock. Their hysteresis is the pair of levels. OTP is raised when the
temperature code is above ``FAULT`` and dropped when it is below
``RELEASE``. UVLO is raised when the Vin code is below ``FALL`` and dropped
when it is above ``RISE``. Software must keep ``RELEASE`` below ``FAULT``
and ``RISE`` above ``FALL``.

The stage-fault pins go through a two-flop synchronizer each, whose flops
reset to the inactive level. A counter per pin counts the clocks in a row in
which the synchronized pin is low. The deglitched fault rises on the edge
where the count reaches ``DEGLITCH`` (0 acts as 1) and falls on the edge
that ends the first clock in which the synchronized pin is high again. A
low pulse shorter than ``DEGLITCH`` clocks is therefore never seen.

Sense fault and residue error are sticky until ``rst_n`` in their own units.
While one of them is enabled with an action, a release re-raises it at once,
so the regulator cannot restart before ``rst_n``.

Warnings
~~~~~~~~

Phase and total overcurrent, OVP, UVP and OTP also have a warning level,
evaluated exactly as the fault level, except that the phase warning takes
the latest sample alone. A warning sets its bit in
``PROT_WARNING``, asserts ``alert_n`` and sets ``IRQ_STATUS.PROT_WARNING``
on the clock its condition rises. It never stops switching. Software
should set each warning level below its fault level, otherwise the fault is
seen first.

Events
------

Each source keeps an armed flag. A fault event of kind k happens on a clock
where k is enabled, its condition is present and its armed flag is set, and
the event clears the flag. The flag is set again on a clock where the
condition is absent, and for every kind when the sequence returns to Run (see
below). So a condition that holds raises one event, and a condition still
present when a fault is released raises a new event on the next clock.

For phase overcurrent, current limit and stage fault the condition and the
armed flag are kept per phase. One event of the kind is raised on a clock
where any phase qualifies, and it names the lowest such phase.

Every event, whatever its action, writes one log entry, asserts ``alert_n``
and sets ``IRQ_STATUS.PROT_FAULT``. Events of a kind whose action is None
are reported only.

Actions
-------

``PROT_ACTION`` holds two bits for each kind except UVLO.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - code
     - action
     - effect
   * - 0
     - None
     - Reported only. Switching goes on.
   * - 1
     - Shutdown
     - Stop, and stay stopped until software clears ``CTRL.ENABLE`` or
       writes ``PROT_CLEAR.CLEAR``. With ENABLE set again the regulator then
       soft-starts.
   * - 2
     - Hiccup
     - Stop, wait ``PROT_HICCUP.WAIT`` times 256 clocks, then soft-start
       again. After ``PROT_HICCUP.RETRY`` restarts in a row the next hiccup
       fault acts as Latch.
   * - 3
     - Latch
     - Stop, and stay stopped until software writes ``PROT_CLEAR.CLEAR``.

UVLO has no action field. While UVLO is raised the regulator is stopped and
held, and it soft-starts once UVLO drops (and no other fault holds it), if
``CTRL.ENABLE`` is set.

When faults with different actions meet, every action stays recorded as a
reason to hold, and the strongest decides what releases the outputs. Latch
is stronger than Shutdown, and Shutdown is stronger than Hiccup.

Fault sequence
--------------

The sequence has four states, readable in ``PROT_STATUS.STATE``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - state
     - meaning
   * - Run (0)
     - No fault acts. Switching follows ``CTRL.ENABLE``.
   * - Stop (1)
     - A fault acts. Switching is stopped and every phase ends its pulse at
       the earliest point its minimum on time allows. The state waits until
       no phase is high.
   * - Wait (2)
     - Hiccup wait. The outputs are safe and PWM high is blocked.
   * - Hold (3)
     - The fault is latched. The outputs are safe and PWM high is blocked
       until every reason to hold is released.

Run moves to Stop on an event of a kind with an action, and on any clock
where UVLO is raised.
Stop moves on once the DPWM reports that no phase is high. It goes to Hold
when a Latch or Shutdown reason is set, and to Wait when a Hiccup reason is
set. When the retry count has already reached ``RETRY``, the Hiccup reason
turns into a Latch reason and the state goes to Hold
(``IRQ_STATUS.PROT_RETRY_LIMIT`` is set then). With UVLO as the only
reason it goes to Hold. New events in Stop add their reasons and do not
restart it. A Hiccup event in Wait or Hold adds no reason, because the
outputs are already held. Its source is armed again at the return to Run,
so a fault that persists raises a new event there.

Wait counts ``WAIT`` times 256 clocks from its first clock (``WAIT`` of 0
acts as 1). A Latch or Shutdown event during the wait moves it to Hold at
once. At the end of the count the Hiccup reason is cleared, the retry count
rises by one, ``IRQ_STATUS.PROT_HICCUP`` is set, and the state returns to Run,
or goes to Hold if UVLO is raised. A clear during the wait drops the reasons
and the retry count, but the wait still runs to its end, so the stage gets
its whole rest, and its end still counts one retry.

Hold is decided on the reasons held at the start of a clock. It returns to
Run at the end of the first clock in which no Latch, Shutdown or Hiccup
reason is held, no Latch or Shutdown event comes and UVLO is dropped. ``PROT_CLEAR.CLEAR`` clears every reason
and the retry count in Wait and Hold, on the edge that ends its access
phase, and is ignored in Run and Stop. ``CTRL.ENABLE`` low clears the
Shutdown reason and the retry count in Wait and Hold. The bit is read as
the register holds it, so a write that clears it acts on the edge that ends
the clock after its access phase.

For a write whose access phase ends on edge w, Run therefore starts after
edge w+1 for a clear and after edge w+2 for ``CTRL.ENABLE`` low. While
``CTRL.ENABLE`` stays low and a Shutdown fault persists, the sequence goes
round Run, Stop and Hold every 6 clocks: the event is decided in the second
clock of Run, Stop lasts two clocks when no phase is high, and the first
clock of Hold clears the reason.

The retry count also clears once the reference has stayed settled after
soft start (the power-good condition) for ``WAIT`` times 256 clocks in a row
in Run, so a fault that recurs only now and then never reaches the
limit.

Timing
~~~~~~

Let clock c be the first clock in which a condition is present at the
unit's inputs (a token with its sample, a new current value, an average, or
the deglitched stage fault). Then:

* on edge c+1 the condition is registered, and the event is decided in
  clock c+1. The entry's timestamp is ``TIMESTAMP`` as read in clock c+1,
* from clock c+2 the state is Stop, ``fault`` is high, ``PROT_ALERT.ALERT``
  is set and ``alert_n`` is low, and the stop request (and the low request
  for OVP) is high at the DPWM,
* a phase that is high and past its minimum on time turns off on edge c+3,
  and its pin is low after edge c+4. A younger phase turns off on the edge
  where its minimum on time has passed,
* the entry is in the log, ``LOG_STATUS.COUNT`` counts it and the
  ``IRQ_STATUS`` bits of the event are set from clock c+3,
* if no phase is high in clock x (x at least c+2), the DPWM reports safe in
  clock x+1, and the state is Wait or Hold from clock x+2, where
  ``prot_dpwm_block`` rises. With every phase already low or tri-stated in
  clock c+2 that is clock c+4.

For a stage-fault pin that goes low before rising edge e of ``clk`` with
the synchronizer's setup time, the synchronized pin is low from clock e+1,
and with ``DEGLITCH`` of D the deglitched fault is present from clock
e+D+1, so c = e+D+1 and the pin's phase outputs start to fall after edge
e+D+5.

Restart
~~~~~~~

Once the sequence is back in Run with ``CTRL.ENABLE`` set, the timebase
runs from the next clock and the reference starts an ordinary soft start.
Its first token with a sample belongs to the first subcycle whose request,
``V_LEAD`` ticks before that subcycle's start, the scheduler can still meet,
so it comes at most P + ``V_LEAD`` clocks after the timebase starts.
``STATUS.SWITCHING`` rises 38 clocks after that token. We bound the restart
at P + ``V_LEAD`` + 48 clocks from the first clock in which the timebase
may run.

While ``prot_ref_rest`` is high the rest check adds up to 16 windows of 256
clocks, each closed by a sample that can come up to 2P clocks after the
window ends, so the bound grows by 16 (256 + 2P) clocks. A soft start whose
samples are invalid waits longer, because it takes only tokens with their
sample.

Output stage
------------

Protection drives three levels into the DPWM and reads one back.

* ``prot_dpwm_stop`` is high in Stop, Wait and Hold. The DPWM treats it
  like a cleared switching enable. A high phase turns off once its minimum
  on time has passed, no new pulse starts, and after its minimum off time a
  phase is tri-stated.
* ``prot_dpwm_low`` is high from an OVP event with an action until OVP is
  released. Every populated phase then drives low (``pwm_oe`` and
  ``stage_en`` high, ``pwm`` low) instead of being tri-stated, including
  phases that were tri-stated or in diode emulation before. OVP is released
  when its own reasons are cleared, that is when no Latch, Shutdown or
  Hiccup reason is left. A fault that follows OVP (UVLO, UVP, a stage pin)
  adds its reason but never tri-states the outputs while OVP holds them low.
  While the phases are held low, current circulates between them and
  decays only through their DCR, so a phase can still carry well over 100 A
  when the low request falls. The body diodes then hand that current to the
  output over some tens of microseconds. ``prot_ref_rest`` is therefore set
  while the low request is high and kept until a soft start reaches
  regulation, and the reference's rest check (reference notes, Soft start)
  then waits until the output has stopped rising before it reads the start
  voltage. Every other restart reads the first sample, as before.
  A stage with a shorted high side drives its phase from the bus whatever
  the low request does, so an OVP that follows such a short can leave far
  more current circulating than the rest check can absorb. Software should
  keep OVP latched for a few time constants L/R of that loop (0.3 ms with
  150 nH and 0.5 mOhm per phase) before it clears it, because the release
  hands the remaining current to the output.
* ``prot_dpwm_block`` is high in Wait and Hold, so while a fault is
  latched or UVLO holds the regulator. No phase turns on while it is high,
  whatever the loop, the transient path or a restart asks.
* ``dpwm_prot_safe`` is high when no phase was high in the previous clock
  and the stop request was high then.

``rst_n`` overrides the low request. During the reset hold every phase is
tri-stated after its minimum off time as usual, and the core reset clears
protection with everything else.

The pins ``fault`` and ``alert_n`` are driven from flops. ``fault`` is high
while the sequence is not in Run. ``alert_n`` is low while
``PROT_ALERT.ALERT`` is set. The same fault level goes to telemetry
(``prot_telem_fault``), so power-good drops at once, and the live warning
level goes there too (``prot_telem_warning``).

Fault log
---------

The log holds 16 entries. An entry has the kind, the phase (for phase
overcurrent, current limit and stage fault, otherwise 0), a 16-bit value and
the 32-bit timestamp of its event. The timestamp counts clocks from the
release of the core reset and wraps.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - kind
     - value
   * - phase overcurrent, current limit
     - The phase's current sample, 1/16 I-ADC LSB, signed.
   * - total overcurrent
     - The total current divided by 8 (arithmetic shift), so 1/2 I-ADC LSB,
       signed.
   * - OVP, UVP
     - The trimmed V sample divided by 4 (arithmetic shift), so 1/4 ADC
       LSB, signed.
   * - OTP
     - The temperature code.
   * - UVLO
     - The Vin code.
   * - stage fault
     - The pins that raise the event, one bit per phase. A pin whose fault
       is still present when the sequence returns to Run raises the event
       again and is named again.
   * - sense, residue, calibration
     - 0.

Entries are written at index ``LOG_STATUS.COUNT`` and onwards. When several
events happen on one clock, their entries are written on the same edge in
ascending kind order, so the lowest kind gets the lowest index. Once 16
entries are held, further entries are dropped, ``LOG_STATUS.OVERFLOW`` is set
and ``IRQ_STATUS.PROT_LOG_OVERFLOW`` is set. The log therefore keeps the
oldest faults.

``LOG_CLEAR.CLEAR`` empties the log and clears OVERFLOW. Entries of events
decided on the clock of the clear are written after it, from index 0.
Software reads an entry as two words. A read returns the log as it was in
the wait-state clock of the transfer, so an entry written on the edge that
ends the wait state reads as invalid (``VALID`` 0, every field 0) and shows
in the next read. An entry never changes once written until the log is
cleared, so the two words of an entry always belong together.

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - bit
     - name
     - set on
   * - 16
     - PROT_FAULT
     - Every fault event, report-only ones included.
   * - 17
     - PROT_WARNING
     - The rise of any warning.
   * - 18
     - PROT_HOLD
     - Entry to Hold.
   * - 19
     - PROT_HICCUP
     - The end of a hiccup wait (a restart).
   * - 20
     - PROT_UVLO
     - The rise of UVLO.
   * - 21
     - PROT_UVLO_CLEAR
     - The fall of UVLO.
   * - 22
     - PROT_LOG_OVERFLOW
     - An entry dropped because the log was full.
   * - 23
     - PROT_RETRY_LIMIT
     - A hiccup fault turned into Latch at the retry limit.

``PROT_ALERT.ALERT`` is set by the same events as PROT_FAULT and
PROT_WARNING and cleared by writing 1 to ``PROT_CLEAR.ALERT``. The bits of
``PROT_WARNING`` are cleared by ``PROT_CLEAR.WARNING``. A set on the clock
of the write wins.

Reset state
-----------

The stage-fault pins are the one protection that acts after reset, with
Latch and a deglitch of 4 clocks. A pin is only asserted by a stage that
has found a fault of its own, so it never trips in a healthy regulator and
depends on no scaling of the board.

OVP is enabled after reset but reported only (action None), with its fault
level at 320 mV and its warning at 240 mV above the reference. It raises
``alert_n``, the interrupt and a log entry, and software gives it an action
once the rail is characterized. It does not act at reset because bring-up
and the command-limit tests force the compensator's output, which moves the
output far from the reference on purpose, and because an overshoot after a
large load release or a restart at high N already comes above 240 mV in the
top-level tests.

Overcurrent, OTP and UVLO need the board's current, temperature and Vin
scaling, so their levels reset to values that never trip and the sources
are disabled. UVP is disabled because a deep load step at low N can dip
150 mV. Sense fault, residue error and calibration fault are disabled,
because the tests inject ADC faults on purpose and those units report the
faults themselves.

Checker
-------

``wv_prot_chk`` is bound to ``wv_prot`` and asserts these properties.

* No phase pin is high while ``prot_dpwm_block`` is high.
* ``prot_dpwm_low`` falls only on a clock where no Latch, Shutdown or
  Hiccup reason is set, and it is never high in Run. From 34 clocks after it
  rises (the longest minimum on time, the decision and the pin flop) every
  populated phase has ``pwm_oe`` high and ``pwm`` low, outside the reset
  hold.
* ``prot_dpwm_block`` is high exactly in Wait and Hold.
* The log count never exceeds 16, rises only by the entries of one clock,
  and OVERFLOW is set exactly when an entry is dropped and stays set until a
  clear.
* Stop is entered only from Run, Wait and Hold only from Stop or Wait, and
  Stop is left only on a safe report. Hold is never left while a reason or
  UVLO is set.
* ``fault`` is high exactly when the state is not Run.

The pin properties are bound to ``wv_top`` (``wv_prot_pin_chk``), because
they read ``pwm`` and ``pwm_oe``. The others are bound to ``wv_prot``.

``wv_top_chk`` adds two properties of the restart in every top-level test.

* While ``STATUS.SWITCHING`` is high, a subcycle start follows the previous
  one within ceil(P/N) clocks, with P and N as the timebase holds them at
  that start.
* After the sequence returns to Run, switching is up again within the
  restart bound above, counted over the clocks in which the timebase may
  run, unless a new stop comes first.
