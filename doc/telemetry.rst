Telemetry and power-good
========================

Telemetry (``wv_telem``) turns the loop's own measurements into readings for
the management controller: averaged output voltage, current and power, the
peak and minimum of each, and the energy delivered. It also drives the
``power_good`` pin. It sits beside the loop, takes copies of loop signals
and adds no clock and no load to the token path. Its registers sit in
window 0xA00 (``wv_regs_telem``, inside the unit) and are listed in
interface.rst. Every telemetry register is direct, because nothing in the
unit feeds the loop, so a write acts on the clock edge that ends its access
phase and is never refused for a pending apply.

Samples
-------

Telemetry takes one sample for every token with a valid sample, that is
every clock where the trimmed V token ``sense_comp_vtok`` is valid with
``sample_ok`` set. A token without a sample adds nothing. Tokens flow only
while the timebase runs, so no sample is taken while switching is stopped.

A sample holds three values:

* ``v``, the trimmed V of the token clamped to 0 to 65535 (16 bits
  unsigned, 1/16 ADC LSB). The trimmed value is the one the loop regulates,
  with offset and gain trim and, when the ripple table is on, the learned
  ripple subtracted, so it estimates the ripple mean.
* ``i``, the total current (19 bits signed, 1/16 I-ADC LSB) as carried by
  the latest current update strobe (``sense_current_update``) before the
  token's clock. A strobe on the token's own clock counts for the next
  sample.
* ``p``, the power of the sample, from one 18 by 18 signed multiplier::

     prod = v * (i >>> 1)          34 bits signed
     p    = prod >>> 7             27 bits signed

  The current loses its last bit to fit the multiplier port. The product
  feeds the average, the extremes and the energy, so the unit has exactly
  one multiplier.

``>>>`` is an arithmetic shift (floor) throughout this note.

The nets of ``wv_top`` that telemetry reads are observation points, which
the top-level testbench may read by hierarchical name:

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - meaning
   * - sense_nlt_vtok
     - vtok_t
     - trimmed V token, the same as ``sense_comp_vtok`` apart from the
       hold bit
   * - sense_total_current
     - cur_total_t
     - total current
   * - sense_current_update
     - logic
     - one-clock update strobe of the total current. Telemetry takes the
       value on the edge that ends the strobe's clock.
   * - ref_comp_reference
     - ref_t
     - reference for the power-good window
   * - prot_telem_fault
     - logic
     - a fault is in its sequence or latched in protection

Units
-----

The readings use the loop's own scales. The I-ADC LSB in amperes is a
property of the board's current sense, 0.125 A in the top-level testbench.

.. list-table::
   :header-rows: 1

   * - reading
     - LSB
     - at 0.125 A per I-ADC LSB
   * - VOUT
     - 1/16 V-ADC LSB
     - 31.25 uV
   * - IOUT
     - 1/16 I-ADC LSB
     - 7.8125 mA
   * - POUT
     - one V-ADC LSB times one I-ADC LSB
     - 62.5 uW
   * - ENERGY
     - one POUT LSB for one clock
     - 0.9765625 pJ

Averages
--------

We average over blocks of K = 2^``AVG_LOG2`` samples (1 to 65536,
``AVG_LOG2`` above 16 acts as 16). A block starts empty. When its K-th
sample arrives the three averages are published together and the next
block starts empty::

   VOUT_AVG = (sum of v) >>> AVG_LOG2
   IOUT_AVG = (sum of i) >>> AVG_LOG2
   POUT_AVG = (sum of prod) >>> (AVG_LOG2 + 7)

POUT_AVG is taken from the sum of the full products, not of ``p``, so it
carries no rounding of its own beyond the final floor. Each publication
counts in ``AVG_BLOCKS`` (stops at 65535), sets ``TELEM_STATUS.AVG_VALID``
and sets ``IRQ_STATUS.TM_AVG_READY``. The readings hold between
publications and are zero after rst_n until the first one.

A write that changes ``AVG_LOG2`` discards the block in progress, and the
next sample starts a new one under the new value. A sample that reaches the
sums on the edge of that write (its edge 3, see Timing) is discarded with
the block. Nothing else restarts a
block, so a block can span a stop and a restart of switching.

At eight phases and P = 64 a sample comes every 8 clocks, so a block of
2^16 samples lasts 8.2 ms. At one phase and P = 256 the same block lasts
262 ms.

Peak and minimum
----------------

``VOUT_PEAK``, ``VOUT_MIN``, ``IOUT_PEAK``, ``IOUT_MIN``, ``POUT_PEAK`` and
``POUT_MIN`` hold the largest and smallest ``v``, ``i`` and ``p`` of every
sample since the last clear. A sample strictly above the peak replaces it,
and one strictly below the minimum replaces it. The comparisons of ``i`` and
``p`` are signed.

