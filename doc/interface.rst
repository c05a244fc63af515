Interface
=========

Wehrlite-VR has one clock, ``clk`` at 64 MHz, and every port is sampled or
driven on its rising edge unless a row below says otherwise. One tick is one
``clk`` period (15.625 ns). Every input that is not marked asynchronous must
meet setup and hold to ``clk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - port
     - dir
     - width
     - meaning
   * - clk
     - in
     - 1
     - 64 MHz clock. It must run whenever ``rst_n`` is low.
   * - rst_n
     - in
     - 1
     - Regulator reset, active low, asynchronous. Resets the regulator and
       its registers through the hold sequence below.
   * - presetn
     - in
     - 1
     - APB reset, active low, asynchronous. Resets the APB port only.
   * - psel, penable, pwrite
     - in
     - 1 each
     - APB4 control.
   * - paddr
     - in
     - 12
     - Byte address. Bits 1 and 0 are ignored.
   * - pwdata, pstrb
     - in
     - 32, 4
     - Write data and byte strobes. A strobe bit of zero leaves that byte of
       the register unchanged.
   * - pprot
     - in
     - 3
     - Accepted and ignored. Every register is reachable at every
       protection level.
   * - prdata
     - out
     - 32
     - Read data in the access phase of a read without error, zero otherwise.
   * - pready
     - out
     - 1
     - High in the last clock of every access phase, low otherwise (one
       wait state, see APB port).
   * - pslverr
     - out
     - 1
     - High in the access phase of a transfer that completes with an error.
   * - vadc_req
     - out
     - 1
     - One-clock pulse requesting a V conversion, one per subcycle.
   * - vadc_strobe, vadc_valid
     - in
     - 1, 1
     - One-clock result strobe, with valid high for a good conversion.
   * - vadc_data
     - in
     - 12
     - Vout sample, unsigned, 0.5 mV per LSB, read when ``vadc_strobe`` is
       high.
   * - iadc_req, iadc_req_phase
     - out
     - 1, 3
     - One-clock pulse requesting a current conversion of one phase, at most
       one per clock.
   * - iadc_strobe, iadc_valid, iadc_phase, iadc_data
     - in
     - 1, 1, 3, 10
     - Current result of the phase named, returned in request order.
   * - sadc_req, sadc_req_channel
     - out
     - 1, 1
     - Slow-channel request. Channel 0 is Vin (4 mV per LSB), channel 1 is
       the stage temperature.
   * - sadc_strobe, sadc_valid, sadc_channel, sadc_data
     - in
     - 1, 1, 1, 12
     - Slow-channel result.
   * - cmd_valid, cmd_ready
     - in, out
     - 1, 1
     - Fast command handshake. A command is taken on a clock edge where both
       are high.
   * - cmd_target
     - in
     - 10
     - Target voltage code, 1.25 mV per step (the reference gets
       ``cmd_target * 40`` in 1/16 ADC LSB).
   * - cmd_slew
     - in
     - 3
     - Selects one of the eight programmed ramp rates ``SLEW_RATE0`` to
       ``SLEW_RATE7``.
   * - stage_fault_n
     - in
     - 8
     - Power-stage fault pins, active low, asynchronous.
   * - pwm
     - out
     - 8
     - PWM level of each phase while ``pwm_oe`` is high.
   * - pwm_oe
     - out
     - 8
     - PWM output enable. Low means tri-state.
   * - stage_en
     - out
     - 8
     - Power-stage enable.
   * - fine_code
     - out
     - 8 x 5
     - Delay-line code of each phase, in taps.
   * - ring_en, ring_code
     - out
     - 1, 5
     - Replica ring oscillator enable and its tap code, driven by the
       calibration engine. ``ring_en`` is low in reset and falls on the
       clock edge after a write that clears ``CAL_CTRL.ENABLE``.
   * - ring_out
     - in
     - 1
     - Ring output after the divide-by-16, asynchronous. Every level must
       last at least 2 clocks.
   * - power_good
     - out
     - 1
     - High once Vout has stayed within ``PG_WINDOW`` of the reference for
       ``PG_DELAY`` after soft start. Low at once while protection reports
       a fault (see the telemetry notes).
   * - fault
     - out
     - 1
     - Fault summary, active high, driven from a flop. High while protection
       is not in its Run state (a fault sequence, a hiccup wait, a latched
       fault or UVLO). Low in reset.
   * - alert_n
     - out
     - 1
     - Alert to the management controller, active low, driven from a flop.
       Low while ``PROT_ALERT.ALERT`` is set, that is from every fault event
       or warning until software clears it. High in reset.
   * - irq
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

Sense ports
~~~~~~~~~~~

The V ADC gets exactly one ``vadc_req`` per subcycle while the regulator
runs. It samples Vout at the request and answers with one ``vadc_strobe``
after a fixed latency of 1 to 6 clocks, which software writes to
``V_LATENCY``. Requests and strobes pair in order, and a request is
outstanding from the clock after it is issued. A request follows the
previous one by max(5, ``V_LATENCY`` + 1) ticks or more, so with
``V_LATENCY`` at or above the ADC's latency every strobe comes before the
next request.

* A strobe in a clock where a request is outstanding pairs with it and
  closes it, whatever its age, except in the clocks given below.
* A request issued at clock R that has no strobe by clock R + a closes as a
  miss in that clock. So does an outstanding request when the next one is
  issued, and a strobe with ``vadc_valid`` low. A miss leaves the previous
  command in force for that subcycle and counts in ``V_MISSED``.
* A strobe with no request outstanding is ignored and counted
  (``V_UNEXPECTED``). A strobe that comes after its request has closed is
  such a strobe, unless the next request is already outstanding, in which
  case it pairs with that one.
* In the two clocks after a token starts (below), and while a token waits,
  only the issue of the next request closes a request. A strobe in those
  clocks is ignored and counted in ``V_UNEXPECTED``, and a time-out that
  falls in them is taken in the first clock after them.
* When the count of consecutive misses exceeds ``V_MISS_LIMIT``, the sense
  fault (``STATUS.SENSE_FAULT``) is set and stays set until rst_n. A good
  strobe clears the consecutive count.
* A request whose sampling instant could not be moved clear of every edge
  is issued at its nominal instant and counted (``V_UNBLANKED``).

The time-out age a is ``V_LATENCY`` + ``V_TIMEOUT``, or ``V_LEAD`` - 14 or
D_bound - 2 (below) if either is smaller, but never below ``V_LATENCY``.
``V_LEAD`` here is the value the request was placed with, or the ticks from
the request to its subcycle start where those are fewer, which happens when
a request is held by the request spacing. D_bound is taken for the N of the
request's subcycle with P and ``RIPPLE_STEPS`` in force when the request is
placed. For the request marked by an apply that raises ``V_LEAD``, D_bound -
2 is lowered by the raise. No request goes less than 13 ticks plus the ADC
latency ahead of its subcycle start, so a miss closes 13 ticks or more
before the start and its plan is in place when the subcycle begins. ``V_LATENCY`` must not be below the ADC's latency, or every strobe
comes after its time-out. A larger value only moves the time-out later, and
its reset value of 6 suits every ADC.

The loop latency is 11 clocks from a strobe, or from the time-out or early
close of a miss, to the pending edge register. A token starts in the clock
of its close, or, when it closes less than 4 clocks after the previous
token started, it waits for the difference, because of the residue
recurrence. The shortest spacing of two requests D_min, and the cases that
may come nearer, are given in the sense notes (Request spacing). With
S_min = floor(P/N) the shortest subcycle and M = 2^``RIPPLE_STEPS`` the
number of sampling offsets, the time-out uses the bound D_bound, which is
S_min for M = 1 and max(5, S_min - ceil(S_min/M) - 1) for M of 2 or more
and never exceeds D_min.

Every token reaches the pending edge register within 12 clocks at every
setting, because the close rule above keeps every wait to one clock. We do
not refuse or change a ``V_TIMEOUT`` or ``V_LEAD`` past its bound. The
time-out age is clamped to D_bound - 2 instead, request by request, so it
follows N when the phase manager changes it. Where D_min is at least
``V_LATENCY`` + 2, which includes M = 1 at every N and P, a + 2 is at most
D_min, so no close falls in the clocks that the close rule guards and the
rule changes nothing. Where D_min is below ``V_LATENCY`` + 2 (M of 2 or
more with short subcycles, for example N = 8, P = 64, M = 8 and
``V_LATENCY`` of 6), the age cannot go below ``V_LATENCY``. A strobe late
past its time-out can then come in the two clocks after the previous token
started. The close rule drops it, and the next request waits for its own
strobe.

