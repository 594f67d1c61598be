# Otley-DC

Otley-DC is the distributed-clock unit of an EtherCAT slave controller for servo drives. It keeps a 64-bit
nanosecond system time with a 32-bit fraction on one 533.33 MHz clock, stamps start-of-frame events at
117 ps resolution, inserts its compensated time into passing datagrams, steers its rate to a reference with a
hardware PI servo, drives SYNC outputs with fine delay codes and timestamps LATCH input edges. It is written
in SystemVerilog and targets ASAP7. This is release 1.1, and the `ID` register reports version 0x11.

```
     i_sof_valid/phase[4]       datagram bytes                 APB4
            |                        |                          |
     +------v-------+         +------v-------+  shared   +------v-------+
     | port receive |<-delay--| time-datagram|<--------->| host         |--> o_irq
     | latches      |  offset | engine       |   path    | interface    |
     +------+-------+         +--+--------+--+           +--^---+----^--+
            |  jobs / results    |        | time difference |   |    | register path
     +------v--------------------v--+     v                 |   |    |
     | arithmetic sequencer         |  +------------+  +----+----+  |
     | (one 40-bit adder)           |  | monitor    |->| servo   |  | OFFSET, LOAD, STEP
     +--^--------------^------------+  +------------+  +----+----+  |
        |              |                                    | trim  |
  +-----+------+       |      +-----------------------------v-------v--+
  | LATCH unit |       |      | time base 64.32                        |
  +-----^------+       |      +-------------------+--------------------+
        |        +-----+--------+                 |
  i_latch[2]     | SYNC         |<----------------+
                 | generator    |--> o_sync0/1 + fine codes
                 +--------------+
```

## Features

| Feature | State |
|---|---|
| Time base: 64-bit ns, 32-bit fraction, 1.875 ns tick with trim, split carry with lookahead, load, step and offset step | built |
| Port receive latches: four ports, phase codes, local receive times, hardware loop differences | built |
| Gigabit ports: every port at 100 Mb/s or 1 Gb/s with its own phase code, speed tags on the forwarding constants, speed-change status and interrupt, differences dropped while the delay belongs to the other speed | built |
| Time-datagram engine: inserted compensated time, 4- and 8-byte reference writes, staged offset and delay | built |
| Arithmetic sequencer: one shared 40-bit adder, micro-programmed jobs, round robin, every job within 40 clocks | built |
| Drift servo: PI loop with shift gains from -16 to +15, saturation, anti-windup, clamp and slew limit | built |
| Lock and holdover monitor: free-run, acquire, track and holdover, missing-reference timer, alarms | built |
| SYNC generator: SYNC0 and SYNC1, fine codes, cyclic, single-shot and acknowledged modes | built |
| LATCH unit: two inputs, rising and falling 64-bit timestamps with phase codes, single-event and continuous modes | built |
| Host interface: APB4, 64-bit snapshots and atomic writes, interrupts, C register header (`sw/odc_regs.h`) | built |

Every feature is tested at the top level against the reference model (`make test`), and the removable ones
are also tested with the feature removed.

## Integrating the block

The top level is `odc_top` in `rtl/odc_top.sv`, and `rtl/odc.f` lists every source file in compile order,
with the package `odc_pkg` first. `rtl/odc_default.f` and `rtl/odc_minimal.f` add the parameters of the two
shipped builds, and `rtl/odc_no_*.f` those of the builds with one feature removed (`rtl/odc_no_latch1.f`
removes one LATCH input). There are no RAMs, clock gates, synchronizers or vendor primitives.

| Parameter | Range | Default build | Minimal build |
|---|---|---|---|
| `NUM_PORTS` | 1 to 4 | 4 | 1 |
| `SYNC1_EN` | 0 or 1 | 1 | 0 |
| `NUM_LATCH` | 0 to 2 | 2 | 0 |
| `FINE_EN` | 0 or 1 | 1 | 0 |
| `HOLDOVER_EN` | 0 or 1 | 1 | 0 |
| `LOOP_DIFF_EN` | 0 or 1 | 1 | 0 |
| `GBE_EN` | 0 or 1 | 1 | 0 |

A removed feature keeps its ports, drives its outputs low and reads as zero, and the `ID` register tells
software which features are built (0xDC11_1F24 in the default build, 0xDC11_0001 in the minimal build).