Writing 1 to ``TELEM_CMD.CLEAR_PEAKS`` clears all six at once. A cleared
register holds the far end of its range, so the next sample replaces both
peak and minimum:

.. list-table::
   :header-rows: 1

   * - register
     - value after a clear and after rst_n
   * - VOUT_PEAK, VOUT_MIN
     - 0, 65535
   * - IOUT_PEAK, IOUT_MIN
     - -2^18, 2^18 - 1
   * - POUT_PEAK, POUT_MIN
     - -2^26, 2^26 - 1

A clear and a sample that reach the extremes on the same clock restart the
tracking with that sample. Peak and minimum then both hold its value, so no
sample is lost to a clear and none from before the clear survives it. After
any sample the peak is at or above the minimum.

Three levels turn new extremes into interrupts. Each compares the sample
with the level and with the extreme in force before the sample (the cleared
value when a clear meets the sample):

* ``TM_VOUT_HIGH`` when ``v > VOUT_LEVEL.HIGH`` and ``v`` is a new peak,
* ``TM_VOUT_LOW`` when ``v < VOUT_LEVEL.LOW`` and ``v`` is a new minimum,
* ``TM_IOUT_HIGH`` when ``i > IOUT_LEVEL`` and ``i`` is a new peak,
* ``TM_POUT_HIGH`` when ``p > POUT_LEVEL`` and ``p`` is a new peak.

The reset levels (65535, 0 and the largest positive values) never fire. An
interrupt therefore comes once per new extreme past its level, and after a
clear the first sample past the level fires again.

Energy
------

The energy accumulator is 64 bits unsigned. On every clock where the
regulator is switching (``STATUS.SWITCHING``) it adds ``max(p, 0)`` of the
latest sample, zero before the first sample after rst_n. Negative power
(current drawn back from the output) is not counted, so the accumulator
never falls.

At 1.2 V and 1024 A, the full scale of eight current channels of 10 bits
at 0.125 A per LSB, ``p`` is 19,660,800 per clock and the accumulator wraps
after 9.38e11 clocks, 4.07 hours. At 1.0 V and 400 A it wraps after
12.5 hours.

When an addition carries out of bit 63 the accumulator keeps the low 64
bits, ``TELEM_STATUS.ENERGY_WRAP`` is set and ``IRQ_STATUS.TM_ENERGY_WRAP``
is set. The flag stays set until a clear.

Software reads the energy through a snapshot, so the two halves always
belong together. Writing 1 to ``TELEM_CMD.SNAPSHOT`` copies the accumulator,
as it stood before that clock's addition, into ``ENERGY_LO`` and
``ENERGY_HI``. Writing 1 to ``TELEM_CMD.CLEAR_ENERGY`` sets the accumulator
to zero and clears ``ENERGY_WRAP``. The addition of the clearing clock is
dropped and cannot set the flag or the interrupt. A write with both bits set
reads and clears the energy in one step, with nothing lost between the two.

Power-good
----------

``power_good`` tells the system that the output is in regulation. Each
sample is checked against the reference ``R`` of its clock, after the ramp
and the load line, with the trimmed V taken signed and unclamped::

   in_window = (R - (PG_WINDOW.LOW << 4)) <= volt <= (R + (PG_WINDOW.HIGH << 4))

The result of the latest sample is held as ``TELEM_STATUS.IN_WINDOW`` and
cleared while the regulator is not switching. The qualifying condition is::

   Q = switching and not soft start and IN_WINDOW and not prot_telem_fault

where switching and soft start are those of the reference
(``STATUS.SWITCHING``, soft start ends when the ramp reaches its target).
``power_good`` rises once Q has held for ``64 * PG_DELAY`` consecutive
clocks, that is on the clock edge ``64 * PG_DELAY + 1`` edges after the edge
that made Q true (``PG_DELAY`` is in microseconds, 0 to 65535). It falls on
the clock edge after Q becomes false, so the first sample out of the window,
a stop of switching or a new soft start drops it.

There is no hysteresis other than the delay. At ``PG_DELAY`` = 0,
``power_good`` follows every sample, so it rises again with the first sample
back in the window and can toggle while Vout hovers at the edge. The window
is compared with the trimmed value, which carries the ripple correction and
4 fraction bits, so even a window of zero width holds while that value
equals the reference (a steady ADC code and a zero ripple table do that).

A fault drops it at once. ``power_good`` is low in every clock where
protection reports a fault (``prot_telem_fault``), whatever Q is, and Q must
again hold for the whole delay once the fault has gone, counted from the
first clock without it. The output is the registered result gated by the
fault, so it never glitches high.

``IRQ_STATUS.TM_PG_RISE`` and ``TM_PG_FALL`` are set when ``power_good``
rises or falls at the pin, a fall by a fault included.

Interrupts
----------

