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
       datagram accesses meeting host writes, random traffic
   * - ``frame_*``
     - Inserted system-time bytes, 4- and 8-byte reference writes, staged
       offset and delay, bad and aborted frames, the spacing rules, a node that
       reads and writes system time in one datagram, 32-bit wrap between port
       latches, arming by datagram and by host with short and long loops
       (DR-1), steps in mid-frame, snapshots, a master on drifting
       oscillators, random frames, error paths that break the byte-interface
       rules on purpose (NOT_READY, OVERRUN, ARM_LOST), a byte with the frame
       end
   * - ``sync_*``
     - SYNC0 and SYNC1 edge times and fine codes in every mode, activation,
       refusals, a start rewritten during activation or already past, update
       at the cycle boundary, steps inside and beyond the window, a zero offset
       rewrite near an edge, reset in mid-pulse, a 2,000-period jitter run at
       125 µs, targets on the re-check boundary with a 1 ms cycle, steps at a
       compare hit
   * - ``servo_*``
     - Trim, state, interrupts and time bit-exact and clock-exact against the
       model: the sign of the correction, both ends of the gain range and
       saturated differences, free-run moves toward the host trim, lock and
       unlock, alarms and masking, holdover or free-run after a lost
       reference, ``CTRL`` changes, steps and control changes around an
       update, DR-11, random runs with reset in mid-run
   * - ``latch_*``
     - LATCH timestamps against the model and the pin times in both modes,
       overrun, every meeting case of the LATCH section, reset, datagram
       reads, random traffic, and four conversions within the 42-clock bound
       beside frame, port, SYNC and offset jobs
   * - ``irq_*``
     - Every interrupt source raised, masked and cleared, and the timing of
       the registered ``o_irq``

Each build with one feature removed runs the tests of that feature and the ID,
map, reset-value and interrupt tests (``dv/tests.list``, section Build
variants).

Three-node line
---------------

``dv/line/tb_line.sv`` connects three ``odc_top`` nodes in a line, each on its
own oscillator with a ppm offset and a random-walk wander. Cable models, PHY
converter models that sample each start of frame in the receiving node's clock,
and frame-processing units that forward frames and drive the byte interface at
42⅔ clocks per byte sit between them. A master measures the loop differences,
writes ``DELAY`` and ``OFFSET`` by datagram and then sends one frame per cycle
that reads the reference's time and writes it to the followers. The tests
measure accuracy, lock time, SYNC0 jitter with the servo in the loop (one and
four updates per period), holdover with a reference that returns with a step,
and a reference that reads and writes system time in one datagram. Checker
modules (``dv/line/odc_line_checks.sv``) check the four invariants of the
requirements on every node in every clock, and each test runs the NumPy loop
model (``dv/line/loop_model.py``) on its records. The model's bounds and their
reasons are in the specification, section Drift servo and monitor, subsection
Loop model.

Unit testbenches
----------------

The time base, the sequencer, the port latches, the datagram engine, the servo
and the SYNC generator also have unit testbenches in ``dv/unit``, whose expected values
come from arithmetic written in the testbench from the specification. Several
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
       unconstrained loads, steps and offset steps, trims within the clamp
     - Unbounded (k-induction)
   * - Time base ``cover``
     - Each kind of request lands around a low-word wrap
     - 12
   * - Sequencer ``prove``
     - For every source, with requests in any clock and one open job each:
       the last result of every request comes within 42 clocks of it
       (``a_budget``), grants go only to requesters, one at a time and never
       in reset (``a_gnt_req``, ``a_gnt_one``, ``a_gnt_reset``), no source
       with a job open is granted again (``a_gnt_fresh``), and no result
       comes without an open job (``a_res_granted``). The names are the
       concurrent assertions in ``odc_seq`` that check the same in every test
     - Unbounded (k-induction at 48)
   * - Sequencer ``spaced``
     - As ``prove``, with requests of the frame job and the time difference at
       least 42 clocks apart: the last result within 40 clocks
       (``a_budget_spaced``)
     - Unbounded (k-induction at 48)
   * - SYNC ``coarse`` and ``fine``
     - No edge in the clock of a step, no stale compare after an unconstrained
       step, at most one output rise for each arming of the rise compare, a
       rise compare only while armed, the exact rise clock without fine codes
       and the hit position with them
     - Bounded, 20, one channel with a 16 ns guard (see below)
   * - SYNC ``reach``
     - A pulse, a step during a pulse and a rise after a step are reachable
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
   * - Servo ``prove``
     - Every change of the trim within the slew limit of its command, the trim
       within ±4,026,531 and within a clamp it was inside, the integrator
       bound, anti-windup, and from rest a lone positive difference never
       moves the trim up (DR-2)
     - Unbounded (k-induction at 16)
   * - Servo ``cover``
     - A change by the full slew limit, an anti-windup hold, a clamped output,
       a negative trim from a lone positive difference and a discarded update
       are reachable
     - Cover, 20

Every property of the SYNC channel proofs is also a concurrent assertion at
the end of ``odc_sync_chan``, so every test that runs the SYNC generator
checks it in the simulator.

.. list-table::
   :header-rows: 1

   * - Property of ``coarse`` and ``fine``
     - Concurrent assertion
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

``coarse`` and ``fine`` are bounded at 20 clocks, and the bound does not
cover a whole SYNC cycle. From reset, the harness loads a target, the
stand-in sequencer answers within five clocks, and a target must be at least
the 16 ns guard ahead, so the output rises at clock 12 at the earliest
(``reach`` finds that pulse). The next rise of the same run comes at least
one cycle of 24 ns, or 13 clocks, later, beyond depth 20. The proofs
therefore cover every step, stop and acknowledge around the first pulse, and
a second pulse only where a step or a new load brings it closer. A run of
``coarse`` at depth 40 was stopped after 26 minutes, when it had checked the
first 26 clocks without a failure. Later cycles rest on the concurrent
assertions above, run by the ``sync_*`` tests and the three-node line tests.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults, drawn per unit by
``dv/mutants/draw.sh`` with the seed ``otley-dc`` (half in control logic) and
committed before the first run: thirty for the first units and four each for
the servo, the monitor and the LATCH unit when they were added. These are deliberate test faults. Each is
applied to a copy of the RTL, never to the product, and run against its listed
tests until one fails. A wall-clock time-out or a build error does not count
as a kill. Two survivors are waived as equivalent, each with its reason in the
table. Three rows of the later draw (M36, M37, M42) survived their tests, are
believed equivalent and are not joined. They are listed in the README's known
issues.
