# Otley-DC

Otley-DC is the distributed-clock unit of an EtherCAT slave controller for servo drives. It keeps a 64-bit
nanosecond system time with a 32-bit fraction on one 533.33 MHz clock, stamps start-of-frame events at
117 ps resolution, inserts its compensated time into passing datagrams, and drives SYNC outputs with fine
delay codes. It is written in SystemVerilog and targets ASAP7.

```
              i_sof_valid/phase[4]        datagram bytes              APB4
                     |                         |                       |
              +------v-------+          +------v-------+        +------v-------+
              | port receive |<-delay-- | time-datagram|<------>| host         |--> o_irq
              | latches      |  offset  | engine       | shared | interface    |
              +------+-------+          +---+----------+ path   | (regs, irq)  |
                     |  jobs / results      |                   +--^-------^---+
              +------v----------------------v--+                   |       |
              | arithmetic sequencer           |                   |       | register path
              | (one 40-bit adder, range flags)|                   |       |
              +------^-----------------^-------+            +------+--+  +-+-----------+
                     |                 |  offset step       | time    |  | SYNC        |--> o_sync0/1
                     |                 +------------------->| base    |->| generator   |    + fine codes
                     +--------------------------------------+ 64.32   |  +-------------+
                                                            +---------+
```

## Features

| Feature | State |
|---|---|
| Time base: 64-bit ns, 32-bit fraction, 1.875 ns tick with trim, split carry with lookahead, load, step and offset step | built |
| Port receive latches: four ports, phase codes, local receive times, hardware loop differences | built |
| Time-datagram engine: inserted compensated time, 4- and 8-byte reference writes, staged offset and delay | built |
| Arithmetic sequencer: one shared 40-bit adder, micro-programmed jobs, round-robin | built |
| SYNC generator: SYNC0 and SYNC1, fine codes, cyclic, single-shot and acknowledged modes | built |
| Host interface: APB4, 64-bit snapshots and atomic writes, interrupts, C register header (`sw/odc_regs.h`) | built |
| Drift servo, lock and holdover monitor | not built |
| LATCH unit | not built |

The removable features have their parameters (`NUM_PORTS`, `SYNC1_EN`, `NUM_LATCH`, `FINE_EN`, `HOLDOVER_EN`,
`LOOP_DIFF_EN`). The default build has them all and the minimal build has one port and none of the rest.
`rtl/odc_default.f` and `rtl/odc_minimal.f` select the two builds. Until the monitor and the LATCH unit exist,
`HOLDOVER_EN` and `NUM_LATCH` only change the ID register.

## Using it

The specification is `doc/interface.rst`. It gives the ports, the register map, the timing of every
interface and the outcome wherever two requests meet. The design review table is `doc/design_review.rst`, and
`doc/verification.rst` describes the testbench, the proofs and the mutants.

| Command | What it runs |
|---|---|
| `make ci` | The full check that CI runs: `lint`, `test`, `elab`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `dv/lint/waivers.vlt` |
| `make test` | Every self-checking test in `dv/tests.list` on the simulator |
| `make elab` | Structural checks of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs under `dv/formal` |
| `make mutants` | The joined rows of the mutant table `dv/mutants/mutants.tsv` |
| `make synth` | Synthesis of both builds at the ASAP7 slow corner (not in CI) |

The test command is `make ci`, and `.ci/run` calls it. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

`make ci` on a clean clone (8 cores, 12 minutes): lint clean on both builds, 171 of 171 test-list entries pass
(`make test`), 7 of 7 proof tasks and the placement check pass (`make formal`), and of the 30 mutants 28 are
killed and 2 are waived as equivalent (`make mutants`).

Synthesis at the ASAP7 slow corner (RVT cells, 1.875 ns clock), measured with `make synth`. The flat run gives
the totals. "Worst slack" is the synthesis report's figure with ideal clocks and wires by fan-out before
repair, and "estimate" is the tool's own slack with its estimate of the layout.

| Build | Cells | Registers | Target | Worst slack | Estimate |
|---|---|---|---|---|---|
| Default | 13,270 | 3,099 | 25,000 | -6 ps | +13 ps |
| Minimal | 8,807 | 2,098 | 12,000 | +10 ps | +15 ps |

Cells per unit, from the run of `make synth` that keeps each unit as a module of its own (the kept borders
add buffers, so these sum to more than the flat total):

| Unit | Default | Minimal | Guide (minimal core plus features) |
|---|---|---|---|
| Time base | 1,911 | 1,879 | 1,900 |
| Host interface (regs, irq) | 1,451 | 1,369 | 2,100 |
| Arithmetic sequencer | 2,556 | 2,534 | 1,700 |
| Port receive latches | 3,354 | 1,767 | 250, plus 1,800 for ports 1 to 3 |
| Time-datagram engine | 2,814 | 2,823 | 1,300 |
| SYNC generator | 4,337 | 2,090 | 1,200, plus 1,600 for SYNC1 and 300 for fine codes |

The drift servo, the monitor and the LATCH unit are not built, so the accuracy, jitter-with-servo and
lock-time targets have not been measured. The SYNC0 jitter run (`sync_jitter_def`, 2,000 periods at 125 µs)
runs with the trim at zero and measured consecutive periods within one fine step (117.2 ps).

## Known issues

- The drift servo and the lock and holdover monitor are not built, so the trim stays zero. The accuracy,
  lock-time and jitter-with-servo targets are not measured.
- The LATCH unit is not built. Its inputs are ignored and its registers read as zero.
- Timing of the default build after two RTL fixes (the time base's offset addend and the sequencer's operand
  select): the synthesis report still gives -6 ps with ideal clocks, on the sequencer's path from its
  executing micro-op through the adder into its operand register. The tool's layout estimate meets the clock
  by 13 ps. No layout has been run.
- Unit areas are over their guides for the sequencer, the port latches, the datagram engine and the SYNC
  generator (table above). Both builds are within their targets.
- The sequencer's 42-clock bound is met with no slack (40 operations, last result in clock 42). A new job needs
  a recount.
- The SYNC placement rule keeps consecutive periods within the slew term plus one fine step only when the slew
  term modulo one fine step (30 units of 2^-8 ns) is at most 14 units. Otherwise it can be one step over. The
  jitter case of the requirements (track slew 2,000 at 125 µs, 7.95 units) is within the bound.
- The SYNC proofs `coarse` and `fine` are bounded at depth 20 on one channel with a 16 ns guard.
- Two mutants (M17, M29) survive and are waived as equivalent with written reasons. Neither was proved
  equivalent by a tool.
- A byte strobe in the clock of a frame end breaks the byte-interface rules and loses the commit that would
  compete in the next clock. Simulation assertions catch it, but no status bit is set.
- `o_pready`, `o_pslverr` and `o_irq` are gated by `i_rst_n`, a combinational path from an input to outputs
  that the constraints leave untimed.
- `DG_STATUS` bits NOT_READY, OVERRUN and ARM_LOST are only reached in the unit testbenches, because the
  top-level stimulus keeps the byte-interface rules.
- Line and branch coverage (`make coverage`) and the layout flow (`make pnr`) are not set up yet.
- Points that the specification leaves open (for example whether LATE1 is set when a step makes both SYNC
  targets late) are listed at the end of `dv/tb/failures_host.md`, `failures_frame.md` and `failures_sync.md`.
  The tests avoid them.
