# Frame-side disagreements

Cases where the top-level frame tests, written from the specification, meet
an input or an outcome that the specification leaves open. No frame-side test
fails against the RTL at present. Each entry names its test and the section of
the Otley-DC interface specification it rests on.

## F1. A frame end in the same clock as a port-0 start of frame

Test `frame_end_meets_sof` (both builds, seed 1), which passes.

Section Time-datagram engine, Frame context, treats a frame end in the same
clock as a port-0 start of frame as an abort. The same input breaks the
byte-interface spacing, which the block checks with assertions, so the test
switches off the three input-spacing assertions of `odc_dgram`
(`a_byte_after_sof`, `a_end_after_sof`, `a_sof_after_end`) and keeps every other
assertion on. The outcome matches the specification: ABORT is set and the
staged `DELAY` write is discarded. The specification does not say whether
SPACING is also set in this case. The block leaves it clear (DG_STATUS reads
0x08), and the test does not check it. Test `frame_spacing` switches off the
same assertions and checks that each listed spacing violation sets SPACING and
is otherwise processed as usual.

## F2. Open points in the specification (no failing test)

* A frame that carries both an `OFFSET` write and a reference write. The offset
  step is requested after the frame end and the difference result also comes
  after it. Section Time-datagram engine drops the difference as STALE when a
  step strobe falls between the frame's start of frame and the clock of the
  difference result, so the outcome depends on the sequencer's order. The
  model leaves `TIME_DIFF` and STALE open in that case, and the directed tests
  avoid it.
* Whether a read of the system-time bytes (0x020 to 0x027), which is served
  from the frame time, replaces the snapshot of another register group. The
  tests never place such a read between two reads of one group.
* The converter rule in section Timestamps and phase codes samples an event at
  the first edge with time(E) - LATENCY * 1.875 ns > t (strict). An event
  exactly on that boundary is then sampled one edge later with code 16, limited
  to 15, where a rule of >= would give code 0 at the earlier edge. The PHY
  model never produces such an event.

## Run commands

From the repository root, with `$SIM` set to the simulator command that
tools/tools.mk gives:

    $SIM -f dv/tb/files.f --top tb_top --seed 1 +TEST=frame_end_meets_sof
    $SIM -f dv/tb/files.f --top tb_top --seed 1 +TEST=frame_spacing

Add `-GNUM_PORTS=1 -GSYNC1_EN=0 -GNUM_LATCH=0 -GFINE_EN=0 -GHOLDOVER_EN=0
-GLOOP_DIFF_EN=0` for the minimal build.
