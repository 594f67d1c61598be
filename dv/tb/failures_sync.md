# SYNC failures and open points

Disagreements between the RTL and the SYNC reference model, found by the
top-level SYNC tests and decided from the Otley-DC interface specification,
section SYNC generator. Run a test from the repository root with the simulator,
`-f dv/tb/files.f --top tb_top --seed N +TEST=<name>`, and add the minimal
build parameters where a case says so.

## S-1 SYNC0_NEXT and SYNC1_NEXT keep their value through reset

- Stimulus: SYNC0 and SYNC1 run in cyclic mode (cycle 4,000 ns, width 2,000 ns,
  shift 700 ns, N = 2). Reset is asserted 800 ns into a SYNC0 pulse for five
  clocks. After reset `SYNC0_NEXT` and `SYNC1_NEXT` are read with a
  low-then-high pair.
- Expected: 0 for both, the reset value in the register table of section SYNC
  generator.
- Seen: both registers still hold the targets computed before the reset, equal
  to the model's values just before it (seed 1: `SYNC0_NEXT` =
  0x1269_EBC4_FFFF_9992, `SYNC1_NEXT` = 0x1269_EBC4_FFFF_9C4E). Default and
  minimal builds (minimal reads `SYNC1_NEXT` as zero, as it must).
- Test: `sync_reset`, every seed. The host tests report the same registers
  from a random start state.
- Status: resolved. `sync_reset` passes on both builds on the current tree.

Everything else that `sync_reset` checks passes: both outputs drop in the first
reset clock, no edge follows the reset, the other SYNC registers return to
their reset values, and a write and an activation whose setup phase is the
first clock after reset take effect.

## S-2 SYNC1 shifts up to 42 ns short of the limit are refused

- Stimulus: default build, cyclic mode, SYNC1 on with N = 1, `SYNC_CTRL`
  written with ACT0 and ACT1, for cycle and width pairs (5,000, 100),
  (2,485, 236) and (40,000, 8) and shifts from 40 ns below to 2 ns above
  cycle - width - 256.
- Expected: the activation is accepted whenever the cycle is at least
  width + shift + 256 ns, as the draft of section SYNC generator, Refused
  configurations, read when the model was written.
- Seen: CFG_ERR is set, and neither output runs, whenever the cycle is below
  width + shift + 298 ns (for example cycle 5,000, width 100, shift 4,604 is
  refused and shift 4,602 accepted).
- Status: resolved by the specification. Section Refused configurations now
  refuses a SYNC1 configuration in cyclic or acknowledged mode whose cycle is
  below w + shift + 352 ns, and the model follows it. `sync_refuse_sweep` now
  sweeps each pair from 40 ns below to 60 ns above cycle - width - 352 and
  finds CFG_ERR set exactly where the model sets it (30 of 51 shifts refused
  per pair, including every shift that the RTL accepted before). `sync_refuse`
  checks both sides of the margin in cyclic and acknowledged mode and the
  earlier accepted shift of 4,602 ns.

## S-3 SYNC0_WIDTH keeps 24 bits when the testbench runs in Verilator

- Stimulus: default build, `sync_cyclic` seed 1, final part. `SYNC0_WIDTH` is
  written with 0xFFFC_0010 and read back, then SYNC0 is activated in cyclic
  mode with a cycle of 1,000 ns.
- Expected: the read returns 0x10, because the field is [17:0]
  (section SYNC generator, Registers), and SYNC0 runs with 16 ns pulses.
- Seen with the simulator: as expected, on both builds.
- Seen with Verilator 5.052 (`--binary --timing --assert`, same RTL and
  testbench): the read returns 0x00FC_0010, so bits 23 to 0 are kept. The
  activation is then refused with CFG_ERR (the cycle is below the stored
  width plus 256 ns) and no pulse follows, 17 failed checks in all.
- The two runs differ on the same source, so one of the tools reads a
  construct on the width register's path differently. The RTL has not been
  opened here. Every other SYNC test passes in Verilator with seed 1 on the
  default build.
