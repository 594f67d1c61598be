# PTP time domain: model and RTL disagreements

Cases where the reference model (`dv/model/odc_ptp_model.svh` with the host, LATCH and frame models) and the RTL
disagreed, each decided by the Otley-DC interface specification, section PTP time domain. A case gives the
stimulus, the expected and seen values, and the test that shows it. Run a test with the simulator from the
repository root, for example with `+TEST=ptp_pair_steps`.

## Cases

None so far. The PTP tests (`ptp_*`), with the ID, map, reset-value and interrupt tests on the `no_ptp` build,
agreed with the model against the wired PTP unit. The one early disagreement was a fault of the test: it read
`PAIR_STATUS` in clock F + 4 after a datagram `OFFSET` commit and expected STALE, which the step strobe of clock
F + 5 sets. `ptp_stale_dg` now waits for the strobe.

## Checks that can fail

To show that the comparisons can fail, the model was changed on a copy in a scratch build folder, one line at a
time, and the test that covers the line was run against the PTP RTL. Each change below failed its test.

| Change to the model | Test |
|---|---|
| `PTP_TRIM` saturated one below the upper clamp | `ptp_rate` |
| A trim write applied one clock late | `ptp_rate` |
| STALE blind to the PTP step strobe | `ptp_pair_steps` |
| An arm that does not clear STALE | `ptp_pair_steps` |
| A datagram arm acting at F + 7 | `ptp_owner` |
| Host arms accepted while datagrams own the pair | `ptp_owner` |
| A low-word read of `PAIR_SYS` that keeps the `PTP_TIME` snapshot tag | `ptp_access_mix` |
| STEPPED from the system strobe for every slot | `ptp_latch` |
| DOMAIN never reported | `ptp_latch` |
| A `SYNC0` arm taken by the rise of its own clock | `ptp_pair_sync0` |
| Byte 0x444 always counted as ignored | `ptp_dg_access` |
| A datagram arm that outlives a reset | `ptp_reset` |
| ID bit 14 clear | `ptp_build` |
| A PTP load landing one clock late | `ptp_load_step` |
| The two bytes of `PAIR_FRAC` swapped | `ptp_pair_now` |

## Open points

- Only `ptp_arm_spacing` breaks the byte interface's spacing. It drives the arm byte of a new frame while
  commits of the previous frame end still wait (subsection One owner), and the RTL agreed with the model on
  every case of it.
- A host arm cannot take the pair in the clock before a strobe that its own host request raises, because an
  APB write is on the path three clocks after the previous one. `ptp_pair_steps` takes those pairs with
  datagram arms acting at F + 8.
| A `SYNC0` pair marked STALE by a step strobe in its own capture clock | `ptp_pair_sync0` |
| A LATCH domain write acting in its own clock | `ptp_latch` |
| `PAIR_DG` acting from the clock of its write | `ptp_owner_switch` |
| A committed datagram arm accepted after `PAIR_DG` was cleared | `ptp_owner_switch` |
| A `SYNC0` pair marked STALE at its capture | `ptp_sync0_steps` |
| The system half of a `SYNC0` pair taken from before a step in its clock | `ptp_sync0_steps` |
| The PTP half of a `SYNC0` pair taken from before a PTP step in its clock | `ptp_sync0_steps` |