Everything runs on `i_clk` at 533.33 MHz (1.875 ns), APB included. `i_rst_n` is synchronous and active low,
and it must come from a register on `i_clk`. The frame-processing unit, the PHY converters and the SYNC and
LATCH delay cells must deliver and take synchronous signals in the same clock domain. With gigabit ports the
frame-processing unit also says the speed of each start of frame on `i_sof_gbe`, delivers it 4 clocks after
the frame's first byte after the delimiter (3 clocks at 100 Mb/s), and raises `i_dg_frame_end` no more than
24 clocks after the last check-sequence byte of a gigabit frame. The constraints
(`syn/odc.sdc` for synthesis, `syn/odc_layout.sdc` for the layout) assume the following about the
surrounding logic.

| Item | Value |
|---|---|
| Clock period and uncertainty | 1,875 ps, 50 ps for setup and 20 ps for hold |
| Input delay, every input including `i_rst_n` | 400 ps maximum, 50 ps minimum |
| Output delay, every output | 400 ps maximum, 50 ps minimum |
| Reset | Timed into every register in the layout. Synthesis times it only to `o_pready`, `o_pslverr` and `o_irq`, because the reset net is unbuffered until placement |

Software uses `sw/odc_regs.h`, which gives every register offset, field, mask and reset value of the
specification.

## Using it

The specification is `doc/interface.rst`. It gives the ports, the register map, the timing of every
interface and the outcome wherever two requests meet. The design review table is `doc/design_review.rst`, and
`doc/verification.rst` describes the testbenches, the models, the proofs, the coverage and the mutants.

| Command | What it runs |
|---|---|
| `make ci` | The full check that CI runs: `lint`, `test`, `coverage`, `elab`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on all ten builds, waivers in `dv/lint/waivers.vlt` |
| `make test` | Every self-checking test in `dv/tests.list` on the simulator, the three-node line included |
| `make coverage` | Line and branch coverage of the RTL and the cover points in Verilator, over the subset given in `doc/verification.rst` |
| `make elab` | Structural checks of all ten builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs under `dv/formal` and the exhaustive check of the SYNC placement rule |
| `make mutants` | Every row of the mutant table `dv/mutants/mutants.tsv`, killed by its tests or proved equivalent |
| `make synth` | Synthesis of the default and minimal builds at the ASAP7 slow corner (not in CI) |
| `make pnr` | Synthesis, layout with the stock OpenROAD flow at the slow and fast corners and its checks for both builds, equivalence of both routed netlists, and the gate-level runs (not in CI) |
| `make gls` | Gate-level host tests and a frame test on both synthesized netlists, from unknown register values (not in CI) |

The test command is `make ci`, and `.ci/run` calls it. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

`make ci` on a clean clone with an empty HOME (8 cores, 47 minutes): lint clean on all ten builds, 379 of 379
test-list entries pass (`make test`, the three-node line at both speeds included), coverage as below
(`make coverage`), the structural checks pass on all ten builds (`make elab`), 21 of 21 proof tasks and the
exhaustive placement check pass (`make formal`), and all 55 rows of the mutant table pass, 52 killed by their
tests, 2 proved equivalent by eqy and 1 waived as equivalent (`make mutants`).

### Area and timing

Synthesis at the ASAP7 slow corner (RVT cells, 1.875 ns clock), measured with `make synth`. "Ideal" is the
synthesis report's worst slack with ideal clocks and wires by fan-out before repair, and "estimate" is the
tool's own slack with its estimate of the layout.

| Build | Cells | Registers | Target | Worst slack, ideal | Estimate |
|---|---|---|---|---|---|
| Default | 18,254 | 4,093 | 25,000 | +2.7 ps | met, 0 ps to spare |
| Minimal | 10,847 | 2,387 | 12,000 | +4.1 ps | met, 3 ps to spare |

The worst path of both builds runs from the registered request of the register path to the staged addend of
the time base. Release 1.0 reported -28.9 ps on the default build, on a path in the drift servo from its stage
select through the clamp compare to the integrator. The servo now compares the integrator and the output with
the clamp in comparators of their own, so the stage select no longer sits in front of the carry chain.