- Test: `sync_cyclic`, every seed, in Verilator only.
- Status: fixed in the RTL. The top byte of the width field was written with
  an 8-bit part-select reaching past the 18-bit register, which the two tools
  treated differently. It is now written with the field's own width. The
  Verilator build of the testbench then passes `sync_cyclic` with seed 1
  (447 passed, 0 failed).

## S-4 A step that makes both targets late sets LATE0 alone

- Rule: section SYNC generator, Steps, now says that each output's check of
  its pending target after a step sets that output's own bit when the target
  is late, even when the other output's late check has already stopped it. A
  step that passes both pending targets sets LATE0 and LATE1.
- Stimulus: default build, SYNC0 and SYNC1 cyclic (cycle 15,000 ns, width
  2,000 ns, shift 4,000 ns, N = 1), activated 6,000 to 6,500 ns ahead, then a
  step of +12,000 ns landing 5,000 ns before the first SYNC0 target (pending
  SYNC0 target 4,999 ns and SYNC1 target 8,999 ns ahead, both passed).
- Expected: SYNC_STATUS 0xC00 (LATE0 and LATE1), both outputs stopped.
- Seen: 0x400. The RTL sets LATE1 only when the SYNC1 check result comes
  before the SYNC0 one (`sync_steps`, step of +20,000 ns, sets it).
- Tests: `sync_step_matrix` seed 1 (11 cases), `sync_step_restart` seed 1,
  `sync_steps_random` seeds 1 and 2, all on the default build. The minimal
  build has no SYNC1 and passes.
- Status: resolved in the RTL. Every top-level SYNC test of the list passes
  on the current tree.

## S-5 An update to a cycle shorter than the active pulse is accepted

- Rule: section SYNC generator, Update, now says that the pulses at the target
  where an update applies keep the active width and shift, so the update is
  refused with CFG_ERR when the new cycle is below the active width plus
  256 ns, or with SYNC1 on below the active width plus the active shift plus
  352 ns.
- Stimulus: SYNC0 cyclic with cycle 10,000 ns and width 5,000 ns. After the
  first edge the shadows get cycle 3,000 ns and width 100 ns, then UPDATE. In
  a second run SYNC0 and SYNC1 run with cycle 10,000 ns, width 2,000 ns and
  shift 4,000 ns, and the shadows get cycle 4,000, width 100 and shift 100.
- Expected: CFG_ERR set at the next SYNC0 target, the old settings stay and
  the edges keep their 10,000 ns period.
- Seen: the update is applied, the rise of the next target comes one clock
  after the late fall of the long pulse, and SYNC_STATUS reads 0x001.
- Test: `sync_update_short`, default and minimal builds, seed 1.
- Status: resolved in the RTL. `sync_update_short` passes on both builds.

## S-6 A single-shot reactivation loses the SYNC1 pulse of its new target

- Rule: section SYNC generator, subsection SYNC1. While SYNC0 is off, a write
  of `SYNC_CTRL` stops a single-shot SYNC1 that still runs, and an activation
  with ACT1 in that write starts SYNC1 again at the start plus the new shift,
  with its placement errors cleared.
- Stimulus: default build, time from reset. `SYNC0_START` = 2,000,
  `SYNC0_WIDTH` = 5,000, `SYNC1_SHIFT` = 2,500, `SYNC0_CYCLE` = 200,000, then
  `SYNC_CTRL` = 0x7. At 7,500 ns, while SYNC1 is high, `SYNC0_START` = 8,505,
  `SYNC1_SHIFT` = 3,000, `SYNC0_WIDTH` = 100, `SYNC0_CYCLE` = 4,000, then
  `SYNC_CTRL` = 0x7 again.
- Expected: SYNC1 falls at the end of the write's register-path clock with
  code 0, rises once within one fine step of 11,505 ns and falls 100 ns later.
  At 15,005 ns `SYNC_CTRL` reads 0x4, `SYNC_STATUS` 0x0 and `SYNC1_NEXT`
  11,505.
- Seen: SYNC1 stays high until its old fall at 9,498 ns and never rises
  again. `SYNC_CTRL` reads 0x6 and `SYNC_STATUS` 0x2 for the rest of the run.
  A write 100 ns before the old fall, and one whose new target lies inside the
  old pulse, fail the same way. A write while SYNC1 still waits for its old
  target passes. Same on the build without fine codes.
