# Host and time-base failures

Disagreements between the RTL and the reference model, found by the top-level
host tests and decided from the Otley-DC interface specification. Each case
names the test that shows it. Run a test with the simulator from the repository
root, for example with `+TEST=host_reset_values`.

## H-1 Servo and monitor registers answer with an error

- Stimulus: after reset, an APB read or write of any word from 0x060 to 0x090
  (`SERVO_STATUS` to `FREQ_ALARM`).
- Expected: the transfer completes without `o_pslverr`, reads return zero and
  writes are ignored. The register map in section Host interface lists these
  words, an address is an error only when it is not in that table, and section
  Drift servo and monitor says that until the servo is built its registers read
  as zero.
- Seen: `o_pslverr` is high on every such read and write, default and minimal
  builds.
- Tests: `host_reset_values`, `host_map`, `host_strobes`, `host_reset`,
  `host_random`.
- Status: resolved. The same tests pass these checks on the current tree.

## H-2 LATCH registers answer with an error

- Stimulus: after reset, an APB read or write of `LATCH_CTRL` (0x300),
  `LATCH_STATUS` (0x304) or any word from 0x310 to 0x330.
- Expected: no `o_pslverr`, reads return zero. Section LATCH unit says its
  registers read as zero until the unit is built, and section Build parameters
  says that the registers of a removed feature stay mapped (minimal build,
  `NUM_LATCH` = 0).
- Seen: `o_pslverr` is high, default and minimal builds.
- Tests: as H-1.
- Status: resolved. The same tests pass these checks on the current tree.

## H-3 SYNC0_NEXT and SYNC1_NEXT are not reset

- Stimulus: reset, then read `SYNC0_NEXT_LO`/`_HI` (0x228, 0x22C) and, in the
  default build, `SYNC1_NEXT_LO`/`_HI` (0x230, 0x234), with no SYNC activity.
- Expected: 0, the reset value in section SYNC generator, Registers.
- Seen: X in a four-state run. From a random two-state start the words keep
  their random start value through reset (for example 0x9A93_6C19 with
  `--two-state=random:1`).
- Tests: `host_reset_values`, `host_map`, `host_reset`, `host_random`.
- Status: resolved. The words read zero after reset on the current tree, and
  `host_reset_values`, `host_map`, `host_reset` and `host_random` pass on the
  default and minimal builds, the random-start runs included.

## H-4 Datagram requests delay a host transfer one clock late

- Stimulus: a port-0 start of frame, 50 clocks of idle, then an APB read of
  `IRQ_ENABLE` with its setup phase sampled at edge S, and k datagram read
  strobes of k different register groups (no system-time bytes) sampled at
  edges S to S+k-1, for k = 1 to 6.
- Expected: completion at edge S+2+k. Section Host interface says a datagram
  access requested in clock n is on the path in clock n+1, section
  Time-datagram engine says a read byte of a new group is on the path in the
  clock after its strobe, and the wait-state table of section Host interface
  gives 2+k access clocks for requests in k consecutive clocks starting in the
  setup clock.
- Seen: completion at S+2 for every k, so the strobes in the setup clock and
  after do not delay the host at all. Strobes sampled at S-1 to S+k-2 give
  completion at S+2+k where the specification gives S+1+k. The RTL therefore
  behaves as if each datagram request came one clock after its strobe. The
  datagram read data and `o_dg_rvalid` timing (strobe plus 4 clocks) agree
  with the specification.
- Test: `host_dg_waits`, default and minimal builds.
- Status: resolved by a correction of the specification. Section Host
  interface, APB transfers, now says that a datagram access competes for the
  path in one clock and is on the path in the next, and section Time-datagram
  engine, Register path accesses, says that a read strobe of a new group
  sampled at edge n competes in clock n + 1. A host access set up at S is
  placed in the first clock from S on in which no datagram access competes.
  The model and `host_dg_waits` follow this text, with the first of k = 0 to 6
  strobes sampled at S - 3 to S + 1, and the test passes on both builds.