Layout of each build whole with the stock OpenROAD flow, measured with `make pnr`. WC is the slow corner and
BC the fast one. A build passes when every net is routed, the router reports no DRC violation, the
constraints have no gap and no setup or hold slack is negative at either corner. Cells after layout include
the hold buffers that timing repair adds. Both routed netlists are proved equal to their RTL, and the
gate-level tests (two host tests and `frame_main_path`) pass on both synthesized netlists from unknown
register values (`make gls`, part of `make pnr`).

| Build | Cells after layout | Setup WC / BC | Hold WC / BC | Utilization | Wire length | DRC, unrouted |
|---|---|---|---|---|---|---|
| Default | 20,405 (1,139 hold buffers) | +179.0 / +787.8 ps | +53.1 / +12.1 ps | 48.7% | 117,891 µm | 0, 0 |
| Minimal | 11,950 (592 hold buffers) | +149.8 / +828.8 ps | +47.7 / +10.6 ps | 48.4% | 58,374 µm | 0, 0 |

The clock uncertainty is 50 ps for setup and 20 ps for hold, because jitter does not enter a hold check
between two edges of one clock and the skew comes from the propagated clock after clock-tree synthesis. With
50 ps for both, release 1.0 needed 5,444 hold buffers in the default build and 3,356 in the minimal build.

Cells per unit, from the run of `make synth` that keeps each unit as a module of its own. The kept borders
stop optimization across them, so the units sum to more than the flat total. In the minimal build the
LATCH unit has no inputs.

| Unit | Default | Minimal | Guide (minimal core plus features) |
|---|---|---|---|
| Time base | 1,750 | 1,711 | 1,900 |
| Host interface (regs, irq) | 1,454 | 1,456 | 2,100 |
| Arithmetic sequencer (with its table) | 2,031 | 2,015 | 1,700 |
| Port receive latches (with gigabit ports in the default build) | 2,697 | 765 | 250, plus 1,800 for ports 1 to 3 |
| Time-datagram engine | 1,924 | 1,896 | 1,300 |
| SYNC generator | 3,961 | 1,626 | 1,200, plus 1,600 for SYNC1 and 300 for fine codes |
| Drift servo | 1,219 | 1,216 | 1,400 |
| Lock and holdover monitor | 1,692 | 1,774 | 650, plus 300 for holdover |
| LATCH unit | 2,092 | 10 | 2,500 for both inputs |

### Coverage

Line and branch coverage of the RTL in Verilator 5.052, measured with `make coverage` over 289 entries of the
test list (the subset and its reasons are in `doc/verification.rst`), with four exclusions, each with its
reason in `dv/coverage/exclusions.txt`. All 89 cover points of the test plan are hit, among them every SYNC
mode and the past-start rule, both LATCH modes on both edges of both inputs, every monitor state and
transition, the reference lost for 1,000 cycles and returning with a step, every `DG_STATUS` error, every
interrupt source, and every pair of port speeds on each downstream port with the gigabit status bits.

| Build | Lines | Branches |
|---|---|---|
| Default | 1,859 of 1,873 (99.3%) | 658 of 671 (98.1%) |
| Minimal | 1,581 of 1,668 (94.8%) | 506 of 539 (93.9%) |
| All builds and unit testbenches merged, target 90% | 1,867 of 1,873 (99.7%) | 667 of 671 (99.4%) |

### Three-node line

The line tests (`dv/line`, run by `make test`) connect three nodes in a line. Node 0 is the reference on an
oscillator at +100 ppm, and the followers run at -50 ppm and +35 ppm. Every oscillator wanders by a random
step of up to 0.002 ppm per frame cycle. The cables take 12.55 ns, 27.35 ns and 51.85 ns, and each
frame-processing unit forwards a frame after 300 ns to 330 ns. The master measures the delays from eight armed
frames, writes `DELAY` and `OFFSET` by datagram, and then sends one frame per cycle that reads the reference's
system time and writes it to both followers. The servo uses the starting gains and slew limits of the
specification. The error is a follower's system time minus the reference's at the same instant, sampled four
times per cycle. Each test also checks the four invariants of the requirements on every node and runs the loop
model (`dv/line/loop_model.py`) on its records, with the measurement bound of each difference's speed pair.

The gigabit tests run every link at 1 Gb/s. Bytes come 4 or 5 clocks apart, the converters have 30 codes a
clock and the gigabit latency, and each frame-processing unit forwards a frame in a tenth of its 100 Mb/s
time and raises the frame end 12 clocks after the last check-sequence byte. The master writes each forwarding
constant with its speed tag.

