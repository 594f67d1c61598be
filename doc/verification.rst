Otley-DC verification
=====================

The block is verified against one transaction-level reference model in
SystemVerilog (``dv/model``), written from the interface specification alone,
without reference to the RTL. Where the model and the RTL disagreed, the
specification decided which one was fixed. The cases and their outcome are
kept in ``dv/tb/failures_host.md``, ``failures_frame.md``,
``failures_sync.md``, ``failures_servo.md``, ``failures_latch.md`` and
``failures_line.md``.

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
       aborting start of frame, and a short main-path test that also runs on
       the netlists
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
       every change
   * - ``servo_*``
     - Trim, state, interrupts and time bit-exact and clock-exact against the
       model: the sign of the correction, both ends of the gain range and
       saturated differences, free-run moves toward the host trim, lock and
       unlock, alarms and masking, holdover or free-run after a lost
       reference, ``CTRL`` changes, steps and control changes around an
       update, offset steps with the servo enabled on a follower against a
       difference on its way, an update or a free-run move in flight and the
       loss of the reference, DR-11, random runs with host and offset steps
       and reset in mid-run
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

Each build with one feature removed runs the tests of that feature and the ID,
map, reset-value and interrupt tests (``dv/tests.list``, section Build
variants).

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
the same frames are never dropped. The port latch and sequencer testbenches
convert starts of frame at both speeds with every code from 0 to
31. The port latch testbench also runs mixed speeds with matching and stale
forwarding tags, and follows ``CODE_RANGE``, ``SPEED_CHANGED`` and the speed
interrupt clock by clock in a model of its own. Entries with ``GBE_EN`` = 0
drive the same speed bits and expect them to be ignored. Several
tests start the design from a random state. Every test list entry is in
``dv/tests.list``, and an entry marked ``known`` is a listed known issue that
does not fail the run.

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
       old ``OFFSET``, trims within the clamp. In every simulation
       ``a_steady_increment`` checks the increment in every clock without a
       landing, and ``a_request_lands`` and ``a_step_only_on_request`` check
       that each request lands, and only a request, in its stated clock
     - Unbounded (k-induction)
   * - Time base ``cover``
     - Each kind of request lands around a low-word wrap
     - 12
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
       frame, with the sequencer granting only requests and answering at
       least two clocks after a grant (``a_time_byte``)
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
       comes without an open job (``a_res_granted``). The names are the
       concurrent assertions in ``odc_seq`` that check the same in every test
     - Unbounded (k-induction at 48)
   * - Sequencer ``spaced``
     - As ``prove``, with requests of the frame job and the time difference at
       least 42 clocks apart: the last result within 38 clocks
       (``a_budget_spaced``)
     - Unbounded (k-induction at 48)
   * - SYNC ``coarse`` and ``fine``
     - Each SYNC cycle yields exactly one rising edge, within one fine step of
       its ideal time, without and with fine codes (see below). Also no edge
       in the clock of a step, no stale compare after a step, at most one
       output rise for each arming of the rise compare, a rise compare only
       while armed, the exact rise clock without fine codes and the hit
       position with them
     - Unbounded (k-induction at 6), full size
   * - SYNC ``reach``
     - A rise, a step during a pulse and a rise after a step are reachable
       with fine codes, with a 16 ns guard and grants in the request clock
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
sequencer unit test reaches both worst cases exactly.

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
output pipeline. The mode can change at each load, loads come only while the
channel is stopped, and they do not advance the target.

``sync1_coarse`` and ``sync1_fine`` drive the channel as SYNC1 is driven. A
load is a base, and the job advances it by the shift. After a target has
fired, the next base can load while the output runs. Shift and width change
only at a load, and a base that loads while a pulse waits for its fall gives a
target at least one guard interval after that fall. The refused
configurations of the specification and the sequencer budget make both true.
The modelled target is the base plus the shift, and the properties are those
of ``coarse`` and ``fine``.

``reach``, ``reach_cycle`` and ``sync1_reach`` shorten the guard to 16 ns and
grant every request in its clock, so that a whole cycle fits in their depth.
They only show that the harness reaches these states.

Faults planted on copies of ``odc_sync_chan`` make the proofs fail: a rise
compare that a step does not disarm, a rise that requests a check of the same
target instead of the next one, and a position offset of 14 steps. For the
first and the last, a bounded run from reset with the short guard of the
covers and without the strengthening invariants also gives a trace, at clock 9
and at clock 12. These runs are not part of ``make formal``.

