Otley-DC verification
=====================

The block is verified against one transaction-level reference model in
SystemVerilog (``dv/model``), written from the interface specification alone,
without reference to the RTL. Where the model and the RTL disagreed, the
specification decided which one was fixed. The cases and their outcome are
kept in ``dv/tb/failures_host.md``, ``failures_frame.md``,
``failures_sync.md``, ``failures_servo.md``, ``failures_latch.md``,
``failures_gbe.md``, ``failures_ring.md`` and ``failures_line.md``.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` instantiates ``odc_top`` with the build parameters as its
own, so every test runs on the default and the minimal build and on the
builds with one feature removed (``rtl/odc_no_*.f``). A test is picked
with ``+TEST=name``. The testbench checks every read byte, register value and
SYNC edge against the model, counts every check, and ends with a line of the
form ``N passed, M failed``. A run that checked nothing fails. A cycle watchdog
ends a run that hangs.

The environment contains behavioural models of the parts beyond the block's
edges:

* an oscillator with a ppm offset and wander, and cables with their delays,
* the PHY converter, which turns true arrival times into phase codes,
* the frame-processing unit, which presents start-of-frame events and byte
  slots every 42 or 43 clocks (or at random gaps within the spacing rules),
* a master that derives cable delays from loop differences,
* the SYNC delay cells, which turn an output and its fine code into a pin time.

.. list-table::
   :header-rows: 1

   * - Group
     - What it covers
   * - ``host_*``
     - APB timing and wait states, 64-bit snapshots under a running time,
       staged 64-bit writes, byte strobes, ``pslverr``, the ID fields, loads
       and steps near the low-word wrap, zero steps, interrupts, reset alone,
       in mid-transfer and before an access in the first clock after it,
       datagram accesses meeting host writes, the clock of ``IRQ_RX_DONE``
       on ``o_irq``, random traffic
   * - ``frame_*``
     - Inserted system-time bytes, 4- and 8-byte reference writes, staged
       offset and delay, bad and aborted frames, the spacing rules, a node that
       reads and writes system time in one datagram, 32-bit wrap between port
       latches, arming by datagram and by host with short and long loops
       (DR-1), steps in mid-frame, snapshots, a master on drifting
       oscillators, random frames, error paths that break the byte-interface
       rules on purpose (NOT_READY, OVERRUN, ARM_LOST), a byte with the frame
       end, delivery of a difference in clock F + 43 with steps on either side
       of the frame end and of the delivery clock, a datagram arm before an
       aborting start of frame, ``DELAY`` written while the frame job may wait
       for its grant, host clears of each status bit in the clock before the
       one in which it is set, in that clock and in the clock after it, and a
       short main-path test that also runs on the netlists
   * - ``sync_*``
     - SYNC0 and SYNC1 edge times and fine codes in every mode, activation,
       refusals, a start rewritten during activation or already past, update
       at the cycle boundary, steps inside and beyond the window, a zero offset
       rewrite near an edge, reset in mid-pulse, a 2,000-period jitter run at
       125 µs, targets on the re-check boundary with a 1 ms cycle, steps at a
       compare hit, acknowledges ignored in cyclic and single-shot mode in the
       clocks around each edge, the clocks in which the update-pending bit
       sets and clears and the cases in which it stays set after SYNC0 stops,
       ``SYNC0_NEXT`` and ``SYNC1_NEXT`` in the clock before and the clock of
       every change, an activation in the clock of the late SYNC1 result of a
       step, a single-shot SYNC1 that runs on after SYNC0 has stopped when
       ``SYNC_CTRL`` is written with ACT0 clear, refused, or activating in
       every mode with the new first target after the old pulse or inside it,
       reads and writes of ``SYNC_CTRL`` around the clock in which such a
       SYNC1 stops, and a step strobe in every clock from 4 before to 10 after
       a SYNC1 rise compare hit. The ``sync1_*`` tests of these cases also fail on any
       clock in which a fine code shows without a change of its output
   * - ``servo_*``
     - Trim, state, interrupts and time bit-exact and clock-exact against the
       model: the sign of the correction, both ends of the gain range and
       saturated differences, free-run moves toward the host trim, lock and
       unlock, alarms and masking, holdover or free-run after a lost
       reference, ``CTRL`` changes, steps and control changes around an
       update, offset steps with the servo enabled on a follower against a
       difference on its way, an update or a free-run move in flight and the
       loss of the reference, DR-11, random runs with host and offset steps
       and reset in mid-run, and a reference lost for 1,000 cycles of
       31.25 µs that returns with a 1 µs step (``servo_holdover_long``). In
       that test the reference steps, not the node, because a host step on
       the node would end holdover. The trim is sampled every 100,000 clocks
       of the loss, and each update after the return is checked against the
       slew limit of its state. It runs on the default build only
       (``servo_holdover_long_def``, minutes a run), and ``servo_holdover``
       takes the loss on every build
   * - ``latch_*``
     - LATCH timestamps against the model and the pin times in both modes,
       overrun, every meeting case of the LATCH section, reset, datagram
       reads, random traffic, and four conversions within the 42-clock budget
       beside frame, port and SYNC jobs and host ``OFFSET`` writes
   * - ``irq_*``
     - Every interrupt source raised, masked and cleared, and the timing of
       the registered ``o_irq``
   * - ``gbe_*``
     - Gigabit ports: loop differences across mixed speeds with matching
       tags, a port that changes speed between frames (TAG_MISMATCH with
       ``RXk`` written and ``LOOPk`` kept, SPEED_CHANGED and ``IRQ_SPEED`` to
       the clock), a port-0 speed change against the ``DELAY`` speed record
       with host and datagram writes and a write in the clock of a start of
       frame, codes 30 and 31 with CODE_RANGE to the clock, speed bits on
       builds without ``GBE_EN``, 32-bit wrap between a gigabit port 0 and
       100 Mb/s ports, gigabit fragments that end bad or good early, gigabit
       stamps with the trim at both clamps, reset in mid-traffic at 1 Gb/s
       with an access in the first clock after it, random traffic with random
       speeds and codes 0 to 31
   * - ``ring_*``
     - Cable redundancy: the window of a reversed port with no, one and two
       starts of frame and with one in the clock of either port-0 start of
       frame, ``RING`` written in the clock of a start of frame, the clock
       before it and earlier, reversed loop differences across a 32-bit wrap
       with both orientations and mixed speeds on one node, ``RING`` written
       by datagram in good, bad and aborted frames after the other commits and
       in an armed measurement, ``RING`` written by host and by datagram while
       a measurement waits for a port, writes of ``FWDk``, ``RFWDk`` and both
       halves of ``FWD_SPEED`` in every clock from two before a port job's
       grant to after its last result, circulating marks against both
       orientations, ``LINK``, CHANGED and ``IRQ_LINK`` to the clock, every
       rule of DELAY_STALE, the speed record of a reversed port, several drop
       causes in one frame, reset in mid-traffic with an access in the first
       clock after it, and random traffic with ring events

Each build with one feature removed runs the tests of that feature and the ID,
map, reset-value and interrupt tests (``dv/tests.list``, section Build
variants). The model takes the build parameters from the testbench, and on such
a build it expects the ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits of a removed
interrupt source to read zero and ignore writes. The ``ring_*`` tests also run
on the builds without ``RING_EN``, where they check that the registers read
zero and that ``i_link`` and ``i_dg_frame_circ`` are ignored.

The model sets each sticky bit of ``RX_STATUS``, ``DG_STATUS`` and
``IRQ_STATUS`` at the end of the clock that the specification gives it, so a
host clear in that clock or before it leaves the bit set and a later clear
clears it. Where that clock depends on the sequencer's
schedule (DONE, INVALID, TAG_MISMATCH and ``IRQ_RX_DONE``), the model knows it
only within the job's margin, and it keeps OVERRUN within that margin too. A
clear inside the margin leaves the bit to the next host read of the register.
``frame_status_clear`` places a clear of each bit with an exact clock one
clock before, in and after that clock. With one port the early clear of DONE
would meet the datagram arm on the register path, so it goes two clocks before
the set instead.
``frame_status_clear_done`` clears DONE one clock before, in and after the
completion clock, and reads DONE and ARMED in the completion clock and in the
clock before it.
The ``*_fwd_default`` entries build the default, minimal, ``no_loopdiff`` and
``no_ring`` builds with non-zero ``FWD_DEFAULT`` and ``RFWD_DEFAULT`` and run
``host_reset_values``, ``host_reset``, ``frame_reset_mid`` and ``ring_reset``,
which check that a reset, including one in mid-traffic after a write, returns
``FWDk`` and ``RFWDk`` to these values (zero where they are not built) and that
the forward and reversed loop differences measured after it use them.

Delay writes during the frame job
---------------------------------

A ``DELAY`` write in clocks E + 1 to E + 34 after a port-0 start of frame at
edge E gives that frame either the old or the new value, and the ports do not
show which. The frame model then keeps both values for the frame, each with
its own compensated time and, once the frame ends, its own difference. Every
later observation of the frame must agree with one of them: each system-time
byte that the frame reads, ``TIME_DIFF`` read by host or by datagram, and the
RANGE bit and ``IRQ_DG_ERR`` as long as nothing else can have set them. An
observation drops the values that it does not agree with, so once one
observation has told the values apart, the rest of the frame must follow the
same one. An observation that agrees with no value fails. A second write in
the same clocks adds its value, and a datagram commit that a broken spacing
puts into those clocks is treated as a host write. A value that is still
undecided when the next such write comes is no longer compared, as with the
other values that the model cannot decide. Writes in clock E and earlier, and
in clock E + 35 and later, have one outcome and are compared exactly.

``frame_delay_window`` runs 160 frames, each with a system-time read, a 4- or
8-byte reference write, or both, some of them in one datagram. SYNC0 runs
every 2 µs, and most starts of frame are placed up to eight clocks after a
SYNC0 compare hit, so that the SYNC0 job requested after the hit can hold the
frame job back. The test writes a new ``DELAY`` by host in a random clock from
E + 1 to E + 34, more often in the first eight, sometimes followed by a second
value later in those clocks. For contrast it also writes in clocks E and
E + 35, before and after the window, or not at all. Now and then the written
time puts the range limit between the two differences, so that RANGE tells the
values apart as well, and some differences are read by datagram in the next
frame instead of by host. The test counts the frames that took each value and
fails when no frame took the old value or no frame took the new one. On the
default build, seed 1 gives 91 frames with more than one value, of which 78
took the old value, 12 the new one and 1 a value between two writes.

The servo is off in this test, and the difference that the servo takes is
compared as ``TIME_DIFF``, which the specification gives as the same value.
The servo tests take each frame's compensated time from the model at the frame
end and do not follow two values, so none of them writes ``DELAY`` in those
clocks.

Cable redundancy in the model
-----------------------------

The model keeps the orientation, the links and the stale flag in one class
(``odc_ring_model``), which both the frame model and the host model hold. It
stores every write of ``RING`` and ``DELAY``, every orientation that an
accepted port-0 start of frame puts in force, every link level, stale event
and measurement start with its clock, and it computes REV, REV_ACTIVE,
``LINK``, CHANGED, ``IRQ_LINK`` and DELAY_STALE for any clock from these lists.
The testbench can therefore report events in any order, as long as it
reports a host write before the model samples a start of frame that it
affects. The frame model checks that rule for ``RING`` and ``DELAY`` writes and
stops with an error when a report comes too late.

The frame model keeps, for every built port, the last start of frame since the
previous accepted port-0 start of frame. A port reversed by the orientation
that a start of frame puts in force takes that capture, and the conversion then
uses ``RFWDk``, the tag in ``FWD_SPEED`` bits [13:8] and the reversed
subtraction. A reversed capture in a clock in which the slot may still wait
for its grant is not predicted, and the model stops with an error, so the
tests keep clear of it.

The frame environment drives ``i_link`` from a schedule of levels and gives
each frame end its circulating mark. It takes host writes of ``RING``,
``LINK`` and ``IRQ_STATUS`` from the APB pins at the rising edge that completes
them, which is one clock after their register-path clock, so the model has
them before it samples the next start of frame. A datagram read byte of
DELAY_STALE, ``RING`` or ``LINK`` is valued when it returns, so a host write
that completes after the strobe still counts.

With the sequencer otherwise idle, the grant of a port job follows from the
request rule of the Port receive latches section. ``ring_grant`` checks that
grant against the completion clock, which ``o_irq`` shows with only
``IRQ_RX_DONE`` enabled, and checks that each write of a constant or a tag
counts exactly when it is on the path before the grant clock. It runs the
forward and reversed constants and both halves of ``FWD_SPEED``.

``ring_take_effect`` writes ``RING`` while a measurement waits for ports 2 and
3, by host in the middle of the measured frame and in the clock of its port-0
start of frame, and by the frame's own datagram commit, once in each
direction. The waiting ports see their start of frame in the clock before the
write, in its clock, in the clock after it or later, and each must still be
taken with the orientation of the measured frame. Before the next port-0 start
of frame the test compares ``RX_ARM``, ``RX_STATUS`` (DONE, VALID and REV),
``RXk`` and ``LOOPk`` with the model, and it holds the model's VALID, REV and
DONE to the ports that the specification gives. A second measurement of the
next frame then shows that the new orientation acts from its port-0 start of
frame, also for a write in the clock just before it. ``RING`` is read by
datagram in the clock before a host write and in each of the six clocks after
it, and by host in the clocks around both starts of frame.
A fault planted on a copy of the port slot, whose forward capture also
requires the written ``REV`` bit to be clear, fails ``ring_take_effect_def``
on 40 of the test's own checks with no assertion firing, while
``ring_orientation_def`` passes.

PTP time domain in the model
----------------------------

The model keeps the PTP domain in one class (``odc_ptp_model``), which the
host model holds. It advances PTP time by the held ``PTP_TRIM`` in every
clock, saturates each trim write, lands a PTP load or step three clocks after
its path clock, and keeps the PTP block's own staging register, snapshot and
fraction store beside those of the other 64-bit registers. The pair follows
the rules of the specification, section PTP time domain: the owner as
``PTP_CTRL`` held it in each clock, host arms in their path clock, datagram
arms in clock F + 8, captures of the modelled system and PTP time, STALE from
the step strobes of both domains and ``IRQ_PAIR``. The testbench hands the
model ``o_sync0`` of every clock, so a ``SYNC0`` arm is taken at the first
rise after it. The LATCH model captures P(k) for an input in the PTP domain
and writes DOMAIN and STEPPED by the slot's own domain. The datagram model
stages byte 0x444 or counts it as ignored by ``PAIR_DG``.

The host model also follows a broken byte-interface spacing as far as the PTP
tests drive one. It sets SPACING for a byte or a good frame end less than 42
clocks after the start of frame and for a start of frame less than 42 clocks
after a frame end. A start of frame that opens while commits of the previous
good end still wait keeps them. The first group read or ``RX_ARM`` write of
the new frame sampled before the last of them competes moves each commit of
its own clock or later one clock on, and the model drops a later such access
(a read returns 0 and keeps the snapshot) and every ``DELAY``, ``OFFSET`` or
``RING`` byte sampled before the last commit competes. Byte 0x444 is staged
all the same. A start of frame during the previous frame job stops the model
with an error.

The ``ptp_*`` entries of ``dv/tests.list`` check every APB read against the
model in the clock of its path access, and every datagram byte against the
model's group value in the clock of its read. Where the specification fixes a
value outright (a clamp, a ``PAIR_STATUS`` word, a STEPPED or DOMAIN bit), the
test also checks it against that value. The table gives each case that the
PTP time domain is tested for, the entries that run it and the builds they run
on. The default, ``no_fine`` and ``no_latch`` builds have ``PTP_EN`` on, and
the minimal and ``no_ptp`` builds have it off.

.. list-table::
   :header-rows: 1
   :widths: 20 16 40 24

   * - Case
     - Test
     - Stimulus and checks
     - Builds
   * - PTP time at trim zero and at both clamps
     - ``ptp_rate``
     - 1 ms at each trim, written from beyond each clamp. ``PTP_TIME`` every
       4,000 clocks, ``PTP_TRIM`` against the model and ±4,026,531
     - default. Without ``PTP_EN`` in ``ptp_build``
   * - Loads and steps near the low word's wrap
     - ``ptp_load_step``
     - Steps of -1, +1, ±2^32 ns and others landing within two ticks below
       and past the wrap (both counted as hit), loads landing at the wrap.
       ``PTP_TIME`` after each
     - default
   * - Loads and steps in one clock
     - ``ptp_load_step``
     - Cannot occur (one request per clock, section PTP time domain,
       subsection PTP counter). A PTP load or step lands in the clock before
       and after a datagram offset step (both orders counted as hit), and
       requests run back to back. Both times after each
     - default
   * - A pair in each mode
     - ``ptp_pair_now``, ``ptp_pair_sync0``
     - Host ``NOW`` arms, ``SYNC0`` arms at running rises and in the clock of
       a rise. Pair, status and ``IRQ_PAIR`` against the model, a ``SYNC0``
       pair's system time 0 to 2 ticks after its target
     - default, ``no_fine``
   * - A pair in the clock of a system step, a PTP step and a PTP load
     - ``ptp_pair_steps``, ``ptp_pair_sync0``
     - ``NOW`` arms in the clock before, of and after the strobe of each kind
       of step. ``SYNC0`` arms whose rise falls one clock before, in and after
       a PTP load or step strobe or a system step strobe. A system strobe in
       the clock before a rise drops that rise, so the pair comes from a
       later one. Pair and status against the model and the fixed status
     - default, ``no_fine``
   * - ``STALE`` from each kind of step, cleared by an arm
     - ``ptp_pair_steps``, ``ptp_stale_dg``, ``ptp_pair_sync0``
     - Host load, host step, host and datagram offset step, PTP load and PTP
       step after a ``NOW`` pair, and after a ``SYNC0`` pair. Cleared by a
       ``SYNC0`` and by a ``NOW`` arm, not set while armed or by zero steps
     - default
   * - A frame that writes ``OFFSET`` and arms ``NOW``
     - ``ptp_stale_dg``, ``ptp_owner``
     - With and without ``DELAY`` and a byte in the end clock. ``STALE``
       clear, pair against the model, taken at F + 8 after its own offset
       strobe
     - default, ``no_ptp``
   * - Arms of both sides in one clock, arms of the side that does not own
       the pair
     - ``ptp_owner``
     - Host ``SYNC0`` arm at F + 7, F + 8 and F + 9 against a datagram
       ``NOW`` arm at F + 8 under each owner, with the owner's outcome as a
       fixed status. Arms of the other side while the owner reads by APB and
       by datagram. ``DG_IGNORED`` against the model
     - default, ``no_ptp``
   * - A datagram arm in a good and in a bad frame
     - ``ptp_owner``
     - Good, bad and aborted frames and two arm bytes in one frame. Status,
       ``DG_STATUS`` and ``DG_IGNORED``
     - default, ``no_ptp``
   * - 64-bit accesses of the PTP group interleaved with others
     - ``ptp_access_mix``
     - Writes and reads of each set inside a 64-bit access of the other, both
       ways, across both wraps, and within the PTP set
     - default, minimal
   * - ``SYNC0`` arms with SYNC0 inactive, activated and deactivated
     - ``ptp_pair_sync0``, ``ptp_pair_now``
     - An arm before the first activation, before a deactivation, while
       deactivated and after a step past the target has stopped SYNC0, each
       taken at the first rise after the next activation. Fixed status while
       waiting, no rise while stopped
     - default, ``no_fine``
   * - LATCH inputs in each domain, a step between an edge and its
       conversion, a domain write with an edge waiting
     - ``ptp_latch``
     - Both inputs in each domain, continuous mode, PTP and system strobes from
       the edge clock to four clocks after it, domain writes two clocks around
       the edge. Slots and ``LATCH_STATUS`` against the model, STEPPED and
       DOMAIN of the rising slots against the specification, PTP stamps
       against the pin time
     - default, one input, ``no_fine``. Without ``PTP_EN`` in ``ptp_build``
   * - Reads of PTP time and of a pair by APB and by datagram
     - ``ptp_pair_now``, ``ptp_dg_access``
     - The whole PTP block and partly mapped groups by datagram, every
       register by APB. Datagram writes ignored and counted, but the arm
     - default, minimal, ``no_ptp``
   * - Every build with and without ``PTP_EN``
     - ``ptp_build``, ``ptp_reset``
     - ``ID``, every PTP word after reset and after writes of ones,
       ``PTP_TIME_FRAC`` before the first ``PTP_TIME_LO`` read, ``IRQ_PAIR``,
       byte 0x444, DOMAIN, and a reset with an arm on its way
     - default, minimal, ``no_ptp``, ``no_latch``
   * - ``PAIR_DG`` written in the clock in which a committed datagram arm
       acts
     - ``ptp_owner_switch``
     - ``PAIR_DG`` written both ways at F + 7, F + 8 and F + 9 for ``NOW`` and
       ``SYNC0`` arms, with the opposite state left waiting. Accepted from
       F + 8 on for 1 to 0, up to F + 7 for 0 to 1, as fixed status. Pair,
       ``DG_STATUS``, ``PTP_CTRL`` and ``IRQ_PAIR`` against the model,
       ``DG_IGNORED`` at zero
     - default
   * - A ``SYNC0`` pair in the clock of a step strobe
     - ``ptp_sync0_steps``
     - The strobe of a host step, a host ``OFFSET`` step or a PTP step of
       either sign in the clock before the predicted rise, in its clock and
       in the clock after it. Pair and status against the model, STALE
       clear and T(k) less the step within two ticks of the target for a
       strobe in the rise clock
     - default, ``no_fine``
   * - A pair arm byte staged while commits of the previous frame end wait
     - ``ptp_arm_spacing``
     - A frame B that opens one clock after the good end of a frame A that
       wrote ``DELAY``, ``OFFSET`` and, where built, ``RING``. B's ``NOW`` and
       ``SYNC0`` arm bytes staged while A's commits wait, before and after a
       read that moves them, with good and bad ends of B. A's own ``NOW`` arm
       with its offset step moved to clock F + 8 by B's read, followed by an
       arm of B. A dropped read and a dropped ``OFFSET`` byte of B, a host
       read held off by the moved commits, and B's arm byte counted when the
       host owns the pair. Pair, fixed status, ``o_irq``, ``DG_IGNORED`` and
       SPACING against the model
     - default, minimal, ``no_ptp``

Each of fifteen one-line changes of the model, made on a copy, failed its test
against the RTL (``dv/tb/failures_ptp.md`` lists them). Two more failed the
checks added for the table: a ``SYNC0`` pair marked STALE by a strobe in its
own clock (``ptp_pair_sync0``) and a domain write that acts in its own clock
(``ptp_latch``). Five more failed the two same-clock tests: ``PAIR_DG`` acting
from its write clock and a dropped datagram arm accepted
(``ptp_owner_switch``), and STALE set at a capture and either half of a pair
taken from before a step in its clock (``ptp_sync0_steps``). The fixed checks
were each run once with the opposite expectation, and each failed. A host arm
cannot act in the clock before the strobe of its own host request, so
``ptp_pair_steps`` takes those pairs with datagram arms. The random host tests
(``host_random_*``) read and write the PTP registers by APB, and the one with
datagrams also reads the PTP block and arms the pair in its frames.

``ptp_arm_spacing`` runs on the default, minimal and ``no_ptp`` builds. Its
entries define ``ODC_SPACING_ERRORS``, and the test switches
``a_sof0_spacing`` off. Without ``PTP_EN`` every arm byte counts in
``DG_IGNORED``, and the commits, dropped accesses and reads are checked as on
the default build. Four one-line changes of the host model made on a copy each
failed the default entry: an arm byte dropped behind waiting commits like an
``OFFSET`` byte (295 failed checks, among them the pairs of B), commits that
the first access of the new frame does not move (15), a later access that is
not dropped (14), and an ``OFFSET`` byte of the new frame staged behind
waiting commits (9). The first three also failed the minimal entry.

Three-node line
---------------

``dv/line/tb_line.sv`` connects three ``odc_top`` nodes in a line, each on its
own oscillator with a ppm offset and a random-walk wander. Cable models, PHY
converter models that sample each start of frame in the receiving node's clock,
and frame-processing units that forward frames and drive the byte interface sit
between them. Each link runs at 100 Mb/s or at 1 Gb/s (``+LINK=gbe`` sets every
link to 1 Gb/s). At 100 Mb/s a byte takes 42⅔ clocks and the converter has 16
codes a clock. At 1 Gb/s a byte takes 4 4/15 clocks, the converter has 30 codes
a clock and the gigabit latency, and the frame end comes 12 clocks after the
last check-sequence byte, or 24 in the gap test. A node forwards between two
gigabit links in a tenth of its 100 Mb/s time, and a node that forwards from a
slower link into a faster one holds the frame until its tail can follow.

A master measures the loop differences with the forwarding constants and speed
tags of the link speeds, writes ``DELAY`` and ``OFFSET`` by datagram and then
sends one frame per cycle that reads the reference's time and writes it to the
followers. It scales the known forwarding times to the reference's clock, whose
rate it measures from the reference's receive times. Every receive time, loop
difference and ``RX_STATUS`` value of a measurement is checked against the
stamps of the converter model. The tests measure accuracy, lock time, SYNC0
jitter with the servo in the loop (one and four updates per period), holdover
with a reference that returns with a step, and a reference that reads and writes
system time in one datagram. At 1 Gb/s they measure accuracy and lock time, run
frames in pairs with an 8-byte gap and a 24-clock frame-end lag, and drop the
link to the last follower to 100 Mb/s after lock. That test checks
SPEED_CHANGED and ``IRQ_SPEED`` at both ends of the link, the differences
dropped with the ``DG_STATUS`` bit SPEED while ``DELAY`` is stale, a
measurement with the old tags that sets TAG_MISMATCH and keeps ``LOOP1``, and
the relock after the master writes the new ``DELAY``. Checker
modules (``dv/line/odc_line_checks.sv``) check the four invariants of the
requirements on every node in every clock, and each test runs the NumPy loop
model (``dv/line/loop_model.py``) on its records. The model's bounds and their
reasons are in the specification, section Drift servo and monitor, subsection
Loop model.

PTP stack in the line
~~~~~~~~~~~~~~~~~~~~~

In ``line_accuracy_def`` (``+PTP_NODE=2``) the host model of the second
follower runs a PTP stack beside the line's own traffic, with a lock on the
node's APB port so that the two never overlap. A reference clock at +150 ppm
against that node's oscillator sends one pulse per 31.25 µs of its own time
to LATCH input 0, in the PTP domain, through a converter model that applies
the rule for LATCH phase codes. The stack loads PTP time, estimates the rate
from eight stamps, writes one trim and one ``PTP_STEP``, and then writes
``PTP_TRIM`` from a PI loop after each pulse. A model of the node's PTP counter
follows only the stack's own writes from the clock in which each is on the
register path, so it is exact. Every stamp (with DOMAIN, NEW and OVERRUN),
every ``PTP_TIME`` and ``PTP_TRIM`` read and every ``SYNC0`` pair (status,
``PAIR_PTP``, both fractions, ``PAIR_SYS`` above its target by at most two
ticks, STALE) is compared with it. The run checks 0.5 ns RMS and 1.5 ns peak
after the stack's lock (50 pulses in a row within 2 ns) over at least 1,500
pulses, both for the stamps against the pulses' reference times and for the
model's PTP time against the reference clock at every clock edge, and a pair
in at least 90% of the SYNC0 periods. Four planted faults of the stack or of
its model (a PI loop of the wrong sign, a model one clock late, pairs armed
in the wrong mode with the input left in system time, and a stray 2 ns step)
each failed several of these checks. STEPPED is checked only where the
landing clock cannot change it, and the run's one PTP step lands about a
microsecond after a pulse, so every stamp expects it clear. The top-level
tests cover a step between an edge and its conversion.

Cable redundancy
~~~~~~~~~~~~~~~~

The line is a ring whose last cable, from port 1 of the last node to the
master's second port (38.45 ns), is left unconnected in the line tests. The
master sends every frame out of both of its ports, and the testbench follows
each copy from link to link. A port whose link is down closes, so the frame
turns back inside the node. A node whose port 0 has lost its link reports a
frame that enters on port 1 again on port 0, ``LOOP_CLOCKS`` (32) clocks later
with the same code and speed bit, processes it there, marks it circulating and
gives the mark on ``i_dg_frame_circ`` with the frame end. Each node's
frame-processing unit drives ``i_link`` from the cables at its ports, and ports
2 and 3 are not cabled.

The master follows the specification, section Cable redundancy, subsection
Measuring and the reference time in a ring. Before the run it measures with
its second port down and then raises it. It sees a break or a heal from the
ports at which the two copies of the next frame come back. After a break it
writes ``RING`` by datagram on the nodes that the second copy reaches, and in
the following cycles it measures with armed frames, two a cycle, to keep the
followers' gap short. From its own round trip on each port, the loop
differences and the forwarding times of its node model (``RFWD1`` is written
from the model's time from port 1 back out of port 0) it finds where each
node processes its copy and writes ``DELAY``. A follower that comes after the
reference in its copy takes the reference's write. Any other follower gets the
carried time, a straight line through the last 64 reference reads evaluated at
the instant the copy leaves the master. The master's own port times are taken
as exact, which a real master only approximates. After a heal the master clears
``RING``, measures with its second port down and closes the ring again.

A model of the ring registers follows ``RING`` and REV_ACTIVE, the link levels
and CHANGED bits, ``DELAY_STALE`` with its clearing rule and the drops of each
frame. After every cycle the ring tests compare ``DG_STATUS`` (the sticky bits
and DELAY_STALE), ``LINK`` and ``IRQ_LINK`` on every node with the model and
clear what they saw, and the number of applied differences of each follower
with the frames that the model does not drop. ``RING`` is read back after each
write. Every measurement checks ``RX1``, the reversed or forward ``LOOP1`` and
``RX_STATUS`` with its REV bit against the converter model, and every measured
delay must lie within 0.2 ns of the ring's. The loop model takes, for each
difference from the carried time, the error of the master's estimate against
the reference's true time (``carry_ps``).

``line_ring_break_def`` breaks the cable between the reference and the first
follower once both followers track, and mends it after the broken period.
``line_ring_master_def`` does the same with the cable between the master's
first port and the reference. In each period after the master's new ``DELAY``
writes the followers must meet the accuracy target of the requirements over
2,000 cycles of 31.25 µs, and from the first lock to the end of the run a
watch that samples every follower four times a cycle must never see an error
of 2 ns or more. Each run prints its figures on lines that begin with
``RING_RESULT``: RMS and peak error per follower and period, the largest error
after the first lock, the differences dropped with CIRC, OLD_DELAY and SPEED,
and the holdover entries counted from REF_LOST. In ``line_ring_master_def`` no
follower's link changes, and its stale flag is set only by the orientation that
the first measurement frame puts in force, so its differences are dropped with
CIRC alone. OLD_DELAY drops are reached in ``line_ring_break_def``.

Unit testbenches
----------------

The time base, the sequencer, the port latches, the datagram engine, the servo,
the monitor and the SYNC generator also have unit testbenches in ``dv/unit``,
whose expected values come from arithmetic written in the testbench from the
specification. The monitor's testbench (``dv/unit/servo/tb_monitor.sv``)
drives the monitor and the servo directly. It releases reset with the servo
enabled and reaches the two drops that the datagram engine keeps out of the
block. The port latch test with spacing errors also covers a datagram arm lost
in the clock of a start of frame, and a start of frame in the clock of the
last frame result while a port capture waits. The datagram engine's testbench
checks the speed record of ``DELAY`` written by the host and by a commit, a
``DELAY`` write in the clock of a port-0 start of frame at the other speed, no
drop before the first ``DELAY`` write, a speed drop together with a step, and
early bad and good frame ends. It runs once more with ``GBE_EN`` = 0, where
the same frames are never dropped. ``commit_bound_stream``
(``dgram_unit_commit_bound_stream``, and ``dgram_unit_commit_bound_no_ring``
with ``RING_EN`` = 0) ends a frame with staged ``DELAY``, ``OFFSET`` and
``RING`` bytes, with and without a group read in the clock of the frame end,
opens the next frame one clock later and then presents a byte in every clock
for 84 clocks: group reads, ``RX_ARM`` writes, both in turn, and bytes that
read and write ``RX_ARM``. The testbench works out from the specification
which accesses go ahead of the commits and which are dropped, and checks the
clock and bytes of every access on the path, every read byte and each commit
against the bound. Both entries fail against the engine before the bound,
whose last commit competed in clock F + 87, once the stream had ended. The
port latch and sequencer testbenches convert starts of frame at both speeds
with every code from 0 to 31. The port latch testbench also runs mixed speeds with matching and stale
forwarding tags, and follows ``CODE_RANGE``, ``SPEED_CHANGED`` and the speed
interrupt clock by clock in a model of its own. Entries with ``GBE_EN`` = 0
drive the same speed bits and expect them to be ignored. For cable redundancy
the same model keeps the capture windows, ``RING`` and REV_ACTIVE, the link
levels and CHANGED bits, the stale events and the constants as each port job's
grant clock sees them, and compares the unit's outputs to the datagram engine
in every clock. The directed tests cover a reversed port with zero, one and two
starts of frame in its window and one in the clock of the port-0 start of
frame, forward and reversed ports on one node, a capture that waits for its
grant while the next frame's starts of frame arrive or while the next port-0
start of frame finds the slot busy, ``RING`` written while a measurement waits
and in the clock of a start of frame, and writes of ``FWDk``, ``RFWDk`` and
``FWD_SPEED`` in and after a port job's grant clock. Entries with
``RING_EN`` = 0 run the same tests and expect forward captures and zero
registers. The SYNC generator's test ``sync1_width_at_base``
(``sync_unit_sync1_width_at_base``, with and without fine codes) expects a
SYNC1 pulse whose target is checked again after a width update to keep the
width in force when SYNC1 took its base. Its test ``activate_at_old_result``
(``sync_unit_activate_at_old_result``, with and without fine codes) holds the
late SYNC1 check that a step requested and lands the activating write on the
register path in the clock of that check's last result. The check is the one
that goes on after LATE0 has stopped both outputs, or the one of a
single-shot SYNC1 that runs on after SYNC0 has stopped, and in two more runs
of the latter the write comes three clocks before the last result or clears
ACT1. Each run expects LATE1 and START_LATE to stay clear, no error
interrupt, the first checks requested in the second clock after the
activating write's register-path clock or after the old job,
both ``NEXT`` registers and every edge of the new activation. On the RTL
from before the fix every run fails, and the early one refuses the new
activation with START_LATE. Several
tests start the design from a random state. Every test list entry is in
``dv/tests.list``, and an entry marked ``known`` is a listed known issue that
does not fail the run.

Assertions
~~~~~~~~~~

Every unit ends with assertions that run in every simulation, and a test fails
when one fires. Handshakes, queues, invariants and every property that a proof
also covers are concurrent assertions. The checks of an event's outcome are
clocked immediate assertions in one ``always`` block at the end of the unit:
a status, interrupt or state bit that an event sets or clears, a field that a
rule or a small model in the assertion section gives, and the values after
reset. A concurrent assertion costs the simulator about seven times as much
in every clock as the same check written as an immediate one (2.1 ns against
0.3 ns, measured on a small design with 200 checks), and these checks need
nothing of the concurrent form. The immediate form reads the values
before the clock edge, which are the values a concurrent assertion samples,
because the testbenches drive the inputs at the falling edge. Both forms keep
their ``a_`` labels, and the coverage builds do not count the lines of either.

.. list-table::
   :header-rows: 1

   * - Unit
     - Concurrent
     - Immediate
   * - ``odc_regs``
     - APB protocol, the register path's hand-over and exclusion
     - ``a_no_pready_after_reset``, ``a_pslverr_unmapped``
   * - ``odc_port_latch``, ``odc_port_slot``, ``odc_latch``
     - requests, operands and jobs, the port-0 spacing, absent fields, no
       forward capture in a reversed frame
     - ``a_rev_status``, ``a_done_once``, ``a_arm_start``,
       ``a_reversed_from_window``, ``a_window_take``, ``a_overrun_cause``,
       ``a_quiet_in_reset``
   * - ``odc_port_ring``, ``odc_port_speed``, ``odc_irq``
     - REV, REV_ACTIVE and UP against a model of the ring registers, CHANGED
       rising only after a change and falling only on a write of one, the
       absent interrupt bits
     - the stale, link, speed record and interrupt events, CHANGED set by a
       change
   * - ``odc_dgram``, ``odc_dgram_path``, ``odc_dgram_ring``, ``odc_top``
     - byte timing, time differences, commits, drops that a proof covers, the
       stale flag's quiet state, one owner per register group
     - ``a_old_delay_drop``, ``a_ring_byte``, ``a_stale_flag``
   * - ``odc_seq``
     - grants, sources, operation order, budgets
     - ``a_reset_first_clock``, ``a_first_op``, ``a_loop_orientation``,
       ``a_opnd_held``
   * - ``odc_servo``, ``odc_monitor``
     - every servo check, held differences, holdover absence, spacing
     - the decision rules, command fields and events of the monitor
   * - ``odc_timebase``, ``odc_sync``, ``odc_sync_chan``, ``odc_sync_place``
     - every check but three
     - ``a_sync1_starts_with_sync0``, ``a_fall_at_first_edge_past_end``,
       ``a_whole_ns_targets``

Faults planted on copies of the files, at least one for each unit with
immediate checks and one for each restored concurrent group, fired the
immediate checks in the same clocks as their concurrent forms had, and the
concurrent ones as before.

Two faults planted in the SYNC generator on that occasion are now caught by
the SYNC unit testbench's own checks with the assertions off. A placement that
defers an edge on the last grid point without the step-up condition (g = 16
with up low) places it one fine step late, so it is not equivalent. Because a
tick is 480 units of 2^-8 ns, such an edge needs a time whose phase against
the nanosecond grid is not a multiple of 32 units, which only a trim or a
fractional step gives. ``sync_unit_last_grid_point`` therefore moves the phase
with a short trim and places every edge of a cyclic run there with the step up
low. It expects each output change at E(k+1) with code 15, where k is the
clock of the compare hit (specification, section SYNC generator, subsection
Edge timing), and it fails on the fault, which moves the change to E(k+2) with
code 0. Other unit tests fail on it only by chance, where an earlier trim has
left the time at such a phase (``jitter`` in ``sync_unit_s1``). The proof
``place`` fails on it too, at step 4 on the bound of consecutive periods. A
channel that takes the time of its request again while the request waits was
caught by ``a_operands_held`` alone. The stand-in sequencer of the unit
testbench now takes the operands of each SYNC job in its request clock and
compares the bits that the job reads in every clock up to the grant, and d up
to the job's last result. A job whose output a ``SYNC_CTRL`` write loads or
stops in that time is not compared, because its result is ignored. Every
``sync_unit_*`` entry fails on that fault.

The rule that an activation ends every job requested before it
(specification, section SYNC generator, subsection Activation) is checked at
the end of ``odc_sync_chan`` against a model that follows each job from its
request to its last result by the handshake alone. Two faults planted on
copies of the file fire it in ``sync_unit_activate_at_old_result``. A check
that still passes a result in the clock of an activation fires
``a_old_result_ignored`` in three of the four runs, and an activation that
leaves a job in flight undiscarded fires ``a_old_result_ignored`` and
``a_old_result_keeps_target`` in the run that activates before the old
results.

An assertion whose consequent follows from its antecedent, or from the unit's
own assignment of the signal it checks, cannot fail. The ones below were such
tautologies, or invariants written as immediate checks, and were replaced by
properties from the specification, most of them against a small model in the
assertion section. Each new property was shown to fire on a fault planted on a
copy of the file, in the test named.

.. list-table::
   :header-rows: 1

   * - Unit: replaced
     - New property
     - Planted fault: test
   * - ``odc_port_speed``: ``a_change_known``
     - ``a_speed_changed``, ``a_irq_speed``, ``a_speed_recorded``: the speed
       record, SPEED_CHANGED and ``IRQ_SPEED`` of the section Gigabit ports
     - Change on the same speed (M64): ``a_speed_changed``, ``a_irq_speed``;
       only the first start of frame recorded: ``a_speed_recorded``; event
       only for a bit not yet set: ``a_irq_speed``; all
       ``port_latch_unit_s1``
   * - ``odc_irq``: ``a_clear_only_written``
     - Same name, on the status register instead of its next value: a set
       bit stays set until a write of one
     - An ``IRQ_ENABLE`` write clears the status: ``irq_all_def``
   * - ``odc_irq``: ``a_irq_low_in_reset``
     - ``a_irq_low_after_reset``: reset clears the line register too
     - Line register resets to one: ``host_reset_def``
   * - ``odc_regs``: ``a_no_pready_in_reset``
     - ``a_no_pready_after_reset``: no completion in the two clocks after
       reset
     - Host port resets to its access state: ``host_id_def``
   * - ``odc_regs``: ``a_pslverr_with_pready``
     - ``a_pslverr_unmapped``: the error exactly for a word no unit maps
     - Error from the unit's own words alone: ``host_map_def``
   * - ``odc_monitor``: ``a_lock_entry``, ``a_holdover_entry``,
       ``a_holdover_exit``, ``a_unlock``
     - Same names: the state against a model of the decision rules, the lock
       count and the reference timeout
     - Lock one difference late, and track compared with the lock threshold:
       ``servo_lock_def``; timeout one clock long, and holdover left for
       track: ``servo_holdover_def``
   * - ``odc_monitor``: ``a_move_in_free_run``
     - ``a_move_when_due``: a move exactly when due in free-run
     - Timer expires at zero: ``servo_freerun_def``
   * - ``odc_monitor``: ``a_update_state``
     - ``a_update_fields``: gains and slew limit of the new state
     - Slew limits swapped: ``servo_lock_def``
   * - ``odc_monitor``: ``a_update_spacing``
     - ``a_drop_while_busy``: DROPPED and no update
     - Update while busy: ``servo_monitor_unit``
   * - ``odc_monitor``: ``a_clamp_limit``
     - ``a_clamp_in_force``: the written ``TRIM_CLAMP``, limited
     - No limit: ``servo_random_def_s1``
   * - ``odc_port_latch``: ``a_no_gbe_status``
     - Same name, on the read data of ``RX_STATUS`` and ``FWD_SPEED``
     - SPEED wired to VALID, and ``FWD_SPEED`` reading ``FWD1`` in
       ``odc_port_regs``: ``port_latch_unit_no_gbe``
   * - ``odc_seq``: ``a_gnt_reset``
     - ``a_reset_first_clock``: the first clock after reset grants in
       round-robin order from ``JOB_FRAME``, with no result
     - Order mask kept through reset: ``seq_unit_s1``
   * - ``odc_sync``: ``a_sync1_off_when_removed``
     - Same name: ACT1 and the SYNC1 status bits read zero
     - SYNC1 run flag set without the build mask: ``sync1_shift_nosync1``,
       ``sync_unit_nosync1``
   * - ``odc_sync``: ``a_sync1_starts_with_sync0``
     - Same name: SYNC1 runs first in the clock in which SYNC0 does
     - ACT1 starts SYNC1 while SYNC0 runs: ``sync1_shift_def``
   * - ``odc_sync_chan``: ``a_one_rise_per_target``
     - Same name: at most one rise hit per checked target
     - A rise hit leaves the target armed: ``sync_single_def``
   * - ``odc_sync_chan``: ``a_rise_needs_edge``
     - ``a_code_with_edge``: a fine code only when the output changes
     - Code register holds its code: ``sync_cyclic_def_s1``
   * - ``odc_sync_chan``: ``a_codes_zero_without_fine``
     - ``a_fall_at_first_edge_past_end``: without fine codes the fall hits in
       the first clock at or past T + width, with the width of the first job
       of T
     - Fall compare from the ``SEL_SYNC_REMAIN`` result:
       ``sync_cyclic_nofine``, ``sync_unit_nofine``
   * - ``odc_dgram``: ``a_circ_drop``
     - ``a_circ_drop``, ``a_circ_only_drop``: CIRC with the error interrupt
       and no job, exactly for a whole reference write whose mark disagrees
       with the orientation at the unit's inputs
     - Circulating check inverted: both, ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_ring_speed_drop``
     - ``a_speed_drop``, ``a_speed_only_drop``: SPEED with the error
       interrupt and no job against a model of the speed record of port 0
       and the reversed ports, and SPEED set by nothing else
     - Reversed speeds compared without the orientation:
       ``a_speed_only_drop``; job requested after a speed drop:
       ``a_speed_drop``; both ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_old_delay_drop``
     - Same name, on the status register, the interrupt and the job request,
       and OLD_DELAY set by nothing else
     - Job requested while the delay is stale, and OLD_DELAY also set by a
       CIRC drop: ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_ring_byte``
     - Same name: ``DG_IGNORED`` and IGNORED after a RING byte, against a
       model of the counter
     - RING decoded without ``RING_EN``: ``dgram_unit_no_ring``; RING bytes
       counted as ignored: ``dgram_unit_s1``
   * - ``odc_dgram_ring``: ``a_stale_set``, ``a_stale_cause``,
       ``a_stale_host_clear``, ``a_stale_commit_keeps``
     - ``a_stale_flag``: ``DELAY_STALE`` in every clock against a model that
       keeps the clocks of the last event, the last arm and the arm before
       the start of the committing frame
     - Arm in the clock of the start of frame not counted, every commit
       clears, an event in the clock of the first write forgotten: all
       ``dgram_unit_s1``
   * - ``odc_dgram_ring``: ``a_rev_port0``
     - None. Its input is a constant zero of the port latches, and the unit
       reads only the downstream bits
     - None
   * - ``odc_port_latch``: ``a_arm_start_runs``
     - ``a_arm_start``: the arm event of a stale delay exactly in the clock
       after a measurement starts, seen as ARMED rising or staying set with
       ``IRQ_RX_DONE``
     - Arm event from the starts at a port-0 start of frame only:
       ``port_latch_unit_s1``
   * - ``odc_port_slot``: ``a_window_restart``
     - ``a_window_take``: a port-0 start of frame that reverses the port takes
       the window's start of frame into a free slot and sets OVERRUN for a
       busy one, against a model of the window
     - A start of frame in the clock of the port-0 one left out of the next
       window: ``port_latch_unit_s1``, ``port_latch_unit_ring_s4``
   * - ``odc_port_slot``: ``a_reversed_from_window``
     - Same name: time, code and speed of the reversed capture from the
       window model instead of the slot's own window register
     - Reversed capture takes the code of the current event:
       ``port_latch_unit_s1``, ``port_latch_unit_ring_s4``
   * - ``odc_port_slot``: ``a_reversed_no_forward``
     - Same name: in a reversed frame the slot holds no forward capture and a
       later start of frame sets no OVERRUN
     - Window opened for every frame: ``port_latch_unit_s1``,
       ``port_latch_unit_ring_s4``
   * - ``odc_port_ring``: ``a_stale_after_event``
     - ``a_stale_event``: the stale event against the link changes and the
       modelled REV and REV_ACTIVE
     - Link change of a forward port counted: ``port_latch_unit_s1``
   * - ``odc_port_ring``: ``a_link_irq_after_change``
     - ``a_link_irq``: ``IRQ_LINK`` exactly when UP changes on a built port,
       and ``a_link_up``: UP is the level of the clock before
     - Interrupt a clock early: ``port_latch_unit_s1``. UP of a port that is
       not built: ``port_latch_unit_two_ports``
   * - ``odc_port_ring``: ``a_active_at_sof``, ``a_rev_written``
     - Same names, as concurrent assertions: ``o_rev_active`` and ``o_rev``
       against the modelled REV_ACTIVE and REV
     - ``o_rev_active`` wired to REV: ``port_latch_unit_s1`` (the unit
       testbench's check of ``o_rev`` fails too). REV from the wrong bits:
       ``port_latch_unit_s1``
   * - ``odc_port_ring``: ``a_changed_after_change``
     - Same name, as a concurrent assertion, which also checks that a bit
       falls only on a write of one
     - CHANGED set a clock early, and CHANGED not sticky:
       ``port_latch_unit_s1``
   * - ``odc_irq``: none
     - ``a_unbuilt_zero``: the status and enable bits of a source that the
       build leaves out stay zero
     - Enable written without the build mask: ``irq_all_nosync1``

``odc_dgram_path`` also checks that every commit on the register path carries
at least one byte strobe (``a_commit_bytes``), which fired when a copy cleared
the staged ``OFFSET`` bytes at every port-0 start of frame
(``dgram_unit_commit_after_early_sof``). Its commit bounds and
``a_commit_wait_alone`` hold only while the byte interface keeps its spacing,
so the builds with ``ODC_SPACING_ERRORS`` leave them out, as they leave out the
spacing checks of ``odc_dgram``. ``a_commit_bound`` holds whatever the byte
interface does. It checks every commit against a small model of the
specification's rules, which stages a frame's bytes, gives each commit of a
good frame end its clock in the table and allows one clock more for an access
of a new frame, and ``a_commit_expected`` checks that no other commit reaches
the path. ``odc_dgram`` checks that only an early byte loses its access to a
waiting commit (``a_drop_early``).

In every unit, a property that spans clocks is written so that each attempt
ends in its own clock. A ``|=>`` implication, a
``##N`` delay, a ``##[1:N]`` range or a ``[* N]`` repetition starts an attempt
in every clock and keeps it open, and ``$past`` and ``$stable`` keep a copy of
their operand. The assertion section holds the same state in a register of the
antecedent, a short delay line, a shift register of the open attempts of a
range or a down-counter of a repetition, and the property compares it in one
clock with registered copies of the operands. A register that opens an attempt
is cleared in reset, as ``disable iff`` ends the open attempts, and a copy that
stands for ``$past`` or ``$stable`` is not. The sequencer checks its sources
with one property over the vector of all of them, in place of a property per
source in a generate loop. Each rewritten property keeps its name and fails in
exactly the clocks in which its earlier form failed, so no clock shifts.

The spacing checks that tests switch off by name (``a_byte_after_sof``,
``a_end_after_sof``, ``a_sof_after_end`` and ``a_sof0_spacing``) keep their
``[* N]`` form, because a counter would carry a window opened while the check
was off into the clocks after ``$asserton``. ``a_quiet_in_reset`` of the LATCH
unit keeps ``|=>`` and no ``disable iff``, because a register of the reset
starts from a random state in the entries that start the design from one, and
would open an attempt in the first clock.

Each rewrite was checked with a fault planted on two copies of the RTL, one
with the earlier form and one with the new one, or on two copies of the
testbench for a property of the unit's inputs. Both copies ran the entry
named, and the property fired in both, in the same clocks.

The simulator's time was measured in pairs of runs, one before and one after
the rewrites, side by side on two shared cores with a warm cache. On the line
testbench (``+TEST=line_smoke +CYCLES=40``, 1.5 ms of simulated time) the runs
took 13.1 s and 13.9 s of user time with these forms, against 30.1 s and
34.4 s before and 4.9 s and 5.3 s without assertions. ``line_lock_gbe`` took
103 s and 88 s, against 150 s and 96 s before. The main thread alone took
12.4 s and 13.1 s against 17.9 s and 18.1 s in the short runs, and 99 s and
83 s against 121 s and 94 s in ``line_lock_gbe``.

The rest of each difference is the simulator's second thread. It was busy
through every short run before the rewrites (11 s to 16 s) and in one of the
two ``line_lock_gbe`` runs (25 s), and it stayed below 2 s in every run after
them. In the short runs of the earlier design it was also nearly idle with the
assertion section of any one of ``odc_seq``, ``odc_dgram``, ``odc_monitor``,
``odc_regs``, ``odc_port_latch``, ``odc_port_slot`` or ``odc_sync_chan``
removed, and busy with that of any other unit removed. Its work therefore does
not add up unit by unit, and a new multi-clock property can cost more than its
own share.

The properties of ``odc_sync_chan`` were rewritten later in the same way. On
the same short line run, on two shared cores with a warm cache, the main thread
took 16.5 s and 16.1 s with the wide differences moved into the consequents and
most ``$past`` and ``$stable`` copies registered, against 17.7 s and 18.6 s
before, and 14.2 s and 13.2 s with the channel's assertion section removed.
The user time fell from 32.0 s and 34.7 s to 17.8 s and 17.4 s, because the
second thread stayed below 1 s. Without the section it was still busy (11 s
and 13 s). Two runs of the final forms beside other simulations took 13.2 s
and 14.0 s in the main thread. ``line_lock_gbe`` was not measured in a
comparable pair.

.. list-table::
   :header-rows: 1

   * - Unit: properties
     - New form
     - Planted fault: entry
   * - ``odc_seq``: ``a_budget``, ``a_budget_spaced``
     - one property over all sources
     - a grant waits one clock after every job: ``seq_unit_s1``
   * - ``odc_seq``: ``a_src_hold``
     - registered antecedent, all sources
     - a request that drops one clock after it rises, granted or not, of
       the port-0 frame job (``frame_random_def``) and of a LATCH slot
       (``latch_meet_def``)
   * - ``odc_seq``: ``a_high_after_low``
     - copy of the clock before
     - the first op of every job marked high: ``seq_unit_s1``
   * - ``odc_dgram``: ``a_read_latency``, ``a_read_no_extra``
     - delay line of the reads
     - ``o_dg_rvalid`` one clock early: ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_time_byte``
     - delay lines of the time reads and lanes
     - time byte taken one bit higher: ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_tdiff_held``
     - registered antecedent
     - the request drops in its first clock without a grant:
       ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_tdiff_opnd_stable``
     - registered antecedent
     - operand ``a`` inverted in bit 0 while the request waits:
       ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_speed_drop``, ``a_circ_drop``
     - registered antecedent and copy of the request
     - SPEED or CIRC not set by a frame-end drop: ``dgram_unit_s1``
   * - ``odc_dgram``: ``a_speed_only_drop``, ``a_circ_only_drop``
     - registered antecedent and cause
     - SPEED or CIRC also set by a stale drop: ``dgram_unit_s1``
   * - ``odc_dgram_path``: ``a_delay_commit``, ``a_offset_commit``,
       ``a_ring_commit``
     - shift register of the open attempts
     - the commit never placed on the path: ``dgram_unit_s1``
   * - ``odc_regs``: ``a_apb_setup_to_access``, ``a_apb_hold_select``,
       ``a_apb_hold_addr``, ``a_apb_hold_dir``, ``a_apb_hold_wdata``,
       ``a_apb_hold_strb``
     - registered antecedent and copies of the inputs
     - in the testbench's APB master, in the access phase: PENABLE left low,
       PSEL dropped (``host_id_def``), PADDR, PWRITE and PWDATA changed
       (``host_map_def``), PSTRB changed (``host_strobes_def``)
   * - ``odc_regs``: ``a_path_dg_next``, ``a_path_dg_addr``,
       ``a_path_host_waits``
     - registered antecedent
     - a datagram write marked as a host access, a datagram address with bit
       2 inverted on the path (``host_dg_commit_def``), a waiting host access
       issued while a datagram access runs (``host_dg_waits_def``)
   * - ``odc_servo``: ``a_move_held``, ``a_difference_held``,
       ``a_trim_only_on_commit``
     - copies of the clock before, registered antecedent
     - the monitor's move bit inverted in the valid clock
       (``servo_monitor_unit``), the datagram engine's difference inverted in
       bit 0 in its valid clock (``servo_sign_def``), the trim also loaded one
       clock after a commit (``servo_unit_s1``)
   * - ``odc_monitor``: ``a_difference_held``, ``a_move_spacing``,
       ``a_drop_while_busy``
     - down-counters, registered antecedent
     - the datagram engine's difference inverted in its valid clock
       (``servo_sign_def``), a free-run move due in every clock, a difference
       in a busy clock not dropped (``servo_monitor_unit``)
   * - ``odc_timebase``: ``a_step_only_on_request``, ``a_request_lands``
     - two-clock delay lines
     - ``o_step`` one clock early: ``timebase_unit_s1``
   * - ``odc_port_latch``: ``a_frame_req_held``, ``a_frame_opnd_stable``,
       ``a_frame_one_job``, ``a_meas_t0_held``
     - registered antecedents
     - the frame request dropped without a grant, the frame time loaded while
       the request waits, the request kept after its grant, t0 loaded outside
       a commit: ``port_latch_unit_s1``
   * - ``odc_port_slot``: ``a_port_req_held``, ``a_port_raw_stable``,
       ``a_port_opnd_stable``
     - registered antecedents
     - the request dropped without a grant, the raw time and code loaded while
       the request waits: ``port_latch_unit_s1``
   * - ``odc_latch``: ``a_req_held``, ``a_opnd_stable``
     - registered antecedents
     - the request dropped without a grant, the raw time loaded while the
       request waits: ``latch_meet_def``
   * - ``odc_sync_chan``: ``a_request_held``
     - registered antecedent
     - the request dropped without a grant: ``sync_unit_s1``
   * - ``odc_sync_chan``: ``a_operands_held``
     - registered antecedent and copies of the operands
     - the time taken again in every clock of a waiting request:
       ``sync_unit_s1``
   * - ``odc_sync_chan``: ``a_no_edge_in_step_clock``
     - registered antecedent
     - the output kept high through a step: ``sync_unit_s1``
   * - ``odc_sync_chan``: ``a_old_result_keeps_target``,
       ``a_old_result_keeps_fall``, ``a_new_request_after_old_job``
     - registered antecedents and copies of the target, the fall compare and
       the request
     - an activation that leaves a job in flight undiscarded, the fall
       compare loaded from every result of the channel, a request raised
       while a job runs: ``sync_unit_activate_at_old_result``
   * - ``odc_sync_chan``: ``a_armed_inside_window``, ``a_wait_target_ahead``,
       ``a_rise_hit_one_tick_ahead``, ``a_rise_at_first_edge_past_target``,
       ``a_rise_pin_within_step``
     - the difference to the time formed in the consequent, so that it is
       evaluated only in the clocks in which the antecedent holds
     - a checked target placed in the wrong state, near or far
       (``sync_unit_s1``, ``sync_unit_minimal``), the rise compare opened 16
       fine steps earlier (``sync_unit_s1``), the fine code inverted in its
       top bit (``sync_unit_s1``)

Proofs
------

``make formal`` runs the SymbiYosys tasks of ``dv/formal/proofs.list`` and the
exhaustive check of the SYNC placement rule.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - Time base ``prove``
     - The time equals a 96-bit reference counter on every tick, with
       unconstrained loads, steps and ``OFFSET`` writes of any bytes over any
       old ``OFFSET``, trims within the clamp. The PTP counter, on the same
       request staging, equals a reference of its own under unconstrained
       PTP loads and steps and PTP trims within the clamp. In every simulation
       ``a_steady_increment`` checks the increment in every clock without a
       landing, and ``a_request_lands`` and ``a_step_only_on_request`` check
       that each request lands, and only a request, in its stated clock
     - Unbounded (k-induction)
   * - Time base ``cover``
     - Each kind of request lands around a low-word wrap
     - 12
   * - Time pair ``prove``
     - Every capture belongs to an accepted arm, a ``NOW`` arm captures at
       once, a ``SYNC0`` arm never in its own clock and always at the first
       rise after it, ARMED and VALID are never both set, STALE is set only on
       a held pair and only by a strobe, a datagram arm acts exactly
       ``PAIR_DG_DELAY`` clocks after its strobe, and a twin unit that sees
       only the owner's arms has the same status and pair in every clock, so
       an arm of the other side changes nothing. The owner, the arms, the
       modes, the steps and the rises are free. Each of eleven faults planted
       on a copy fails at least one property
     - Unbounded (k-induction at 10)
   * - Time pair ``cover``
     - A datagram arm captures and arms, an ignored arm leaves ARMED and
       VALID, a rise and a ``NOW`` arm capture, STALE is set, an arm clears a
       held pair
     - 20
   * - Datagram engine ``deadline``
     - Every read strobe gives ``o_dg_rvalid`` exactly four clocks later and
       in no other clock, with every input free (``a_read_latency``,
       ``a_read_no_extra``). A good frame end with a whole reference write,
       whose speed differs from a valid ``DELAY`` speed record, sets SPEED,
       raises ``o_irq_err`` in the next clock and requests no difference job,
       and SPEED is set in no other case. The record is modelled in the
       harness from the port-0 starts of frame and the ``DELAY`` writes on the
       register path. The ``data`` task proves this too
     - Unbounded (k-induction at 4)
   * - Datagram engine ``data``
     - Each read byte is the frame's compensated time (zero before it is
       known), the byte of the register path's group, or zero outside a
       frame or for a group read dropped behind waiting commits, with the
       sequencer granting only requests and answering at least two clocks
       after a grant (``a_time_byte``). The harness takes the drop from the
       engine, and simulation checks it against the bound
     - Unbounded (k-induction at 6)
   * - Datagram engine ``cover``
     - A time byte from a known compensated time, a byte from the path and a
       speed drop without a step are reachable
     - Cover, 12
   * - Sequencer ``prove``
     - For every source, with requests in any clock, one open job each and
       every operand free, the speed bit included: the last result of every request comes within 40 clocks of it
       (``a_budget``), grants go only to requesters, one at a time and never
       in reset (``a_gnt_req``, ``a_gnt_one``, ``a_gnt_reset``), no source
       with a job open is granted again (``a_gnt_fresh``), and no result
       comes without an open job (``a_res_granted``). The names but
       ``a_gnt_reset``, which the reset gating makes true, are the
       concurrent assertions in ``odc_seq`` that check the same in every test
     - Unbounded (PDR)
   * - Sequencer ``spaced``
     - As ``prove``, with requests of the frame job and the time difference at
       least 42 clocks apart: the last result within 38 clocks
       (``a_budget_spaced``)
     - Unbounded (PDR)
   * - Sequencer LATCH operand ``prove``
     - Two copies of ``odc_seq`` with the same requests and operands, except
       that the operands of the four LATCH slots of the second copy are free
       but for the fields that a LATCH job reads (``a`` and ``code[3:0]``),
       which are the first copy's while the slot requests: both copies grant
       alike in every clock and give the same valid results
       (``a_gnt_equal``, ``a_valid_equal``, ``a_res_equal``). No source
       protocol is assumed. This is the sequencer half of the proof of mutant
       M66 (see Mutants)
     - Unbounded (k-induction at 6)
   * - Sequencer LATCH operand ``cover``
     - A LATCH result on the miter is reachable
     - Cover, 8
   * - SYNC ``coarse`` and ``fine``
     - Each SYNC cycle yields exactly one rising edge, within one fine step of
       its ideal time, without and with fine codes (see below). Also no edge
       in the clock of a step, no stale compare after a step, at most one
       output rise for each arming of the rise compare, a rise compare only
       while armed, the exact rise clock without fine codes and the hit
       position with them, no result of a job requested before an
       activation acting in or after its clock, no stop of a running channel
       without a cause, a fine code only in a clock in which the output
       changes, and placement errors of zero after every activation
     - Unbounded (k-induction at 6), full size
   * - SYNC ``reach``
     - A rise, a step during a pulse, a rise after a step, an activation of
       a running channel in the clock of a late last result and one in the
       clock of the late last result of a reported check are reachable with
       fine codes, with a 16 ns guard and grants in the request clock. So are
       activations that load the channel while a pulse of the earlier
       activation is high in each of the three modes, while its fall is
       armed, while a placed fall has not reached the output and while a
       placed rise has not
     - Cover, 20
   * - SYNC ``reach_cycle``
     - A whole cycle is reachable without fine codes: a second rise one cycle
       after the first, with no step or load between them, with a 16 ns guard
       and grants in the request clock
     - Cover, 30
   * - SYNC ``sync1_coarse`` and ``sync1_fine``
     - The properties of ``coarse`` and ``fine`` for a channel driven as SYNC1:
       each target is a loaded base plus the shift, and each yields exactly
       one rise within one fine step of it
     - Unbounded (k-induction at 6), full size
   * - SYNC ``sync1_reach``
     - Two SYNC1 rises from two bases, the second loaded while the output
       runs, with a 16 ns guard and grants in the request clock
     - Cover, 30
   * - SYNC ``sync1_reach_fine``
     - The covers of ``reach`` for a channel driven as SYNC1
     - Cover, 20
   * - SYNC ``place``
     - Every placed edge within one fine step of its ideal time, and
       consecutive placed periods within one step for slew terms up to
       13 units of 2^-8 ns, with the forced step up of a hit in the last
       clock, on the RTL of ``odc_sync_place``
     - Unbounded (PDR), phase lattice of 1/4 unit
   * - SYNC ``place_wide``
     - The same within two steps for slew terms up to 29.75 units
     - Unbounded (PDR), phase lattice of 1/4 unit
   * - SYNC ``recheck`` and ``recheck_fine``
     - A target beyond the window stays at least 261,976 ns ahead until its
       re-check, with any start time, steps, loads, stops and trims, and
       sequencer answers within the budget, without and with fine codes
     - Unbounded (k-induction at 4)
   * - SYNC ``recheck_reach``
     - A waiting target and its re-check are reachable
     - Cover, 12
   * - SYNC ``drive``
     - ``odc_sync`` drives its channels as the channel proofs assume. An
       activation loads SYNC0 only while it is stopped and nothing stops it
       then. An activation of a running SYNC1 stops it, never with a kept
       check. A SYNC1 load without an activation is a base load of a free
       channel outside a step clock and outside single-shot mode, with no
       stop. Register writes, steps, times, grants and results are free,
       but for a sequencer that grants only requests and answers only open
       jobs. The same rules run in every simulation as
       ``a_start0_loads_stopped_sync0``, ``a_start0_stops_running_sync1`` and
       ``a_sync1_load_of_free_channel``
     - Unbounded (k-induction at 4)
   * - Servo ``prove``
     - Every change of the trim within the slew limit of its command, the trim
       within ±4,026,531 and within a clamp it was inside, the integrator
       bound, anti-windup, and from rest a lone positive difference never
       moves the trim up (DR-2). The same properties run in every simulation
       as ``a_slew_limit``, ``a_trim_in_clamp``, ``a_trim_max``,
       ``a_integ_bound``, ``a_windup_high``, ``a_windup_low`` and
       ``a_lone_positive`` in ``odc_servo``
     - Unbounded (k-induction at 16)
   * - Servo ``cover``
     - A change by the full slew limit, an anti-windup hold, a clamped output,
       a negative trim from a lone positive difference and a discarded update
       are reachable
     - Cover, 20

Each sequencer bound is tight: the same proofs run one clock short (tasks
``cut`` and ``spaced_cut`` of ``dv/formal/seq/odc_seq.sby``, outside
``make formal`` because they are expected to fail) fail at that clock, and the
sequencer unit test reaches both worst cases exactly. These tasks are bounded
at 48 and stay on ``smtbmc yices``. Run as proofs with ``abc pdr``, the engine
of ``prove`` and ``spaced``, they fail too, both on ``a_budget``, with
traces of 45 and 47 steps.

The LATCH operand miter (``dv/formal/seq/fv_seq_latch_opnd.sv``, job
``odc_seq_latch.sby``) names only the two fields of ``seq_opnd_t`` that a
LATCH job reads, so every other bit of a LATCH slot, and any field that the
struct gains, is free in each copy. The result fields are compared in the
clocks with a valid result, because the datapath registers have no reset and
differ between the copies before their first write. The induction closes with
invariants in the harness that the copies hold the same state: the arbiter
and decoder registers from the first clock after reset, the execute and
result stages from the third, and the register A while a job runs. These name
registers of ``odc_seq``, so a new register there may need its own line. The
miter is a property of two copies and has no concurrent assertion of one copy.
In every simulation ``a_first_op`` in ``odc_seq`` checks that the first
operation of each job is formed from the masked operand, for a LATCH job with
the phase correction of ``code[3:0]``.

The miter sees a bit that a LATCH job reads. Its tasks ``free_a`` and
``free_code`` also free ``a[0]`` or ``code[0]`` of a requesting slot in the
second copy and fail on ``a_res_equal`` at step 5 (bounded at 8,
``expect fail``). A fault planted on a copy of ``odc_seq`` that takes the
LATCH phase correction from ``code[4:1]``, so that a LATCH job reads the
unread bit ``code[4]``, fails ``prove`` in its base case at step 4 on the state
invariant, and the bounded task ``bmc`` (the miter without the invariants,
depth 10) at step 5 on ``a_res_equal``. These runs are not part of
``make formal``. A proof with ``abc pdr`` and without the invariants had not
closed after 20 minutes, at frame 9, and was stopped.

``coarse`` and ``fine`` drive one channel as the SYNC generator drives
SYNC0, at full size: any start time, steps to any time, loads, stops and
acknowledges in any clock, trims within the clamp, the 256 ns guard, and a
stand-in sequencer that grants a request in any clock up to
``SEQ_BUDGET`` - 5 clocks after it and returns T, E and R in the three clocks
after the grant. Cycle and width are free within the configuration checks of
the specification, section SYNC generator. They are set at each load and can
change at every rise compare hit, as an update applies them. A model in the
harness holds the ideal target of each cycle, which is the loaded start plus
the cycles in force so far. Together the properties give one rise per cycle:

* the checked target of a running channel is the model's target,
* the rise compare hits in the first clock that its target is due
  (t >= T without fine codes, t > T - 960 units with them) and in no other
  clock, unless a step or load has left the target unchecked,
* each hit without an overrun gives exactly one output rise, one clock later
  without fine codes and two or three clocks later with them, unless a step or
  a stop drops it,
* the rise lies at or up to one clock after its target without fine codes, and
  within one fine step of it with fine codes,
* a target is late only at its first check after a load or a step.

The exceptions are those of the specification. A step or a stop drops a
pending pulse, an overrun in acknowledged mode makes none, and a late target
stops the output. The fine step is measured from the time of the compare hit
with nominal ticks, which is the prediction that the placement rule makes. At
the pin the trim of the one or two ticks between the hit and the edge adds at
most 1.88 ps (0.94 ps a tick at the trim clamp), and that bound is checked as
well.

The induction closes because the harness also asserts the invariants that
strengthen it: the job bookkeeping of the channel against the stand-in, the
operands of a live job, the compare values of the armed rise and fall, the
lead of every checked target that is not yet armed, and the state of the
output pipeline. The mode can change at each load, and loads do not advance
the target.

An activation can come in any clock, and so in the clock of any result of any
job. It meets the channel stopped, or it stops the channel and may load it
again in the same clock. This is how the generator drives SYNC1
(specification, section SYNC generator, subsection SYNC1). Every write of
``SYNC_CTRL`` while SYNC0 is off stops a single-shot SYNC1 that still runs,
and an activation with ACT1 loads it in the same clock. The proofs therefore
take in an activation in every mode while a pulse of the earlier activation is
high, armed to fall, or placed and not yet at the output, with acknowledges
and steps before it as the other inputs allow. A running channel may stop only
after a stop, a stop that keeps a check, a late target or a reset, or in
single-shot mode after the fall hit or a step that follows its one rise, so a
pulse lost to a fall of the earlier activation fails the proof. With fine
codes the placement errors are zero in the clock after every activation. A
model in the harness follows each job from its request to its last result by
the handshake alone, and marks it old when an activation finds it requested.
No result of an old job, and no result in the clock of an activation, reports
a late target, shows a new target or passes its check, and none changes the
target or the compare values of the fall in the next clock. No request rises
while an old job is in flight. The harness also asserts that the channel marks
an old job as discarded, which closes the induction.

``sync1_coarse`` and ``sync1_fine`` drive the channel as SYNC1 is driven. A
load is a base, and the job advances it by the shift. After a target has
fired, the next base can load while the output runs, and any base load may
keep the check of a step, as a base load does that a step held back for one
clock. Shift and width change at a load, and once the target of that load has
passed its first check they can change in any clock, as an update at a SYNC0
target changes them, while the pulse keeps the width of its load. A base that
loads while a pulse waits for its fall gives a target at least one guard
interval after that fall. The refused configurations of the specification and
the sequencer budget keep every update out of the clocks from a load to the
first passed check of its target, and ``a_config_held_to_advance`` in
``odc_sync_chan`` checks this in every simulation. The modelled target is the
base plus the shift, and the properties are those of ``coarse`` and ``fine``.

``reach``, ``reach_cycle``, ``sync1_reach`` and ``sync1_reach_fine`` shorten
the guard to 16 ns and grant every request in its clock, so that a whole cycle
fits in their depth. They only show that the harness reaches these states.

Faults planted on copies of ``odc_sync_chan`` make the proofs fail: a rise
compare that a step does not disarm, a rise that requests a check of the same
target instead of the next one, and a position offset of 14 steps. For the
first and the last, a bounded run from reset with the short guard of the
covers and without the strengthening invariants also gives a trace, at clock 9
and at clock 12. A channel that takes the fall from every check of a target
fails ``sync1_coarse`` in its induction step, on the compare value of the
fall, and gives no trace from reset within the depth of 6. A channel that
still passes a check result in the clock of an activation fails ``coarse``
and ``sync1_coarse`` in their induction steps, on the rule of old results.
These runs are not part of ``make formal``.

Every property of the SYNC channel proofs but one is also a concurrent
assertion at the end of ``odc_sync_chan`` and runs in every test of the SYNC
generator and the line. The compare's own logic makes that one true.

.. list-table::
   :header-rows: 1

   * - Property of ``coarse`` and ``fine``
     - Concurrent assertion
   * - The checked target of a running channel is the loaded start plus the
       cycles in force
     - ``a_target_follows_cycle``
   * - The rise compare hits in the first clock that its target is due, and
       only then
     - ``a_hit_when_due``, ``a_hit_only_when_due``
   * - Each output rise comes from one hit, and a hit gives its rise within
       its latency unless it is dropped
     - ``a_rise_from_hit``, ``a_hit_makes_rise``
   * - With fine codes, the rise within one fine step of its target, from the
       hit and at the pin
     - ``a_rise_within_step``, ``a_rise_pin_within_step``
   * - Without fine codes, the rise at or up to one clock after its target
     - ``a_rise_within_tick``
   * - A late target only at the first check after a load or a step
     - ``a_late_only_on_first_check``
   * - No edge and code 0 in the clock after a step
     - ``a_no_edge_in_step_clock``
   * - No stale compare after a step
     - ``a_no_stale_rise``
   * - At most one output rise for each arming of the rise compare
     - ``a_one_pulse_per_arming``
   * - A rise compare hits only while armed
     - None, true by the compare's logic. ``a_one_rise_per_target`` checks
       at most one rise hit for each checked target
   * - A running channel stops only after a stop, a late target, a reset, or
       the fall hit or a step that follows the one rise of a single-shot load
     - ``a_stop_has_cause``
   * - A fine code only in a clock in which the output changes
     - ``a_code_with_edge``
   * - With fine codes, placement errors of zero after every activation
     - ``a_errors_cleared_at_activation``
   * - Without fine codes, the rise in the first clock at or past the target
     - ``a_rise_at_first_edge_past_target``
   * - With fine codes, the hit 479 to 959 units ahead of the target
     - ``a_rise_hit_one_tick_ahead``
   * - An armed target inside the compare window
     - ``a_armed_inside_window``
   * - No result of a job requested before an activation acts in or after
       its clock, and no request rises while such a job is in flight
     - ``a_old_result_ignored``, ``a_old_result_keeps_target``,
       ``a_old_result_keeps_fall``, ``a_new_request_after_old_job``

What the SYNC proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel proofs take one channel at full size, and ``drive`` proves on
``odc_sync`` the rules that they assume for activations, stops and loads.
The following limits remain.

.. list-table::
   :header-rows: 1

   * - Limit
     - Reason
   * - The rest of ``odc_sync`` is checked by simulation only: the divider,
       the choice of SYNC1 bases, updates, the status bits and the
       interrupts
     - The proofs cover the channel, where the edges are made. The SYNC unit
       and top-level tests check the rest against the reference model, and
       ``a_base_follows_sync1``, ``a_write_drops_leftover_sync1`` and
       ``a_held_base_loads`` run in every test of the SYNC generator
   * - A SYNC1 base that loads while a pulse waits for its fall gives a
       target at least one guard interval after that fall
     - The refused configurations keep the cycle at or above the width plus
       the shift plus 352 ns (specification, section SYNC generator,
       subsection Refused configurations). ``drive`` does not carry the
       arithmetic of the configuration check
   * - Cycle and width pass the configuration checks at every load and
       update. The shift and width of SYNC1 stay fixed from a load until its
       target has passed its first check
     - The refused configurations give the first, and with the sequencer
       budget the second. ``a_config_held_to_advance`` checks the second in
       every simulation
   * - The stand-in sequencer grants within ``SEQ_BUDGET`` - 5 clocks of a
       request and returns T, E and R in the three clocks after the grant
     - The sequencer proofs give this bound
   * - The cover tasks use a 16 ns guard and grants in the request clock
     - At the 256 ns guard a cycle takes more than 130 clocks, beyond the
       depth of a cover. The proofs run at full size

Where it costs nothing, the harness is wider than the generator. For
example, it lets an activation stop and load a running SYNC0, which the
generator never does, and it lets any SYNC1 base load keep the check of a
step, where the generator does so only for a base load that a step held
back for one clock.

Engines and run times
~~~~~~~~~~~~~~~~~~~~~

Each task of ``make formal`` runs on one core, and ``dv/formal/proofs.list``
starts the longest first. The table gives the engine of each task and its
processor time in the last full run (``JOBS=2`` on two cores of a machine
shared with other jobs, the ``Elapsed process time`` that SymbiYosys
reports). Tasks under 10 s are left out.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Time
   * - SYNC ``place``
     - ``abc dc2; pdr``
     - 183 s
   * - Sequencer ``spaced``
     - ``abc pdr``
     - 133 s
   * - SYNC ``fine``
     - ``smtbmc bitwuzla``
     - 96 s
   * - SYNC ``place_wide``
     - ``abc dc2; pdr``
     - 89 s
   * - SYNC ``sync1_fine``
     - ``smtbmc bitwuzla``
     - 67 s
   * - SYNC ``reach_cycle``
     - ``smtbmc bitwuzla``
     - 52 s
   * - SYNC ``coarse``
     - ``smtbmc yices``
     - 49 s
   * - SYNC ``sync1_reach``
     - ``smtbmc bitwuzla``
     - 46 s
   * - Sequencer ``prove``
     - ``abc pdr``
     - 45 s
   * - SYNC ``reach``
     - ``smtbmc bitwuzla``
     - 38 s
   * - Time base ``prove``
     - ``smtbmc bitwuzla``
     - 35 s
   * - SYNC ``sync1_reach_fine``
     - ``smtbmc bitwuzla``
     - 34 s
   * - SYNC ``sync1_coarse``
     - ``smtbmc bitwuzla``
     - 26 s
   * - Sequencer LATCH operand ``prove``
     - ``smtbmc bitwuzla``
     - 20 s
   * - Servo ``prove``
     - ``smtbmc yices``
     - 14 s

The sequencer proofs ``prove`` and ``spaced`` run on ``abc pdr``, which proves
their assertions without a depth. Run one after the other on one core,
``prove`` took 81 s on PDR
against 309 s with k-induction at 48 on ``smtbmc yices``, and ``spaced`` took
220 s against 255 s. In another run PDR took 93 s and 162 s, so the time of a
PDR proof varies between runs. The invariants of the harness are still
asserted and proved. The tasks ``cut``
and ``spaced_cut``, run in prove mode on ``abc pdr``, fail (see above), so
PDR still finds a bound that is one clock short.

``place`` and ``place_wide`` rewrite the placement arithmetic with ABC's
``dc2`` before PDR, which saves a third to a half of the time. The other SYNC
tasks and the short tasks keep the engines that they were written with.

The whole list with ``JOBS=2``, and the SYNC placement check beside it, took
542 s on the two cores of that run.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the test
plan's cover points in Verilator 5.052, which runs the testbench sources that
the simulator runs. ``dv/coverage/run_coverage.sh`` builds each testbench once
for each build and runs its entries against that executable with their
plusargs. The C++ of a line build and of the default top-level build, which
runs ``servo_holdover_long_def`` (16.7 million clocks), is compiled with
``-O1`` (``COVERAGE_CXX_OPT``), and that of the other builds with ``-O0``
(``COVERAGE_CXX_OPT_SHORT``): their entries run for seconds, so an optimized
compile would cost more than it saves (the default build took 281 s to compile
at ``-O1``, the removal builds about 135 s at ``-O0``). Nothing is
compiled with ``-march=native``. Each entry writes its own coverage data, and
``verilator_coverage`` merges the data of each build and of all builds, and
writes an lcov trace of each for viewers. ``dv/coverage/coverage_report.py``
reads the merged data and counts the files under ``rtl/`` only, so the
testbench, the models and the cover points are not counted. A line is hit when
a block or branch that runs it is hit in any instance of any build. A branch is
one side of one decision (``if``, ``else``, ``case`` item or ``?:``) at its
place in the source, hit when any instance takes it. The target is 90% of the
lines and 90% of the branches of the merged data. The run fails on a missing
tool or file, a build error, a failed or timed-out entry, a data line that it
cannot parse, a missed target, a wrong exclusion or an unhit cover point.

The subset takes no line entry today. When it took ``line_holdover_def``, the
line build stayed at ``-O1``, although its entry was the longest of the run.
Built with ``-O2`` or ``-O3``, it reached the simulated time of 10.28 ms in
``line_holdover_def`` (cycle 200 of the lost reference) 11% to 14% sooner, and
its build took longer. The table gives the wall times of two runs of each,
pinned to one core and stopped after 240 s. The second runs of the three went
side by side on cores of their own. At about 25 minutes for the whole entry,
``-O2`` would save about 3 minutes of the run and cost 1 minute of the build,
a net 9% of the line chain. Without ``-fno-inline-funcs``, Verilator had not
finished converting the line testbench after 450 s, against 4 s with it.

.. list-table::
   :header-rows: 1

   * - C++ option
     - Build
     - First run to 10.28 ms
     - Second run to 10.28 ms
   * - ``-O1``
     - 135 s
     - 237 s
     - 223 s
   * - ``-O2``
     - 188 s
     - 203 s
     - 194 s
   * - ``-O3``
     - 158 s
     - 210 s
     - 195 s

Subset
~~~~~~

The candidates of the run are these entries of ``dv/tests.list``:

* every ``tb_top`` entry of every build that starts from reset and has no
  build option of its own, except the two ``sync_jitter`` runs,
* every unit testbench entry of the time base, sequencer, port latches,
  datagram engine, servo, monitor and SYNC generator that starts from reset
  and has no build option of its own.

``make coverage`` runs the candidates named in ``dv/coverage/subset.list``.
``dv/coverage/select_subset.py`` makes that list from a run of every candidate
(``COVERAGE_SUBSET=all``). It counts each RTL line, RTL branch and cover point
bin of the merged data as the report does, picks entries greedily by the new
points each adds per second of its run, and stops when the picked entries hit
every point that the candidates hit. Every candidate it leaves out hits only
points that the picked entries also hit, so the merged figures of the subset
equal those of all candidates. The figures of one build alone are lower,
because an entry of one build can be left out for an entry of another that
hits the same points. The list must be made again when the RTL, the tests or
the cover points change, and the run of every candidate is then compared
with the run of the subset.

A line or branch counts as hit when any entry hits it, so an entry left out
can only lower the figures. The candidates leave entries out for these
reasons:

* An entry with a random start state begins with the same reset as the
  others, and reset clears all control state. The simulator's random start of
  one module has no Verilator counterpart that leaves the testbench at its
  declared values.
* The one-latch entries (``-GNUM_LATCH=1``) would need builds of their own.
  Every generate block of the RTL depends on one build parameter, so each of
  its sides is elaborated by one of the builds that the run takes.
* ``sync_jitter_def`` and ``sync_jitter_min`` run 2,000 cyclic SYNC0 periods
  of 125 µs, the longest runs of the top-level list. Run once against the
  default coverage build, ``sync_jitter_def`` took 14 minutes and hit no line or
  branch that the subset leaves unhit.
* The line entries run the same units in the same modes as the top-level
  entries and take minutes each in Verilator. Run once against the coverage
  builds, ``line_ref_rw_def`` and ``line_lock_def`` hit no line or branch that
  the other candidates leave unhit. ``line_holdover_def`` was a candidate until
  the top-level entry ``servo_holdover_long_def`` reached the same case (the
  reference lost for 1,000 cycles of 31.25 µs and returning with a step of
  1 µs). In a run of every candidate of release 1.2 on six job slots, the only
  point that no other entry hit was that cover point bin (``cg_monitor``, the
  return after a long loss with a step), and the line entry took 2,178 s of
  the 3,787 s that the entries took.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every line or branch that is not
counted, each with its reason, and the report prints them. An entry names a
file, a kind and a Python regular expression on the source text, so it follows
the code when lines move. The kind ``region`` removes the block that opens on
each matching line, to its matching end, endfunction, endtask or endif.
``line`` removes each matching line with its branches, and
``branch`` removes only the branches of each matching line. Only code that
cannot run is excluded, so an entry whose points were hit fails the run, and
so does an entry that matches no line or removes no coverage point. The list
holds three entries: a constant function that runs only during elaboration,
and two ``default`` items of ``case`` statements whose other items cover every
value that can reach them.

Cover points
~~~~~~~~~~~~

``dv/coverage/odc_cover.sv`` holds one covergroup per feature of the
requirements, with plain coverpoints and no cross. A ``bind`` attaches it to
every ``odc_top`` instance, including the three nodes of the line, and it
samples the top level's nets and a few named unit signals at every clock edge,
passing them to ``sample()``. Verilator's ``get_coverage()`` returns zero, so
the report reads each bin's hit count from the merged coverage data.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Hit when
   * - ``cg_sync``
     - ``sync0_mode`` cyclic, single, ack; ``sync1_kind`` shift, multiple;
       ``start_late`` set
     - A SYNC0 pulse starts in each mode, a SYNC1 pulse starts with a divider
       of 1 (shift) and above 1 (multiple), and START_LATE is set by a start
       in the past
   * - ``cg_latch``
     - ``input0_rise``, ``input0_fall``, ``input1_rise``, ``input1_fall``,
       each single and continuous
     - A timestamp of that input and edge lands in that mode
   * - ``cg_monitor``
     - ``state`` free-run, acquire, track, holdover; ``transition`` nine
       bins; ``reference_return``
     - The monitor is in each state and makes each change of state that the
       specification allows (free-run to acquire, acquire to track, track to
       acquire, acquire and track to holdover, holdover to acquire, and
       acquire, track and holdover to free-run). ``reference_return`` is a
       return from at least 8,333,334 clocks (500 cycles of 31.25 µs) of
       holdover with a first difference of at least 500 ns
   * - ``cg_servo``
     - ``clamp`` high, low; ``slew`` limited; ``anti_windup`` held
     - An update is clamped on each side, a new trim is cut to the slew
       limit, and the integrator is held by anti-windup
   * - ``cg_dg_status``
     - One bin for each ``DG_STATUS`` bit from 0 to 7
     - The datagram engine sets that error bit
   * - ``cg_dg_gbe``
     - ``speed`` dropped; ``early_end`` bad, good
     - A difference is dropped because ``DELAY`` belongs to the other port-0
       speed (``DG_STATUS`` bit 8), and a frame ends bad and good less than
       42 clocks after its port-0 start of frame
   * - ``cg_corner``
     - ``port_wrap32`` wrapped; ``reference_read_write`` same_strobe
     - A downstream port's converted time is below port 0's in the low 32
       bits, and a reference node reads and writes system time in one
       byte strobe
   * - ``cg_carry``
     - ``prepare``, ``land``, ``after_land``, each on_carry
     - The low nanosecond word carries in the clock in which a load or step
       prepares its upper candidates (the clock before it lands), in its
       landing clock, and in the clock after it. ``odc_cover_timebase.sv``
       binds it to every time base, so the time base unit testbench counts
       too
   * - ``cg_irq``
     - One bin for each of the 18 interrupt sources
     - The source pulses its event
   * - ``cg_ptp``
     - ``latch0_ptp``, ``latch1_ptp``, ``pair_dg`` set; ``trim`` clamp_low,
       negative, zero, positive, clamp_high; ``time_read`` and
       ``frac_read`` host, datagram; ``load`` requested; ``step`` positive,
       negative; ``step_landed`` raised; ``host_owner`` accepted, ignored;
       ``datagram_owner`` accepted, dropped; ``mode`` and ``trigger`` now,
       SYNC0; ``stale_host_load``, ``stale_host_step``,
       ``stale_offset_step``, ``stale_ptp_load``, ``stale_ptp_step`` set;
       ``stale_arm`` cleared
     - Each ``PTP_CTRL`` bit is set, a ``PTP_TRIM`` write falls in each range
       (the clamps written from beyond them), ``PTP_TIME`` and its fraction
       are read by each side, a PTP load is requested and a step of each sign,
       a PTP step lands, a host arm is accepted and ignored, a datagram arm is
       accepted and dropped at its acting clock, an arm of each mode is
       accepted and a pair is taken by each trigger, each kind of step sets
       STALE, and an arm clears it. All of them are sampled with ``PTP_EN``
       only
   * - ``cg_ptp_latch``
     - ``slot0_domain`` to ``slot3_domain`` system, PTP; ``stepped``
       by_ptp_step
     - A timestamp of each slot lands in each domain, and STEPPED is set by a
       PTP step. Sampled with ``PTP_EN`` only
   * - ``cg_ring``
     - ``port0_link`` to ``port3_link`` changed; ``port1_orientation`` to
       ``port3_orientation`` forward, reversed; ``port1_window`` to
       ``port3_window`` taken; ``port1_same_clock`` to ``port3_same_clock``
       next_window; ``circ_drop``, ``old_delay_drop`` set;
       ``reversed_speed_drop`` dropped; ``stale`` set, cleared;
       ``ring_commit`` by_datagram; ``circ_mark`` unmarked and marked, each
       with the forward and the reversed orientation; ``ring_write_armed``
       host, datagram
     - The link level of a built port changes out of reset, a port job
       converts a capture of each orientation on each port, a reversed port
       takes a capture from its window, a start of frame on a reversed port
       meets an accepted port-0 start of frame, a difference is dropped with
       CIRC, with OLD_DELAY and with SPEED because of a reversed port,
       DELAY_STALE is set and cleared, a datagram commits ``RING``, a good
       frame end comes with each mark against each orientation, and ``RING``
       is written on the register path by the host and by a datagram commit
       while a measurement runs. All of them are sampled with ``RING_EN``
       only
   * - ``cg_gbe``
     - ``port1_pair`` to ``port3_pair``, each slow_slow, slow_gbe, gbe_slow,
       gbe_gbe; ``port0_speed`` to ``port3_speed`` gbe; ``code_range`` set;
       ``port1_mismatch`` to ``port3_mismatch`` set; ``port0_changed`` to
       ``port3_changed`` set; ``speed_irq`` raised
     - A port job converts a capture with each pair of port-0 and port-k
       speeds, each port holds a capture at 1 Gb/s, CODE_RANGE and each
       port's TAG_MISMATCH and SPEED_CHANGED are set, and the speed
       interrupt is raised

Results
~~~~~~~

Measured with ``make coverage`` within ``make ci`` (six job slots) on commit
637924c: the 40 entries of the subset pass, and 158 of 158 cover points are
hit. The eight builds took 542 s and the entries 280 s of one core each,
218 s of it for ``servo_holdover_long_def``. The subset was picked on commit
7edee50 from the per-entry data of a run of every candidate of that commit:
400 entries that pass, and the two entries of ``frame_status_clear_done``,
which then failed as known issues and gave no data. On commit 637924c the
subset still hits every line and every branch of the merged data, so no
candidate left out, the entries added since included, can add to it.
The lines that would stay unhit are the constant functions that fill the
sequencer's 100 Mb/s and gigabit tables during elaboration, which never run
in simulation, and they are excluded. The assertion sections of the units, with
their helper registers, are not counted (``coverage_off``).

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
   * - Default
     - 2,039 of 2,048 (99.6%)
     - 774 of 785 (98.6%)
   * - Minimal
     - 1,308 of 1,625 (80.5%)
     - 412 of 525 (78.5%)
   * - Unit testbenches
     - 681 of 695 (98.0%)
     - 268 of 290 (92.4%)
   * - All builds merged, against 90%
     - 2,048 of 2,048 (100.0%)
     - 785 of 785 (100.0%)

Verilator differences
~~~~~~~~~~~~~~~~~~~~~

These constructs run differently in Verilator 5.052, and the coverage run
works around them as stated.

* Module-level functions and tasks of ``tb_top`` are kept out of line
  (``-fno-inline-funcs``). Inlined, the testbench grows twelve-fold and takes
  more than ten minutes to convert. They read module variables, which is safe
  in procedural testbench code, so the ``IMPURE`` warning is waived.
* ``$stable`` inside a generate loop compares with the value of another
  instance, so ``a_opnd_stable`` of the LATCH unit fails where the design is
  correct. The coverage builds therefore leave every assertion out
  (``--no-assert``), and ``make test`` checks them in the simulator.
* ``$assertoff`` and ``$asserton`` act on every assertion, whatever scope they
  are given, so ``frame_errors`` switches the spacing assertions off again
  after it switches the port latches' assertions on.
* A covergroup that reads module signals itself (a clocking event and
  coverpoints on the module's signals) counts the values of one instance for
  every instance of the module, so the three nodes of the line counted one
  node three times. The cover modules therefore pass the values as arguments
  of ``sample()``, which counts each instance.
* A parameter inside a transition bin stops the build with an internal
  error, so the transition bins of the cover points use literal values.
* A comment line that begins with the word Verilator is read as a pragma and
  stops the build.
* A test of the SYNC unit testbench requests a step of the time in the clock
  after an edge and expects it to land at that edge. The testbench set a flag
  with a blocking assignment and cleared it with a nonblocking one, which
  Verilator refuses, and the step landed at that edge only because the
  simulator resumes the test before it runs the time model. The test now adds
  the step to a step sum, and counts it, with nonblocking assignments. The time
  is the time model's register plus that sum, and the step strobe is high while
  the count differs from the count that the model took at the last edge, so the
  step lands at the same edge in either order. Run on the simulator, every
  ``sync_unit_*`` entry that existed before gives the same log as before, test
  and step clocks included, apart from the lines of the new operand check.
* The stand-in sequencer of the SYNC unit testbench assigns its result bus, a
  packed structure, as a whole and by field with nonblocking assignments. Read
  after them in the same block, the bus gave Verilator the assigned value
  rather than the value of the clock that ends, so the operand check runs
  before them.
* A nonblocking assignment written in an ``initial`` block itself takes
  effect only at time zero if the block waits nowhere but inside tasks that
  are kept out of line (``-fno-inline-funcs``). The same assignment made in a
  function or task takes effect in every time step. The sequencer unit
  testbench released reset from its ``initial`` block, so in Verilator the
  sequencer stayed in reset and the first directed test stopped with "drain
  did not finish".

* A string formed by a conditional expression in the argument list of a
  task that waits for clocks is freed twice when the task returns, and the run
  stops with a double free. ``ptp_sync0_steps`` stopped so in the run of every
  candidate, and it now forms the string in a variable first.

Four changes in the sources let both simulators run them: the servo tests
index a queue through a variable instead of an expression, the time model
takes ``nominal()`` into a variable before its ``case``, the time base unit
testbench assigns its random trim with a blocking assignment, and the
sequencer unit testbench drives reset from a function, as it drives its other
inputs.

Gate level and layout
---------------------

``dv/gls/tb_gls.sv`` runs tests of the top-level testbench on a synthesized
netlist, with the build's parameters for the expected values. Every register
starts unknown, and from the second clock of reset to the end of the test the
testbench checks in every clock that ``o_pready``, ``o_pslverr``, ``o_irq``,
``o_sync0``, ``o_sync1``, both fine codes and ``o_dg_rvalid`` are known.
``make gls`` runs the tests below on both builds with the cell models of the
ASAP7 platform and no timing.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks on the netlist
   * - ``host_reset_values``
     - Every register at its reset value, and the unmapped words
   * - ``host_random_dg``
     - Random host traffic with datagram accesses, against the model
   * - ``frame_main_path``
     - Four frames, each with an 8-byte system-time read whose inserted bytes
       are compared one by one with the model, a 4- or 8-byte reference write
       and a datagram arm, with port 1 returning before or after the arm byte.
       The datagram-engine registers and frame interrupt bits are compared
       after each frame. The next frame closes the measurement and reads the
       time again, and every receive-time register (``RX_ARM`` to ``LOOP3``)
       is then compared. The test fails unless all 48 read bytes were
       predicted and checked, four differences applied and four measurements
       completed.

On the minimal build port 1 is not built, so its start of frame is ignored and
``RX1`` and ``LOOP1`` read zero, as the model expects.

A test that runs on a netlist must not name anything inside ``odc_top``. The
gate-level file list defines ``ODC_GATE_LEVEL``, which leaves out the
``$assertoff`` and ``$asserton`` calls of ``frame_spacing`` and
``frame_errors``, because a netlist contains neither the assertions nor their
scopes. The same test source runs on the RTL, where the macro is not defined.
The other frame tests are not run on the netlists.

``make pnr`` lays out both builds whole, checks routing, router DRC, gaps in
the constraints and setup and hold slack at both corners, proves each routed
netlist equal to its RTL and runs the gate-level tests. These runs are outside
CI.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults, drawn per unit by
``dv/mutants/draw.sh`` (half in control logic) and committed before the first
run: thirty for the first units with the seed ``otley-dc``, and four each for
the servo, the monitor and the LATCH unit when they were added. These are
deliberate test faults. Each is applied to a copy of the RTL, never to the
product, and run against its listed tests until one fails. A wall-clock
time-out or a build error does not count as a kill. A row whose line was later
replaced leaves the table with a note in its header, and its unit's share is
drawn again with a new seed. Every row is run by ``make mutants``. Seven rows
are proved equivalent, each by a proof that the mutant script runs in the
mutant's tree against the unchanged sources in ``orig/``. Four are eqy proofs:
M29 (a SYNC operand default that the sequencer never reads, on the SYNC
generator and the sequencer with the other units as identical black boxes),
M36 (a monitor reset value that is masked, with both monitors started from the
state after one reset clock, which is exact because every monitor register is
reset), M86 and M96 (see below). M66 (a LATCH operand default that the
sequencer masks) is proved by the SymbiYosys job
``dv/formal/seq/odc_seq_latch.sby``, and M73 and M87 by
``dv/mutants/proofs/M73.sby`` and ``M87.sby``, whose default tasks the script runs from
the job's folder. Each proof setup was checked against a planted fault that is
not equivalent, which it rejects. Every other row is killed by its tests, and
no row is waived.

Run by ``make mutants`` within ``make ci`` (six job slots) on commit 637924c,
all 76 rows pass: 69 are killed by their tests and 7 are proved equivalent.
M79 left the table when the datagram engine's staged-commit fix replaced its
line.

Each row's tests run in the order of the table until one fails, so the test
that kills a row stands first where it is known. The killing tests of M08,
M38, M40 and M57 stood behind tests that pass on them, and they were moved to
the front of their rows, which saves one to three top-level builds and runs
for each.

The proof of M66 has two parts, and both must pass. ``prove`` is the LATCH
operand miter of the sequencer (section Proofs): the sequencer's grants and
results do not depend on the operand bits of a LATCH slot outside ``a`` and
``code[3:0]``, nor on any operand bit of a slot that does not request.
``mutant`` runs the LATCH unit of the mutant's tree beside the unchanged one
(``fv_latch_opnd.sv``, which takes the unchanged copy from a library of its
own through a configuration) on the same inputs. It proves with ``abc pdr``
that both answer the register path, request jobs and raise interrupts alike in
every clock after the first reset clock, and that a requesting slot presents
the same ``a`` and ``code[3:0]``. The operand bus goes only to the sequencer,
so the two parts together give the same outputs of ``odc_top``. ``mutant``
runs with the default build's parameters, where both LATCH inputs are built.
Run by ``dv/mutants/run_mutants.sh`` on a table of three rows, M66 is proved,
``prove`` in 165 seconds and ``mutant`` in 84 seconds. Two planted rows on the
same line, which also set the other bits to one, are rejected: one inverts the
raw time ``a`` (the fault that M42's eqy setup accepted) and one flips
``code[0]``. Each fails ``mutant`` on ``a_read_equal`` at step 4, and the
script reports both as unproved.

Twelve more rows (M54 to M65) were drawn with the seed ``otley-dc-gbe`` over the
lines that the gigabit ports added or changed since release 1.0, six in control
logic and six in data logic. They were drawn per file, because the split of the
port latches into slot, speed and register units moved most of their lines, and
each file got a share in proportion to its eligible changed lines. Run on their
own by ``dv/mutants/run_mutants.sh``, all twelve are killed by their tests, and
none is waived or proved equivalent. M56 (the operand default of a port slot,
which sets ``mode[0]`` in a build without loop differences) first survived,
because the port job then only ran the two operations of a loop difference that
the slot ignores. The port latch
unit testbench now checks that every port job requests ``mode[0]`` equal to
``LOOP_DIFF_EN``, and kills it.

The gigabit ports rewrote the lines of M42, M44, M45, M46 and M52, which left
the table. Their units' shares were drawn again with the seed ``otley-dc-5``
(M66 to M70). M66 falls on the LATCH operand line that M42 held. M42's proof
merged the LATCH unit and the sequencer into one partition, and that setup also
accepted a planted fault that inverts the LATCH raw time, so it proved nothing
and was dropped. A setup with one partition per net did not finish in 15
minutes. M66 was waived as equivalent until the SymbiYosys proof above
replaced the waiver. The other four are killed by their tests.

The cable redundancy split the datagram engine into ``odc_dgram.sv``,
``odc_dgram_path.sv`` and ``odc_dgram_ring.sv`` and rewrote the lines of M19,
M20, M22 and M23, which left the table. The unit's share was drawn again over
the three files with the seed ``otley-dc-6`` (M71 to M74). Twelve more rows (M75
to M86) were drawn with the seed ``otley-dc-ring`` over the lines that the cable
redundancy added or changed since release 1.1, six in control logic and six in
data logic, per file in proportion to its eligible changed lines. The 49 such
lines of ``odc_top.sv`` are port connections that no operator changes, so that
file has no row. The table's header gives each file's count.

The draws so far gave ``shuf`` the repeated seed as its random bytes.
``shuf`` takes its first picks from the first bytes, which every seed so far
shares (``otley-dc``), so those draws with different seeds are far from
independent. ``otley-dc-6`` and ``otley-dc-ring`` both drew lines 137 and 105
of ``odc_dgram_path.sv``, which M72 and M73 already held, and the ring draw
passed over them to the next rows of its own order, as the header says. The
drawn rows are kept as drawn. ``draw.sh`` now feeds ``shuf`` the SHA-256 of
the whole seed and a block counter, block after block, so every byte of the
stream depends on every character of the seed, and the next draw uses it.

Run on their own, 13 of the 16 new rows were killed by their tests at once.
M77 (the reset value of the wait flag of the ``DELAY`` commit) survived,
because the commit it makes after reset carries no byte strobe and changes no
register. The datagram engine unit testbench now checks that the engine makes
no register path access after reset, and after a reset in mid-frame, until the
next start of frame, while strobes and a good frame end come outside a frame.
The specification lists every access in its section Time-datagram engine,
Register path accesses, and none of these. The check kills M77. M81 (bit 0 of
the orientation output set) is killed by the port latch unit testbench, which
checks that output. In the block it would reach only the datagram engine, which
ignores bit 0 and asserts that it is clear.

M73 (the reset value of the staged ``RING`` byte mask) is equivalent, because
every start of frame clears the mask and it is read only at a good frame end.
Its proof has two tasks, and both must pass. ``pair`` runs the staging unit of
the mutant's tree beside the unchanged one (``fv_path_pair.sv``, which takes
the unchanged copy from a library of its own as for M66) on the same inputs,
and proves with ``abc pdr`` that both place the same accesses, addresses and
written bytes on the register path in every clock after the first reset clock.
It assumes that a good frame end comes only in a frame opened since reset.
``open`` proves that assumption on the whole datagram engine
(``fv_dgram_open.sv``). Both pass in a few seconds. No fault on M73's own line
can change the unit, because any reset value of the mask is cleared before it
is read, so the setup was checked with three planted rows nearby. The fault of
M78 (the clear at a start of frame set to ones) fails ``pair`` on
``a_req_equal`` at step 5, inverted ``RING`` commit data fails it on
``a_data_equal`` at step 4, and the fault of M71 (a frame end taken outside a
frame) fails ``open`` at step 2.

M86 (the code of the last start of frame in a port slot built without
``RING_EN``) is equivalent, because such a slot never takes a reversed capture
and so never reads that code. Its eqy setup compares the slot with the
``no_ring`` build's parameters against the unchanged one, with ``last_code``
left unmatched, and passes in 88 seconds. Again no fault on the line itself can
change the slot. A planted row that sets ``rev_take`` to one, two lines above,
is rejected with the partitions of ``code_r``, ``raw_r`` and ``rev_take``.

Ten rows (M87 to M96) were drawn with the seed ``otley-dc-ptp`` over the lines
that the PTP time domain added or changed, in one draw over ``odc_ptp.sv``,
``odc_ptp_pair.sv``, ``odc_timebase.sv``, ``odc_regs.sv``, ``odc_dgram.sv`` and
``odc_latch.sv``, five in control logic and five in data logic. The counter
file ``odc_time_counter.sv`` was left out, because its lines moved there from
the time base and the time base rows follow them. The draw gave no row in the
pair unit, which the pair proof covers. Run on their own, eight rows are
killed by their tests (``timebase_unit_s1``, ``host_snapshot_def`` and six
``ptp_*`` entries). Two are equivalent and proved:

* M96 sets the snapshot data of the PTP set to ones in the branch that a build
  without ``PTP_EN`` keeps. No group belongs to that set in such a build, so a
  high-word read always takes the main snapshot. Its eqy setup compares the
  host interface of the ``no_ptp`` build with the unchanged one, the snapshot
  data bus left unmatched, in 85 seconds. A planted row that inverts the
  main set's snapshot data, on the same bus, is rejected.
* M87 sets the reset value of a LATCH slot's captured domain to one. A
  capture writes it before a landing reads it, as long as the sequencer
  returns results only for jobs it granted. ``M87.sby`` runs the LATCH unit
  of the mutant's tree beside the unchanged one (``fv_latch_pair.sv``) on the
  same inputs with ``abc pdr`` and proves that both answer the register path,
  request jobs, raise interrupts and present operands alike in every clock
  after the first reset clock. It assumes of the sequencer only what the
  sequencer's ``prove`` task proves (a grant only for a request, no result
  without a grant, quiet in reset), and it checks on the mutant's copy the
  two rules of a requesting unit that the sequencer proof relies on. With the
  results left free the mutant is not equivalent: a result for a slot that
  never captured lands the reset value. The proof passes in 13 seconds, and
  two planted rows are rejected at step 6 (a capture that always writes the
  system domain, and STEPPED taken from the input's current domain). An eqy
  setup with the domain flops unmatched was tried first and dropped, because
  it also accepted the first planted row.

M29's eqy setup read the datagram engine as one file and failed to elaborate
once the engine was split. It now reads all three files and proves M29 again,
and a planted row that inverts the SYNC target ``a`` of the operand is
rejected in the partitions of the sequencer's ``a_nxt`` and ``x_nxt``.

Running the checks
------------------

``make ci`` (``dv/run_ci.sh``) starts ``test``, ``coverage``, ``formal``,
``mutants``, ``lint`` and ``elab`` side by side, each as its own make call with
its log in ``build/ci/TARGET.log``. It prints a line when a target starts and
one when it ends, with its verdict and wall time, and fails when any target
fails.

The targets share one budget of ``JOBS`` job slots (``dv/slots.sh``, a named
pipe with one byte per slot). ``JOBS`` is the number of cores the run may use
(``dv/cores.sh``): the cores of its affinity, or fewer where a processor quota
of its control group allows less. Every check that a target starts (a
simulation, a Verilator build, a proof, a mutant's build) takes one slot for
its duration and is pinned to that slot's core, so that no check slows down
the checks on other cores. ``lint`` and ``elab``, whose checks run one after
another, take one slot each. Checks wait for a slot in the order in which they
ask, and no check waits for a slot while it holds one. ``test`` starts
first, because its line tests are the longest runs, and ``dv/run_tests.sh``
starts the line tests before the other entries, so the longest runs take the
first slots. One core for every four slots, at most one
for each entry marked ``@wide`` (``line_jitter_def`` and
``line_ring_break_def``, the two longest test runs), is held back, so that the
simulator's second thread in such a run has a core of its own. A held core
joins the pool when its run ends. A run longer than its time-out (3,600 s for
``make test`` and for the coverage entries, 1,800 s for a proof) fails. The
time-out of a test entry only ends a run that hangs outside simulated time,
because every testbench stops a hang in simulated time with its own cycle
watchdog. It was raised from 1,800 s when ``line_jitter_def`` took 1,551 s on
one core of a two-core run beside other loads.

Engines and builds
~~~~~~~~~~~~~~~~~~

An entry of ``dv/tests.list`` runs on the simulator unless it is marked
``@verilator`` (the list's header gives the convention), and no entry is
marked. A Verilator entry runs from one build per file list, top and build
with the assertions on, and fails on any ``%Error`` line of its log (an
assertion, ``$error`` or a fatal stop), on a non-zero exit and on a missing or
failing closing line. The 32 random top-level entries of the default and
minimal builds ran in Verilator in release 1.2. On the simulator,
``frame_random_def`` takes 15 s with its compile, against 19 s in Verilator
after a build of 201 s, so the two Verilator builds of ``make test`` were
dropped and those entries run on the simulator.
Simulator entries share compiled images through the simulator's cache
(``SIM_CACHE`` in ``tools/tools.mk``). An entry with a random start state runs
only on the simulator, and fails when the simulator's random-start options are
not given. The line tests run on the simulator, which runs the three-node line
three to seven times as fast as Verilator (about three times against the
coverage build without assertions, 120 s against 320 s for ``line_lock_gbe``,
and more against a build with them). Verilator's scheduler evaluates the
triggers of every waiting testbench process at each of the six clock edges of
a 1.875 ns period.

Where the time goes
~~~~~~~~~~~~~~~~~~~

Most of the processor time goes to the three-node line runs. On one core of
an 8-core machine, with no other load, ``line_lock_gbe`` takes 120 s with the
assertions on and 57 s with them off, so the assertions take about half of
every simulation. With the event checks in their clocked immediate form
(section Assertions) the same run took 88 s and 96 s of processor time in two
runs, against 102 s and 105 s before, all four side by side on cores of their
own. The line testbench's own checks, clocks and frame-unit models cost a few
percent. The sequencer's ``a_opnd_held``
checks its operands at the clock edge of a running job only, because as a
concurrent assertion it formed the masked operands of every source in every
clock and took about a quarter of a line run.

In a ``.ci/run`` of release 1.2 on all eight cores of that machine with no
other load, the targets ended after these wall times: ``lint`` 922 s and ``elab`` 920 s (each
in one slot, which they wait for behind the checks queued before them),
``formal`` 1,391 s, ``mutants`` 1,743 s, ``test`` 1,854 s and ``coverage``
2,418 s, and its processes took 12,882 s of processor time. The longest test
runs were ``line_jitter_def`` (948 s), ``line_ring_master_def`` (596 s) and
``line_ring_break_def`` (591 s, with a held core), and the coverage run of
``line_holdover_def`` took 1,382 s after a line build of about 2 minutes.

On commit 6a01371, in a ``.ci/run`` on six cores of that machine beside a
two-core run on the other two, the targets ended after these wall times:
``elab`` 947 s and ``lint`` 949 s (queued behind the checks that started
first), ``formal`` 1,225 s, ``coverage`` 1,384 s, ``mutants`` 1,566 s and
``test`` 1,642 s, and its processes took 7,541 s of processor time against
13,361 s for the same kind of run of release 1.2. The line entries took 4,842 s
of one core each and the other test entries 1,574 s. The longest runs were
``line_jitter_def`` (1,112 s), ``line_ring_master_def`` (925 s),
``line_ring_break_def`` (851 s), ``line_holdover_def`` (394 s),
``line_accuracy_def`` (389 s), ``sync_jitter_def`` (367 s) and
``line_accuracy_gbe`` (357 s). The coverage builds took 459 s and its entries
243 s. Every check of a line run stays, so the line runs set the floor of the
suite's time: about 5,000 s of one core, which two cores share with the rest.

On commit 637924c, on an 8-core machine that ran the simulations at about the
speed of the first, a ``.ci/run`` on six cores and one on the other two cores
started together. On six cores the targets ended after these wall times:
``elab`` 857 s, ``lint`` 859 s, ``formal`` 1,275 s, ``coverage`` 1,452 s,
``mutants`` 1,586 s and ``test`` 1,804 s, and its processes took 8,197 s of
processor time. On two cores they ended after 1,505 s, 1,507 s, 3,462 s,
3,861 s, 4,368 s and 4,604 s, with 8,325 s of processor time, within the
80 minutes of the aim by 3 minutes. The line entries took 4,620 s of one
core each in the six-core run and the other test entries 1,798 s. The
longest runs were ``line_jitter_def`` (1,224 s), ``line_ring_master_def``
(685 s), ``line_ring_break_def`` (657 s), ``sync_jitter_def`` (522 s) and
``line_accuracy_gbe`` (393 s). The coverage builds took 542 s and its entries
280 s.

A compiler cache does not shorten the coverage builds. With ccache as
Verilator's ``OBJCACHE`` and an empty cache, the top-level coverage builds of
``no_gbe``, ``no_ring`` and ``no_latch``, made one after another on one core,
took 227 s against 245 s without it (C++ compile 213 s against 229 s). Only
the Verilator runtime objects were found in the cache, 10 of 39 compiles.
Every generated C++ file includes, through the precompiled header, the symbol
table of its build, which lists every module instance and differs between
builds, so the testbench classes miss the cache in every build although their
own source is the same.
