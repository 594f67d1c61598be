# Drift servo and monitor failures and open points

Disagreements between the RTL and the servo reference model (`dv/model/odc_servo_model.svh`), found by
the servo unit testbench and the top-level servo tests, and decided from the Otley-DC interface
specification, section Drift servo and monitor. Run the unit testbench from the repository root with the
simulator, `-f dv/unit/servo/files.f --top tb_servo --seed N`, and a top-level test with
`-f dv/tb/files.f --top tb_top --seed N +TEST=<name>`, adding the build parameters where a case says so.

## V-1 abs_valid is not raised for an update that a flush discards

- Stimulus: unit testbench, phase "flush with a new command", seed 1. From rest, an update command
  (e = 30,000, p = 9, i = 4, slew 161,000, clamp 4,026,531) is valid in clock c, and an update with
  flush set (e = -30,000) follows in clock c + 1, which discards the first.
- Expected, from the unit's port description at the time ("not suppressed by a later flush"):
  `abs_valid` in clock c + 7 with `trim_abs` = 161,000 for the discarded update. The specification then
  said that the frequency alarm is decided for every update at clock j + 9 "also when a state change or a
  step has come in between", which covers a step or state change that discards the update.
- Seen: no `abs_valid` in clock c + 7 (clock 2007 of seed 1), and the expected one in c + 8. At the top
  level the same showed as FREQ set by the model and not by the RTL after an update that a lost
  reference discarded (`servo_random`, seed 3). Everything else agreed.
- Status: resolved in the specification. Subsection Alarms and interrupts now says that a discarded
  update presents no trim and has no frequency check, and that a step or state change decided in clock
  j + 7 or later no longer discards the update. The port description says that `abs_valid` comes only for
  an update that committed. The RTL already behaved so, and the model and the unit testbench now follow
  the specification.

## V-2 A step in the clock of the difference result does not drop the difference

- Stimulus: top level, test `servo_step_result` (first found by `servo_meet`), seed 1, default or
  minimal build, second case. The servo is enabled and in acquire. A frame with an 8-byte reference
  write ends, and its difference (about -20,000) reaches the servo in clock 3726 (the `IRQ_TIME_DIFF`
  event clock). A host step of 100 ns lands in clock 3726, so the step strobe is high in that clock.
- Expected: the datagram engine drops the difference with STALE, because section Time-datagram engine
  drops a difference for a step strobe in any clock from the frame's port-0 start of frame to the clock
  of the result, and `o_tdiff_valid` comes in that clock. `TIME_DIFF` keeps its value, `IRQ_STATUS`
  reads 0x4040 in clock 3737 (step and datagram error), and `SERVO_STATUS` reads 0x01 in clock 3772.
- Seen: `TIME_DIFF` was updated, `IRQ_TIME_DIFF` was raised and STALE was not set (`IRQ_STATUS` 0x4020).
  At first the servo also applied the difference and the trim moved from 161,000 to 322,000. Once the
  monitor discarded a difference that arrives together with a step strobe (rule 3 of subsection
  Decisions), the trim stayed but DROPPED was set (`SERVO_STATUS` 0x81). A step one clock earlier or one
  clock later was handled as the specification says.
- Status: resolved in the datagram engine. Section Time-datagram engine now reads "to the clock in which
  the result arrives", the datagram engine drops the difference with STALE, and `servo_step_result_def`
  and `_min` pass. The monitor's rule for a difference that arrives with a step strobe is not reached at
  the top level.

## V-3 Assertion on held command fields fails when a difference reaches a disabled servo during a move

- Stimulus: top level, default build, test `servo_random`, seed 2, and the directed case "difference
  during a move" of `servo_ctrl`, seed 1. `CTRL.SERVO_EN` is 0, so the monitor is in free-run and makes
  a move every 8 clocks. A difference reaches the monitor (`i_tdiff_valid`) while a move's command is in
  flight (in the random run: move valid in clock 88048, difference in clock 88049). The difference is
  decided in the next clock and ignored (rule 1 of subsection Decisions).
- Expected: nothing changes but `TIME_DIFF`, and the move's fields hold until its trim is presented.
- Seen: every register, interrupt and time value agreed with the model, but the concurrent assertion of
  `odc_servo` on held command fields (`a_fields_held`, later `a_difference_held`) failed in the clock of
  the difference, so the run ended with an error.
- Status: resolved in the RTL. Both tests pass with no assertion failure. The unit testbench drives
  noise on every command field that the port description does not ask to hold.

## Open points

- A difference closer than `SERVO_SPACING` to the previous one cannot come from a datagram interface that
  keeps its spacing rules (about 88 clocks apart at the closest, `servo_spacing`), so the monitor's drop
  for spacing and its DROPPED bit are only reached in the servo unit testbench through the servo's busy
  flag, and not at the top level.
- A datagram `OFFSET` commit cannot land its step while the update of an earlier difference runs: the
  commit of a frame is on the path at least two clocks after its own frame end, and the spacing rules put
  that frame end at least 84 clocks after the previous one, whose update ends 51 clocks after its frame
  end. `servo_offset_update` therefore meets updates with host `OFFSET` writes only, and
  `servo_offset_diff` covers the datagram commit in the frame of the reference write.

## Resolved by the specification

- The clock in which a difference reaches the servo was measured once per run from a calibration frame.
  Section Time-datagram engine, subsection Reference writes, now delivers every difference in clock
  F + 43 after a good frame end sampled at edge F, and the tests predict it from there.
- The model knew the landing clock of an offset step only within a 64-clock window, and stopped
  predicting the monitor, the trim and the time when the servo might act on such a step, so the servo
  tests avoided offset steps with the servo enabled. Section Time base, subsection Load, step and offset
  step, now lands every `OFFSET` write three clocks after it is on the register path, and
  `servo_offset_diff`, `servo_offset_update`, `servo_offset_holdover` and `servo_random` check offset
  steps with the servo enabled on a follower to the clock.