Every property of the SYNC channel proofs is also a concurrent assertion at
the end of ``odc_sync_chan`` and runs in every test of the SYNC generator and
the line.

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
     - ``a_one_rise_per_target``
   * - Without fine codes, the rise in the first clock at or past the target
     - ``a_rise_at_first_edge_past_target``
   * - With fine codes, the hit 479 to 959 units ahead of the target
     - ``a_rise_hit_one_tick_ahead``
   * - An armed target inside the compare window
     - ``a_armed_inside_window``

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the test
plan's cover points in Verilator 5.052, which runs the testbench sources that
the simulator runs. ``dv/coverage/run_coverage.sh`` builds each testbench once
for each build and runs its entries against that executable with their
plusargs. The C++ is compiled with ``-O1`` (``COVERAGE_CXX_OPT``), never with
``-march=native``. Each entry writes its own coverage data, and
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

Subset
~~~~~~

The run takes these entries of ``dv/tests.list``:

* every ``tb_top`` entry of every build that starts from reset and has no
  build option of its own, except the two ``sync_jitter`` runs (276 of 329
  entries),
* every unit testbench entry of the time base, port latches, datagram engine,
  servo and monitor that starts from reset and has no build option of its own
  (12 entries),
* ``line_holdover_def``, the only entry that loses the reference for 1,000
  cycles.

A line or branch counts as hit when any entry hits it, so an entry left out
can only lower the figures. The entries are left out for these reasons:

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
* The other line entries run the same units in the same modes as the
  top-level entries and take minutes each in Verilator. Run once against the
  coverage builds, ``line_ref_rw_def`` and ``line_lock_def`` hit no line or branch
  that the subset leaves unhit.
* The sequencer and SYNC unit testbenches do not run in Verilator (see below).
  Every top-level entry drives the sequencer, and the SYNC generator has its
  own top-level group.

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
     - One bin for each of the 16 interrupt sources
     - The source pulses its event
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

Measured with ``make coverage`` within ``make ci`` (eight jobs): all 289
entries of the subset pass, and 89 of 89 cover points are hit. The run took 20
minutes, most of it for ``line_holdover_def``, which runs alongside the other
entries. The four lines that came with the gigabit ports and would stay unhit
are the constant function that fills the sequencer's gigabit table during
elaboration, which never runs in simulation, and they are excluded like the
100 Mb/s table's function. The helper registers of the SYNC channel's
concurrent checks count as lines, because the coverage builds keep them and
leave out only the assertions. Six lines and four branches stay unhit.
Three lines are in the sequencer, among them the bookkeeping of an assertion
for a frame job and a time difference requested closer than the spacing rules
allow. The other three are in the SYNC channel, a load while a reported check
is pending and a step in the clock of a job's last result.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
   * - Default
     - 1,859 of 1,873 (99.3%)
     - 658 of 671 (98.1%)
   * - Minimal
     - 1,581 of 1,668 (94.8%)
     - 506 of 539 (93.9%)
   * - Unit testbenches
     - 781 of 834 (93.6%)
     - 325 of 340 (95.6%)
   * - All builds merged, against 90%
     - 1,867 of 1,873 (99.7%)
     - 667 of 671 (99.4%)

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
* The SYNC unit testbench sets ``step_pending`` with a blocking assignment and
  clears it with a nonblocking one, which Verilator refuses. The order in which
  the two meet decides the clock of each step, so the testbench is not
  rewritten for Verilator and is left out.
* The sequencer unit testbench stops in Verilator with "drain did not
  finish" in its first directed test, where the simulator passes. The cause
  was not found, so the testbench is left out.

Three changes in the sources let both simulators run them: the servo tests
index a queue through a variable instead of an expression, the time model
takes ``nominal()`` into a variable before its ``case``, and the time base
unit testbench assigns its random trim with a blocking assignment.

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
drawn again with a new seed. Every row is run by ``make mutants``. Two rows
are proved equivalent by eqy, run from the mutant script in the mutant's tree
against the unchanged sources: M29 (a SYNC operand default that the sequencer
never reads, on the SYNC generator and the sequencer with the other units as
identical black boxes) and M36 (a monitor reset value that is masked, with both
monitors started from the state after one reset clock, which is exact because
every monitor register is reset). Each proof setup was checked against a
planted fault that is not equivalent, which it rejects. M66 (a LATCH operand
default that the sequencer masks) is waived as equivalent, with its reason in
the table. Every other row is killed by its tests.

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
minutes, and M66 is waived as equivalent instead. The other four are killed by
their tests.