No token waits at all when D_min is at least ``V_LATENCY`` + 2,
``V_LATENCY`` equals the ADC's latency, a + 4 is at most D_min + ``V_LATENCY``, and no strobe comes late
past its time-out. The second condition holds whenever ``V_TIMEOUT`` + 4 is
at most D_min. Requests are never less than 5 ticks apart, so
``V_TIMEOUT`` of 0 or 1 meets it at every setting.

Current requests go out at each phase's on-time midpoint, one for every
pulse at ``pwm`` and none for a phase that does not turn on, tagged with the
phase, at most one per clock. The ADC must sample on the rising edge of
``clk`` that ends the clock in which ``iadc_req`` is high. A request that did
not wait behind another phase's request is placed so that this edge falls m
ticks after the phase's on edge at ``pwm``. For a pulse whose off edge is
planned (a Mod plan), m = (W + 1) >> 1 with W its planned on-time in whole
ticks from the on edge. For a pulse whose end is not planned (an On plan, or
force-on between subcycle starts), m = (on + 1) >> 1, where on is the
phase's latest on-time in whole ticks since switching started of a pulse
that no force level, forced plan or current-limit cut shaped and that is at
most P - ``MIN_OFF``, or 0 if there is none. Pulses that force-on stretched
or force-off cut are passed over, so m is half an ordinary on-time and less
than P / 2. Values below 2 are read as 2. The sample then lies within half
a tick of the midpoint of the planned on-time. A pulse that force-off or the
current limit ends early keeps this request, which may then come after its
off edge. With ``I_SLOPE`` set, the sense unit moves each reading to the
midpoint with the slope of the inductor current. Results return in request
order, each with its phase. The slow channel alternates Vin and temperature requests and
averages each over ``2^SLOW_AVG_LOG2`` results.

Fast command port
~~~~~~~~~~~~~~~~~

A command is taken on a clock edge where ``cmd_valid`` and ``cmd_ready``
are both high. Its target is clamped to ``TARGET_MIN`` and ``TARGET_MAX``
(the clamp sets ``STATUS.TARGET_CLAMPED``), and the reference ramps to it
at the rate ``SLEW_RATE[cmd_slew]``.

``cmd_ready`` is low while the core reset is asserted and rises on the
clock edge after the core reset is released. It also falls on the second
clock edge after ``rst_n`` falls, when the reset request is seen, so no
command is taken during the output hold. Otherwise it is high. An APB target ramps at
``SLEW_RATE0`` and a fast command at ``SLEW_RATE[cmd_slew]``.

Output stage
~~~~~~~~~~~~

Each phase drives high, low or tri-state. On edges fall on a subcycle start,
on a rising clock edge, with a fine code of zero. An off edge may launch on
either clock edge and is delayed by ``fine_code`` taps in the external
delay-line macro. ``fine_code`` of a phase is stable from one tick before to
one tick after its coarse edge, and the macro must sample it in that window.
In reset every ``pwm_oe`` and ``stage_en`` is low. In diode emulation a
phase drives ``pwm`` low at its off edge, and ``pwm_oe`` falls on the
second clock after the clock that launched that edge, so the pin is low
before it is released.

Protection
~~~~~~~~~~

Each ``stage_fault_n`` pin passes a two-flop synchronizer and a deglitch of
``PROT_STAGE.DEGLITCH`` clocks. When protection acts on a fault, every phase
ends its pulse once its minimum on time has passed and starts none. After an
OVP event with an action every populated phase then drives low (``pwm_oe``
and ``stage_en`` high, ``pwm`` low) until OVP is released. After any other
fault each phase is tri-stated after its minimum off time. While a fault is
latched, in a hiccup wait or under UVLO no ``pwm`` is high. The sequence,
its timing in clocks and the fault log are specified in the protection
note.

APB port
--------

The port is an APB4 completer. It registers the address in the setup
phase and decodes it in the first clock of the access phase, which is a wait
state with ``pready`` low. Reads and writes alike complete in the second
access clock with ``pready`` high, and a write takes effect on the clock edge
that ends it. ``pwrite``, ``pwdata`` and ``pstrb`` are registered with the
address, and the requester must hold every signal of the transfer through
the wait state, as APB4 requires.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - transfer
     - wait states
     - clocks, setup included
   * - read or write taken in its setup phase
     - 1
     - 3
   * - transfer refused for the APB reset or for a missing setup phase
     - 0
     - 2

A read returns the register as it was in the wait-state clock. An increment
on the edge that ends the setup phase therefore shows in the read, and one
on the edge that ends the wait state shows in the next read.

A transfer completes with ``pslverr`` high and has no effect in these cases:

* the address is not in the register map,
* a write to a read-only register (any ``pstrb``),
* a write to a staging register while an apply is pending,
* any transfer while the regulator is in core reset (see Resets),
* any transfer while the APB port is in reset (``presetn`` or ``rst_n``),
  or whose setup phase fell in that reset,
* an access phase that does not follow a setup phase.

A transfer refused for its address, its access type or a pending apply
takes its wait state like any other, and one refused for the APB reset or a
missing setup phase completes at once. A read with an error returns zero.
Writes with ``pstrb`` of zero to a writable register complete without error
and change nothing.

Register map
------------

