Timing and layout
=================

Wehrlite-VR is timed at 64 MHz (15.625 ns) with the IHP SG13G2 libraries of
the OpenROAD flow, at the slow corner (1.08 V, 125 C) and the fast corner.
The whole design is well above the 40,000 cells that one run of the flow is
sized for, so ``make pnr`` lays it out one unit at a time (``make pnr
PNR_TOP=wv_sense``, then ``wv_comp``, ``wv_dist`` and so on). Every unit
uses the same ``syn/config.mk`` and ``syn/constraint.sdc``. ``make synth``
and ``make sta`` take the whole design, or one unit with the same
``PNR_TOP``. The measured figures are in the README, each with the make
target that took it.

Every module is laid out in exactly one run:

.. list-table::
   :header-rows: 1

   * - run (``PNR_TOP``)
     - holds
   * - ``wv_reset_ctrl``, ``wv_regs``, ``wv_cal``, ``wv_phase``,
       ``wv_timebase``, ``wv_sense``, ``wv_ref``, ``wv_nlt``, ``wv_comp``,
       ``wv_comb``, ``wv_bal``, ``wv_dist``, ``wv_dpwm``, ``wv_prot``,
       ``wv_telem``
     - the unit and every module below it
   * - ``wv_top_glue``
     - the flops and gates of ``wv_top`` itself, ``wv_regs_cal``,
       ``wv_regs_nlt`` and ``wv_regs_phase``

The glue run (``syn/glue.tcl``, which the flow sources after it reads the
RTL) flattens the three register windows into ``wv_top`` and removes every
other unit. Each port of a removed unit that the remaining logic reads or
drives becomes a port of ``wv_top`` named after the unit and the port
(``wv_regs__observe``). A unit port that reaches no gate or flop of the
glue is a wire between two units, or between a unit and a pin. It belongs
to the routing of the chip and is left out. Where such a wire is one bit of
a port that the glue otherwise drives (most of ``dist_dpwm_plan`` is a wire,
and its valid bit is gated), that output bit is tied to 0 in this run, as
it has no gate to time. About 2,900 port bits remain, so the glue's die is
sized from its pins rather than its cells (Flow settings).

A path from a glue input straight to a glue output is timed for setup only.
It runs between two units, and each of them keeps the hold uncertainty and a
minimum delay of 0 at its own port, so delay added in the glue only helps
hold.

Unit port budget
----------------

A unit laid out alone takes the delays on its ports from the unit port
budget, which splits every unit-to-unit path between its two units so that
units laid out alone compose (Microarchitecture, Unit boundaries and
timing). The budget is kept by hand in ``syn/unit_budget.tcl``, which the
SDC reads through ``WV_ROOT``. A port that it leaves out takes 30% of the
period.

``make unit-ports`` runs inside ``make elab``. It asks Yosys, with every
unit kept whole and flattened below, which input bits of a unit reach which
of its output bits through gates only, and fails on such a pair whose two
port delays add up to more than 0.90 of the period. It also fails on a
budget entry that names no unit or port, leaves bits of a port out, or lies
outside 0 to 1. Earlier the budget was derived from the RTL by a script that
traced the netlist itself, and that script also failed when the committed
budget no longer matched which end of each path was registered. That match
is no longer checked by a script. A register moved to or from a unit port
needs a hand edit of the budget, and the whole-design ``make sta`` times
every unit-to-unit path in one netlist.

The glue sees every unit port from the other side. A glue input that
stands for a unit output with output delay D gets 1 - D as input delay, and
a glue output that stands for a unit input with input delay D gets 1 - D as
output delay. A gate of ``wv_top`` between two units therefore has the 10%
of the period that the budget keeps for it, and a window flop has what the
unit at the other end leaves.

Resets
------

The core reset (``core_rst_n``) and the APB port reset (``apb_rst_n``) are
released on a clock edge by the flops of the reset synchronizers in
``wv_reset_ctrl``. In every unit taken alone they arrive as ``rst_n`` and
``apb_rst_n``, which are timed like any other port under the budget (30%
of the period, as they come from a register). Recovery is checked at every
flop against the maximum delay, and removal against the minimum delay of 0.

