# Otley-DC

Otley-DC is the distributed-clock unit of an EtherCAT slave controller for servo drives. It keeps a 64-bit
nanosecond system time with a 32-bit fraction on one 533.33 MHz clock, stamps start-of-frame events at
117 ps resolution, inserts its compensated time into passing datagrams, steers its rate to a reference with a
hardware PI servo, drives SYNC outputs with fine delay codes and timestamps LATCH input edges. Beside system time it keeps a
second PTP time domain that host software steers, with time pairs that relate the two clocks exactly. It is
written in SystemVerilog and targets ASAP7. This is release 1.3, and the `ID` register reports version 0x13.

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
  | LATCH unit |       |      | time base 64.32 (shared request stage) |
  +-----^---^--+       |      +-------------------+-----------+--------+
        |   |    +-----+--------+                 |           |
  i_latch[2]|    | SYNC         |<----------------+    +------v-------+
            |    | generator    |--> o_sync0/1 + fine  | PTP counter, |
            |    +------+-------+    codes             | time pair    |
            |           +--- SYNC0 rise -------------->|              |
            +------------------ PTP time --------------+--------------+
```

## Features

| Feature | State |
|---|---|
| Time base: 64-bit ns, 32-bit fraction, 1.875 ns tick with trim, split carry with lookahead, load, step and offset step | built |
| Port receive latches: four ports, phase codes, local receive times, hardware loop differences | built |
| Gigabit ports: every port at 100 Mb/s or 1 Gb/s with its own phase code, speed tags on the forwarding constants, speed-change status and interrupt, differences dropped while the delay belongs to the other speed | built |
| Cable redundancy: reversed ports with their own forwarding constants and speed tags, orientation by host or datagram, link status and interrupt, circulating-frame check, a stale delay that holds the servo off until the master measures again | built |
| Time-datagram engine: inserted compensated time, 4- and 8-byte reference writes, staged offset, delay and ring orientation | built |
| Arithmetic sequencer: one shared 40-bit adder, micro-programmed jobs, round robin, every job within 40 clocks | built |
| Drift servo: PI loop with shift gains from -16 to +15, saturation, anti-windup, clamp and slew limit | built |
| Lock and holdover monitor: free-run, acquire, track and holdover, missing-reference timer, alarms | built |
| SYNC generator: SYNC0 and SYNC1, fine codes, cyclic, single-shot and acknowledged modes | built |
| LATCH unit: two inputs, rising and falling 64-bit timestamps with phase codes, single-event and continuous modes | built |
| PTP time domain: a second 64.32 counter with its own saturating trim, load and step, time pairs of system and PTP time taken now or at a SYNC0 rise with one owner and a STALE flag, LATCH inputs that stamp either domain, and its own staging and snapshot for 64-bit accesses | built |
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
| `RING_EN` | 0 or 1 | 1 | 0 |
| `PTP_EN` | 0 or 1 | 1 | 0 |
| `FWD_DEFAULT` | 32-bit {ns[23:0], frac[7:0]} | 0 | 0 |
| `RFWD_DEFAULT` | 32-bit {ns[23:0], frac[7:0]} | 0 | 0 |

A removed feature keeps its ports, drives its outputs low and reads as zero, and the `ID` register tells
software which features are built (0xDC13_7F24 in the default build, 0xDC13_0001 in the minimal build).

Everything runs on `i_clk` at 533.33 MHz (1.875 ns), APB included. `i_rst_n` is synchronous and active low,
and it must come from a register on `i_clk`. The frame-processing unit, the PHY converters and the SYNC and
LATCH delay cells must deliver and take synchronous signals in the same clock domain. With gigabit ports the
frame-processing unit also says the speed of each start of frame on `i_sof_gbe`, delivers it 4 clocks after
the frame's first byte after the delimiter (3 clocks at 100 Mb/s), and raises `i_dg_frame_end` no more than
24 clocks after the last check-sequence byte of a gigabit frame. With cable redundancy it drives each port's
link state on `i_link`, gives the frame's circulating mark on `i_dg_frame_circ` with the frame end, marks a
frame that it loops at a closed port 0 as circulating, and reports such a frame on port 0 a fixed whole number
of clocks after its entry port's start of frame, with the same code and speed bit (the specification, section
Cable redundancy, subsection Looped port 0). The constraints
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

The specification (Otley-DC interface specification) gives the ports, the register map, the timing of every
interface and the outcome wherever two requests meet. Otley-DC design review keeps the review table, and
Otley-DC verification describes the testbenches, the models, the proofs, the coverage and the mutants. All
three are in `doc/`.

| Command | What it runs |
|---|---|
| `make ci` | The full check that CI runs: `lint`, `test`, `coverage`, `elab`, `formal` and `mutants` |
| `make lint` | Verilator `-Wall` and slang on all twelve builds, waivers in `dv/lint/waivers.vlt` |
| `make test` | Every self-checking test in `dv/tests.list` on the simulator, the three-node line included |
| `make coverage` | Line and branch coverage of the RTL and the cover points in Verilator, over the subset given in Otley-DC verification (section Coverage, subsection Subset) |
| `make elab` | Structural checks of all twelve builds: no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs under `dv/formal` and the exhaustive check of the SYNC placement rule |
| `make mutants` | Every row of the mutant table `dv/mutants/mutants.tsv`, killed by its tests or proved equivalent |
| `make synth` | Synthesis of the default and minimal builds at the ASAP7 slow corner (not in CI). `make synth-NAME` synthesizes one build, for example `make synth-no_ptp` |
| `make pnr` | Synthesis, layout with the stock OpenROAD flow at the slow and fast corners and its checks for both builds, equivalence of both routed netlists, and the gate-level runs (not in CI) |
| `make gls` | Gate-level host tests and a frame test on both synthesized netlists, from unknown register values (not in CI) |

The test command is `make ci`, and `.ci/run` calls it. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

`make ci` runs its targets side by side in one budget of job slots, one for each core the run may use, and
pins every check to the core of its slot (Otley-DC verification, section Running the checks). Each figure
below is a `.ci/run` on a clean clone with an empty HOME on an 8-core machine, restricted to some of its cores
with `taskset` while another run used the other cores. Processor time is the user and system time of all
processes of the run, as `time` counts it.

| Cores | Tree | Wall time | Processor time | Result |
|---|---|---|---|---|
| 6 | commit 637924c (after which only documents changed) | 30 minutes (1,804 s) | 8,197 s | every target passed: 554 of 554 tests, 40 of 40 coverage entries, 28 proof tasks with the SYNC placement check, 76 of 76 mutant rows (69 killed, 7 proved equivalent, none waived), lint and the structural checks |
| 2 | commit 637924c, started with the six-core run on the other six cores | 77 minutes (4,604 s) | 8,325 s | the same as the six-core run |

Both runs were made on a machine that ran the simulations at about the speed of the one on which release
1.2 was measured (`line_jitter_def` took 1,224 s and 1,403 s, against 1,112 s and 1,551 s there), so the
figures of one machine do not carry over to another. On the machine of release 1.2 a six-core run of its tree
took 67 minutes and 13,361 s of processor time, and a two-core run of a tree with the fixes of release 1.2
took 81 minutes.

### Area and timing

Synthesis at the ASAP7 slow corner (RVT cells, 1.875 ns clock), measured with `make synth` on commit 62299c7.
"Ideal" is the synthesis report's worst slack with ideal clocks and wires by fan-out before repair, and
"estimate" is the tool's own slack with its estimate of the layout. Synthesis aims at 98% of the clock period
(`tools/README.rst`), so 37.5 ps of every path is kept in reserve instead of traded for area.

| Build | Cells | Registers | Target | Worst slack, ideal | Estimate |
|---|---|---|---|---|---|
| Default | 22,209 | 4,959 | 25,000 | +26.8 ps | met, 42 ps to spare |
| Minimal | 11,062 | 2,406 | 12,000 | +28.2 ps | met, 38 ps to spare |

On commit 478777b, where it was added, the PTP time domain took 2,460 cells of the default build against its
allowance of 2,600: the default build had 19,615 cells in `make synth` on the tree before the addition, and
the `no_ptp` build of that commit had 19,558 (`make synth-no_ptp`). Most of it is the second counter (1,274 cells), the pair (494), the PTP registers (351), the
second staging and snapshot of the host interface and the LATCH domain multiplexers. The two counters share
the time base's request staging.

The worst path of the default build, with ideal clocks and in the layout estimate, runs in the PTP counter
from its fraction into the landing upper word, and the next in the estimate runs in the SYNC generator from
the pulse width register to the falling compare value of SYNC1. The worst path
of the minimal build runs from the registered request of the register path into the staged carry of the
time base. A LOAD of the time base stages its value past the addend adder, so no address decode sits in
front of the carry chain, and the PTP block is told apart by one address bit behind the adder in the same
way. The monitor picks the servo command's shift counts a clock ahead, so the state and the kind of command
no longer select in front of the servo's shifter. The sequencer's reversed loop difference inverts the sum
after the adder, with a select from registers.

Layout of each build whole with the stock OpenROAD flow, measured with `make pnr` on the same commit. WC is
the slow corner and BC the fast one. A build passes when every net is routed, the router reports no DRC
violation, the constraints have no gap and no setup or hold slack is negative at either corner. Cells after
layout include the hold buffers that timing repair adds, the tap cells and the port buffers. Both routed
netlists are proved equal to their RTL.

| Build | Cells after layout | Setup WC / BC | Hold WC / BC | Utilization | Wire length | DRC, unrouted |
|---|---|---|---|---|---|---|
| Default | 24,892 (1,271 hold buffers) | +202.2 / +773.5 ps | +47.3 / +10.0 ps | 48.6% | 147,510 µm | 0, 0 |
| Minimal | 12,141 (568 hold buffers) | +189.7 / +841.2 ps | +52.4 / +12.2 ps | 48.2% | 59,460 µm | 0, 0 |

The worst setup path of the default layout at WC runs in the PTP counter from its fraction into the landing
upper word (+202.2 ps), with the same path of the time base's counter next (+217.0 ps).

The gate-level runs (`make gls`, part of `make pnr`) start both synthesized netlists from unknown register
values. On commit 62299c7 `host_reset_values`, `host_random_dg` and `frame_main_path` pass on both
netlists, with no control output unknown after reset.

The clock uncertainty is 50 ps for setup and 20 ps for hold, because jitter does not enter a hold check
between two edges of one clock and the skew comes from the propagated clock after clock-tree synthesis. With
50 ps for both, release 1.0 needed 5,444 hold buffers in the default build and 3,356 in the minimal build.

Cells per unit, from the run of `make synth` that keeps each unit as a module of its own. The kept borders
stop optimization across them, so the units sum to more than the flat total. In the minimal build the
LATCH unit has no inputs and the PTP unit only its register decode.

| Unit | Default | Minimal | Guide (minimal core plus features) |
|---|---|---|---|
| Time base (with its counter and the shared request staging) | 1,892 | 1,809 | 1,900 |
| Host interface (regs, irq) | 1,815 | 1,482 | 2,100 |
| Arithmetic sequencer (with its table) | 2,128 | 1,995 | 1,700 |
| Port receive latches (with gigabit ports and cable redundancy in the default build) | 3,897 | 920 | 250, plus 1,800 for ports 1 to 3 |
| Time-datagram engine | 2,148 | 1,962 | 1,300 |
| SYNC generator | 4,117 | 1,645 | 1,200, plus 1,600 for SYNC1 and 300 for fine codes |
| Drift servo | 1,225 | 1,225 | 1,400 |
| Lock and holdover monitor | 1,849 | 1,827 | 650, plus 300 for holdover |
| LATCH unit | 2,269 | 8 | 2,500 for both inputs |
| PTP time domain (registers, pair, second counter) | 2,122 | 7 | 2,600 for the whole addition |

### Coverage

Line and branch coverage of the RTL in Verilator 5.052, measured with `make coverage` within `make ci` (six
job slots) on commit 637924c. The run takes the 40 entries of `dv/coverage/subset.list`, which
`dv/coverage/select_subset.py` picked on commit 7edee50 from a run of all 400 passing candidate entries
because together they hit every line, branch and cover point bin that the candidates hit, and they still hit
every one of the merged data (the rule and the candidates are in Otley-DC verification, section Coverage). There are four exclusions, each with its reason
in `dv/coverage/exclusions.txt`. All 158 cover points of the test plan are hit, among them every SYNC mode
and the past-start rule, both LATCH modes on both edges of both inputs, every monitor state and transition,
the reference lost for 1,000 cycles and returning with a step (`servo_holdover_long_def`), every `DG_STATUS`
error, every interrupt source, every pair of port speeds on each downstream port with the gigabit status
bits, every bin of the cable redundancy group (`cg_ring`), and every field, pair mode, trigger, owner,
STALE cause and LATCH domain of the PTP time domain (`cg_ptp`, `cg_ptp_latch`). The figures of one build
are lower than the merged ones, because the subset leaves out an entry of one build whose points an entry
of another build hits.

| Build | Lines | Branches |
|---|---|---|
| Default | 2,039 of 2,048 (99.6%) | 774 of 785 (98.6%) |
| Minimal | 1,308 of 1,625 (80.5%) | 412 of 525 (78.5%) |
| All builds and unit testbenches merged, target 90% | 2,048 of 2,048 (100.0%) | 785 of 785 (100.0%) |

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

The ring tests cable the last follower's free port back to the master's second port (38.45 ns), and the
master sends every frame out of both ports. It measures with its second port down before the run. Once both
followers track, one cable breaks: the cable between the reference and the first follower in
`line_ring_break_def`, and the cable between the master's first port and the reference in
`line_ring_master_def`. The master follows the procedures of the specification (section Cable redundancy,
subsection Measuring and the reference time in a ring) for the break and, after the broken period, for the
heal, and each period after its new `DELAY` writes runs 2,000 cycles. A node whose port 0 has lost its link
reports a looped frame on port 0 32 clocks after port 1. Each run prints its figures on lines that begin with
`RING_RESULT`.

In `line_accuracy_def` the second follower also runs a PTP stack in its host model. A reference clock at
+150 ppm against that node's oscillator sends one pulse per 31.25 µs of its own time to LATCH input 0, which
`PTP_CTRL` puts in the PTP domain, through a converter model with fine codes. The stack loads PTP time once,
estimates the rate from the first eight stamps, writes one trim and one `PTP_STEP`, and then writes
`PTP_TRIM` from a PI loop after every pulse, while the hardware servo keeps system time locked as before. It
counts as locked after 50 pulses in a row within 2 ns. It also arms a `SYNC0` pair after every SYNC0 edge.
A bit-exact model of the node's PTP counter, which follows only the stack's own writes, checks every stamp,
pair, `PTP_TIME` read and trim read, and gives the PTP time at every clock edge against the reference
clock's true time.

The gigabit tests run every link at 1 Gb/s. Bytes come 4 or 5 clocks apart, the converters have 30 codes a
clock and the gigabit latency, and each frame-processing unit forwards a frame in a tenth of its 100 Mb/s
time and raises the frame end 12 clocks after the last check-sequence byte. The master writes each forwarding
constant with its speed tag.

| Target | Required | Measured (follower 1, follower 2) | Test (`make test`) |
|---|---|---|---|
| Accuracy, 2,000 cycles of 31.25 µs after lock | 0.5 ns RMS, 1.5 ns peak | 0.142 and 0.113 ns RMS, 0.764 and 0.565 ns peak | `line_accuracy_def` |
| PTP time of follower 2 against the +150 ppm reference clock, LATCH stamps after the stack's lock (pulse 58) | 0.5 ns RMS, 1.5 ns peak over at least 1,500 pulses | 0.049 ns RMS, 0.074 ns peak over 2,061 pulses; at 8,244 clock edges by the counter model 0.019 ns RMS, 0.049 ns peak | `line_accuracy_def` |
| `SYNC0` pairs, stamps and reads of follower 2's PTP domain along the same run | equal to the model | 525 pairs and 2,120 stamps, every one equal, `PAIR_SYS` 0 to 3.75 ns above its target | `line_accuracy_def` |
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
| Ring, cable between the reference and the first follower broken, 2,000 cycles after the new `DELAY` | 0.5 ns RMS, 1.5 ns peak | 0.083 and 0.095 ns RMS, 0.305 and 0.301 ns peak | `line_ring_break_def` |
| The same ring healed, 2,000 cycles after the new `DELAY` | 0.5 ns RMS, 1.5 ns peak | 0.103 and 0.104 ns RMS, 0.279 and 0.339 ns peak | `line_ring_break_def` |
| The same run from the first lock on, through the break and the heal | no error of 2 ns or more | largest error 0.81 and 0.57 ns; dropped with CIRC 4 and 4, with OLD_DELAY 4 and 0, with SPEED 0; no holdover entry | `line_ring_break_def` |
| Ring, cable between the master's first port and the reference broken, 2,000 cycles after the new `DELAY` | 0.5 ns RMS, 1.5 ns peak | 0.100 and 0.114 ns RMS, 0.255 and 0.316 ns peak | `line_ring_master_def` |
| The same ring healed, 2,000 cycles after the new `DELAY` | 0.5 ns RMS, 1.5 ns peak | 0.106 and 0.096 ns RMS, 0.337 and 0.300 ns peak | `line_ring_master_def` |
| The same run from the first lock on, through the break and the heal | no error of 2 ns or more | largest error 0.81 and 0.57 ns; dropped with CIRC 4 and 4, with OLD_DELAY 0 and 0, with SPEED 0; no holdover entry | `line_ring_master_def` |

The minimal build has no loop differences, so in `line_accuracy_min` the master takes the cable delays from
its configuration. The requirements give no SYNC0 jitter target without fine codes, and the bound in that row
is the specification's.

## Known issues

- The reference model decides a host clear of `RX_STATUS`, `DG_STATUS` or `IRQ_STATUS` by the clock in which the
  specification sets each sticky bit, so a clear before that clock leaves the bit set. Where that clock follows
  a port conversion (DONE, INVALID, TAG_MISMATCH and `IRQ_RX_DONE`, which depend on the sequencer's schedule),
  the model knows it only within the job margin, and it keeps OVERRUN within that margin too. A clear inside the
  margin leaves the bit to the next settled host read, which the model takes as it finds it. Of the listed runs
  only `ring_random`, which clears at random clocks, does this by chance, at most four times a run.
  `frame_status_clear_*` clears BAD_FRAME, CODE_RANGE, SPEED_CHANGED, DONE and the interrupt bits of
  `IRQ_DG_ERR`, `IRQ_TIME_DIFF`, `IRQ_SPEED` and `IRQ_RX_DONE` one clock before, in and after the clock in which
  the specification sets them, and TAG_MISMATCH around its result with the sequencer idle, and checks each bit
  against the specification as well as the model.
- A pair arm byte of a new frame staged while commits of the previous frame end still wait is run at the top
  level only by `ptp_arm_spacing` (default, minimal and `no_ptp` builds, seed 1), which passes. Its frames
  open one clock after the previous good end and carry no reference write, and the host model sets SPACING
  only for an early byte, an early good frame end and an early start of frame. It does not model a start of
  frame during the previous frame job or the SPACING drops of a time difference, so no PTP test drives them.
- The PTP stack owns the PTP block, and `PTP_CTRL` holds every bit of it that the stack sets and keeps (the
  LATCH domains and `PAIR_DG`). Outside the block it still writes bits that act only when written as one: the
  arm bits of its LATCH inputs (byte 1 of `LATCH_CTRL`, written alone) and NEW, OVERRUN and its `IRQ_STATUS`
  bits. The edge mode of its LATCH inputs and the enable of `IRQ_PAIR` sit in registers of the DC driver, so
  the DC driver sets them for it (Otley-DC interface specification, section PTP time domain, subsection Two
  software stacks). Moving them into `PTP_CTRL` would change the RTL and was not done.
- In `line_accuracy_def` the PTP stack checks a stamp's STEPPED bit only where the landing clock cannot
  change it, and its one PTP step lands about a microsecond after a pulse, so every stamp there expects
  STEPPED clear. The top-level tests (`ptp_latch_*`) cover a step between an edge and its conversion.
- The random host test with datagrams (`host_random_dg_*`) sends frames with PTP accesses only in every other
  window between its resets, and makes no host arm of `RX_ARM` in those windows, because such a frame's start
  of frame would complete a waiting measurement with receive times that the host model does not hold. The
  run has twice the accesses of release 1.2 (6,000), so the windows without PTP frames keep the accesses of
  the earlier run.
- SYNC0 jitter: the target of the requirements (consecutive periods within the slew term plus one fine step)
  is met only when the slew term modulo one fine step (30 units of 2^-8 ns) is at most 13 units. Otherwise a
  period can change by one step more. The placement game in `make formal` shows that no rule which places
  each edge at the grid point below or above its ideal time meets the target for every slew term: it finds a
  defeating sequence of ideal edges at 21 units. The case of the requirements (a slew limit of 2,000 at
  125 µs, 7.95 units) is met and measured by `line_jitter_def`, and the specification lists the slew limits
  that meet the target.
- The SYNC channel proofs (`make formal`) take an activation in every mode while a pulse of the earlier
  activation is high, armed to fall or placed and not yet at the output, and the `drive` proof shows that
  `odc_sync` drives its channels as the channel proofs assume. The rest of `odc_sync` (the divider, the choice
  of SYNC1 bases, updates, the status bits and the interrupts) is checked by simulation only. The SYNC1 proofs
  also assume that the shift and width do not change from a load until its target passes its first check, and
  that a base loaded during a pulse lands a guard interval after its fall. The refused configurations and the
  sequencer's bound give both, and `a_config_held_to_advance` checks the first in every simulation, but no
  proof carries the arithmetic of the configuration check (Otley-DC verification, section Proofs, subsection
  What the SYNC proofs leave out). The whole-cycle cover runs without fine codes, because with them it took
  over 6 minutes.
- No test writes `SYNC_CTRL` with ACT0 clear after a step and before the SYNC0 check of that step has ended,
  while the SYNC1 check that the step requested is still in flight. The specification ignores the result of
  a check after a deactivation (section SYNC generator, Requests that meet), and a reading of the SYNC model
  suggests that it would still set LATE1 there. The case was not run.
- Unit areas over their guides in the minimal build (`make synth`): the sequencer (1,995 against 1,700),
  the port latches (920 against 250, because the specification needs both the frame slot, which holds the
  frame's local time for a datagram arm later in the frame, and `RX0`, and the unit border of the register
  decode stops optimization), the datagram engine (1,962 against 1,300), the SYNC generator (1,645 against
  1,200) and the monitor (1,827 against 950, most of it in its configuration registers). In the default build
  the same units are over theirs, the SYNC generator with 4,117 against 3,100. Both builds are within their
  totals. In the default build the
  time pair takes 494 cells against its guide of 320 within the PTP allowance (144
  capture flops with enables and a 14-flop delay line), and the PTP domain as a whole stays within its 2,600.
- The margin of the worst slack with ideal clocks (+26.8 ps and +28.2 ps, `make synth`) comes from the
  synthesis reserve of 2% of the clock period. Synthesis trades any spare time for area until its own layout
  estimate just meets the clock, so without the reserve the worst slack lands within a few picoseconds of
  zero, and any change of the source moves these figures by tens of picoseconds (the last
  fixes of release 1.2 took the default build from +60.1 ps to +20.3 ps and the minimal build from +30.2 ps
  to +57.5 ps). On a tree of release 1.2 the reserve cost 299 cells in the default build and 8 in the
  minimal build. The layout has 202 ps and 190 ps of setup slack at WC (`make pnr`).
- The gate-level runs use functional cell models without timing, two host tests and one frame test
  (`make gls`). The other frame tests are not run on the netlists.
- After layout the minimal build has 12,141 cells (`make pnr`), hold buffers, tap cells and port buffers
  included, which is above the 12,000 of the area target, and the default build has 24,892, within 108 cells
  of 25,000. The target counts synthesized cells (`make synth`, 11,062 and 22,209).
- `make coverage` builds the testbench without assertions, because in Verilator they add about three
  quarters to a run. The assertions run in every entry of `make test`.
- Handshakes, invariants and the properties that a proof also covers are concurrent assertions, and they take
  most of the assertions' share of each simulation (Otley-DC verification, sections Assertions and Running
  the checks). The checks of an event's outcome are clocked immediate assertions. In the sequencer unit
  testbench, which drives reset at the rising edge, the immediate checks of the sequencer start and stop one
  clock later around reset than their concurrent forms did. `a_opnd_held`, a handshake check, stays an
  immediate check at the clock edge of a running job, because its concurrent form took about a quarter of a
  line run.
- A frame or port job reads the offset in force after its grant, so an `OFFSET` write in those clocks can give
  it a torn offset. Every such measurement is flagged INVALID, as the specification states, and the
  reference model checks the flag but not the values.
- The monitor's drop of a difference within `SERVO_SPACING` of the last, and of one that arrives with a step,
  cannot happen in the block, because the datagram engine delivers differences at least 44 clocks apart and
  drops one whose delivery clock has a step. Only `servo_monitor_unit` reaches them.
- The specification leaves open how an `OFFSET` write in clocks E + 5 to E + 39 after a port-0 start of frame
  at edge E reaches that frame, because the frame job's grant does not show at the ports and the job reads
  the offset in two halves. The reference model checks the values of a measurement with an `OFFSET` write in
  its window only when the measurement is not flagged INVALID.
- Two port-latch fixes for a broken start-of-frame spacing (an arm lost in the clock of a start of frame, and
  a start of frame in the clock of the last frame result while a port capture waits) are covered only by
  `port_latch_unit_spacing` and `frame_arm_abort_same_clock`. A datagram `OFFSET` commit cannot meet an update
  in progress within the spacing rules, so only host `OFFSET` writes test that case.
- The activating write holds the register path in clock a, so `sync_next_clocks` reads the activation load
  of `SYNC0_NEXT` and `SYNC1_NEXT` first in clock a + 3, not in clock a + 1. The set clock of the
  update-pending bit is seen the same way, three clocks after the UPDATE write. Its clear clocks are read
  exactly.
- A late first SYNC1 target that stops SYNC0 while an update is pending is reached only by the SYNC unit
  testbench (`sync_unit_late_first_sync1`, with and without fine codes), whose stand-in sequencer holds a
  SYNC1 job of the previous activation so that the first SYNC1 check takes a later time than the SYNC0 check.
  No top-level test reaches it, because the ports do not show when that check takes its time.
- In `line_jitter_def` the largest change of consecutive SYNC0 periods is 117.4 ps, 0.25 ps above the
  specification's bound of the slew term plus one fine step (117.2 ps) and within the target of 148.2 ps. The
  placement check and proofs assume a uniform fine grid, which a trimmed clock does not give exactly, and the
  test allows 1 ps for it.
- The eqy proof of M29, the LATCH-unit part of the proof of M66 and the proof of M73 are run on the default
  build only, and the proof of M86 on the port slot of the `no_ring` build only. The smaller builds have the
  same or fewer instances of the logic involved, M73's line exists only with `RING_EN`, and `no_ring` is the
  only shipped build with slots and without it (Otley-DC verification, section Mutants).
- `ring_grant` writes `FWDk`, `RFWDk` and `FWD_SPEED` (tags of both speeds) between a port job's grant and
  its last result. The reference model predicts the grant from the request rule of the specification only
  while the sequencer is otherwise idle, and checks it against the completion clock, so the test keeps other
  jobs away from those clocks.
- The reference model stops a top-level test in which a reversed start of frame may meet a slot that still
  waits for its grant, so the OVERRUN case of a busy reversed slot is checked only by the port latch unit
  testbench (`port_latch_unit_ring_s4`, `port_latch_unit_random_ring`). `ring_random` puts no reversed start
  of frame in the first frame after a `RING` write.
- The ring line tests break and heal cables at 100 Mb/s only. A ring at 1 Gb/s, and a reversed port that
  changes speed in the line, are covered only by the top-level tests (`ring_speed_def`).
- A node whose port k is slower than its port 0 stores a returning frame before it forwards it upstream, and
  that time lands in the upstream node's loop difference. The line's master takes it from its own model of
  the frame length, and no forwarding constant covers it.
- `make ci` on two cores took 77 minutes on commit 637924c, within the 80 minutes of the aim by 3 minutes
  (see Measured results), on a machine about as fast as the one on which release 1.2 was measured. A slower
  two-core machine would miss the aim. Every test, proof task, mutant row and lint and structural check
  stays, and the line runs take more than half of the processor time (4,620 s of one core each in the
  six-core run).
- `line_jitter_def` is the longest run of `make ci`: 1,224 s in the six-core run and 1,403 s in the two-core
  run. The wall-clock time-out of a test entry was raised from 1,800 s to 3,600 s for it, and the cycle watchdogs of the testbenches stop a run that hangs in simulated
  time.
- Joining line runs that share a setup was tried and not taken. Lock, accuracy and ref_rw in one run, and
  the same at 1 Gb/s, saved about 3% of the simulated cycles, because the setup takes about 8 cycles and a
  later phase still settles for 50. Both ring runs in one run would take about 2,500 s on one core.
