# Otley-DC

Otley-DC is the distributed-clock unit of an EtherCAT slave controller for servo drives. It keeps a 64-bit
nanosecond system time with a 32-bit fraction on one 533.33 MHz clock, stamps start-of-frame events at
117 ps resolution, inserts its compensated time into passing datagrams, steers its rate to a reference with a
hardware PI servo, drives SYNC outputs with fine delay codes and timestamps LATCH input edges. It is written
in SystemVerilog and targets ASAP7.

```
     i_sof_valid/phase[4]       datagram bytes                 APB4
            |                        |                          |
     +------v-------+         +------v-------+  shared   +------v-------+
     | port receive |<-delay--| time-datagram|<--------->| host         |--> o_irq
     | latches      |  offset | engine       |   path    | interface    |
     +------+-------+         +--+--------+--+           +--^--------^--+
            |  jobs / results    |        | time difference |        | register path
     +------v--------------------v--+     v                 |        |
     | arithmetic sequencer         |  +------------+  +----+----+   |
     | (one 40-bit adder)           |  | monitor    |->| servo   |   |
     +--^-----------^---------^-----+  +------------+  +----+----+   |
        |           |         | offset step                 | trim   |
  +-----+------+    |     +---v-------------------------+   |        |
  | LATCH unit |    |     | time base 64.32             |<--+        |
  +-----^------+    |     +-------------+---------------+            |
        |        +--+-----------+       |                            |
  i_latch[2]     | SYNC         |<------+----------------------------+
                 | generator    |--> o_sync0/1 + fine codes
                 +--------------+
```

## Features

| Feature | State |
|---|---|
| Time base: 64-bit ns, 32-bit fraction, 1.875 ns tick with trim, split carry with lookahead, load, step and offset step | built |
| Port receive latches: four ports, phase codes, local receive times, hardware loop differences | built |
| Time-datagram engine: inserted compensated time, 4- and 8-byte reference writes, staged offset and delay | built |
| Arithmetic sequencer: one shared 40-bit adder, micro-programmed jobs, round-robin | built |
| Drift servo: PI loop with shift gains from -16 to +15, saturation, anti-windup, clamp and slew limit | built |
| Lock and holdover monitor: free-run, acquire, track and holdover, missing-reference timer, alarms | built |
| SYNC generator: SYNC0 and SYNC1, fine codes, cyclic, single-shot and acknowledged modes | built |
| LATCH unit: two inputs, rising and falling 64-bit timestamps with phase codes, single-event and continuous modes | built |
| Host interface: APB4, 64-bit snapshots and atomic writes, interrupts, C register header (`sw/odc_regs.h`) | built |

The removable features have their parameters (`NUM_PORTS`, `SYNC1_EN`, `NUM_LATCH`, `FINE_EN`, `HOLDOVER_EN`,
`LOOP_DIFF_EN`). The default build has them all and the minimal build has one port and none of the rest.
`rtl/odc_default.f` and `rtl/odc_minimal.f` select the two builds, and `rtl/odc_no_*.f` select builds with
one feature removed (and `rtl/odc_no_latch1.f` one LATCH input). A removed feature keeps its ports, drives its
outputs low and reads as zero.

## Using it

The specification is `doc/interface.rst`. It gives the ports, the register map, the timing of every
interface and the outcome wherever two requests meet. The design review table is `doc/design_review.rst`, and
`doc/verification.rst` describes the testbenches, the models, the proofs and the mutants.

| Command | What it runs |
|---|---|
| `make ci` | The full check that CI runs: `lint`, `test`, `elab`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on all nine builds, waivers in `dv/lint/waivers.vlt` |
| `make test` | Every self-checking test in `dv/tests.list` on the simulator, the three-node line included |
| `make elab` | Structural checks of all nine builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs under `dv/formal` and the exhaustive check of the SYNC placement rule |
| `make mutants` | The joined rows of the mutant table `dv/mutants/mutants.tsv` |
| `make synth` | Synthesis of the default and minimal builds at the ASAP7 slow corner (not in CI) |

The test command is `make ci`, and `.ci/run` calls it. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

