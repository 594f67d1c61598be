Otley-DC design review
======================

The architecture was reviewed before any design work. Concrete cases were
worked through the plan step by step, and only faults that could be shown with
a failing case were kept. A second review of the plan added DR-10 to DR-15.
Each fault was fixed in the plan before the RTL was written, and the table
gives the test or run that now covers it. A row whose test does not exist yet
says so.

Three later changes of the architecture were reviewed the same way, by a
reviewer who had no part in them: the offset step formed by the time base from
each ``OFFSET`` write instead of by the sequencer, operands that the sequencer
reads from their sources at the grant or later instead of capturing them, and
a time difference delivered to the servo in the fixed clock F + 43. The
reviewer worked through writes in consecutive clocks, torn offset reads, a
start of frame next to an ``OFFSET`` write, a master writing ``DELAY``,
``OFFSET`` and the reference time in one frame while the servo runs, the
spacing rules at their limits, steps around the delivery clock, reset in
mid-operation, and the budgets of the sequencer, the byte deadline and the new
64-bit paths. Every case held, and DR-16 and DR-17 are what was left over from
the earlier design.

The gigabit ports were reviewed the same way before their RTL was written, by a
reviewer who had no part in them and worked cases through the addition and the
units it touches: a port that renegotiates its speed between two measurements,
a port-0 speed change under a locked servo, the shortest gigabit interframe
gap against the sequencer's spacing, a frame cut a few bytes after its start,
and the latency error of a trimmed tick. GB-1 to GB-5 are its findings.

Cable redundancy was reviewed the same way before its RTL was written, by a
reviewer who had no part in it and worked cases through a ring of the master,
the reference and two followers: a heal seen by a node deep in the far segment,
a delay measured before a ring event and written after it, a reversed upstream
port that changes speed, a whole ring with nothing coming back, and a break
next to the master. The budgets were recomputed and hold. CR-1 to CR-5 are its
findings.

The second time domain was reviewed the same way before its RTL was written, by
a reviewer who had no part in it and worked cases through the addition and the
units it touches: a pair armed from both sides, two software stacks sharing the
staging register and the snapshot, a pair taken just before a step, and the
area of the addition against its own shares. The trim path and the pair
captures add no carry chain, and the addition adds no sequencer job. PT-1 to
PT-4 are its findings.