Registers are 32 bits wide at word addresses. Bits not listed are reserved,
read as zero and ignore writes. Access types are RW (read and write), RO
(read only, a write is an error), W1C (write 1 to clear), W1S (write 1 to
set). The column "kind" says whether a field is a staging copy, moved into
force by an apply, or direct, in force at once. Every staging field reads back
the staged value, not the one in force. Software sees the same map, with
shifts, masks and reset values, in the C header ``sw/wv_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x000
     - ID
     - [31:0]
     - RO
     - 0x57560100
     - 
     - Block code 0x5756, version 1.0.
   * - 0x004
     - CTRL
     - ENABLE [0]
     - RW
     - 0
     - direct
     - Start switching (soft start first). Clearing it stops switching.
   * - 
     - 
     - APPLY [1]
     - W1S
     - 0
     - direct
     - Request an apply. Reads 1 while the apply is pending.
   * - 0x008
     - STATUS
     - APPLY_PENDING [0]
     - RO
     - 0
     - 
     - An apply is pending.
   * - 
     - 
     - APPLY_REFUSED [1]
     - RO
     - 0
     - 
     - The latest apply request was refused. Cleared by an accepted one.
   * - 
     - 
     - SWITCHING [2]
     - RO
     - 0
     - 
     - The regulator is switching.
   * - 
     - 
     - SENSE_FAULT [3]
     - RO
     - 0
     - 
     - Sense fault level.
   * - 
     - 
     - TARGET_CLAMPED [4]
     - RO
     - 0
     - 
     - The target in force was clamped.
   * - 
     - 
     - RESIDUE_ERROR [5]
     - RO
     - 0
     - 
     - The residue reached its bound (sticky until rst_n).
   * - 
     - 
     - TARGET_WRITTEN [6]
     - RO
     - 0
     - 
     - TARGET was written since the last apply.
   * - 0x00C
     - IRQ_STATUS
     - APPLY_DONE [0]
     - W1C
     - 0
     - direct
     - An apply took effect.
   * - 
     - 
     - APPLY_REFUSED [1]
     - W1C
     - 0
     - direct
     - An apply request was refused.
   * - 
     - 
     - SENSE_FAULT [2]
     - W1C
     - 0
     - direct
     - Rising edge of the sense fault.
   * - 
     - 
     - RESIDUE_ERROR [3]
     - W1C
     - 0
     - direct
     - Rising edge of the residue error.
   * - 
     - 
     - TARGET_CLAMPED [4]
     - W1C
     - 0
     - direct
     - Rising edge of the target clamp.
   * - 
     - 
     - CAL_REJECT [8]
     - W1C
     - 0
     - direct
     - A calibration value was out of its plausible range.
   * - 
     - 
     - CAL_RING_STOP [9]
     - W1C
     - 0
     - direct
     - The replica ring stopped toggling.
   * - 
     - 
     - NLT_UNDER [10]
     - W1C
     - 0
     - direct
     - An undershoot event of the transient path started.
   * - 
     - 
     - NLT_OVER [11]
     - W1C
     - 0
     - direct
     - An overshoot event of the transient path started.
   * - 
     - 
     - PH_COUNT [12]
     - W1C
     - 0
     - direct
     - N in force changed by the phase manager.
   * - 
     - 
     - PH_DIODE [13]
     - W1C
     - 0
     - direct
     - Diode emulation was entered or left.
   * - 
     - 
     - BAL_LIMIT [14]
     - W1C
     - 0
     - direct
     - A balance limit event occurred.
   * - 
     - 
     - BAL_CLIP [15]
     - W1C
     - 0
     - direct
     - A balance integrator reached its clip in an update.
   * - 
     - 
     - PROT_FAULT [16]
     - W1C
     - 0
     - direct
     - A protection fault event, report-only ones included.
   * - 
     - 
     - PROT_WARNING [17]
     - W1C
     - 0
     - direct
     - A protection warning rose.
   * - 
     - 
     - PROT_HOLD [18]
     - W1C
     - 0
     - direct
     - Protection entered its Hold state.
   * - 
     - 
     - PROT_HICCUP [19]
     - W1C
     - 0
     - direct
     - A hiccup wait ended and the regulator restarts.
   * - 
     - 
     - PROT_UVLO [20]
     - W1C
     - 0
     - direct
     - UVLO rose.
   * - 
     - 
     - PROT_UVLO_CLEAR [21]
     - W1C
     - 0
     - direct
     - UVLO fell.
   * - 
     - 
     - PROT_LOG_OVERFLOW [22]
     - W1C
     - 0
     - direct
     - A fault-log entry was dropped because the log was full.
   * - 
     - 
     - PROT_RETRY_LIMIT [23]
     - W1C
     - 0
     - direct
     - A hiccup fault turned into Latch at the retry limit.
   * - 
     - 
     - TM_AVG_READY [24]
     - W1C
     - 0
     - direct
     - New telemetry averages were published.
   * - 
     - 
     - TM_VOUT_HIGH [25]
     - W1C
     - 0
     - direct
     - A new Vout peak above ``VOUT_LEVEL.HIGH``.
   * - 
     - 
     - TM_VOUT_LOW [26]
     - W1C
     - 0
     - direct
     - A new Vout minimum below ``VOUT_LEVEL.LOW``.
   * - 
     - 
     - TM_IOUT_HIGH [27]
     - W1C
     - 0
     - direct
     - A new Iout peak above ``IOUT_LEVEL``.
   * - 
     - 
     - TM_POUT_HIGH [28]
     - W1C
     - 0
     - direct
     - A new Pout peak above ``POUT_LEVEL``.
   * - 
     - 
     - TM_ENERGY_WRAP [29]
     - W1C
     - 0
     - direct
     - The energy accumulator wrapped.
   * - 
     - 
     - TM_PG_RISE [30]
     - W1C
     - 0
     - direct
     - ``power_good`` rose.
   * - 
     - 
     - TM_PG_FALL [31]
     - W1C
     - 0
     - direct
     - ``power_good`` fell.
   * - 0x010
     - IRQ_ENABLE
     - [4:0], [31:8]
     - RW
     - 0
     - direct
     - Enable of each IRQ_STATUS bit, same positions.
   * - 0x040
     - PHASE
     - POPULATED [3:0]
     - RW
     - 8
     - staging
     - Populated power stages, 1 to 8.
   * - 
     - 
     - COUNT [11:8]
     - RW
     - 1
     - staging
     - Phase count N, 1 to POPULATED.
   * - 0x044
     - PERIOD
     - PERIOD [8:0]
     - RW
     - 64
     - staging
     - Switching period P in ticks, 64 to 256.
   * - 0x048
     - MIN_TIME
     - MIN_ON [4:0]
     - RW
     - 3
     - staging
     - Minimum on time in ticks, at least 3.
   * - 
     - 
     - MIN_OFF [12:8]
     - RW
     - 3
     - staging
     - Minimum off time in ticks, at least 3.
   * - 0x04C
     - ONTIME_MAX
     - [17:0]
     - RW
     - 0x3FFFF
     - staging
     - Largest loop command u in fine LSB.
   * - 0x080
     - V_TIMING
     - V_LEAD [6:0]
     - RW
     - 20
     - staging
     - V request lead before the subcycle start, ticks.
   * - 
     - 
     - V_BLANK [10:8]
     - RW
     - 1
     - staging
     - Blanking ticks each side of an edge.
   * - 
     - 
     - V_TIMEOUT [14:12]
     - RW
     - 6
     - staging
     - Strobe time-out in clocks after ``V_LATENCY``, shortened to close a
       miss by ``V_LEAD`` - 14 or D_bound - 2 (Sense ports).
   * - 
     - 
     - V_MISS_LIMIT [23:16]
     - RW
     - 8
     - staging
     - Consecutive misses tolerated before the sense fault.
   * - 
     - 
     - V_LATENCY [26:24]
     - RW
     - 6
     - staging
     - V ADC latency in clocks, 1 to 6. Values 0 and 7 act as 6.
   * - 0x084
     - V_OFFSET
     - [15:0]
     - RW
     - 0
     - staging
     - V offset, signed, 1/16 ADC LSB.
   * - 0x088
     - V_GAIN
     - [15:0]
     - RW
     - 16384
     - staging
     - V gain, 14 fraction bits (16384 is 1.0).
   * - 0x08C
     - RIPPLE
     - RIPPLE_STEPS [1:0]
     - RW
     - 3
     - staging
     - log2 of the number of sampling offsets M.
   * - 
     - 
     - RIPPLE_SHIFT [7:4]
     - RW
     - 2
     - staging
     - Learning filter, 2^-shift per sample.
   * - 
     - 
     - RIPPLE_ENABLE [8]
     - RW
     - 1
     - staging
     - Ripple learning on. DC accuracy needs it (sense notes, V trim).
   * - 0x0C0
     - I_BLANK
     - [2:0]
     - RW
     - 1
     - staging
     - Current blanking ticks each side of an edge.
   * - 0x0C4
     - SLOW_AVG
     - [3:0]
     - RW
     - 4
     - staging
     - log2 of the slow-channel average length.
   * - 0x0C8
     - I_SLOPE
     - [15:0]
     - RW
     - 0
     - staging
     - Current rise in one tick for 31.25 uV across the inductor, in
       2^-24 trimmed current LSB. 0 turns the midpoint correction off
       (sense notes, Current sampling).
   * - 0x100 + 4n
     - I_TRIMn (n = 0 to 7)
     - I_OFFSET [13:0]
     - RW
     - 0
     - staging
     - Phase n current offset, signed, 1/16 I-ADC LSB.
   * - 
     - 
     - I_GAIN [31:16]
     - RW
     - 16384
     - staging
     - Phase n current gain, 14 fraction bits.
   * - 0x140
     - TARGET
     - [15:0]
     - RW
     - 25600
     - staging
     - Target voltage, 1/16 ADC LSB (25600 is 0.8 V).
   * - 0x144
     - TARGET_LIMIT
     - TARGET_MIN [15:0]
     - RW
     - 19200
     - staging
     - Lowest target (0.6 V).
   * - 
     - 
     - TARGET_MAX [31:16]
     - RW
     - 38400
     - staging
     - Highest target (1.2 V).
   * - 0x148
     - LOAD_LINE
     - [15:0]
     - RW
     - 0
     - staging
     - Load-line resistance, 16 fraction bits.
   * - 0x14C
     - SOFT_START
     - [2:0]
     - RW
     - 2
     - staging
     - Slew code used by soft start.
   * - 0x160 + 4n
     - SLEW_RATEn (n = 0 to 7)
     - [15:0]
     - RW
     - 32 << n
     - staging
     - Ramp rate of slew code n, 2^-8 of 1/16 ADC LSB per tick.
   * - 0x1C0
     - SCALE
     - [15:0]
     - RW
     - 43008
     - staging
     - Delay-line taps per tick, 10 fraction bits (42.0).
   * - 0x1C4
     - HIGH_TIME
     - [8:0]
     - RW
     - 256
     - staging
     - Clock high time in whole fine LSB. Read and write, not used by the
       block, because no edge is placed from the clock high time.
   * - 0x200 + 32b
     - KPb (b = 0 to 7)
     - [17:0]
     - RW
     - 0
     - staging
     - Proportional coefficient of bank b (N = b + 1), signed.
   * - 0x204 + 32b
     - KIb
     - [17:0]
     - RW
     - 0
     - staging
     - Integral coefficient, signed.
   * - 0x208 + 32b
     - KDb
     - [17:0]
     - RW
     - 0
     - staging
     - Derivative coefficient, signed.
   * - 0x20C + 32b
     - SHIFTb
     - [4:0]
     - RW
     - 0
     - staging
     - Post-shift, 0 to 16.
   * - 0x210 + 32b
     - INT_MINb
     - [19:0]
     - RW
     - 0
     - staging
     - Lower integrator limit, signed, fine LSB.
   * - 0x214 + 32b
     - INT_MAXb
     - [19:0]
     - RW
     - 0
     - staging
     - Upper integrator limit, signed, fine LSB.
   * - 0x300
     - V_UNBLANKED
     - [15:0]
     - RO
     - 0
     - 
     - V requests issued unblanked.
   * - 0x304
     - V_UNEXPECTED
     - [15:0]
     - RO
     - 0
     - 
     - V strobes with no request outstanding.
   * - 0x308
     - V_MISSED
     - [15:0]
     - RO
     - 0
     - 
     - V requests with no valid strobe in time.
   * - 0x30C
     - I_UNBLANKED
     - [15:0]
     - RO
     - 0
     - 
     - Current requests issued unblanked.
   * - 0x310
     - RESIDUE_ERRORS
     - [15:0]
     - RO
     - 0
     - 
     - Times the residue reached its bound.
   * - 0x314
     - GUARD_CORRECTIONS
     - [15:0]
     - RO
     - 0
     - 
     - Edges corrected by the output-stage guard.
   * - 0x318
     - LATE_PLANS
     - [15:0]
     - RO
     - 0
     - 
     - Plans dropped because their subcycle had started (DPWM notes).
   * - 0x340
     - VOLT
     - [31:0]
     - RO
     - 0
     - 
     - Latest trimmed V sample, 1/16 ADC LSB.
   * - 0x344
     - REFERENCE
     - [15:0]
     - RO
     - 0
     - 
     - Reference after ramp and load line, 1/16 ADC LSB.
   * - 0x348
     - ONTIME
     - [17:0]
     - RO
     - 0
     - 
     - Latest compensator output u, fine LSB.
   * - 0x34C
     - RESIDUE
     - [31:0]
     - RO
     - 0
     - 
     - Residue that the comb adds to the next command, fine LSB.
   * - 0x350
     - CURRENT
     - [31:0]
     - RO
     - 0
     - 
     - Total current, 1/16 I-ADC LSB.
   * - 0x354
     - VIN
     - [11:0]
     - RO
     - 0
     - 
     - Averaged Vin code, 4 mV per LSB.
   * - 0x358
     - TEMP
     - [11:0]
     - RO
     - 0
     - 
     - Averaged temperature code.