`make ci` on a clean clone with an empty HOME (8 cores, 15 minutes): lint clean on all nine builds, 309 of 309
test-list entries pass (`make test`, the three-node line included), the structural checks pass on all nine
builds (`make elab`), 12 of 12 proof tasks and the exhaustive placement check pass (`make formal`), and of the
39 joined mutants 37 are killed and 2 are waived as equivalent (`make mutants`).

Synthesis at the ASAP7 slow corner (RVT cells, 1.875 ns clock), measured with `make synth`. The flat run gives
the totals. "Worst slack" is the synthesis report's figure with ideal clocks and wires by fan-out before
repair, and "estimate" is the tool's own slack with its estimate of the layout.

| Build | Cells | Registers | Target | Worst slack | Estimate |
|---|---|---|---|---|---|
| Default | 19,789 | 4,590 | 25,000 | +16.6 ps | met, 0 ps to spare |
| Minimal | 13,018 | 2,928 | 12,000 | -8.0 ps | met, 3 ps to spare |

Cells per unit, from the run of `make synth` that keeps each unit as a module of its own (the kept borders
add buffers, so these sum to more than the flat total). In the minimal build the LATCH unit has no inputs, and
its 1,257 cells are almost all buffers on the kept border's constant outputs. The flat run removes them.

| Unit | Default | Minimal | Guide (minimal core plus features) |
|---|---|---|---|
| Time base | 1,733 | 1,741 | 1,900 |
| Host interface (regs, irq) | 1,352 | 1,425 | 2,100 |
| Arithmetic sequencer | 2,759 | 2,763 | 1,700 |
| Port receive latches | 3,352 | 1,759 | 250, plus 1,800 for ports 1 to 3 |
| Time-datagram engine | 2,874 | 2,945 | 1,300 |
| SYNC generator | 4,388 | 2,151 | 1,200, plus 1,600 for SYNC1 and 300 for fine codes |
| Drift servo | 1,387 | 1,381 | 1,400 |
| Lock and holdover monitor | 2,258 | 2,248 | 650, plus 300 for holdover |
| LATCH unit | 2,963 | (1,257 border buffers) | 2,500 for both inputs |

### Three-node line

The line tests (`dv/line`, run by `make test`) connect three nodes in a line. Node 0 is the reference on an
oscillator at +100 ppm, and the followers run at -50 ppm and +35 ppm. Every oscillator wanders by a random
step of up to 0.002 ppm per frame cycle. The cables take 12.55 ns, 27.35 ns and 51.85 ns, and each
frame-processing unit forwards a frame after 300 ns to 330 ns. The master measures the delays from eight armed
frames, writes `DELAY` and `OFFSET` by datagram, and then sends one frame per cycle that reads the reference's
system time and writes it to both followers. The servo uses the starting gains and slew limits of the
specification. The error is a follower's system time minus the reference's at the same instant, sampled four
times per cycle. Each test also checks the four invariants of the requirements on every node and runs the loop
model (`dv/line/loop_model.py`) on its records.

| Target | Required | Measured (follower 1, follower 2) | Test (`make test`) |
|---|---|---|---|
| Accuracy, 2,000 cycles of 31.25 µs after lock | 0.5 ns RMS, 1.5 ns peak | 0.139 and 0.113 ns RMS, 0.761 and 0.588 ns peak | `line_accuracy_def` |
| Accuracy, minimal build | 0.5 ns RMS, 1.5 ns peak | 0.164 and 0.162 ns RMS, 0.871 and 0.792 ns peak | `line_accuracy_min` |
| Lock time from 1 µs after the offset write | below 2 ns within 400 cycles | 262 and 300 cycles, seed 2: 322 and 296 | `line_lock_def`, `line_lock_def_s2` |
| SYNC0 period change at 125 µs, one update per period, 2,001 periods | slew term plus one fine step, 148.2 ps | 117.4 and 117.4 ps | `line_jitter_def` |
| SYNC0 period change at 125 µs with 31.25 µs frames, 499 periods | the specification's bound for four updates, 585.9 ps | 469.0 and 468.4 ps | `line_accuracy_def` |
| Relock after 1,000 cycles without the reference, which returns with a 1 µs step | reported | 267 and 292 cycles | `line_holdover_def` |

