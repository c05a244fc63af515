Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row gives a failing case they could show, its
severity, the fix that was folded into the plan, and the test or run that
covers it. Every test named is a target of ``make test``, and one that is
listed in ``dv/known_issues.txt`` says so. A second set of cases was found
later by reading the plan and is listed in its own table.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - failing case
     - severity
     - fix
     - test or run
   * - Latency ended at the plan, not at the edge register. At N = 8,
       P = 64 and c = S + 0.2 tick the chain Mod edge at the start of a
       subcycle fired with a stale tap code, and the real latency was 13.
     - high
     - Fraction times scale runs beside the division, the residue joins the
       1/N tree, the pending edge register holds tick, edge select and code
       by clock 11, and the strobe leads the subcycle by at least 13 ticks.
     - top_latency, top_review_1 (chain case at N = 8, P = 64), dpwm_random (code stability assertion)
   * - No zero-error bin. A target between ADC codes makes the sample toggle
       and moves the command well past plus or minus 2 LSB.
     - high
     - The error is rounded to whole ADC LSBs before P, I and D.
     - top_review_2, comp_random (rounding against the model)
   * - One sample per subcycle at a fixed point regulates a point on the
       ripple, so the mean sits off the reference and steps at an N change.
     - high
     - The sampling instant steps through M offsets and a learned
       per-offset table is subtracted in the trim stage.
     - top_review_3, top_regulation_p64, top_regulation_p256,
       top_regulation_vin, top_reset, top_review_8, top_loadline (each
       with ripple learning at its reset value), sense_ripple (start-up
       and restart of learning)
   * - DPWM linearity budget. Truncating to 1/16 tap costs 0.95 LSB and a
       1% clock duty error costs 5 LSB.
     - medium
     - Round to the nearest 1/16 tap and keep the scale error within
       1.5e-3. Every edge launches on the rising clock edge, and an on edge
       carries 0 or 31 taps, so each off edge is placed from its own on edge
       with the scale alone and the clock duty moves no edge. A measured
       clock high time cannot serve here, because a tap that is a small
       ratio of the clock keeps the replica ring's transitions on a few
       clock phases.
     - top_review_4 (47% duty clock, both drift extremes, SCALE written),
       top_cal_linearity_p64 and _p256, top_cal_linearity_exact_p64 and
       _p256 (taps of exact ratios to the clock at 45% and 55% duty),
       top_cal_linearity_issue (0.75 of an exact 1/42-tick tap, 55% clock,
       P = 256, fractions across the range), top_cal_linearity_chain (the
       same taps at N = 2, 4 and 8), cal_random and cal_drift (measured
       scale against the ring)
   * - At S = 8 a blanking advance of 5 ticks makes one token read the
       residue before the previous one writes it, and a late strobe can be
       taken for the next sample.
     - medium
     - The advance is capped at the shortest subcycle minus 5 and at no
       overlapping conversions. Requests and strobes pair in order with a
       time-out.
     - top_review_5, sense_blank, sense_faults
   * - Residue windup at a command of full N, then a period of on-time
       dumped as overshoot.
     - high
     - The clamp is P minus the minimum off time from the token, the residue
       is sized for four periods, and above one subcycle it holds the
       integrator. Saturation is an error.
     - top_review_6, dist_random, comp_random
   * - A register apply was not carried by the token, so a plan built under
       old values met new limits.
     - medium
     - The apply is scheduled one lead ahead and carried by the token.
       Staging writes while pending get PSLVERR. P changes only while
       stopped.
     - top_review_7, top_apb, regs_directed
   * - UVLO and rst_n cut a pulse below the minimum on time.
     - medium
     - On rst_n the output stage holds a young pulse to its minimum on time
       before the core reset. UVLO goes through the fault sequence.
     - top_review_8, dpwm_random (rst_req one clock into a pulse),
       regs_directed, top_prot_uvlo_cut (UVLO at every tick of a subcycle
       at N = 8)
   * - An APB write in the two cycles after rst_n rises completes OKAY but
       is lost.
     - medium
     - PSLVERR with no effect while rst_n is low and for the synchronizer's
       two cycles after. The fast port's ready follows the same window.
     - top_review_9, top_reset, regs_directed
   * - An undershoot at N = 1, P = 256 after the pulse ends gets no response
       for up to 7.7 us.
     - high
     - An undershoot restarts the grid at once with every populated phase.
     - nlt_random (undershoot pulse to the phase manager), top_transient
       (force-on on the present grid at N = 2, 4, 8), top_phase_restart
       (grid restart from an undershoot event of a load step at N = 2 about
       seven ticks after an on edge, at N = 1 after the pulse and at N = 4),
       top_nlt_undershoot_n1 (transient path alone), top_phase_undershoot_n1
       (with the immediate add)
   * - Pulse skipping at even N skips the same phases forever.
     - high
     - Slot ownership rotates by one on each skipped newest pulse.
     - top_review_11, dist_random, top_phase_skip (closed loop)
   * - Current reconstruction at light load reads the turn-on edge or the
       midpoint instead of the average.
     - medium
     - Newest Mod pulses are sampled at half their planned length, counted
       from the on edge at the pin. The diode-emulation average is rebuilt
       as I_mid * t_on * Vin / (Vout * T), with the sample scaled to the
       midpoint of a ramp from zero and t_on taken with its tap code.
       Diode-emulation entry and exit wait for the dwell.
     - sense_current (every request that did not wait within half a tick of
       the pin midpoint), top_phase (diode-emulation average against the
       plant at P = 64 and 256), top_phase_light_current (1 and 4.5 A at
       P = 256, 1 A at P = 64, diode emulation held at 4.5 A), phase_random
       (entry and exit against the cycle model)
   * - The comb held forced samples at event release, and an N change
       refilled it with the compensator output.
     - medium
     - The forced pattern stays out of the comb and the residue, and the
       residue is held. The compensator runs with its integrator held as in
       saturation and its output keeps entering the comb, so the release
       resumes the loop's own trajectory. An N change refills the comb with
       its own last output.
     - comb_random (refill at an N change, held tokens against the model),
       top_transient (residue unchanged and no Mod phase in every forced
       plan), top_nlt_steps (path on against off at N = 1 to 8, u at every
       release against the model), top_nlt_steps_p256 (the same at
       P = 256, a known issue at N = 6),
       top_phase_step_p64, top_phase_step_p256 and top_phase_every_count (u
       across every bank change)
   * - With unequal subcycle lengths (N = 5 or 7) a chained phase gets u
       plus the difference of two lengths.
     - low
     - None in the distributor. The balance integrators absorb it as a fixed
       per-phase offset, which needs a clip of at least 512 fine LSB.
     - dist_random at N = 5 and 7 (plan and residue), top_bal_chain_bias
       (absorption by the balance loop)
   * - A trim taken back through the residue lands on the next phase.
     - low
     - The balance unit hands the distributor the running sum of its
       integrators less their mean, with the rounding remainder of the mean
       spread over the phases so the last trim is zero. The difference
       between neighbouring trims is then each phase's own correction.
     - bal_random (trims against the integrators, bit for bit, and the
       closing case at N = 7), top_bal_share_p64, top_bal_share_p100,
       top_bal_share_p256, top_bal_converge

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - failing case
     - severity
     - fix
     - test or run
   * - After an APB target and a later fast-port target, applying an
       unrelated setting copied the old staged target back and ramped the
       rail down.
     - high
     - The staged target is copied only if it was written since the last
       apply. Its place in the order against fast-port commands is its
       apply.
     - ref_random (apply without a staged target), top_apb
   * - At P = 64 and 0.7 V every pulse is shorter than the two blanking
       windows, so no current sample is ever taken and overcurrent works
       from a frozen value.
     - high
     - Every phase is sampled at its midpoint. A midpoint inside a blanking
       window is counted as unblanked and still used.
     - sense_current (3.7-tick pulse at P = 64 is sampled and counted)
   * - A second fault during OVP releases the low-side clamp.
     - high
     - Once OVP has acted the outputs stay low until OVP itself is cleared,
       whatever faults follow.
     - top_prot_ovp_priority (OVP on a shorted stage, then UVLO, the
       stage's fault pin and UVP), prot_directed (OVP, then a stage fault
       and UVLO)
   * - An immediate phase add turns an active phase on twice within one
       period.
     - high
     - At a restart the shed phases turn on at once, and a phase that turned
       on less than P ticks ago passes over its new slots until P ticks have
       elapsed.
     - top_phase_restart (pin monitor of the two-edge rule against P at each
       restart, one of them about 7 ticks after an on edge at N = 2,
       P = 64), top_phase_restart_sweep (offsets 7 to 17 ticks after an on
       edge of phase 0 at N = 2, P = 64, leads 20 to 30)
   * - A forced On plan is taken at its subcycle start, after a short event
       has ended, and holds its phase for the whole subcycle. At N = 1,
       P = 64 a 2 A to 22 A step then drives the phase current to 90 A and
       the output swings 155 mV against 37 mV with the path off.
     - high
     - A forced On entry carries the loop's end for that phase and holds
       the phase only while force-on is up. After that it ends the pulse
       where the loop's plan would have.
     - top_nlt_steps (deepest deviation with the path on against off, N = 1
       to 8), top_transient, top_nlt_overshoot
   * - Asynchronous reset changes the inputs of the output stage while it
       still times a pulse, which can give a runt pulse.
     - high
     - Everything is reset from a clock-aligned core reset that asserts only
       after every phase is tri-stated. New on edges are blocked from the
       moment rst_n is seen low.
     - regs_directed (hold sequence and bound), dpwm_random (rst_req in mid-pulse), top_reset, top_review_8,
       top_short_reset (1- and 3-clock pulses in mid-switching),
       top_short_reset_powerup (1-clock pulse at power-up from random state)
   * - On leaving diode emulation the compensator resumed from the last u
       before entry, which may be from a soft start or a much lower load, so
       the first continuous-conduction pulses were far from the duty the
       load needs.
     - medium
     - The phase manager works out the resume on-time from the reference,
       P and the sensed Vin (R * P * 4 / Vin), and the compensator presets
       its integrator so that u starts there at the exit.
     - comp_random, comp_random_b and comp_random_c (integrator at the
       resume on-time at every exit, and an exit after a soft-start preset
       at P = 64 and 256), phase_random (resume on-time against the C
       model), top_phase_light_softstart (1 to 8 A exit after a soft start
       held in diode emulation at P = 256 and 64). Each of them failed
       against a copy of the RTL with the fix taken out. With the
       compensator resuming at the last u before entry, the three comp runs
       fail their integrator check at the first exit and in the soft-start
       case, and top_phase_light_softstart stops at the wv_comp_chk resume
       assertion. With assertions off it also fails the scoreboard and its
       own measure (exit deviation 58.7 mV against 28.9 mV in continuous
       conduction at P = 256, and 50.1 against 13.9 mV at P = 64). With the
       resume on-time held at zero, phase_random fails in wv_phase_chk and
       in five of its six directed resume cases.
