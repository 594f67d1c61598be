# Frame-side disagreements

Cases where the top-level frame tests, written from the specification,
disagree with the RTL or meet an input that the specification had left open.
Each entry names its test and the section of the Otley-DC interface
specification it rests on.

## F1. A frame end in the same clock as a port-0 start of frame

Test `frame_end_meets_sof` (both builds, seed 1), which passes.

Section Time-datagram engine, Frame context, treats a frame end in the same
clock as a port-0 start of frame as an abort, and now also says that it is
part of the abort and not a frame end, so it does not set SPACING. The same
input breaks the byte-interface spacing, which the block checks with
assertions, so the test switches off the three input-spacing assertions of
`odc_dgram` (`a_byte_after_sof`, `a_end_after_sof`, `a_sof_after_end`) and
keeps every other assertion on. It checks that ABORT is the only bit set
(DG_STATUS 0x08) and that the staged `DELAY` write is discarded. Test
`frame_spacing` switches off the same assertions and checks that each listed
spacing violation sets SPACING and is otherwise processed as usual.

## F2. A byte strobe in the clock of a frame end was not accepted

- Rule: section Time-datagram engine, Register path accesses (the rule of the
  RTL designer): the byte belongs to the frame, a system-time byte joins the
  reference write, a `DELAY` or `OFFSET` byte is committed with the others,
  and when the byte makes a register-path access each commit competes one
  clock later. No status bit is set.
- Stimulus: frames with an 8-byte `OFFSET` write and, as the last byte in the
  clock of the good frame end, byte 3 of a 4-byte reference write, byte 3 of a
  `DELAY` write, or a read of `FWD1` after a `DELAY` write.
- Expected: a 4-byte difference in `TIME_DIFF`, and every staged byte
  committed.
- Seen: the reference byte is lost, so PARTIAL is set and no difference is
  made, and with the group read the `DELAY` commit is not made. The
  assertion `a_end_not_with_byte` of `odc_dgram` fires.
- Tests: `frame_end_byte` (both builds), and `host_end_byte`, which checks the
  commit clocks against host writes of `DELAY`.
- Status: resolved. The RTL follows the rule, and `frame_end_byte` and
  `host_end_byte` pass on both builds, seeds 1 to 4.

## F3. Points settled in the specification

| Point | Where it is settled | Test | RTL |
|---|---|---|---|
| A frame that writes `OFFSET` and makes a reference write: its own offset step drops the difference with STALE, unless the commit leaves `OFFSET` as it was | Time-datagram engine, Requests that meet | `frame_open_points`, `frame_ref_rw` | agrees |
| A difference delivered in clock F + 43, `TIME_DIFF` read in that clock and the next, and a step strobe in the frame end clock, one clock after it, in the delivery clock and one clock after it | Time-datagram engine, Reference writes | `frame_tdiff_delivery` | agrees |
| Each `OFFSET` write steps the time three clocks after it is on the register path | Time base, Load, step and offset step | `frame_meet`, `frame_random`, `servo_offset_diff` | agrees |
| A read of system time between reads of one group | Time-datagram engine, Reads of other registers | `frame_open_points` | agrees |
| A converter event exactly on an interval boundary (now >=) | Timestamps and phase codes | `frame_open_points` | agrees |
| SPACING for a frame end in the clock of a start of frame | Time-datagram engine, Frame context | `frame_end_meets_sof` | agrees |

The error paths NOT_READY, OVERRUN, ARM_LOST, ABORT and SPACING are reached at
the top level by `frame_errors`, whose frame-processing model breaks the
byte-interface rules on purpose (system-time bytes one and two clocks after
the start of frame, a second port-0 start of frame two and five clocks after
the first, a datagram arm one clock after a start of frame while the
previous measurement converts). The RTL agrees with the model in each.
`frame_errors` switches off every assertion of `odc_port_latch` while it
sends the second start of frame, because the unit asserts that spacing.

## F4. A group read that starts at the unmapped word returns 0 for SYSTIME_FRAC and TRIM

- Rule: section Time-datagram engine, Reads of other registers: the first
  read byte of a group in a frame reads the whole 8-byte group on the register
  path, later read bytes of the group return that snapshot, and only unmapped
  addresses read as 0. Section Register path: a datagram read of
  `SYSTIME_FRAC` returns the current fraction.
- Stimulus: one frame reads 0x02C to 0x02F and then 0x028 to 0x02B, another
  reads 0x02E, 0x02F and then 0x028 to 0x02F. The same for the group at 0x040
  (`TRIM`, after a `HOST_TRIM` write of 0xFFFE_94B7 and the first free-run
  move). Reads that start at the mapped word are made too.
- Expected: the `SYSTIME_FRAC` bytes hold the fraction of the clock in which
  the first strobe's group read is on the path (0xBF33_A6F0 in clock 25,276
  for the frame whose first strobe, of 0x02C, is sampled at edge 25,274), and
  the `TRIM` bytes hold 0xFFFE_94B7.
- Seen: every `SYSTIME_FRAC` and `TRIM` byte of such a frame reads 0x00 (18
  failed checks on each build). Frames that start at the mapped word pass.
  The groups at 0x090, 0x128, 0x138, 0x208 and 0x330 pass in every order.
- Tests: `frame_group_unmapped_def` (seed 1) and
  `frame_group_unmapped_min_rs7` (seed 2, random start 7).
- Status: resolved. The host interface and the time base now answer a group
  read at the unmapped word with the whole group, and both tests pass.

## F5. A datagram arm that reaches the latches in the clock of an aborting start of frame is not lost

- Rule: section Time-datagram engine, Staged writes: an arm byte sampled at
  edge n followed by a port-0 start of frame sampled at edge n + 1 or n + 2
  arms the frame that this start of frame opens. Section Port receive
  latches, Busy slots and lost arms: an arm while the measurement of an
  earlier frame still converts is lost and sets ARM_LOST.
- Stimulus: `frame_arm_abort_same_clock`, default build, seed 1. Frame 1 is
  armed by its RX_ARM byte at position 2. Port 1 returns one clock (second
  round: two clocks) before a second RX_ARM byte at position 10, sampled at
  edge n, so its conversion runs. A port-0 start of frame sampled at n + 2
  aborts frame 1 in the clock in which the arm reaches the latches.
- Expected: the arm belongs to the new frame and is lost, `RX_STATUS` 0x309
  (DONE, ARM_LOST, VALID of ports 0 and 1), `RX_ARM` 0.
- Seen: `RX_STATUS` 0x301, ARM_LOST stays clear. With the start of frame at
  n + 1 (`frame_arm_abort`) ARM_LOST is set as expected.
- Status: fixed in the port latches on the branch of the host and latch
  review (the arm is no longer excluded in the clock of an accepted start of
  frame). In a trial merge of that branch both tests pass. Until it is merged
  here, `frame_arm_abort_same_clock_def` stays in the list as known. The
  minimal build has no downstream port and passes.

## Run commands

From the repository root, with `$SIM` set to the simulator command that
tools/tools.mk gives:

    $SIM -f dv/tb/files.f --top tb_top --seed 1 +TEST=frame_end_meets_sof
    $SIM -f dv/tb/files.f --top tb_top --seed 1 +TEST=frame_spacing

Add `-GNUM_PORTS=1 -GSYNC1_EN=0 -GNUM_LATCH=0 -GFINE_EN=0 -GHOLDOVER_EN=0
-GLOOP_DIFF_EN=0` for the minimal build.