Every address outside this table is unmapped, including the two words at
0x218 + 32b and 0x21C + 32b of each bank.

Bytes 0x400 to 0xBFF are eight windows of 64 words, one for each unit that
keeps its own registers. A window whose unit is not in the build is
unmapped.

.. list-table::
   :header-rows: 1

   * - window
     - unit
   * - 0x400 to 0x4FF
     - delay-line calibration
   * - 0x500 to 0x5FF
     - transient path
   * - 0x600 to 0x6FF
     - phase manager
   * - 0x700 to 0x7FF
     - active balance
   * - 0x800 to 0x8FF
     - protection
   * - 0x900 to 0x9FF
     - fault log
   * - 0xA00 to 0xAFF
     - telemetry
   * - 0xB00 to 0xBFF
     - reserved, unmapped

Calibration window
~~~~~~~~~~~~~~~~~~

The delay-line calibration registers are direct. The engine takes
``CAL_CODE`` and ``CAL_WINDOW`` at the start of each block, as the DPWM notes
describe, so a write there is never refused and never disturbs a measurement
in progress.

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x400
     - CAL_CTRL
     - ENABLE [0]
     - RW
     - 1
     - direct
     - Run the calibration engine and the replica ring.
   * - 
     - 
     - OVERRIDE [1]
     - RW
     - 0
     - direct
     - The distributor takes SCALE instead of the measured scale, and
       switching may start without a valid measurement.
   * - 0x404
     - CAL_CODE
     - CODE_LO [4:0]
     - RW
     - 0
     - direct
     - Low ring code.
   * - 
     - 
     - CODE_HI [12:8]
     - RW
     - 31
     - direct
     - High ring code, above CODE_LO.
   * - 0x408
     - CAL_WINDOW
     - WINDOW [3:0]
     - RW
     - 9
     - direct
     - log2 of the ring periods counted at each code, 8 to 12. Values
       outside are taken as the nearest end.
   * - 
     - 
     - HIGH_CYCLES [10:8]
     - RW
     - 4
     - direct
     - log2 of the cycles in a high-time block, 0 to 6. The value 7 is
       taken as 6.
   * - 0x40C
     - CAL_SCALE_LIMIT
     - SCALE_MIN [15:0]
     - RW
     - 31744
     - direct
     - Lowest plausible scale (31.0 taps per tick, so that 31 taps stay
       within a tick).
   * - 
     - 
     - SCALE_MAX [31:16]
     - RW
     - 63488
     - direct
     - Highest plausible scale (62.0 taps per tick).
   * - 0x410
     - CAL_HIGH_LIMIT
     - HIGH_MIN [8:0]
     - RW
     - 205
     - direct
     - Lowest plausible high time, whole fine LSB (40%).
   * - 
     - 
     - HIGH_MAX [24:16]
     - RW
     - 307
     - direct
     - Highest plausible high time, whole fine LSB (60%).
   * - 0x414
     - CAL_STATUS
     - VALID [0]
     - RO
     - 0
     - 
     - A scale and a high time have been accepted since reset.
   * - 
     - 
     - FAULT [1]
     - RO
     - 0
     - 
     - A value was rejected or the ring stopped, and no clean block has
       ended since.
   * - 
     - 
     - RING_STOPPED [2]
     - RO
     - 0
     - 
     - The latest fault was a stopped ring.
   * - 
     - 
     - BUSY [3]
     - RO
     - 0
     - 
     - The ring is enabled and a cycle is in progress.
   * - 0x418
     - CAL_SCALE
     - [15:0]
     - RO
     - 0
     - 
     - Latest accepted scale, taps per tick with 10 fraction bits.
   * - 0x41C
     - CAL_HIGH_TIME
     - [12:0]
     - RO
     - 0
     - 
     - Latest accepted clock high time, fine LSB with 4 fraction bits
       (1/16 fine LSB), for information.
   * - 0x420
     - CAL_ACCEPTED
     - [15:0]
     - RO
     - 0
     - 
     - Accepted scale measurements.
   * - 0x424
     - CAL_REJECTED
     - [15:0]
     - RO
     - 0
     - 
     - Rejected scales and high times, and stopped rings.

Every other address of the window is unmapped. CAL_ACCEPTED and CAL_REJECTED
stop at 65535 and are cleared only by rst_n.

Transient path window
~~~~~~~~~~~~~~~~~~~~~

The configuration of the transient path is staged like the loop's own and
goes into force at an apply (at the boundary, or at once while stopped).
Words of the window not listed are unmapped. The transient path note gives
the rules behind the fields. Thresholds and release levels are distances
from the reference in ADC LSB (0.5 mV).

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x500
     - NLT_CTRL
     - UNDER_EN [0]
     - RW
     - 0
     - staging
     - Undershoot events allowed.
   * - 
     - 
     - OVER_EN [1]
     - RW
     - 0
     - staging
     - Overshoot events allowed.
   * - 
     - 
     - UNDER_COUNT [5:4]
     - RW
     - 0
     - staging
     - Consecutive samples below the threshold that start an undershoot,
       minus one (1 to 4 samples).
   * - 
     - 
     - OVER_COUNT [9:8]
     - RW
     - 0
     - staging
     - Consecutive samples above the threshold that start an overshoot,
       minus one.
   * - 0x504
     - NLT_UNDER
     - THRESHOLD [9:0]
     - RW
     - 40
     - staging
     - An undershoot sample is more than this below the reference.
   * - 
     - 
     - RELEASE [25:16]
     - RW
     - 10
     - staging
     - The event ends on a sample no more than this below the reference.
   * - 0x508
     - NLT_OVER
     - THRESHOLD [9:0]
     - RW
     - 40
     - staging
     - An overshoot sample is more than this above the reference.
   * - 
     - 
     - RELEASE [25:16]
     - RW
     - 10
     - staging
     - The event ends on a sample no more than this above the reference.
   * - 0x50C
     - NLT_TIME
     - UNDER_MAX [11:0]
     - RW
     - 16
     - staging
     - Longest undershoot event in clocks (0 acts as 1).
   * - 
     - 
     - OVER_MAX [27:16]
     - RW
     - 256
     - staging
     - Longest overshoot event in clocks (0 acts as 1).
   * - 0x510
     - NLT_LOCKOUT
     - [11:0]
     - RW
     - 256
     - staging
     - Clocks after an event in which no event starts.
   * - 0x540
     - NLT_STATUS
     - UNDER_ACTIVE [0]
     - RO
     - 0
     - 
     - An undershoot event is active (force-on).
   * - 
     - 
     - OVER_ACTIVE [1]
     - RO
     - 0
     - 
     - An overshoot event is active (force-off).
   * - 
     - 
     - LOCKOUT [2]
     - RO
     - 0
     - 
     - The lockout after an event is running.
   * - 0x544
     - NLT_UNDER_EVENTS
     - [15:0]
     - RO
     - 0
     - 
     - Undershoot events started.
   * - 0x548
     - NLT_OVER_EVENTS
     - [15:0]
     - RO
     - 0
     - 
     - Overshoot events started.
   * - 0x54C
     - NLT_TIMEOUTS
     - [15:0]
     - RO
     - 0
     - 
     - Events whose length reached their UNDER_MAX or OVER_MAX.

