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

## Points the specification leaves open

The model does not guess at these. The tests steer clear of them. Two are
left unchecked where a test reaches them (the LATE1 bit below and the code of
a deactivation fall), and any other decision that the model would have to make
at such a point fails the test, so none of them is silently assumed.

- LATE1 when a step makes both targets late. Section Targets and the window
  says that each output checks its pending target and that a late SYNC0 target
  stops SYNC1 too. It does not say whether SYNC1 then still records its own
  late target. The RTL sets LATE1 in some such steps and not in others with the
  same kind of configuration (SYNC1 target taken from the pending SYNC0 target,
  both passed by the step): `sync_steps`, forward step of 20,000 ns, sets it,
  and `sync_steps_random` seed 1, forward step of 20,697 ns, does not. The
  outcome seems to follow the order in which the sequencer serves the two
  checks, which is not visible at the ports. The status check masks LATE1 in
  exactly this situation. The specification should fix one outcome.
- A step that lands while an edge sits in the placement stage, or in the clock
  after a compare hit. Section Steps says the edge is dropped, but not which
  target is then pending when the dropped edge was a rise.
- A step that lands while the activation check is in flight sets START_LATE
  (section Requests that meet), and one that lands after it sets LATE0. The
  model sets LATE0 only, so the tests step no earlier than about 3 us after an
  activation. Near the end of the check the outcome depends on the
  sequencer's load, which is not visible at the ports.
- In single-shot mode SYNC0 "stops when its falling edge is scheduled". It is
  not stated whether that is the clock after the rising hit, when the fall is
  armed, or the falling hit, so ACT0 and status bit 0 during the pulse, and a
  new activation inside it, are left unchecked. The model stops SYNC0 at the
  falling hit, so a deactivation inside the pulse drops the output at once.
  The directed tests read status only after the pulse, but `sync_random` can
  deactivate inside a single-shot pulse, and no run has disagreed.
- An update that applies at a SYNC0 target which is also a SYNC1 base: the
  shift and width of that SYNC1 pulse (old or new) are not stated.
- An activation of SYNC0 while SYNC1 still runs from a single-shot
  activation (SYNC0 has stopped, SYNC1 has not yet fallen). The RTL lets the
  old SYNC1 pulse end at its own target and keeps its placement error, so the
  next SYNC1 fall code differs by one from a fresh start (`sync_random`
  default seed 2 before the test was changed to stop both outputs first).
- An update to a cycle shorter than the active width plus 256 ns. The check at
  the update looks at the shadow width only, the pulse at that target keeps the
  old width, so the next target can fall inside it. The RTL then rises one
  clock after the delayed fall; the model does not decide this case.
- The fine code of the falling edge when an output is deactivated. An
  acknowledge written in a mode other than acknowledged is taken as ignored,
  which the RTL agrees with in `sync_refuse`.
- An update that is pending when SYNC0 is deactivated or activated again.
  Section Update clears the pending flag only at a SYNC0 target. The model
  clears it at a deactivation and at an activation, an exception to the rule
  above because the specification does not make this decision. It has not
  been checked whether any current test reads `SYNC_STATUS` in that state, and
  none failed on it.
- A request whose d is taken within about 80 ns of the guard boundary: d is
  the time at which the request is raised, and that clock is internal.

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
- The jitter run measures the trim-zero case only. The servo is not built, so
  the slew term of section Jitter is zero in every run.