After its layout, the SYNC generator of release 1.3 was reviewed again at the
ports of the default build, with activations, acknowledges and steps placed
next to the pulses of an earlier activation. SG-1 to SG-5 are its findings,
and the RTL was fixed and laid out again for them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A downstream port armed at the arm byte, which arrives about 2.7 µs
       into the frame, misses the frame that came back after 1.1 µs and
       captures the next one, so the loop difference is off by a whole cycle.
       A host arm can pair port 0's next frame with an older frame still on
       the loop.
     - High
     - Ports 1 to 3 always hold their first start of frame after each port-0
       start of frame. A datagram arm takes the held captures of its own
       frame, and a host arm takes effect at the next port-0 start of frame.
     - ``frame_arm_def`` and ``frame_arm_min_rs7`` (short loop, long loop and an unreturned port), ``frame_host_arm_timing_def`` and ``_min_rs7`` (host arm with a frame in flight), ``port_latch_unit_s1`` to ``_s3``
   * - DR-2
     - With e = compensated - written positive for a node that is ahead, a
       trim of the same sign speeds the node up, and 1 µs of error grows to
       the clamp.
     - High
     - The servo applies trim = -(P + I). A positive trim makes the node
       faster.
     - ``servo_sign_def`` and ``_min`` (a lone positive difference from rest
       moves the trim down and a negative one up, eight cases),
       ``servo_unit_s1`` to ``_s3``, the servo proof (``make formal``,
       k-induction at depth 16: from rest a lone positive difference never
       moves the trim up, and moves it down when P + I' > 0). The lock from
       1 µs at the top level is not part of these tests
   * - DR-3
     - Placing each SYNC edge alone on the fine grid turns a 0.002-step change
       of the ideal period into a two-step change of the placed period
       (234 ps against a bound near 118 ps).
     - High
     - Each edge goes to one of the two grid points around its ideal time,
       chosen from the previous edges, so consecutive periods differ by at
       most the slew term plus one step. The jitter bound assumes one servo
       update per period and grows with k updates.
     - ``dv/sync_place_check.py`` (exhaustive over the fraction space, in ``make formal``), the SYNC ``place`` proof, ``sync_jitter_def`` with the trim at zero, ``line_jitter_def`` (2,001 periods at 125 µs with the servo in the loop, one update per period) and ``line_accuracy_def`` (four updates per period against the k-update bound). The rule meets the bound only when the slew term modulo one fine step is at most 13 units, and the placement game in ``dv/sync_place_check.py`` shows that no rule of this kind meets it above 20 units (a listed known issue)
   * - DR-4
     - A +20 µs step with the target 10 µs ahead fires the armed compare at
       once, and a -600 µs step wraps the ±524 µs window and fires too.
     - High
     - The step strobe disarms both compares and drops a pulse in progress in
       the clock the step lands. Only the re-check job re-arms or declares the
       target late.
     - ``sync_steps_def``, ``sync_step_matrix_def``, ``sync_steps_random_def_s1`` and their minimal-build runs (forward and backward steps inside and beyond the window with SYNC0 and SYNC1 running), the SYNC ``coarse`` and ``fine`` proofs with an unconstrained step strobe (bounded, depth 20)
   * - DR-5
     - A step of -1 ns kept as a 32-bit addend loses the upper-word carry, a
       4.29 s error. Kept as 33 bits it needs a carry of two.
     - High
     - The addend S = step + 1 ns is formed in full 64 bits before the step
       tick, so the low add carries at most one.
     - Time-base proof (``make formal``) with unconstrained steps and loads in
       the carry window, ``timebase_unit_s1`` to ``_s3``, ``host_step_def``
       and ``host_step_min``
   * - DR-6
     - A host trim write in free-run moved the trim by 5 ppm in one step and
       shifted the SYNC0 period by 625 ps.
     - Medium
     - The applied trim moves toward the host trim by at most the slew limit
       per free-run interval, and no path changes the trim by more.
     - ``servo_freerun_def`` and ``_min`` (host trim writes in free-run,
       every ``TRIM`` read held to the slew limit per interval and to the
       model, the time compared bit-exact), ``servo_unit_s1`` to ``_s3``
       (moves), the servo proof (every change of the trim within the slew
       limit of its write) and the assertion ``a_slew_limit`` in every
       simulation
   * - DR-7
     - Right-shift gains alone give 0.001 per cycle, so 1 µs of error is still
       300 ns after 400 cycles, and a left shift of a large error wraps.
     - Medium
     - Signed shift counts from -16 to +15, saturation instead of wrap,
       18-bit or wider slew limits and starting gains in the specification.
     - ``servo_unit_s1`` to ``_s3`` (shift counts from -16 to +15 with the
       largest differences, saturation, clamp and slew), ``servo_gains_def``
       and ``_min`` (both ends of the gain range in acquire and track,
       ``TIME_DIFF`` saturated both ways), the servo proof (trim within
       ±4,026,531 and within a clamp it was inside, integrator bound,
       anti-windup), ``line_lock_def`` and ``_s2`` (lock from 1 µs with the
       starting gains) and the NumPy loop model run on every line test's
       records
   * - DR-8
     - Comparing the sum in the clock it is formed puts two carry chains in
       one stage (about 2.5 ns), and the recount reaches 42 of 42 clocks.
     - Medium
     - The comparator reads registered values only. The schedule proof may
       assume frame-caused jobs 42 clocks apart, which the specification
       states as a rule of the byte interface.
     - Sequencer proof (``make formal``), ``seq_unit`` tests, ``make synth``
   * - DR-9
     - The area guide put the minimal build near 16,000 cells against 12,000.
     - Medium
     - A separate minimal budget with each removable feature as an increment.
     - ``make synth`` on both builds, figures in the README
   * - DR-10
     - Writing the offset already in force steps by zero, yet the step strobe
       disarms SYNC0 50 ns before its edge, the re-check finds the target
       late and the output stops.
     - High
     - The time base drops a step of zero. It raises no strobe, so nothing is
       disarmed and the monitor is not disturbed.
     - ``host_zero_step_def``, ``host_zero_step_min``, ``timebase_unit_s1``
       and ``sync_offset_zero_def`` and ``_min`` (a zero offset rewrite 50 ns before a SYNC0 edge), ``frame_step_mid_def``
   * - DR-11
     - A reference node, which never applies a difference, enters acquire on
       a time load, then holdover when its missing-reference timer expires,
       and stays there with its trim frozen.
     - Medium
     - A step enters acquire only on a node with the servo enabled that is not
       the reference. Otherwise the monitor stays in or returns to free-run.
     - ``servo_dr11_def``, ``_min`` and ``_noholdover`` (a reference node and
       a follower with the servo disabled, each given a time load, an offset
       write and a difference, stay in free-run past ``REF_TIMEOUT``), the
       monitor assertions ``a_step_not_holdover`` and ``a_ctrl_free`` in
       every simulation
   * - DR-12
     - A host step in mid-frame lets a time difference formed from the frame's
       old start-of-frame time reach the servo, and a loop difference whose
       two ends straddle the step is off by the step.
     - High
     - Every step marks the open frame stale and drops its difference, and a
       receive-time measurement that spans a step is flagged invalid.
     - ``frame_step_mid_def`` and ``_min_rs7`` (STALE and INVALID), ``dgram_unit_s1``, ``port_latch_unit_s1``
   * - DR-13
     - With a re-check only at each change of ns[19], a 1 ms SYNC target just
       after a window boundary goes from out of window to late between two
       re-checks, once in about 8,000 cycles.
     - Medium
     - Targets beyond the window are re-checked at every change of ns[18],
       every 262,144 ns.
     - SYNC proofs ``recheck`` and ``recheck_fine`` (unbounded, a waiting
       target stays at least 261,976 ns ahead, with any steps, loads and
       sequencer delays within the budget) and the same property as an
       assertion in every simulation, ``sync_window_edge_def`` and ``_min`` (a 1 ms cycle with a target 10 ns after a change of ns[19], one 10 ns after a change of ns[18] alone, and a start 10 ns after a change of ns[18], each armed in time by the re-check), ``sync_window_def`` and ``_min`` (a far start and a cycle longer than the window). A run over 8,192 cycles of 1 ms is not made, because the directed cases place the target on the boundary
   * - DR-14
     - Receive times that already contain the offset make a restarted master
       write offset 0, and the node steps back by the old offset.
     - High
     - Receive-time registers report local time, system time minus the offset
       in force, so rewriting the same offset steps by zero.
     - ``frame_arm_def``, ``frame_wrap32_def`` and ``frame_master_def`` (receive times checked as local time, master delays within 0.25 ns)
   * - DR-15
     - The schedule proof assumed at most one offset step per byte time,
       which a host offset write cannot guarantee.
     - Medium
     - Only the frame-caused jobs are spaced in the proof. The offset step
       was later moved into the time base, which forms it from the ``OFFSET``
       write, so it takes no sequencer time at all.
     - Sequencer proof (``make formal``), the recount in the specification,
       section Arithmetic sequencer, and ``frame_random_def``, which writes
       ``OFFSET`` beside frame jobs
   * - DR-16
     - After the offset step left the sequencer, its job was still in the
       sequencer section, the job table and the RTL. A reference model written
       from the section would have a job source that nothing requests, and the
       time bound claimed no slack where two clocks were left.
     - Low
     - The offset job is removed from the package, the sequencer, its program
       table, the proof harness and the section. The recount gives 38
       operations with the last result in clock 40, or 36 and clock 38 with the
       byte-interface spacing, inside the 42-clock budget.
     - Sequencer proofs ``prove`` and ``spaced`` (``make formal``), the same
       proofs one clock short fail as they should, ``seq_unit_s1`` to
       ``_s3`` (both worst cases reached exactly)
   * - DR-17
     - The README still said that the model knew the landing clock of an
       offset step only within 64 clocks and that the clock of a time
       difference at the servo was not stated, and its block diagram drew the
       offset step from the sequencer.
     - Low
     - The README follows the specification: the step shows three clocks
       after the write on the register path, and the difference reaches the
       servo in clock F + 43.
     - ``servo_offset_diff``, ``servo_offset_update``,
       ``servo_offset_holdover`` and ``frame_tdiff_delivery`` (default and
       minimal builds), which check both clocks against the model
   * - GB-1
     - One forwarding constant per port cannot follow a speed change. With
       ``FWD1`` written for a 1 Gb/s pair and port 1 renegotiated to
       100 Mb/s, the next ``LOOP1`` is off by the difference of the two
       forwarding times with no flag, and every delay behind port 1 is wrong.
       With port 0 slower than port k the forwarding time also depends on the
       frame length.
     - High
     - Each ``FWDk`` has a speed tag in ``FWD_SPEED``. A port job whose
       captured speeds differ from the tag writes ``RXk`` but not ``LOOPk``
       and sets TAG_MISMATCH. The specification states that a slower port 0
       makes the constant hold only for the frame length it was measured at.
     - ``gbe_speed_change_def`` (tag mismatch, ``RXk`` against the model,
       ``LOOPk`` kept), ``gbe_mixed_def`` (mixed pairs with matching tags
       against the model), the port latch unit tests
   * - GB-2
     - At 1 Gb/s the interframe gap seen by a receiver can shrink to 8 bytes,
       so the next start of frame can come 72 clocks after the last
       check-sequence byte. A frame-processing unit that raises the frame end
       32 clocks after that byte leaves 40 clocks, and every difference is
       dropped with SPACING. The reference point of the start-of-frame
       latency was not stated.
     - Medium
     - The frame starts at the first byte after the delimiter. At 1 Gb/s the
       frame end must come no more than 24 clocks after the last
       check-sequence byte, which keeps 48 clocks, and the specification
       states it as a requirement on the frame-processing unit.
     - ``line_gap_gbe``: 8-byte gaps and a 24-clock frame-end lag on every
       node, no SPACING bit and every difference applied
   * - GB-3
     - A port-0 speed change leaves ``DELAY`` stale. The true delay changes by
       the difference in PHY and forwarding latency, the servo pulls system
       time and SYNC0 toward the wrong time, and the host sees only an unlock
       or a phase alarm.
     - Medium
     - Each port keeps the speed of its last start of frame and sets
       SPEED_CHANGED with the ``IRQ_SPEED`` interrupt on a change. The
       datagram engine records the port-0 speed with each ``DELAY`` write and
       drops, with the ``DG_STATUS`` bit SPEED, the difference of a frame at
       the other speed. Nothing is dropped before the first ``DELAY`` write.
     - ``gbe_delay_speed_def`` (drops, the status bit, a new ``DELAY`` by host
       and by datagram, the write in the start-of-frame clock),
       ``gbe_speed_change_def`` (SPEED_CHANGED and its interrupt clock),
       ``line_speed_gbe`` (lock, speed change, drops, new ``DELAY``, relock)
   * - GB-4
     - A gigabit frame cut a few bytes after its start of frame ends bad about
       26 clocks later. It set SPACING and fired the spacing assertion,
       although a bad end requests nothing and commits nothing.
     - Low
     - The 42-clock minimum from start of frame to frame end applies to good
       ends only. An earlier bad end sets BAD_FRAME alone, and the assertion
       checks good ends only.
     - ``gbe_fragment_def``, ``_min`` and ``_nogbe``, the datagram engine unit
       tests (early bad and early good ends)
   * - GB-5
     - The latency error of a trimmed clock was a third of its true value. At
       the clamp a tick moves by 0.94 ps, so three ticks give 2.8 ps and four
       ticks 3.75 ps, and the loop model's bound on two 100 Mb/s stamps could
       be exceeded.
     - Low
     - The specification states 0.94 ps per tick and the error of each stamp,
       and the loop model takes its measurement bound per speed pair.
     - The loop model on every line run, among them ``line_accuracy_def`` and
       ``line_accuracy_gbe``, and ``gbe_trim_clamp_def``, a gigabit stamp
       with the trim at both clamps checked to the bit
   * - CR-1
     - A heal steers a node deep in the far segment with its reversed delay.
       The next frame from the master's first port runs through every node
       and carries the reference write, and the deep node, which saw no link
       change of its own, applies a difference that is off by hundreds of
       nanoseconds. The same holds after a break for a deep node whose
       ``REV`` bits are still clear.
     - High
     - The frame-processing unit gives the frame's circulating mark with the
       frame end. A frame whose mark disagrees with the orientation in force
       has its difference dropped with the ``DG_STATUS`` bit CIRC.
     - ``ring_circ_def``, ``_min`` and ``_noring`` (marked and unmarked frames
       against both orientations), ``ring_drops_def``, the datagram engine
       unit tests, ``line_ring_break_def`` (break and heal with no follower
       error above 2 ns)
   * - CR-2
     - ``DELAY_STALE`` can be cleared by a delay computed before the event. The
       master measures in a broken ring, the ring heals, and the ``DELAY``
       write it sends next comes in a frame that started after the link
       event, so a reversed delay is accepted in a healed ring.
     - High
     - A datagram ``DELAY`` commit clears the flag only if a receive-time
       measurement started after the event and the committing frame started
       after that measurement. A host write clears it.
     - ``ring_stale_def`` and ``_min`` (commit without an arm after the event,
       arm then commit, commit from a frame that started before the arm,
       host write, event and write in neighbouring clocks), the datagram
       engine unit tests
   * - CR-3
     - With ``REV[k]`` set, port k is upstream, but the speed record and the
       link check watched port 0 only. A reversed port 1 that drops from
       1 Gb/s to 100 Mb/s changes the delay by microseconds and nothing is
       dropped.
     - High
     - A ``DELAY`` write records the speed of every port, and a difference is
       dropped with SPEED while a port whose ``REV`` bit is in force differs.
       A link change on a reversed port sets ``DELAY_STALE``.
     - ``ring_speed_def`` (speed change on a reversed port, drops, a new
       ``DELAY`` after an arm), ``ring_stale_def`` (link change of a reversed
       port against one of a forward port), ``ring_drops_def`` (several
       causes in one drop)
   * - CR-4
     - A whole ring gives no loop differences, because the frame leaves the
       last node into the master's second port and comes back on no node's
       port, so the master cannot measure and the locked starting state
       cannot be reached.
     - Medium
     - The master measures with the ring opened: it takes its second port's
       link down, so the last node loops as in a line, measures, and raises
       the link again. It does the same after a heal. The specification
       states the procedure.
     - ``line_ring_break_def`` and ``line_ring_master_def`` (measurement with
       the ring opened before the run and after the heal)
   * - CR-5
     - With the cable between the master's first port and the reference
       broken, the whole line is the far segment and the first-port copy
       reaches no node, so the master has no reference read to carry and the
       followers stay in holdover.
     - Medium
     - The master reads the reference in whichever copy reaches it.
       Followers processed after the reference take its write directly, and
       only followers processed before it get the carried time.
     - ``line_ring_master_def`` (break between the master's first port and
       the reference, with the accuracy and error checks)
   * - PT-1
     - A pair armed from both sides is lost or torn. The PTP stack arms a
       ``SYNC0`` pair by APB and a datagram ``NOW`` arm replaces it before the
       edge, or the host reads ``PAIR_SYS``, a datagram arm takes a new pair
       and the host reads ``PAIR_PTP`` of the new one with VALID still set.
     - High
     - One side owns the pair: ``PAIR_DG`` in ``PTP_CTRL`` gives it to
       datagrams and host arms are then ignored, otherwise datagram arms are
       ignored and counted. ``PAIR_STATUS`` sits at the lowest address of the
       pair block.
     - ``ptp_owner_def`` (host and datagram arms in one clock under each
       owner, an arm of the other side while the owner reads, a committed arm
       dropped after an owner change), ``ptp_owner_switch_def`` (``PAIR_DG``
       written both ways in the clock in which a committed datagram arm acts
       and in the clocks on either side), ``ptp_dg_access_def`` (a datagram
       read of the whole pair block), the pair proof ``ptp/odc_ptp_pair.sby``
   * - PT-2
     - Two software stacks share one staging register and one snapshot. A
       ``PTP_STEP_LO`` write, the DC driver's ``OFFSET`` pair and then
       ``PTP_STEP_HI`` step PTP time by a value 4.29 s off, a read of another
       64-bit register between ``PTP_TIME`` low and high tears it, and a
       read-modify-write of ``LATCH_CTRL`` by both stacks loses a write.
     - Medium
     - The PTP block has its own staging register and snapshot, and every bit
       that the PTP stack sets and keeps, the LATCH domain bits included, is in
       ``PTP_CTRL``. Outside the block the stack writes only bits that act
       when written as one (LATCH arms, NEW, OVERRUN and ``IRQ_STATUS``).
     - ``ptp_access_mix_def`` and ``_min`` (PTP 64-bit accesses interleaved
       with 64-bit accesses of other registers both ways, against the model)
   * - PT-3
     - A taken pair silently outlives a later step. A frame writes ``OFFSET``
       and arms ``NOW``, the arm commits before the offset step lands, and the
       pair holds system time from before the step with nothing to mark it.
       The same after any later step of either domain.
     - Medium
     - A sticky STALE bit is set by every load or step of either domain that
       lands while VALID is set, and an arm clears it. A datagram arm acts in
       clock F + 8, the latest clock of the frame's own offset step.
     - ``ptp_pair_steps_def`` (STALE from a host load, a host step, a host
       ``OFFSET`` write, a PTP load and a PTP step, cleared by an arm, and
       captures in the clock of each strobe and the clock before),
       ``ptp_stale_dg_def`` (the frame that writes ``OFFSET`` and arms
       ``NOW``, and a datagram offset step after a capture),
       ``ptp_sync0_steps_def`` (``SYNC0`` pairs with a step strobe in the
       clock before, of and after the rise), ``ptp_arm_spacing_def`` (a
       frame's own offset step moved to F + 8 by a read of the next frame)
   * - PT-4
     - The 2,300-cell allowance is smaller than the plan's own shares, before
       arm staging, trim saturation and the interrupt and ID bits.
     - Medium
     - The allowance is 2,600 cells with the second staging and snapshot, and
       the PTP counter shares the time base's request pipeline and step
       staging.
     - ``make synth``: 2,460 cells for the addition in the default build
       (README, Area and timing)
   * - SG-1
     - A single-shot activation with ACT1 while the SYNC1 pulse of the earlier
       single-shot activation is still high. The old pulse's falling compare
       stops the reloaded channel, so SYNC1 never rises at its new target and
       reads running for ever.
     - High
     - While SYNC0 is off, every write of ``SYNC_CTRL`` deactivates a
       single-shot SYNC1 that still runs, so its pulse ends in the clock of the
       write. An activation with ACT1 in the write loads SYNC1 again in the
       same clock, with its placement errors cleared.
     - ``sync1_single_again_def`` and ``_nofine`` (the case, a write while
       SYNC1 waits, just before the old fall and with the new target inside
       the old pulse), ``sync_unit_single_reactivate`` and ``_nofine``,
       ``sync1_single_stop_def`` and ``_nofine`` (reads and writes around the
       fall of a single-shot SYNC1), the SYNC channel proofs with an
       activation while a pulse is high, falling or rising (``make formal``)
   * - SG-2
     - The first SYNC1 target of a cyclic activation lies inside a SYNC1 pulse
       of the earlier activation. The rise is armed only after the old fall,
       1.7 µs after its target, and nothing reports it.
     - High
     - The fix of SG-1: the activating write ends the old pulse, so the new
       first target is armed as soon as it is checked and rises within one
       fine step.
     - ``sync1_restart_in_pulse_def`` and ``_nofine`` (the case, a shift of
       500 ns with N = 2, acknowledged mode), ``sync_unit_sync1_inside_old_pulse``
       and ``_nofine``, the SYNC channel proofs
   * - SG-3
     - A write of ``SYNC_CTRL`` with ACT0 clear (0x2, 0x6 or 0xA) while SYNC0
       is off leaves a single-shot SYNC1 running, and it fires at its target.
     - Medium
     - The fix of SG-1.
     - ``sync1_off_act0_clear_def`` and ``_nofine`` (0x2, 0x6, 0xA, 0xE, 0x0
       and a refused 0xF, while SYNC1 waits and while it is high),
       ``sync_unit_act0_clear_leftover`` and ``_nofine``
   * - SG-4
     - An acknowledged activation followed by ACK1 while a single-shot SYNC1
       pulse of the earlier activation is high. The acknowledge drops the
       output but leaves the fall armed, so a fine code shows at the old
       falling target without an edge, and the new first rise waits for it.
     - Medium
     - The fix of SG-1 ends the pulse at the write, so an acknowledge never
       meets an armed fall. The assertion ``a_no_fall_in_ack_mode`` checks
       that no fall is armed in acknowledged mode.
     - ``sync1_ack_after_single_def`` and ``_nofine``,
       ``sync_unit_ack_reactivate`` and ``_nofine``, and a check in every
       ``sync1_*`` test and in the SYNC unit testbench that a fine code shows
       only in a clock in which its output changes
   * - SG-5
     - A step that lands one clock after a SYNC1 rise compare hit and passes
       both pending targets sets LATE0 but not LATE1. The step holds back
       SYNC1's load of its next base, and the load in the next clock no
       longer counts as the check that the step requested.
     - Medium
     - A base load that a step holds back goes ahead in the next clock as the
       check of that step, so a late SYNC0 target keeps it to report LATE1.
     - ``sync1_step_after_hit_def`` and ``_nofine`` and
       ``sync_unit_step_after_sync1_hit`` and ``_nofine`` (the strobe in
       every clock from 4 before to 10 after the hit, cyclic and
       acknowledged)