The three counters stop at 65535 and are cleared only by rst_n.

Phase manager window
~~~~~~~~~~~~~~~~~~~~

Every register of the phase manager is direct. Words of the window not
listed, PH_ADD7 (0x63C) and PH_SHED0 (0x640) included, are unmapped. The
phase manager and light load notes give the rules behind the fields.

The reset values of PH_DIODE_LEVEL, PH_DIODE_DROP and PH_LIGHT_KP to
PH_LIGHT_GAIN form one setting, for the stage of the phase manager notes at
the reset period of 64 ticks, so setting PH_CTRL.DIODE alone turns diode
emulation on there. PH_LIGHT_KD resets to zero, a safe value whose reason
the notes give. PH_CTRL resets with every mode off. The PH_ADDn reset
value never adds, and the PH_SHEDn reset value sheds only at a negative
level. The notes give the reasons (Reset values).

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x600
     - PH_CTRL
     - AUTO [0]
     - RW
     - 0
     - direct
     - Automatic shedding and adding by the phase manager.
   * - 
     - 
     - UNDERSHOOT_ADD [1]
     - RW
     - 0
     - direct
     - Restart the grid with every populated phase on an undershoot.
   * - 
     - 
     - DIODE [2]
     - RW
     - 0
     - direct
     - Diode emulation at light load and through soft start.
   * - 0x604
     - PH_TIMING
     - MIN_COUNT [3:0]
     - RW
     - 1
     - direct
     - Smallest N the manager chooses.
   * - 
     - 
     - DWELL [15:8]
     - RW
     - 16
     - direct
     - Consecutive period starts a comparison must hold before an N decision or a diode-emulation entry or exit (0 acts as 1).
   * - 
     - 
     - FILTER_SHIFT [19:16]
     - RW
     - 4
     - direct
     - Current filter, 2^-shift per period.
   * - 0x608
     - PH_STATUS
     - COUNT [3:0]
     - RO
     - 1
     - 
     - N in force.
   * - 
     - 
     - TARGET [11:8]
     - RO
     - 1
     - 
     - N the manager asks for.
   * - 
     - 
     - DIODE [16]
     - RO
     - 0
     - 
     - Diode emulation is on.
   * - 0x60C
     - PH_LEVEL
     - [31:0]
     - RO
     - 0
     - 
     - Filtered total current, 1/16 I-ADC LSB, signed.
   * - 0x610
     - PH_DIODE_LEVEL
     - ENTER [15:0]
     - RW
     - 159
     - direct
     - Diode emulation starts below this level at N = 1.
   * - 
     - 
     - EXIT [31:16]
     - RW
     - 238
     - direct
     - Diode emulation ends above this level, or after an on-time that delivers more than it.
   * - 0x614
     - PH_LIGHT_CURRENT
     - [15:0]
     - RO
     - 0
     - 
     - Latest light-load average of phase 0, 1/16 I-ADC LSB.
   * - 0x618
     - PH_DIODE_DROP
     - [7:0]
     - RW
     - 175
     - direct
     - Freewheel drop of the power stage while it is tri-stated, Vin LSB
       (4 mV). The reset value is a 0.7 V body diode. A stage whose diode
       emulation conducts through its low-side FET needs 0.
   * - 0x620 + 4n
     - PH_ADDn (n = 0 to 6)
     - [17:0]
     - RW
     - 0x3FFFF
     - direct
     - Add a phase when the level is above this at N = n + 1.
   * - 0x640 + 4n
     - PH_SHEDn (n = 1 to 7)
     - [17:0]
     - RW
     - 0
     - direct
     - Shed a phase when the level is below this at N = n + 1.
   * - 0x660
     - PH_LIGHT_KP
     - [17:0]
     - RW
     - 52736
     - direct
     - Proportional coefficient of the light-load bank, signed.
   * - 0x664
     - PH_LIGHT_KI
     - [17:0]
     - RW
     - 5274
     - direct
     - Integral coefficient of the light-load bank, signed.
   * - 0x668
     - PH_LIGHT_KD
     - [17:0]
     - RW
     - 0
     - direct
     - Derivative coefficient of the light-load bank, signed. The bank of
       the phase manager notes uses 39552. The reset value of zero keeps
       diode emulation through a slow load ramp.
   * - 0x66C
     - PH_LIGHT_SHIFT
     - [4:0]
     - RW
     - 8
     - direct
     - Post-shift of the light-load bank, 0 to 16.
   * - 0x670
     - PH_LIGHT_INT_MIN
     - [19:0]
     - RW
     - 0
     - direct
     - Lower integrator limit in diode emulation, signed, fine LSB.
   * - 0x674
     - PH_LIGHT_INT_MAX
     - [19:0]
     - RW
     - 131071
     - direct
     - Upper integrator limit in diode emulation, signed, fine LSB.
   * - 0x678
     - PH_LIGHT_GAIN
     - [15:0]
     - RW
     - 6635
     - direct
     - Entry gain, 4 fraction bits. The entry on-time is
       sqrt(PH_LEVEL * P * PH_LIGHT_GAIN / 16) in fine LSB.
   * - 0x67C
     - PH_LIGHT_ONTIME
     - [17:0]
     - RO
     - 0
     - 
     - Entry on-time for the latest level, fine LSB.
   * - 0x680
     - PH_ADDS
     - [15:0]
     - RO
     - 0
     - 
     - Decisions to add a phase.
   * - 0x684
     - PH_SHEDS
     - [15:0]
     - RO
     - 0
     - 
     - Decisions to shed a phase.
   * - 0x688
     - PH_RESTARTS
     - [15:0]
     - RO
     - 0
     - 
     - Immediate adds on undershoot.
   * - 0x68C
     - PH_DIODE_ENTRIES
     - [15:0]
     - RO
     - 0
     - 
     - Entries into diode emulation.

Notes on the fields:

* VOLT, RESIDUE and CURRENT are signed and read sign-extended to 32 bits.
* RESIDUE reads the distributor's residue of the latest plan as the comb
  adds it. It reads zero while switching is stopped or stops in the next
  clock, and after a start or a grid restart until the plan of the first
  token after it.
  Signed configuration fields (V_OFFSET, I_OFFSET, KP, KI, KD, INT_MIN,
  INT_MAX and their PH_LIGHT counterparts) read back as written, with the reserved bits above them at zero.
* The six counters at 0x300 belong to their units. They count from zero
  after rst_n, stop at 65535 and are cleared only by rst_n.
* The RO values at 0x300 and 0x340 come from the units and read zero after
  rst_n until a unit updates them.

Active balance window
~~~~~~~~~~~~~~~~~~~~~

