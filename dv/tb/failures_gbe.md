# Gigabit port disagreements

Cases where the gigabit top-level tests, written from the specification,
disagree with the RTL or meet a point that the specification leaves open. Each
entry names its tests and the section of the Otley-DC interface specification
it rests on. The RTL first compared was the base of the addition, in which
the package constants, the new ports and the build parameter exist but the
units do not use them yet. The datagram engine, the `ID` bit, the port latches,
the sequencer and the host interface of the addition have since landed, which
closed G1 to G7. The specification has since decided G8 as the model assumed.
Every `gbe_*` test now passes on its builds.

## G1. ID bit 12 (closed)

Tests `host_id_def`, `host_map_def`, `host_random*_def`,
`host_reset_values_def*`, `host_reset_def`, `host_write64_def`,
`host_first_clock_def*`, `host_dg_waits_def` and `frame_snapshot_def` (the
last two read `ID` by datagram).

Section Host interface, Registers: `ID` bit [12] says that the gigabit ports
are built, and the default build reads 0xDC11_1F24. The block reads
0xDC11_0F24.

## G2. FWD_SPEED is not mapped (closed)

Tests `gbe_*` on every build, and `host_map_*`, `host_reset_*` and
`host_random*` on the default and the minimal build.

Section Port receive latches, Registers: `FWD_SPEED` at 0x13C is RW and stays
mapped in every build, reading zero where the feature is removed. An APB read
or write of 0x13C ends with `pslverr` high.

## G3. Gigabit starts of frame are converted at 100 Mb/s (closed)

Tests `gbe_trim_clamp_def`, `gbe_mixed_def`, `gbe_wrap32_def`, `gbe_random_def*`.

Stimulus: a host arm, then a port-0 start of frame with `i_sof_gbe[0]` high
and code c, with the trim at +TRIM_CLAMP_MAX. Expected, from section Port
receive latches, Captures: `t0 = raw0 - (1928 + 16c)`. Seen: `RX0` and the
fraction byte are larger by 473 - 14c units, which is `raw0 - (1455 + 30c)`.
The same holds on ports 1 to 3 and for the inserted system-time bytes of a
gigabit frame.

## G4. No status bits of the addition (closed)

Tests `gbe_codes_def`, `gbe_speed_change_def`, `gbe_mixed_def`.

Section Port receive latches, Gigabit ports: CODE_RANGE after a gigabit code of
30 or 31, SPEED with VALID, TAG_MISMATCH when the speeds differ from the tag
(with `LOOPk` kept), and SPEED_CHANGED after a start of frame at the other
speed. `RX_STATUS` reads 0xF01 after a measurement in which each of them is
expected, and `LOOPk` is formed whatever the tag.

## G5. IRQ_SPEED never raised (closed)

Tests `irq_all_def`, `gbe_speed_change_def`.

Stimulus: `IRQ_ENABLE` = 0x8000, then a port-0 start of frame at 1 Gb/s in
clock s after starts of frame at 100 Mb/s. Expected: `o_irq` low in clock
s + 2 and high in clock s + 3 (event in clock s + 1, section Port receive
latches, Gigabit ports). Seen: `o_irq` stays low and `IRQ_STATUS` bit 15 stays
clear.

## G6. Differences at the other port-0 speed are applied (closed)

Test `gbe_delay_speed_def`.

Stimulus: `DELAY` written after a 100 Mb/s port-0 start of frame, then a
gigabit frame with an 8-byte reference write and a good end. Expected, from
section Time-datagram engine, Delay and link speed: the difference is dropped,
`TIME_DIFF` keeps its value and `DG_STATUS` bit 8 is set in clock F. Seen:
`TIME_DIFF` is written and `DG_STATUS` reads zero.

## G7. A bad frame end that comes early sets SPACING (closed)

Tests `gbe_fragment_*`.

Stimulus: a gigabit port-0 start of frame and a bad frame end 4, 9, 13, 26 and
41 clocks later. Expected, from section Datagram byte interface and
Time-datagram engine, Byte-interface spacing: BAD_FRAME alone (`DG_STATUS`
0x004). Seen: 0x006, BAD_FRAME and SPACING. A good end 13 clocks after its
start of frame sets SPACING, as expected.

## G8. TAG_MISMATCH without loop differences (closed)

Tests `gbe_mixed_noloopdiff`, `gbe_speed_change_noloopdiff` and
`gbe_random_noloopdiff_s1`.

With `LOOP_DIFF_EN` = 0 and `GBE_EN` = 1 (build `no_loopdiff`), `FWD_SPEED`
reads zero and no `LOOPk` exists. Section Port receive latches, Gigabit ports
now states that no tag is compared and TAG_MISMATCH is never set without loop
differences, which the model already assumed. The three tests above run on
that build and pass.