Telemetry owns ``IRQ_STATUS`` bits 31 to 24. Each source is a one-clock
pulse into the register file, which keeps the bit until software writes 1
to it. A source that fires on the clock of its clear leaves the bit set, as
for every bit of the register.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 24
     - TM_AVG_READY
     - new averages are published
   * - 25
     - TM_VOUT_HIGH
     - a new Vout peak above ``VOUT_LEVEL.HIGH``
   * - 26
     - TM_VOUT_LOW
     - a new Vout minimum below ``VOUT_LEVEL.LOW``
   * - 27
     - TM_IOUT_HIGH
     - a new Iout peak above ``IOUT_LEVEL``
   * - 28
     - TM_POUT_HIGH
     - a new Pout peak above ``POUT_LEVEL``
   * - 29
     - TM_ENERGY_WRAP
     - the energy accumulator wrapped
   * - 30
     - TM_PG_RISE
     - ``power_good`` rose
   * - 31
     - TM_PG_FALL
     - ``power_good`` fell

Timing
------

Clock edges are counted from the edge that ends the token's clock (edge 1).
The unit test checks these exactly. The top-level tests need only the bounds
of the next section.

.. list-table::
   :header-rows: 1

   * - edge
     - what is updated
   * - 1
     - sample captured, ``IN_WINDOW``
   * - 2
     - product ``prod``, ``power_good`` at the earliest
   * - 3
     - sums, extremes, latest ``p`` for the energy, level interrupt pulses
   * - 4
     - published averages, ``AVG_BLOCKS``, ``AVG_VALID``, ``TM_AVG_READY``
       pulse

A pulse listed at an edge is high in the clock after that edge and sets its
``IRQ_STATUS`` bit on the next edge. ``TM_PG_RISE``
and ``TM_PG_FALL`` pulse in the first clock of the new level of the pin, so
their bit is set on the edge that ends that clock.

The energy takes the new ``p`` from the clock after edge 3. A write to
``TELEM_CMD`` acts on the edge that ends its access phase. ``CLEAR_PEAKS``
meets a sample when that edge is the sample's edge 3.

Accuracy against the plant
--------------------------

Telemetry adds no error of its own beyond the floors above. Against the true
values of the top-level plant it must hold the following in steady state,
with the ripple table on (``RIPPLE_ENABLE`` set, M of 2 or more), over one
block of at least 4096 samples or, for the energy, an interval of at least
1 ms. N is the phase count in force and the true values are the plant's
mean output voltage, mean total inductor current and their product over
the same interval.

.. list-table::
   :header-rows: 1

   * - reading
     - bound
   * - VOUT_AVG
     - within 1 mV of the true mean
   * - IOUT_AVG
     - within 3% of the true mean plus 0.25 A per active phase
   * - POUT_AVG
     - within 3% of the true mean power plus 0.25 A per active phase
       times the mean voltage
   * - ENERGY over the interval
     - within the POUT_AVG bound times the interval
   * - VOUT_PEAK, VOUT_MIN
     - at most 1 mV above the plant's highest Vout and at least 1 mV
       below its lowest Vout since the clear, because samples are taken
       of the real output
   * - power_good
     - low through soft start, high within one period plus
       ``64 * PG_DELAY + 12`` clocks after soft start ends with Vout in the
       window, low within one period plus 12 clocks of Vout leaving the
       window by more than 2 mV (its first fall after that instant), and
       low on every clock where
       ``prot_telem_fault`` is high

Verification
------------

The unit test (``make test-telem_random test-telem_random_b``, two seeds)
runs ``wv_telem`` with its register window against a cycle model written
from this note. Every clock it compares the pin, the interrupt pulses and
one register of the window read through the wait-state decode. The model
sums the samples in 64-bit integers, so the averages are checked against a
plain reference.

* Random tokens, with values past both clamps and currents at both ends of
  their range, random current updates, reference moves, switching, soft
  start, faults and register writes, for 400,000 clocks per seed, with
  asynchronous resets in the middle of a clock.
* A clear that meets a sample at the extremes (peak and minimum both take
  the sample), also met at random about 400 times per seed.
* Energy over fixed intervals of 50, 1000 and 4096 clocks at constant
  power, read through a snapshot, against the product of power and time.
* A wrap forced near the top of the accumulator, with the flag and
  interrupt, and a clear on the clock of the wrap that leaves neither.
* Power-good through a delay of 128 clocks, a fault drop and the wait after
  it.

The checker ``wv_telem_chk`` holds the multiplier handshake and product,
the peak at or above the minimum after every sample, the wrap flag rules,
``power_good`` low in every clock of a fault and after a stop or soft start,
and the edge interrupts of the pin.

The accuracy against the plant and the ``IRQ_STATUS`` bits of telemetry at
the top level are left to the top-level tests, which had not been run on
this unit when this note was written.