The balance unit's registers follow the rules above. Its configuration
fields are staging copies, in force after an apply and whenever the regulator
is not switching. Their use is described in the balance unit's note.

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x700
     - BAL_CTRL
     - ENABLE [0]
     - RW
     - 0
     - staging
     - Balance loop on. Off, every trim and integrator is zero.
   * - 
     - 
     - LIMIT_ENABLE [1]
     - RW
     - 0
     - staging
     - Cycle-by-cycle current limit on.
   * - 0x704
     - BAL_GAIN
     - [15:0]
     - RW
     - 0
     - staging
     - Integrator gain, fine LSB per 1/16 I-ADC LSB per period, 20
       fraction bits.
   * - 0x708
     - BAL_CLIP
     - [13:0]
     - RW
     - 1024
     - staging
     - Integrator bound, fine LSB.
   * - 0x70C
     - BAL_LIMIT
     - LIMIT [14:0]
     - RW
     - 0x7FFF
     - staging
     - Current limit, 1/16 I-ADC LSB.
   * - 
     - 
     - SLOPE [27:16]
     - RW
     - 0
     - staging
     - Current rise per tick of on-time, 1/16 I-ADC LSB, for the peak
       estimate.
   * - 0x710
     - BAL_STATUS
     - AT_CLIP [7:0]
     - RO
     - 0
     - 
     - Phases whose integrator is at a bound after the latest update.
   * - 0x714
     - BAL_PROP
     - [15:0]
     - RW
     - 0
     - staging
     - Proportional gain, fine LSB per 1/16 I-ADC LSB of error change,
       16 fraction bits.
   * - 0x720 + 4n
     - BAL_TRIMn (n = 0 to 7)
     - [31:0]
     - RO
     - 0
     - 
     - Trim t[n] handed to the distributor, fine LSB, signed.
   * - 0x740 + 4n
     - BAL_CORRn (n = 0 to 7)
     - [31:0]
     - RO
     - 0
     - 
     - Integer part xi[n] of the integrator, fine LSB, signed.
   * - 0x760 + 4n
     - BAL_LIMIT_EVENTSn (n = 0 to 7)
     - [15:0]
     - RO
     - 0
     - 
     - Limit events of phase n, saturating at 65535, cleared by rst_n.

Every other address of the window is unmapped. BAL_TRIMn and BAL_CORRn read
sign-extended to 32 bits.

Protection window
~~~~~~~~~~~~~~~~~

Every protection register is direct and takes effect on the clock after
the write. The sticky bits are cleared through ``PROT_CLEAR``, which reads
0, so a write whose ``pstrb`` leaves out a byte never clears the bits in it. Words of the window not listed are unmapped. The protection note
gives the rules behind the fields. Voltage levels are distances from the
reference in ADC LSB (0.5 mV). Current levels compare with the trimmed
currents, temperature and Vin levels with the slow-channel averages
(``TEMP`` and ``VIN``).

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x800
     - PROT_ENABLE
     - [10:0]
     - RW
     - 0x044
     - direct
     - One bit per fault kind (bit k is kind k). A source that is
       not enabled raises no fault and no warning.
   * - 0x804
     - PROT_ACTION
     - [21:0]
     - RW
     - 0x3000
     - direct
     - Action of kind k in bits 2k+1 to 2k: 0 None, 1 Shutdown,
       2 Hiccup, 3 Latch. Bits 11:10 (UVLO) are reserved.
   * - 0x808
     - PROT_HICCUP
     - WAIT [15:0]
     - RW
     - 250
     - direct
     - Hiccup wait in units of 256 clocks (0 acts as 1).
   * - 
     - 
     - RETRY [19:16]
     - RW
     - 3
     - direct
     - Restarts in a row before a hiccup fault latches.
   * - 0x80C
     - PROT_VOLT
     - OVP [11:0]
     - RW
     - 640
     - direct
     - OVP level above the reference, ADC LSB.
   * - 
     - 
     - UVP [27:16]
     - RW
     - 400
     - direct
     - UVP level below the reference, ADC LSB.
   * - 0x810
     - PROT_VOLT_WARN
     - OVP [11:0]
     - RW
     - 480
     - direct
     - OVP warning level above the reference, ADC LSB.
   * - 
     - 
     - UVP [27:16]
     - RW
     - 300
     - direct
     - UVP warning level below the reference, ADC LSB.
   * - 0x814
     - PROT_OC_PHASE
     - FAULT [14:0]
     - RW
     - 0x7FFF
     - direct
     - Phase overcurrent level, 1/16 I-ADC LSB.
   * - 
     - 
     - WARN [30:16]
     - RW
     - 0x7FFF
     - direct
     - Phase overcurrent warning level, 1/16 I-ADC LSB.
   * - 0x818
     - PROT_OC_TOTAL
     - [17:0]
     - RW
     - 0x3FFFF
     - direct
     - Total overcurrent level, 1/16 I-ADC LSB.
   * - 0x81C
     - PROT_OC_TOTAL_WARN
     - [17:0]
     - RW
     - 0x3FFFF
     - direct
     - Total overcurrent warning level, 1/16 I-ADC LSB.
   * - 0x820
     - PROT_OC_COUNT
     - LIMIT [3:0]
     - RW
     - 4
     - direct
     - Periods in a row with a limit event of one phase that raise
       the current-limit fault (0 acts as 1).
   * - 
     - 
     - SAMPLES [7:4]
     - RW
     - 0
     - direct
     - Current samples of one phase in a row above
       ``PROT_OC_PHASE.FAULT`` that raise the phase overcurrent fault
       (0 acts as 1).
   * - 0x824
     - PROT_TEMP
     - FAULT [11:0]
     - RW
     - 0xFFF
     - direct
     - OTP is raised above this temperature code.
   * - 
     - 
     - RELEASE [27:16]
     - RW
     - 0xF00
     - direct
     - OTP is dropped below this temperature code.
   * - 0x828
     - PROT_TEMP_WARN
     - [11:0]
     - RW
     - 0xFFF
     - direct
     - OTP warning above this temperature code.
   * - 0x82C
     - PROT_UVLO
     - RISE [11:0]
     - RW
     - 2250
     - direct
     - UVLO is dropped above this Vin code (9.0 V).
   * - 
     - 
     - FALL [27:16]
     - RW
     - 2125
     - direct
     - UVLO is raised below this Vin code (8.5 V).
   * - 0x830
     - PROT_STAGE
     - DEGLITCH [7:0]
     - RW
     - 4
     - direct
     - Clocks in a row a synchronized stage-fault pin must be low
       (0 acts as 1).
   * - 0x834
     - PROT_CLEAR
     - CLEAR [0]
     - W1S
     - 0
     - direct
     - Release every latched, shutdown and hiccup reason and the
       retry count, in Wait and Hold only. Reads 0.
   * - 
     - 
     - ALERT [1]
     - W1S
     - 0
     - direct
     - Clear ``PROT_ALERT.ALERT``. Reads 0.
   * - 
     - 
     - WARNING [2]
     - W1S
     - 0
     - direct
     - Clear every bit of ``PROT_WARNING``. Reads 0.
   * - 0x840
     - PROT_STATUS
     - STATE [1:0]
     - RO
     - 0
     - 
     - Sequence state: 0 Run, 1 Stop, 2 Wait, 3 Hold.
   * - 
     - 
     - OVP_LOW [2]
     - RO
     - 0
     - 
     - Every populated phase is held low after OVP.
   * - 
     - 
     - BLOCK [3]
     - RO
     - 0
     - 
     - PWM high is blocked (Wait or Hold).
   * - 
     - 
     - UVLO [4]
     - RO
     - 0
     - 
     - UVLO is raised.
   * - 
     - 
     - HICCUP [5]
     - RO
     - 0
     - 
     - A Hiccup reason is set.
   * - 
     - 
     - SHUTDOWN [6]
     - RO
     - 0
     - 
     - A Shutdown reason is set.
   * - 
     - 
     - LATCH [7]
     - RO
     - 0
     - 
     - A Latch reason is set.
   * - 
     - 
     - RETRIES [11:8]
     - RO
     - 0
     - 
     - Hiccup restarts in a row.
   * - 
     - 
     - FIRST_KIND [19:16]
     - RO
     - 0
     - 
     - Kind of the fault that started the latest sequence.
   * - 
     - 
     - FIRST_PHASE [22:20]
     - RO
     - 0
     - 
     - Phase of that fault (0 for kinds without a phase).
   * - 0x844
     - PROT_ACTIVE
     - [10:0]
     - RO
     - 0x020
     - 
     - Condition of each kind on this clock, enabled or not. UVLO's
       condition (bit 5) is present from the first clock after rst_n,
       because VIN reads 0 until the first Vin average.
   * - 0x848
     - PROT_WARNING
     - PHASE_OC [0]
     - RO
     - 0
     - 
     - A phase overcurrent warning rose.
   * - 
     - 
     - TOTAL_OC [1]
     - RO
     - 0
     - 
     - A total overcurrent warning rose.
   * - 
     - 
     - OVP [2]
     - RO
     - 0
     - 
     - An OVP warning rose.
   * - 
     - 
     - UVP [3]
     - RO
     - 0
     - 
     - A UVP warning rose.
   * - 
     - 
     - OTP [4]
     - RO
     - 0
     - 
     - An OTP warning rose.
   * - 0x84C
     - PROT_ALERT
     - ALERT [0]
     - RO
     - 0
     - 
     - Set by every fault event and warning. ``alert_n`` is low
       while it is set.
   * - 0x850
     - PROT_STAGE_PINS
     - [7:0]
     - RO
     - 0
     - 
     - Deglitched stage faults, one bit per phase.