Only the pins ``rst_n``, ``presetn``, ``stage_fault_n`` and ``ring_out``
have no timing relation to ``clk``, and they stay out of timing. The
first two are asserted asynchronously and reach only the synchronizer
flops, where a release may be metastable by design, and the other two pass
through two-flop synchronizers. ``rst_n`` and ``presetn`` are these pins
only in ``wv_top`` and ``wv_reset_ctrl``. Inside ``wv_reset_ctrl`` the
paths from its own flops into the clear of the synchronizers are timed.

PWM launch
----------

Each PWM pin comes from a single rising-edge flop in ``wv_pwm_edge_cell``,
with no gate between the flop and the pin. Every coarse edge, on or off,
leaves from that flop and the delay line adds its tap code, so no launch
path has to match another. The stand-in cell is an ordinary flop. The
integration replaces it with a flop placed next to the input of the delay
line, and the pin is otherwise timed as any unit output.

Clock skew between units
------------------------

Each unit is laid out on its own clock tree. Its port delays are taken from
the clock at one of its own registers, with a minimum delay of 0 on both
sides of a unit-to-unit path and a hold uncertainty of 0.1 ns in each unit.
Of the 0.2 ns that the two units keep on such a path, 0.1 ns covers
variation inside the units and 0.1 ns covers the skew between them.

The integration must therefore keep the clock skew between any register of
one unit and any register of another unit at 0.1 ns or less, at both
corners, once the unit trees are joined. The glue run is timed the same
way, so this holds for the flops of ``wv_top`` and the register windows as
well. No run of the flow joins the trees, so this requirement is not
checked here.

Timing before placement
-----------------------

``make sta`` times the synthesized netlist at the slow corner twice:

* as synthesized, where every high-fanout net still hangs on one driver,
* after the flow's ``repair_design``, which buffers those nets as the layout
  flow does before it times anything, here with the wire-load model in place
  of placement.

Neither is the routed figure. The first overstates a net with a few hundred
loads by 5 to 20 ns. In the second, some high-fanout nets still run through
chains of 60 or more single buffers of about 0.1 ns each, which synthesis
put there (close to half of the synthesized cells are single buffers). The
layout flow removes those buffers before placement and times the nets
again after it. Removing them here as well, before ``repair_design``, gives
a worse figure, because ``repair_design`` fixes only slew, capacitance and
fanout, and the timing repair of the flow needs placement. Only data pins are timed
in these two figures, because the reset trees are unbuffered as
synthesized. After ``repair_design`` the worst recovery and removal slack
follow. We read all of them as a guide and sign off on the routed figures of
``make pnr``.

A unit netlist can mislead in one more way. ``repair_design`` leaves an
input port unbuffered, so a reset input with many loads (``rst_n`` of every
unit, and ``core_rst_n`` of ``wv_regs``, which the APB response also reads
as data) misses setup and recovery by far in ``make sta`` with
``PNR_TOP``, while the layout flow buffers it.

Structure kept for timing
-------------------------

Failing paths were fixed in the RTL and never by relaxing the clock. The
following structures exist for timing and should be kept:

* The distributor selects a new delay-line scale without the reference's
  switching flag. The flag and the select each have a few
  hundred loads, and a token that arrives while switching is stopped reads
  no tap count anyway (Duty distributor).
* The reference's switching, settled and soft-start flags are registers
  loaded from the next state, not decodes of the state.
* The phase manager registers the total current on its way in, because it
  arrives through the sense unit's light-load select, which follows the
  manager's own diode-emulation output. Its light-load flag for the
  compensator (``phase_comp_light``) compares the filtered level with copies
  of the diode-emulation levels and dwell taken one clock late.
* The sense unit's edge map reads the present row of the start table, like
  the upcoming ones, from register copies of N and of the row, taken straight
  from the timebase's next count and next row. No path then runs from a count
  input through the table select. The voltage trim selects the stopped
  loop's result after its two subtracts, because ``run`` arrives late from
  the other units.
* The DPWM compares the plan's period number with its stored count and that
  count's neighbours, takes the due test at a subcycle start from a zero off
  tick, and compares against both copies of the guard times and the period.
  The tap codes of the queued and active plans are compared with
  ``LateCode`` before the start select, and each guard is compared both at
  its limit and one tick past it, so the extra tick only selects. The
  timebase strobes then only select results on their way to the stage
  registers.
