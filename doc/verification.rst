Otley-DC verification
=====================

The block is verified against one transaction-level reference model in
SystemVerilog (``dv/model``), written from the interface specification alone,
without reference to the RTL. Where the model and the RTL disagreed, the
specification decided which one was fixed. The cases and their outcome are
kept in ``dv/tb/failures_host.md``, ``failures_frame.md`` and
``failures_sync.md``.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` instantiates ``odc_top`` with the build parameters as its
own, so every test runs on the default and the minimal build. A test is picked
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
       oscillators, random frames
   * - ``sync_*``
     - SYNC0 and SYNC1 edge times and fine codes in every mode, activation,
       refusals, a start rewritten during activation or already past, update
       at the cycle boundary, steps inside and beyond the window, a zero offset
       rewrite near an edge, reset in mid-pulse, a 2,000-period jitter run at
       125 µs

The time base, the sequencer, the port latches, the datagram engine and the
SYNC generator also have unit testbenches in ``dv/unit``, whose expected values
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
     - Every job finishes within 42 clocks, grants go only to requesters, no
       result without a grant, nothing lost or duplicated
     - Unbounded (k-induction at 48)
   * - SYNC ``coarse`` and ``fine``
     - No edge in the clock of a step, no stale compare after an unconstrained
       step, at most one pulse per target, exact rise without fine codes
     - Bounded, 20, one channel with a 16 ns guard
   * - SYNC ``reach``
     - A pulse, a step during a pulse and a rise after a step are reachable
     - Cover, 20
   * - SYNC ``place``
     - The bound on consecutive placed periods
     - Unbounded, on a reduced phase grid

Mutants
-------

``dv/mutants/mutants.tsv`` holds thirty one-line faults, drawn per unit by
``dv/mutants/draw.sh`` with the seed ``otley-dc`` (half in control logic) and
committed before the first run. These are deliberate test faults. Each is
applied to a copy of the RTL, never to the product, and run against its listed
tests until one fails. A wall-clock time-out or a build error does not count
as a kill. Two survivors are waived as equivalent, each with its reason in the
table.