Fault log window
~~~~~~~~~~~~~~~~

The log is read only, apart from its clear. Words of the window not listed
are unmapped. An entry at or above COUNT reads as zero. A read returns the
log as it was in the wait-state clock, so an entry written on the edge
that ends the wait state shows in the next read. Entries of events decided
on one clock are written together in ascending kind order, and entries of
events decided on the clock of a clear are written after the clear, from
index 0.

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0x900 + 8i
     - LOG_ENTRYi (i = 0 to 15)
     - KIND [3:0]
     - RO
     - 0
     - 
     - Fault kind of entry i.
   * - 
     - 
     - PHASE [6:4]
     - RO
     - 0
     - 
     - Phase of entry i.
   * - 
     - 
     - VALID [7]
     - RO
     - 0
     - 
     - Entry i holds a fault (i below COUNT).
   * - 
     - 
     - VALUE [31:16]
     - RO
     - 0
     - 
     - Measured value of entry i, as the protection note lists.
   * - 0x904 + 8i
     - LOG_STAMPi (i = 0 to 15)
     - [31:0]
     - RO
     - 0
     - 
     - TIMESTAMP of the clock that decided entry i's event.
   * - 0x980
     - LOG_STATUS
     - COUNT [4:0]
     - RO
     - 0
     - 
     - Entries held, 0 to 16.
   * - 
     - 
     - OVERFLOW [8]
     - RO
     - 0
     - 
     - An entry was dropped since the latest clear.
   * - 0x984
     - LOG_CLEAR
     - CLEAR [0]
     - W1S
     - 0
     - direct
     - Empty the log and clear OVERFLOW. Reads 0.
   * - 0x988
     - TIMESTAMP
     - [31:0]
     - RO
     - 0
     - 
     - Clocks since the release of the core reset, wrapping.

Telemetry window
~~~~~~~~~~~~~~~~

Every telemetry register is direct, because telemetry does not feed the
loop. A write acts on the edge that ends its access phase and is never
refused for a pending apply. The telemetry notes give the rules, the
scales and the outcome where a clear meets a sample. Signed readings and
levels are marked, readings read sign-extended to 32 bits, and levels read
back as written with the bits above them at zero.

.. list-table::
   :header-rows: 1
   :widths: 9 18 12 8 14 8 31

   * - address
     - register
     - field
     - access
     - reset
     - kind
     - meaning
   * - 0xA00
     - TELEM_CTRL
     - AVG_LOG2 [4:0]
     - RW
     - 8
     - direct
     - log2 of the samples per average, 0 to 16 (above 16 acts as 16). A write that changes it restarts the block in progress.
   * - 0xA04
     - TELEM_CMD
     - CLEAR_PEAKS [0]
     - W1S
     - 0
     - direct
     - Writing 1 clears the six peak and minimum registers. Reads 0.
   * - 
     - 
     - CLEAR_ENERGY [1]
     - W1S
     - 0
     - direct
     - Writing 1 sets the energy accumulator to zero and clears ENERGY_WRAP. Reads 0.
   * - 
     - 
     - SNAPSHOT [2]
     - W1S
     - 0
     - direct
     - Writing 1 copies the energy accumulator into ENERGY_LO and ENERGY_HI, before a clear in the same write. Reads 0.
   * - 0xA08
     - TELEM_STATUS
     - POWER_GOOD [0]
     - RO
     - 0
     - 
     - Level of the ``power_good`` pin.
   * - 
     - 
     - IN_WINDOW [1]
     - RO
     - 0
     - 
     - The latest sample was within PG_WINDOW of the reference.
   * - 
     - 
     - ENERGY_WRAP [2]
     - RO
     - 0
     - 
     - The energy accumulator wrapped since the last CLEAR_ENERGY.
   * - 
     - 
     - AVG_VALID [3]
     - RO
     - 0
     - 
     - Averages have been published since rst_n.
   * - 0xA10
     - VOUT_LEVEL
     - HIGH [15:0]
     - RW
     - 65535
     - direct
     - TM_VOUT_HIGH level, 1/16 ADC LSB.
   * - 
     - 
     - LOW [31:16]
     - RW
     - 0
     - direct
     - TM_VOUT_LOW level, 1/16 ADC LSB.
   * - 0xA14
     - IOUT_LEVEL
     - [18:0]
     - RW
     - 0x3FFFF
     - direct
     - TM_IOUT_HIGH level, signed, 1/16 I-ADC LSB.
   * - 0xA18
     - POUT_LEVEL
     - [26:0]
     - RW
     - 0x3FFFFFF
     - direct
     - TM_POUT_HIGH level, signed, POUT LSB.
   * - 0xA20
     - PG_WINDOW
     - LOW [9:0]
     - RW
     - 100
     - direct
     - Power-good window below the reference, ADC LSB.
   * - 
     - 
     - HIGH [25:16]
     - RW
     - 100
     - direct
     - Power-good window above the reference, ADC LSB.
   * - 0xA24
     - PG_DELAY
     - [15:0]
     - RW
     - 0
     - direct
     - Time the window must hold before ``power_good`` rises, in units of 64 clocks (1 us).
   * - 0xA40
     - VOUT_AVG
     - [15:0]
     - RO
     - 0
     - 
     - Averaged Vout, 1/16 ADC LSB.
   * - 0xA44
     - IOUT_AVG
     - [31:0]
     - RO
     - 0
     - 
     - Averaged Iout, 1/16 I-ADC LSB, signed.
   * - 0xA48
     - POUT_AVG
     - [31:0]
     - RO
     - 0
     - 
     - Averaged Pout, ADC LSB times I-ADC LSB, signed.
   * - 0xA4C
     - AVG_BLOCKS
     - [15:0]
     - RO
     - 0
     - 
     - Averages published, stops at 65535, cleared only by rst_n.
   * - 0xA50
     - VOUT_PEAK
     - [15:0]
     - RO
     - 0
     - 
     - Highest Vout sample since the last clear.
   * - 0xA54
     - VOUT_MIN
     - [15:0]
     - RO
     - 0xFFFF
     - 
     - Lowest Vout sample since the last clear.
   * - 0xA58
     - IOUT_PEAK
     - [31:0]
     - RO
     - 0xFFFC0000
     - 
     - Highest Iout sample since the last clear, signed.
   * - 0xA5C
     - IOUT_MIN
     - [31:0]
     - RO
     - 0x0003FFFF
     - 
     - Lowest Iout sample since the last clear, signed.
   * - 0xA60
     - POUT_PEAK
     - [31:0]
     - RO
     - 0xFC000000
     - 
     - Highest Pout sample since the last clear, signed.
   * - 0xA64
     - POUT_MIN
     - [31:0]
     - RO
     - 0x03FFFFFF
     - 
     - Lowest Pout sample since the last clear, signed.
   * - 0xA68
     - ENERGY_LO
     - [31:0]
     - RO
     - 0
     - 
     - Energy snapshot, bits 31:0, POUT LSB times one clock.
   * - 0xA6C
     - ENERGY_HI
     - [31:0]
     - RO
     - 0
     - 
     - Energy snapshot, bits 63:32.

Every other address of the window is unmapped.

Apply
-----

The loop reads its configuration through staging copies. Software writes
the staging registers, then writes 1 to ``CTRL.APPLY``. The apply is then
pending (``CTRL.APPLY`` and ``STATUS.APPLY_PENDING`` read 1). While the
regulator is switching, the apply is scheduled at the first period
boundary for which the apply is pending in the clock before the V request
that precedes its subcycle-0 request is issued (at N = 1, the subcycle-0
request of the period before). The subcycle-0 request's token carries the
apply mark, and each stage of the loop copies its own fields from the
staging registers when the marked token reaches it. The reference and the
output stage copy theirs at the boundary, which is also where the pending
flag clears and ``IRQ_STATUS.APPLY_DONE`` is set.

While the timebase is not running (``CTRL.ENABLE`` low, or the timebase
still building its tables after ENABLE is set) there is no boundary to wait
for. The apply then takes effect at once, and the pending flag reads 1 in
the four clocks after the write and 0 from the fifth. ENABLE itself is
direct and never waits for an apply.

* A staging write while an apply is pending completes with ``pslverr`` and
  no effect.
* Writing ``CTRL.APPLY`` while an apply is already pending has no further
  effect.