* The flop on the DPWM's on edge (``dpwm_sense_on_edge``) sits in the DPWM,
  not at the sense unit's input, so the stop, force and reset inputs of the
  DPWM reach no output through gates. With the flop at the sense unit, the
  pair of port delays passed the feedthrough check, but the gates between
  them did not fit in what the clock uncertainty left.
* The comb masks the residue with ``run``, so the distributor's residue
  output does not depend on ``run``.
* The register file registers every window response straight from its port
  (Microarchitecture, Register file), which leaves the window read 40% of
  the period (6.25 ns).

Flow settings
-------------

* Synthesis runs with ``-noabc``, because otherwise the adders of the loop
  become ripple chains.
* Global routing leaves room on Metal2 and Metal3, which carry the cells' pin
  access, and pushes long nets up to Metal4 and Metal5
  (``syn/fastroute.tcl``).
* The sense unit is spread over a larger core (28% utilization, density
  0.45), because at the common density detailed routing stalled on a few
  tiles.
* The glue run places its 2,922 pins on the top and bottom edges only, on
  Metal2 and Metal4 two tracks apart, on a die of 1000 by 240 um. The rails
  end at the left and right edges in via stacks to the power ring, on every
  layer up to Metal5 at every row. With pins on all four edges of a core
  sized for the cells, detailed routing was left with shorts and spacing
  violations at the pins on those two edges.
* The timebase drives its start table, several hundred port bits, straight
  from flops. At the common hold margin of 0.2 ns, hold repair at those ports
  needs more buffers than the flow's limit of 20% of the cells, and the flow
  stops at clock tree synthesis. Its margin is therefore 0.05 ns. Sign-off
  still requires no negative hold slack at either corner. Hold repair in the
  DPWM also comes close to the 20% limit.
* The slack of each corner comes from ``syn/corner_slack.tcl``, which the
  flow runs after its final report, because the flow's own reports give only
  the worst over both corners.

Reading and retiming layouts
----------------------------

``make pnr-report`` reads every ``make pnr`` run under ``build/pnr`` into one
table of what each run holds, routing, router DRC violations, worst setup,
hold, recovery and removal slack at the slow and fast corners, cells and
area. The setup and hold figures are the worst of every check of their
kind, recovery and removal included. It fails on a missing report or an
unparsed line, and on recovery or removal without a constrained path.

``make pnr-retime PNR_TOP=<unit>`` loads a finished routed database and runs
the flow's final report again under the present SDC, after which ``make
pnr-report`` reads the new slacks. It is used when the budget changes after
a layout. A run laid out under the budget from the start can resize and
buffer against it, so a retimed figure is the worse of the two.

Gate level
----------

``make gl`` takes the whole-design synthesis netlist through two checks
outside CI:

* ``make gl-reset`` starts the netlist from X in Icarus with the IHP cell
  models, and every control output must be known for 512 clocks after
  reset.
* ``make gl-regulation`` runs one regulation point in Verilator (N = 4,
  P = 64, 8 A, ``RIPPLE`` at its reset value) to its end, with the Vout
  window and limits of the RTL regulation cases (mean within 0.5 mV, u
  within 2 LSB, read from ``ONTIME`` every four clocks) and the pin checks
  of ``wv_tb_power`` and ``wv_tb_invariants``. The scoreboard, the
  conservation check and the bound checkers read internal nets and run
  only in RTL.

In ``gl-reset`` we hold ``rst_n`` low for 80 clocks at power-up, longer
than the 64-clock output hold. With a shorter pulse the reset request latch
reads the core reset while it is still X, which real flops resolve either
way and four-state gates never do, and the outputs stay X. The short
power-up pulse is run in RTL from random state instead
(``test-top_short_reset_powerup``).

Verilator cannot build the cell models, so ``gl-regulation`` reads the cells
from Liberty and Yosys flattens the netlist once per netlist. The Verilator
front end then grows to about 8 GB, so nothing else large should run beside
it. The model is built without coverage or trace, and the netlist's own
files (98% of the C++) are compiled at -O0 (``dv/gl/netlist_opt.mk``). At
-O0 the compile took about 3 minutes against about 10 at -O1, and the run
17 s against 9 s.
