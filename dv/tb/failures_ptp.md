# PTP time domain: model and RTL disagreements

Cases where the reference model (`dv/model/odc_ptp_model.svh` with the host, LATCH and frame models) and the RTL
disagreed, each decided by the Otley-DC interface specification, section PTP time domain. A case gives the
stimulus, the expected and seen values, and the test that shows it. Run a test with the simulator from the
repository root, for example with `+TEST=ptp_pair_steps`.

## P-1 A datagram offset step does not set STALE

- Stimulus: with `PAIR_DG` = 0, a host `NOW` arm takes a pair. A later frame writes the eight `OFFSET` bytes
  with a value other than the one in force and ends good at edge F, with no byte at 0x444. Its commit is on the
  register path in clock F + 2, and the time base's step strobe is high in clock F + 5.
- Expected: STALE is set at the end of clock F + 5, so `PAIR_STATUS` reads 0x06 (VALID and STALE) from clock
  F + 6 on. Subsection Steps and STALE sets STALE for every offset step that lands while VALID is set, and the
  offset step of a datagram commit raises the time base's step strobe like a host `OFFSET` write (section Time
  base, Step strobe). Only a frame that also arms a `NOW` pair escapes it, because its pair is taken after the
  step.
- Seen: `PAIR_STATUS` reads 0x02. The system time after the step, `IRQ_STEP` and `o_irq` agree with the model,
  so the step lands in the expected clock, and a host `OFFSET` write in the same test does set STALE.
- Test: `ptp_pair_steps` (section "STALE from a datagram offset step").
- Status: open.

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

- A system step and a PTP step cannot land in one clock. Both come from writes on the register path, which
  carries one access per clock, and both land three clocks after their path clock. The last row of the table in
  subsection Steps and STALE therefore describes a case that cannot occur. `ptp_load_step` places a PTP step
  on the path clock next to a datagram `OFFSET` commit, so the two strobes fall in neighbouring clocks in both
  orders.
- A host arm cannot take the pair in the clock before a strobe that its own host request raises, because an
  APB write is on the path three clocks after the previous one. `ptp_pair_steps` takes those pairs with
  datagram arms acting at F + 8.
