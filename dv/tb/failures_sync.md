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
  width + shift + 256 ns. Section SYNC generator, Refused configurations,
  refuses only a cycle "below w + shift + 256 ns".
- Seen: CFG_ERR is set, and neither output runs, whenever the cycle is below
  width + shift + 298 ns (for example cycle 5,000, width 100, shift 4,604 is
  refused and shift 4,602 accepted). The SYNC0-only rule (cycle at least
  width + 256) agrees with the model. An earlier revision of the RTL accepted
  shift 4,644 with cycle 5,000 and width 100.
- Tests: `sync_refuse_sweep` and `sync_refuse` (case "SYNC1 shift at the
  guard"), every seed, and `sync_random` when it draws such a shift (default
  seed 1: cycle 2,485, width 236, shift 1,965, so the first pulse of that
  activation is missing).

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
- A step that lands while the activation check is in flight sets START_LATE,
  and one that lands after it sets LATE0. Which of the two applies depends on
  the sequencer's load, which is not visible at the ports.
- SYNC1 enabled alone while SYNC0 runs starts at "the next SYNC0 target whose
  number is a multiple of N". Whether a target that has been computed but not
  reached counts as next is not stated.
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
- A request whose d is taken within about 80 ns of the guard boundary: d is
  the time at which the request is raised, and that clock is internal.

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