- Test: `sync1_single_again`, default and no_fine builds. The activation
  behind a single-shot SYNC1 in `sync_open_points` also fails, with codes one
  step off because the errors were kept.
- Status: resolved in the RTL. `sync1_single_again` and `sync_open_points`
  pass on both builds.

## S-7 A first SYNC1 target inside the old pulse rises after the old fall

- Rule: as S-6, section SYNC generator, Requests that meet. The rise lies
  within one fine step of the new target even where the old pulse would
  still be high.
- Stimulus: default build, time from reset. `SYNC0_START` = 2,005,
  `SYNC0_WIDTH` = 100,000, `SYNC1_SHIFT` = 3,000, `SYNC0_CYCLE` = 200,000,
  then `SYNC_CTRL` = 0x7. At 102,200 ns `SYNC0_START` = 103,266,
  `SYNC1_SHIFT` = 0, `SYNC0_WIDTH` = 200, `SYNC0_CYCLE` = 3,000, then
  `SYNC_CTRL` = 0x3.
- Expected: SYNC1 falls at the end of the write's clock with code 0, then
  rises at 103,266 ns and every 3,000 ns after it, each within one fine step.
- Seen: SYNC1 falls at its old target of 105,005 ns, rises two clocks later
  and falls one clock later, 1.7 us after its target. The later pulses
  come on time. With a shift of 500 ns and N = 2 the same happens, and in
  acknowledged mode the late rise also sets OVERRUN1 (`SYNC_STATUS` 0x2003).
  Same on the build without fine codes.
- Test: `sync1_restart_in_pulse`, default and no_fine builds.
- Status: resolved in the RTL. `sync1_restart_in_pulse` passes on both
  builds.

## S-8 A write with ACT0 clear leaves a single-shot SYNC1 running

- Rule: section SYNC generator, Activation. A write with ACT0 clear
  deactivates both outputs, and while SYNC0 is off every write of
  `SYNC_CTRL` deactivates a single-shot SYNC1 that still runs.
- Stimulus: default build. `SYNC0_START` = now + 2,000, `SYNC0_WIDTH` = 3,000,
  `SYNC1_SHIFT` = 6,000, `SYNC0_CYCLE` = 100,000, then `SYNC_CTRL` = 0x7. At
  start + 3,400 ns (SYNC1 waits) or start + 7,500 ns (SYNC1 high)
  `SYNC_CTRL` is written with 0x2, 0x6, 0xA, 0xE, 0x0 or 0xF.
- Expected: ACT1 and `SYNC_STATUS` bit 1 read zero from the next read, a
  high SYNC1 falls at the end of the write's clock with code 0, and no SYNC1
  edge follows. 0xF is refused and sets CFG_ERR.
- Seen: every value but 0x0 leaves SYNC1 running. It makes its pulse at
  start + 6,000 ns, or falls at its own target, and `SYNC_STATUS` reads 0x2
  (0x202 after 0xF). Same on the build without fine codes.
- Test: `sync1_off_act0_clear`, default and no_fine builds.
- Status: resolved in the RTL. `sync1_off_act0_clear` passes on both
  builds.

## S-9 ACK1 ends a leftover single-shot pulse and leaves its fall armed

- Rule: section SYNC generator, Activation and SYNC1 as in S-6, and section
  Ports: the fine code is valid in the clock in which its output changes.
- Stimulus: default build, time from reset. The first activation of S-6, then
  at 7,500 ns `SYNC0_START` = now + 1,000, `SYNC1_SHIFT` = 3,000,
  `SYNC0_WIDTH` = 100, `SYNC0_CYCLE` = 4,000, `SYNC_CTRL` = 0xB and
  `SYNC_CMD` = 0x4. Further rounds write ACK1 20 clocks later, not at all, or
  activate cyclic (0x3) instead.
- Expected: SYNC1 falls at the end of the write's clock with code 0, the
  ACK1 that follows is ignored, no fine code shows without an output change,
  and the new pulses rise within one fine step of start + 3,000 and
  start + 7,000 ns.