## H-5 A host write in the clock of a DELAY commit is overwritten

- Stimulus: a frame whose datagram writes bytes 0x048 to 0x04B (`DELAY`), a
  good frame end sampled at edge F, and an APB write of `DELAY` with its setup
  phase sampled at the same edge F.
- Expected: the datagram commit is on the path in clock F+1, the host write
  waits one clock, completes at F+3 and its value stays. Section Host
  interface, Requests that meet, says that a datagram write and a host write of
  one register in the same clock land in that order and the host's value stays,
  and section Time-datagram engine places the `DELAY` commit in the first clock
  after the frame end.
- Seen: the host write completes at F+2 without a wait state and `DELAY` then
  reads the datagram value, so the host write is lost. With the host setup at
  F+1 the host write gets a wait state that the specification does not give.
  This is the same one-clock shift as H-4, seen on a register value.
- Test: `host_dg_commit`, default and minimal builds.
- Status: resolved by a correction of the specification. Section Host
  interface, Datagram commits and host writes, now gives the datagram value for
  a host setup sampled at F - 1 and F and the host value for F + 1 and F + 2,
  with the completion edges that the RTL shows. `host_dg_commit` checks the
  completion edge and the value that stays for host setups at F - 3 to F + 3
  against a `DELAY` commit alone and an `OFFSET` commit alone, at F - 1 to
  F + 2 against both commits of one frame end, and a host `RX_ARM` write set up
  at A - 1 to A + 2 against a datagram arm at A. All of these agree with the
  RTL on both builds except the one case in H-6.

## H-6 The specification gives two completion edges for one host write

- Stimulus: a frame that writes `DELAY` (0x048 to 0x04B) and `OFFSET` (0x050
  to 0x057), a good frame end sampled at edge F, and an APB write of `DELAY`
  with its setup phase sampled at edge F + 1.
- Expected: section Host interface, Datagram commits and host writes, says
  that with both commits a host write of `DELAY` behaves as in the table for a
  single commit except at F + 2, so it completes at F + 4. The placement rule
  of section Host interface, APB transfers, gives F + 5 instead, because the
  `DELAY` commit competes in clock F + 1 and the `OFFSET` commit in F + 2, so
  the host write is placed in clock F + 3. The `OFFSET_HI` table of the same
  section also gives F + 5 for a setup at F + 1 with the same two commits.
- Seen: completion at F + 5 and the host value stays, default and minimal
  builds. The RTL agrees with the placement rule and the model, and disagrees
  only with the sentence on a `DELAY` write behind two commits.
- Decision: the specification contradicts itself, so the case cannot be
  decided from it. The sentence should read that a setup phase sampled at
  F + 1 or F + 2 waits for the `OFFSET` commit and completes at F + 5. The
  check of the sentence stays in the test and fails until the text is
  corrected.
- Test: `host_dg_commit` ("host DELAY write at F+1 behind two commits
  completes"), default and minimal builds.
- Status: resolved by a correction of the specification sentence, which now
  gives F + 5 for a setup at F + 1 or F + 2. The check follows the corrected
  text and passes on both builds.

## Points settled in the specification

| Point | Where it is settled | Test |
|---|---|---|
| SYNC outputs, fine codes and `o_dg_rvalid` in the first clock of reset | Clock, reset and time | `sync_reset`, `frame_reset_mid`, and the reset check of the testbench in every later reset clock |
| A transfer whose setup phase falls in a reset clock | Host interface, Reset | `host_reset_setup` |
| A high-word write with every strobe low | Host interface, 64-bit registers | `host_write64` |
| A further datagram arm of an armed frame against a pending host arm | Port receive latches, Arming | `frame_open_points` |
| A datagram read of system time between reads of one group | Time-datagram engine, Reads of other registers | `frame_open_points` |

The RTL agrees with each of these on the default and minimal builds.
