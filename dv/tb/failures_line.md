# Three-node line failures and open points

Disagreements between the RTL and the specification found by the line tests of
`dv/line`, decided from the Otley-DC interface specification. Run a test from
the repository root with the simulator, `-f dv/line/files.f --top tb_line
--seed N +TEST=<name> +OUTDIR=<folder>`, and add the minimal build parameters
where a case says so.

No disagreement has been found. Every line test checks each applied time
difference, each inserted system-time byte, each datagram read of `TIME_DIFF`
and the committed `DELAY` and `OFFSET` values bit for bit against values
computed from the specification, and the invariant checks run on every node.
In `line_accuracy_def` the PTP stack on node 2 also checks every LATCH stamp of
its pulse train, every SYNC0 pair and every `PTP_TIME` read bit for bit
against a model of the PTP counter that follows only the stack's own writes.

## Open points

- L-1. Without fine codes (`FINE_EN` = 0) the section SYNC generator states no
  bound on the change between consecutive SYNC0 periods. Each edge then comes
  at the first clock at or after its target, so two consecutive periods can
  differ by up to two ticks plus the slew term. `line_accuracy_min` checks the
  accuracy and the invariants on the minimal build but no period bound.
- L-2. In holdover the trim is frozen at its value when the reference was lost
  (section Drift servo and monitor, Monitor states). That value is one servo
  output, and in track at 31.25 µs with the starting gains the trim varies
  from update to update by about 1.5 ppm (standard deviation, 12,000 units),
  mostly because the reference inserts its time truncated to whole
  nanoseconds. In `line_holdover_def` the followers froze 0.7 ppm and 0.1 ppm
  away from their mean trim and drifted 28 ns and 16 ns over the 1,000 cycles
  without a reference. The specification asks for nothing better, and the
  requirements set no holdover figure.
- L-3. The line testbench does not know the clock in which a LATCH conversion
  lands, so the PTP stack checks the STEPPED bit of a stamp only where the
  landing clock cannot change it: zero when no PTP step strobe falls within 42
  clocks after the edge, and one when a strobe falls within the first 4. The
  only PTP step of the run lands about a microsecond after a pulse, so every
  stamp is checked and each has STEPPED clear. The top-level PTP tests cover a
  step between an edge and its conversion.