- Seen: SYNC1 falls three clocks after the write, at the ACK1, and at the
  old falling target (9,515 ns) `o_sync1_fine` is nonzero while `o_sync1`
  stays low. Without ACK1 the old pulse runs to its own fall. Same on the
  build without fine codes, apart from the code.
- Test: `sync1_ack_after_single`, default and no_fine builds.
- Status: resolved in the RTL. `sync1_ack_after_single` passes on both
  builds. The write now ends the old pulse before any acknowledge, so no
  stimulus at the ports reaches an acknowledge while a fall is armed.

## S-10 A step one clock after a SYNC1 rise compare hit loses LATE1

- Rule: section SYNC generator, Steps. A step that passes both pending
  targets sets LATE0 and LATE1.
- Stimulus: default build. SYNC0 and SYNC1 cyclic, or acknowledged with ACK0
  and ACK1 after each rise, with cycle 3,000 ns, width 100 ns, shift 700 ns
  and N = 1. `STEP_LO` = 20,000 is staged, and `STEP_HI` = 0 is placed so
  that the strobe lands in each clock from 4 before to 10 after the compare
  hit of the third SYNC1 rise. The hit clock is found from the target and
  the clock times (subsection Edge timing), and checked against the
  observed rise of the cycle before.
- Expected: `SYNC_STATUS` 0xC00 in every clock, both outputs stopped.
- Seen: 0x400 for a strobe one clock after the hit, in both modes, and 0xC00
  in every other clock. Same on the build without fine codes.
- Test: `sync1_step_after_hit`, default and no_fine builds.
- Status: resolved in the RTL. `sync1_step_after_hit` passes on both
  builds.

## S-11 When a single-shot SYNC1 that runs on after SYNC0 stops

- Rule: section SYNC generator, SYNC1. A single-shot SYNC1 stops in the first
  clock in which SYNC0 has stopped and its output is low after its pulse, and
  a write of `SYNC_CTRL` before then deactivates it, dropping an edge that
  its compare has placed but that has not reached the output.
- Stimulus: `SYNC0_WIDTH` = 1,000, `SYNC1_SHIFT` = 2,500, `SYNC_CTRL` = 0x7.
  SYNC0 stops, and `SYNC_CTRL` is read, or written with 0x2, on the register
  path in each clock from one before to two after the falling compare hit of
  SYNC1 (found from the target as in subsection Edge timing).
- Seen before the rule was written: ACT1 read one in the two clocks after the
  hit with fine codes and in the one clock after it without, and a write of
  0x2 in the clock after the hit dropped the placed fall and lowered the
  output with code 0. The model stopped SYNC1 in the clock of its hit, as
  section Modes does for SYNC0.
- Test: `sync1_single_stop`, default and no_fine builds.
- Status: settled in the specification as the RTL behaves. The model stops
  SYNC1 in that clock, and `sync1_single_stop` passes on both builds.

## Points settled in the specification

Each point that the specification used to leave open now has one outcome, or
an allowed set where the ports cannot show the deciding clock. The model
follows it and the named test reaches it.

| Point | Where it is settled | Test | RTL |
|---|---|---|---|
| LATE1 when a step makes both targets late | SYNC generator, Steps | `sync_step_matrix`, `sync_steps_random`, `sync_step_restart` | agrees since S-4 |
| A step at a compare hit or while its edge waits to be placed | SYNC generator, Steps | `sync_open_points` | agrees |
| A step during the activation check (START_LATE or LATE0, exactly one) | SYNC generator, Requests that meet | `sync_open_points` | agrees |
| When single-shot SYNC0 stops, and a deactivation inside its pulse | SYNC generator, Modes | `sync_open_points` | agrees |
| The SYNC1 pulse of a SYNC0 target at which an update applies | SYNC generator, Update and SYNC1 | `sync_open_points` | agrees |
| A write of `SYNC_CTRL` while a single-shot SYNC1 runs on after SYNC0 has stopped (SYNC1 stops, and an activation starts it again with its errors e cleared) | SYNC generator, Activation and SYNC1 | `sync_open_points`, `sync1_*` | agrees since S-6 to S-9 |
| An update to a cycle shorter than the active pulse | SYNC generator, Update | `sync_update_short` | agrees since S-5 |
| The code of the fall at a deactivation (0) | SYNC generator, Activation | `sync_open_points`, `sync_random` | agrees |
| An update pending when SYNC0 stops | SYNC generator, Update | `sync_open_points` | agrees |
| A start near the guard, with d taken in a clock the ports do not show | SYNC generator, Targets and the window | `sync_open_points` | agrees |