| Target | Required | Measured (follower 1, follower 2) | Test (`make test`) |
|---|---|---|---|
| Accuracy, 2,000 cycles of 31.25 µs after lock | 0.5 ns RMS, 1.5 ns peak | 0.142 and 0.113 ns RMS, 0.764 and 0.565 ns peak | `line_accuracy_def` |
| Accuracy, minimal build | 0.5 ns RMS, 1.5 ns peak | 0.153 and 0.135 ns RMS, 0.813 and 0.645 ns peak | `line_accuracy_min` |
| Lock time from 1 µs after the offset write | below 2 ns within 400 cycles | 262 and 313 cycles, seed 2: 322 and 276 | `line_lock_def`, `line_lock_def_s2` |
| SYNC0 period change at 125 µs, one update per period, 2,001 periods | slew term plus one fine step, 148.2 ps | 117.4 and 117.4 ps | `line_jitter_def` |
| SYNC0 period change at 125 µs with 31.25 µs frames, 499 periods | the specification's bound for four updates, 585.9 ps | 469.1 and 469.1 ps | `line_accuracy_def` |
| SYNC0 period change without fine codes, minimal build, 499 periods | the specification's bound, below the slew term plus two clocks, 4,246.7 ps | 1,875.7 and 1,875.6 ps | `line_accuracy_min` |
| Relock after 1,000 cycles without the reference, which returns with a 1 µs step | reported | 274 and 285 cycles | `line_holdover_def` |
| Accuracy at 1 Gb/s, 2,000 cycles of 31.25 µs after lock | 0.5 ns RMS, 1.5 ns peak | 0.128 and 0.106 ns RMS, 0.923 and 0.703 ns peak | `line_accuracy_gbe` |
| SYNC0 period change at 1 Gb/s, 125 µs with 31.25 µs frames, 499 periods | the specification's bound for four updates, 585.9 ps | 352.1 and 352.0 ps | `line_accuracy_gbe` |
| Lock time at 1 Gb/s from 1 µs after the offset write | below 2 ns within 400 cycles | 269 and 278 cycles | `line_lock_gbe` |
| 8-byte interframe gaps and a frame end 24 clocks after the last check-sequence byte, 1 Gb/s | no `DG_STATUS` SPACING, every difference applied | none set, all applied, the next start of frame at least 49 clocks after a frame end | `line_gap_gbe` |
| Port-0 link of the last follower drops from 1 Gb/s to 100 Mb/s while locked | differences dropped until `DELAY` is measured again, then applied | `SPEED_CHANGED` and its interrupt at both ends, 4 differences dropped with SPEED, largest error 0.88 ns, no error above 2 ns after the new `DELAY` | `line_speed_gbe` |

The minimal build has no loop differences, so in `line_accuracy_min` the master takes the cable delays from
its configuration. The requirements give no SYNC0 jitter target without fine codes, and the bound in that row
is the specification's.

## Known issues

- SYNC0 jitter: the target of the requirements (consecutive periods within the slew term plus one fine step)
  is met only when the slew term modulo one fine step (30 units of 2^-8 ns) is at most 13 units. Otherwise a
  period can change by one step more. The placement game in `make formal` shows that no rule which places
  each edge at the grid point below or above its ideal time meets the target for every slew term: it finds a
  defeating sequence of ideal edges at 21 units. The case of the requirements (a slew limit of 2,000 at
  125 µs, 7.95 units) is met and measured by `line_jitter_def`, and the specification lists the slew limits
  that meet the target.
- The SYNC proofs of one rise per cycle (`make formal`) load SYNC0 only while the channel is stopped, and the
  SYNC1 proofs assume that the shift and width change only at a load and that a base loaded during a pulse
  lands a guard interval after its fall. The refused configurations and the sequencer's bound give both, but
  no proof covers them at the level of the whole SYNC generator. The whole-cycle cover runs without fine codes,
  because with them it took over 6 minutes.
- Unit areas over their guides in the minimal build (`make synth`): the sequencer (2,015 against 1,700),
  the port latches (765 against 250, because the specification needs both the frame slot, which holds the
  frame's local time for a datagram arm later in the frame, and `RX0`, and the unit border of the register
  decode stops optimization), the datagram engine (1,896 against 1,300) and the monitor (1,774 against 950,
  most of it in its configuration registers). Both builds are within their totals.