The minimal build has no loop differences, so in `line_accuracy_min` the master takes the cable delays from
its configuration. `line_jitter_def` takes about 11 minutes on one core, and the other line tests take 1 to 4
minutes each.

## Known issues

- Minimal-build area: 13,018 cells against the target of 12,000 (`make synth`). Two attempts were made after the
  servo, the monitor and the LATCH unit were added: smaller compares and fewer held copies in the servo and
  monitor with only the configured LATCH inputs built, and synthesis at high effort. The largest shares over
  their guides are the monitor (2,248 cells against 650, mostly its 0x060 to 0x090 registers), the sequencer
  (2,763 against 1,700) and the datagram engine (2,945 against 1,300). Narrower monitor registers and an
  update that reads its limits while it runs would save about 330 cells, which is not enough alone, and the
  sequencer's operand capture registers (about 900 cells) are the largest remaining item.
- Timing: both builds meet the clock by the synthesis tool's layout estimate, with 0 ps (default) and 3 ps
  (minimal) to spare, and no layout has been run. With ideal clocks the minimal build reports -8.0 ps on the
  sequencer's forward path into its X operand (`make synth`). Two RTL attempts were made in this round (the
  sequencer's operands selected and registered at issue, and the time base's addend formed from write data
  that the register path zeroes in unwritten bytes). Equivalent rewrites of one unit move the flat figures by
  about 15 ps, so the worst path lands on a different unit from run to run.
- Unit areas are over their guides for the sequencer, the port latches, the datagram engine, the SYNC
  generator and the monitor (table above). The default build is within its target.
- The sequencer's 42-clock bound is met with no slack (40 operations, last result in clock 42). A new job needs
  a recount.
- The SYNC placement rule keeps consecutive periods within the slew term plus one fine step only when the slew
  term modulo one fine step (30 units of 2^-8 ns) is at most 14 units. Otherwise it can be one step over. The
  jitter case of the requirements (track slew 2,000 at 125 µs, 7.95 units) is within the bound, and
  `line_jitter_def` measures it with the servo in the loop.
- Without fine codes the specification states no bound on the change between consecutive SYNC0 periods, so
  `line_accuracy_min` checks accuracy and the invariants but no period bound.
- The SYNC proofs `coarse` and `fine` are bounded at depth 20 on one channel with a 16 ns guard.
- Two mutants (M17, M29) survive and are waived as equivalent with written reasons. Neither was proved
  equivalent by a tool. Three rows of the later draw survive their tests and are not joined in CI: M36 and
  M37 change reset values of the monitor's input registers, which are read only while the servo is enabled on a
  follower, and `CTRL` is zero in the first clock after reset; M42 sets LATCH operand fields that the sequencer masks for
  LATCH jobs. They are believed equivalent and have not been proved so.
- The reference model knows the landing clock of an offset step only within a 64-clock window. When the
  monitor would act on such a step (servo enabled on a follower), the model stops predicting the state, the
  trim and the time until the next reset, so the servo tests avoid offset steps while the servo is enabled.
  The three-node line writes `OFFSET` with the servo enabled and checks the result through its invariants and
  the measured error.
- The clock in which a time difference reaches the servo after the frame end is not stated in the
  specification. The servo tests measure it once per run from a calibration frame and check every later
  update to the clock against it.
- The monitor's drop of a difference that comes within `SERVO_SPACING` of the previous one is reached only in
  the servo unit testbench, because the byte-interface spacing rules keep differences at least about 88
  clocks apart.
- `frame_errors` switches off the assertions of the port latches while it breaks the start-of-frame spacing
  on purpose, because the spacing assertion has no name of its own.
- The loop model holds the closed loop to its bound over runs of 8 updates from the recorded state, not over
  a whole acquisition, because no bound built from the quantization holds across an acquisition. The replay
  of the recorded differences through the servo arithmetic is exact.
- The reset input is timed only to `o_pready`, `o_pslverr` and `o_irq`. Its paths into the registers are left
  untimed, because the reset net is unbuffered until placement.
- Line and branch coverage (`make coverage`) and the layout flow (`make pnr`) are not set up yet. The top-level
  testbench does not build in Verilator 5.052 yet, which stops with an internal error on an index expression
  in the servo tests.