An acknowledge written in a mode other than acknowledged is ignored, as
section Modes says for an acknowledge while the output is low, and
`sync_refuse` checks it.

## Checks added for the final specification

- ACT1 written while SYNC0 runs alone is ignored, and a write with ACT0 set
  and ACT1 clear in a SYNC1 pulse stops SYNC1 alone (`sync1_shift`).
- `SYNC0_WIDTH` keeps bits 17 to 0 of a write, and the pulse has that width
  (`sync_cyclic`).
- A width of 0 is accepted in acknowledged mode (`sync_refuse`).
- A SYNC1 base that is still waiting when the next one arrives is replaced by
  it in the model. The refusal rule keeps this from happening in the current
  tests, so it is not exercised.

All of these agree with the RTL on the current tree.

## Exact clocks of the SYNC section

The model now keeps a pending update after SYNC0 stops, as section SYNC
generator, Update, states, and clears it at the next write of `SYNC_CTRL` with
ACT0 set, accepted or refused. It gives `SYNC0_NEXT` and `SYNC1_NEXT` by clock
from the rules of section Registers, with the SYNC jobs placed on the sequencer
in round-robin order. The following checks were added, and the RTL agrees with
each on the default and the minimal build, seed 1.

| Check | Test |
|---|---|
| UPDATE while SYNC0 is off is ignored | `sync_pending` |
| The bit read in the clock before, of and after a rise hit, cyclic and acknowledged (overrun) | `sync_pending` |
| Clear by a deactivation, by an accepted and by a refused write with ACT0 | `sync_pending` |
| Single-shot: UPDATE on the path one clock before, in and after the rise hit and the fall hit; the bit read every third clock for 300 clocks after the fall | `sync_pending` |
| A write with ACT0 clear while SYNC0 is off keeps the bit | `sync_pending` |
| Start in the past: ACT0 reads one up to clock a + 8 and zero from a + 9, so the late check ends in a + 8; an UPDATE in a + 8 stays pending, one in a + 3 to a + 7 is cleared, one in a + 9 or a + 10 is ignored | `sync_pending` |
| `SYNC0_NEXT` computed targets, `SYNC1_NEXT` bases and targets, and the SYNC1 target of an activation, each read one clock before and in the clock of the change; cyclic with N = 1 and 2, and single-shot | `sync_next_clocks` |
| The activation load, read in clock a + 3, the first free clock after the write | `sync_next_clocks` |
| ACK0 and ACK1 in cyclic and single-shot mode on the path at the rise hit, the rise edge, the first high clock, and the clocks around the fall hit | `sync_ack_ignored` |

Not reached: an update pending when a late first SYNC1 target stops SYNC0.
The first SYNC1 check is late alone only when it takes a later time than the
SYNC0 check, which needs a SYNC1 job of the previous activation in flight, and
the clock in which a check takes its time does not show at the ports.

## Coverage limits of the current runs

- With the trim at zero every clock edge lies on a 1/8 ns grid, so the
  distance from a clock edge to an integer target is always a multiple of 32
  units of 2^-8 ns and P of section Edge timing only takes the values
  30 + 32j (30 to 478). The placement remainder q is then even and e + q is
  never 15, so the tie rule is never exercised. g stays between 1 and 15, so
  the code i = 16 (output change at E(k+2)) and g = 0 never occur either. For
  the same reason it cannot be seen whether the placement uses the full 32-bit
  fraction of t(k) or only its top 8 bits. These cases need a trim other than
  zero, which only the servo can set.
- The jitter run of these tests measures the trim-zero case only, so the slew
  term of section Jitter is zero there. The three-node line runs it with the
  servo in the loop (`line_jitter_def`).