- The worst slack with ideal clocks is small in both builds (+2.7 ps and +4.1 ps, `make synth`), on the path
  from the register path's request to the time base's staged addend. Any change of the source moves these
  figures by up to about 20 ps, because synthesis spends spare time on area until its own layout estimate
  just meets the clock. The layout has 179 ps and 150 ps of setup slack at WC (`make pnr`).
- The gate-level runs use functional cell models without timing, two host tests and one frame test
  (`make gls`). The other frame tests are not run on the netlists.
- `make coverage` builds the testbench without assertions, because Verilator 5.052 evaluates `$stable` inside
  a generate loop against another instance. The assertions run in every simulation of `make test`. The
  sequencer and SYNC unit testbenches do not run in Verilator (`doc/verification.rst`, section Coverage) and
  are left out of the coverage run.
  The merged run leaves six lines and four branches unhit (`doc/verification.rst`, section Coverage).
- A frame or port job reads the offset in force after its grant, so an `OFFSET` write in those clocks can give
  it a torn offset. Every such measurement is flagged INVALID, as the specification states, and the
  reference model checks the flag but not the values.
- The monitor's drop of a difference within `SERVO_SPACING` of the last, and of one that arrives with a step,
  cannot happen in the block, because the datagram engine delivers differences at least 44 clocks apart and
  drops one whose delivery clock has a step. Only `servo_monitor_unit` reaches them.
- The specification leaves open how a `DELAY` write in clocks E + 1 to E + 34 after a port-0 start of frame
  at edge E, or an `OFFSET` write in clocks E + 5 to E + 39, reaches that frame, because the frame job's
  grant does not show at the ports. The reference model stops a test that changes `DELAY` in that window,
  and it checks the values of a measurement with an `OFFSET` write in its window only when the measurement
  is not flagged INVALID.
- Two port-latch fixes for a broken start-of-frame spacing (an arm lost in the clock of a start of frame, and
  a start of frame in the clock of the last frame result while a port capture waits) are covered only by
  `port_latch_unit_spacing` and `frame_arm_abort_same_clock`. A datagram `OFFSET` commit cannot meet an update
  in progress within the spacing rules, so only host `OFFSET` writes test that case.
- The activating write holds the register path in clock a, so `sync_next_clocks` reads the activation load
  of `SYNC0_NEXT` and `SYNC1_NEXT` first in clock a + 3, not in clock a + 1. The set clock of the
  update-pending bit is seen the same way, three clocks after the UPDATE write. Its clear clocks are read
  exactly.
- No test reaches a late first SYNC1 target that stops SYNC0 while an update is pending. It needs the first
  SYNC1 check to take a later system time than the SYNC0 check, which happens only while a SYNC1 job of the
  previous activation is in flight, and the ports do not show when that check takes its time.
- In `line_jitter_def` the largest change of consecutive SYNC0 periods is 117.4 ps, 0.25 ps above the
  specification's bound of the slew term plus one fine step (117.2 ps) and within the target of 148.2 ps. The
  placement check and proofs assume a uniform fine grid, which a trimmed clock does not give exactly, and the
  test allows 1 ps for it.
- The eqy proof of M29 is run on the default build only. The smaller builds have the same or fewer instances
  of the logic involved. M66 is waived as equivalent, because the eqy setup that M42 used on the same line
  accepted a planted fault that is not equivalent, and a setup with one partition per net did not finish in
  15 minutes (`doc/verification.rst`, section Mutants).
- The SYNC channel still compares the sequencer's result selects as bare numbers, where the sequencer's
  package now names them.
- No test writes `FWDk` or `FWD_SPEED` between the grant of a port job and its last result. The grant-clock
  rule of the specification is built but not exercised directly.
- A node whose port k is slower than its port 0 stores a returning frame before it forwards it upstream, and
  that time lands in the upstream node's loop difference. The line's master takes it from its own model of
  the frame length, and no forwarding constant covers it.
- `make ci` took 47 minutes on 8 cores against the aim of half an hour. `test` (about 17 minutes) and
  `coverage` (20 minutes) each end with one long run on one core, `line_jitter_def` and `line_holdover_def`,
  and the targets run one after the other.