* ENABLE shares the byte with APPLY, so software writes APPLY together with
  the present ENABLE value (0x3 while running) to avoid stopping the
  regulator.
* The period changes only while switching is stopped. An apply request
  whose staged PERIOD differs from the period in force while
  ``STATUS.SWITCHING`` is high is refused. It does not become pending, sets
  ``STATUS.APPLY_REFUSED`` and ``IRQ_STATUS.APPLY_REFUSED`` and has no other
  effect. The period in force is the one last applied, or the staged one
  whenever ENABLE and SWITCHING are both low. Software must write PERIOD
  back to the value in force before the next apply succeeds.
* The staged target is copied into force only if TARGET was written (with a
  nonzero strobe on bits 15:0) since the last apply. An apply of other
  fields leaves the target in force, and any fast-port target, untouched.

Interrupts
----------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. Every
IRQ_STATUS bit is sticky. Software clears a bit by writing 1 to it, and a
source that fires on the clock of that write leaves the bit set, for every
bit of the register. Each source sets its bit as follows.

* APPLY_DONE and APPLY_REFUSED are set by the apply logic.
* SENSE_FAULT, RESIDUE_ERROR and TARGET_CLAMPED are set on a clock where the
  unit's level is high and was low on the previous clock, or on the first
  clock after core reset if it is high then.
* CAL_REJECT and CAL_RING_STOP are set on the clock where the calibration
  engine rejects a value or finds the ring stopped, once per event.
* NLT_UNDER and NLT_OVER are set when a transient event starts.
* PH_COUNT and PH_DIODE are set by the phase manager, as its notes describe.
* BAL_LIMIT is set on every clock with a limit event of any phase, and
  BAL_CLIP at the end of an update in which an integrator's clamp acted.
* Bits 23 to 16 are set by protection on the clocks its note gives.
* TM_AVG_READY to TM_PG_FALL (bits 24 to 31) are set by telemetry, as its
  notes describe.

Resets
------

The two resets are independent. Both must be asserted at power-up with
``clk`` running.

rst_n
~~~~~

``rst_n`` resets the whole regulator, its registers included. It is
synchronized to ``clk``, and the output stage is brought to a safe state
before the core reset is asserted, so no flop the output stage reads changes
in the middle of a cycle. Counted in rising edges of ``clk`` after ``rst_n``
falls:

1. On the second edge the reset request reaches the output stage. From
   then on no phase starts a new pulse.
2. A phase that is high stays high until its minimum on time has passed,
   then low for its minimum off time, and is then tri-stated. Once every
   phase is tri-stated the output stage reports safe.
3. The core reset is asserted on the first edge at which the request and
   the safe report were both high in the preceding clock. At the pins,
   that is the edge that ends the first clock in which every ``pwm_oe`` is
   low, and the fourth edge after ``rst_n`` falls when no phase is
   driving. It is asserted at the latest once the request has been high
   for 64 clocks (the 66th edge), whatever the output stage reports,
   because its state is unknown at power-up.
4. The request is latched. Once the synchronizer has seen ``rst_n`` low,
   the request stays high until the core reset is asserted, even if
   ``rst_n`` has risen again in the meantime, so every pulse that is seen
   gives a full output hold and core reset.
5. The core reset and the request are released on the later of the
   second edge after ``rst_n`` rises and the third edge after the core
   reset is asserted. A high pulse on ``rst_n`` that does not span two
   edges does not release the core reset. If ``rst_n`` falls again before
   the release, the core reset stays asserted, and a fall in the clock
   after the release asserts it again at once without a hold, because the
   output stage cannot have left its reset state by then.

A low pulse on ``rst_n`` is seen when it spans a rising edge of ``clk``
with the setup and hold time of the synchronizer flop, so the minimum pulse
width is one clock period (15.625 ns) plus that margin. Every longer pulse
gives a full reset, however short it is against the output hold. A shorter
pulse may be missed, or may reset the APB port alone. The same minimum
holds at power-up. Note that at power-up the output stage runs from an
unknown state until the core reset is asserted, at most 66 clocks after
``clk`` starts, and the board must keep the power stages disabled until
then. The core reset itself is unknown over that time too. It can come up
asserted and release on one of the first three edges, before the
synchronizer has seen ``rst_n``, and the sequence above then asserts it
again.

``rst_n`` also holds the APB port in reset. The port reset is asserted on
the second edge after ``rst_n`` falls, the edge on which the request
reaches the output stage, and is released on the edge that releases the
core reset. A transfer meets it as it meets ``presetn`` (below), so no APB
transfer is accepted during the hold or the core reset. When ``rst_n``
falls in the clock after the release, the port reset is asserted at once
with the core reset. The fast port behaves as described under Fast command
port.

presetn
~~~~~~~

``presetn`` resets only the APB port. The regulator keeps running and every
register keeps its value. ``presetn`` passes a two-flop synchronizer, so the
APB port reset is asserted on the second edge after ``presetn`` falls and
released on the second edge after it rises. A fall or rise inside the
setup and hold window of the first flop may be taken on that edge or the
next. The port reset changes only on clock edges, so a transfer that meets
it either completes or has no effect, and never changes part of a register:

* A transfer whose last access clock ends on or before the edge that
  asserts the port reset completes normally, and a write takes effect on
  that edge.
* An access clock after that edge completes at once with ``pslverr`` and no
  effect, even if the wait state has passed.
* After the release, a transfer whose setup phase ends on the first or
  second edge after the rise completes with ``pslverr`` on the next edge,
  without a wait state, and one whose setup phase ends on the third edge or
  later completes normally after its wait state.

Because the port samples ``psel`` and ``penable`` until its reset is
asserted, they must meet setup and hold to ``clk`` while ``presetn`` falls,
as at any other time. A requester reset by the same ``presetn`` must
therefore drop ``psel`` on a clock edge.

Ordering
--------

Where two requests meet on one register or resource the outcome is as
follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - outcome
   * - APB TARGET write against a fast-port command
     - The APB target takes its place at its apply, not at its write. A
       fast-port command accepted after the apply's boundary wins. The
       applied APB target wins over every earlier fast-port command.
   * - Fast-port command and apply on the same clock
     - The fast-port command wins.
   * - Apply that does not include a TARGET write
     - The target in force is not touched.
   * - Apply against a period boundary or an N change
     - The apply takes effect at the first period boundary for which the
       apply is pending in the clock before the V request that precedes
       its subcycle-0 request is issued (at N = 1, the subcycle-0 request
       of the period before). An N change from the same apply takes effect
       at that boundary.
   * - Staging write against the apply taking effect
     - A staging write whose last access clock is the clock where the
       apply takes effect is refused with ``pslverr``. One completing in
       the next clock is accepted.
   * - W1C clear against a hardware set on the same clock
     - The set wins and the bit stays set.
   * - Counter read against its increment
     - The read returns the count as it was in the wait state. An
       increment on the edge that ends the wait state shows in the next
       read.
   * - Fault-log clear against new entries on the same clock
     - The clear acts first. The new entries are written from index 0 and
       OVERFLOW stays clear.
   * - Fault-log read against a new entry
     - The read returns the log as it was in the wait-state clock. An
       entry written on the edge that ends the wait state reads as invalid
       and shows in the next read.
   * - Several fault events on one clock
     - One entry per kind, in ascending kind order. Within a kind the entry
       names the lowest phase.
   * - ``PROT_CLEAR`` against a fault event on the same clock
     - The clear acts first and the event's reason is then set, so the
       sequence stays in Hold or Wait for the new fault.
   * - ``PROT_CLEAR.ALERT`` or ``PROT_CLEAR.WARNING`` against a set on the same clock
     - The set wins and the bit stays set.
   * - CLEAR_PEAKS against a sample reaching the extremes on the same clock
     - Tracking restarts with that sample. Peak and minimum both take its
       value, and its level interrupts compare it with the cleared values.
   * - CLEAR_ENERGY against the energy addition of the same clock
     - The clear wins. The accumulator reads zero, and that addition
       neither counts nor sets ENERGY_WRAP.
   * - SNAPSHOT and CLEAR_ENERGY in one write
     - The snapshot takes the accumulator before the clear, so no energy
       is lost between the two.
   * - AVG_LOG2 change against a block in progress
     - The block is discarded, with a sample that reaches the sums on the
       edge of the write, and the next sample starts a new one.
   * - ENABLE write against a pending apply
     - Independent. ENABLE acts at once and the apply stays pending until
       its boundary, or takes effect at once when the timebase stops.
