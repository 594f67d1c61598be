Otley-DC interface specification
================================

Otley-DC keeps a 64-bit nanosecond system time with a 32-bit fraction of a
nanosecond, stamps start-of-frame events and pin events against it, inserts it
into passing datagrams, steers its rate to a reference with a hardware servo and
drives two SYNC outputs from it. Beside system time it can keep PTP time, a
second clock on the same ticks that a PTP stack in host software steers. This
document describes what you see at the
ports and in the registers, fully enough to verify the block from. Where two
requests can meet on one register or resource, the outcome is given in the
section of the unit that owns it and collected in `Concurrent requests`_.

Clock, reset and time
---------------------

Everything runs on one clock, ``i_clk``, nominally 533.33 MHz (1.875 ns). APB
is in the same domain. There are no other clocks, no clock gates and no RAMs.

``i_rst_n`` is synchronous and active low. Every unit resets together, because
there is only one reset. While ``i_rst_n`` is low the block does the following:

* ``o_pready``, ``o_pslverr`` and ``o_irq`` are low in every clock of reset,
  the first one included, so no APB transfer completes.
* Start-of-frame, datagram byte, link and LATCH inputs are ignored.
* ``o_sync0``, ``o_sync1``, their fine codes and ``o_dg_rvalid`` are low
  from the first edge that samples ``i_rst_n`` low. They are registers, so in
  the clock before that edge, the first clock of reset, they still show normal
  operation (for example the read byte of a strobe sampled four edges before).

In the first clock after ``i_rst_n`` returns high, every input is taken as
usual. The unit sections say how each unit starts again (for the host port,
section `Host interface`_, subsection Reset).

Time of a clock edge
~~~~~~~~~~~~~~~~~~~~

The system time advances at every rising edge of ``i_clk``. The time of an edge
E, written time(E), is the value the system-time register holds in the clock
cycle that ends at E, which is the value a register clocked at E captures.

* An input sampled high at edge E is stamped with time(E).
* An output that changes at edge E changes at time(E). A SYNC output edge is
  then delayed by its fine code in the delay cell.

Every clock the time advances by the increment of 1 ns plus a fraction of
0xE000_0000 (0.875 ns) plus the trim, a signed value in units of 2^-32 ns that
the servo sets within ±500 ppm (±4,026,531). A positive trim makes the node run
faster. Loads and steps are the only other changes of the time (section
`Time base`_).

Timestamps and phase codes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Timestamps carry nanoseconds and an 8-bit fraction in units of 2^-8 ns
(3.90625 ps). Port 0, the LATCH inputs and SYNC targets use 64-bit nanoseconds.
Ports 1 to 3 use 32-bit nanoseconds.

The converters in front of the block measure where an event fell between two
clock edges in fine steps of 117.1875 ps (1.875 ns / 16, exactly 30 units of
2^-8 ns). A code c delivered with an event sampled at edge E says that the event
occurred at the converter between c and c + 1 fine steps before the edge that
follows its fixed latency. The block takes the middle of that interval:

.. code::

   ts = {time(E).ns, time(E).frac[31:24]} - K
   K  = LATENCY * 480 + 30 * c + 15

The subtraction is modulo 2^72, or modulo 2^40 for the 32-bit port times.
LATENCY is ``SOF_LATENCY`` (3 clocks) for start-of-frame events and
``LATCH_LATENCY`` (2 clocks) for LATCH inputs. One nominal tick is 480 units.

A start of frame that arrived at 1 Gb/s comes from a converter of its own, a
tapped delay line with 30 steps of 62.5 ps (16 units) per clock, and is
converted with its own latency and step:

.. code::

   K  = SOF_LATENCY_GBE * 480 + 16 * c + 8        (c from 0 to 29)

.. list-table::
   :header-rows: 1

   * - Event
     - LATENCY
     - Step
     - Codes
     - K(c), units of 2^-8 ns
   * - Start of frame at 100 Mb/s
     - ``SOF_LATENCY`` = 3
     - 117.1875 ps (30 units)
     - 0 to 15, ``i_sof_phase`` [3:0]
     - 1455 + 30c
   * - Start of frame at 1 Gb/s
     - ``SOF_LATENCY_GBE`` = 4
     - 62.5 ps (16 units)
     - 0 to 29, ``i_sof_phase`` [4:0]
     - 1928 + 16c
   * - LATCH edge
     - ``LATCH_LATENCY`` = 2
     - 117.1875 ps (30 units)
     - 0 to 15
     - 975 + 30c

``i_sof_gbe`` says which kind each start of frame is (section `Port receive
latches`_, subsection Gigabit ports). A gigabit code of 30 or 31 cannot come
from a working converter. It is converted as 29 and reported.

The latency is counted in nominal ticks. A trim at the clamp moves a tick by
0.94 ps, so a timestamp is off by at most 2.8 ps at 100 Mb/s (three ticks),
3.75 ps at 1 Gb/s (four ticks) and 1.9 ps at a LATCH input (two ticks).

For a converter model this means: an event at system time t, measured on the
node's own time scale, is sampled at the first edge E for which
time(E) - LATENCY * 1.875 ns >= t, with c = floor((time(E) - LATENCY * 1.875 ns - t)
/ step), limited to 15, or to 29 at 1 Gb/s. An event exactly on a fine-step
boundary takes the higher code, and one exactly LATENCY ticks before an edge is
sampled at that edge with code 0. For both speeds a frame starts at the PHY at
its first byte after the start-frame delimiter.

Ports
-----

A feature removed by parameter keeps its ports. Its outputs are tied low and
its inputs are ignored, so one testbench drives every build.

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock, 1.875 ns nominal
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB4 response (section `Host interface`_)
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, active high, registered
   * - ``i_sof_valid``
     - in
     - 4
     - Start of frame per port, one clock, ``SOF_LATENCY`` or
       ``SOF_LATENCY_GBE`` clocks after the frame starts at the PHY
   * - ``i_sof_gbe``
     - in
     - 4
     - Per port, valid with ``i_sof_valid``: the frame arrived at 1 Gb/s.
       Ignored when ``GBE_EN`` = 0
   * - ``i_sof_phase``
     - in
     - 4 x 5
     - Phase code per port, valid with ``i_sof_valid``. A 100 Mb/s event uses
       bits [3:0] and bit 4 is ignored
   * - ``i_dg_valid``
     - in
     - 1
     - Datagram byte strobe
   * - ``i_dg_addr``
     - in
     - 12
     - Register byte address of the byte
   * - ``i_dg_read``, ``i_dg_write``
     - in
     - 1 each
     - The byte is read, written or both
   * - ``i_dg_wdata``
     - in
     - 8
     - Written byte
   * - ``o_dg_rdata``, ``o_dg_rvalid``
     - out
     - 8, 1
     - Read byte, ``DG_RD_LATENCY`` (4) clocks after its strobe
   * - ``i_dg_frame_end``, ``i_dg_frame_ok``
     - in
     - 1 each
     - End of the frame and its status (1 good, 0 bad)
   * - ``i_dg_frame_circ``
     - in
     - 1
     - Valid with ``i_dg_frame_end``: the frame carries the circulating mark.
       Ignored when ``RING_EN`` = 0
   * - ``i_link``
     - in
     - 4
     - Link state per port, a level. Ignored when ``RING_EN`` = 0
   * - ``o_sync0``, ``o_sync1``
     - out
     - 1 each
     - SYNC outputs to the delay cells
   * - ``o_sync0_fine``, ``o_sync1_fine``
     - out
     - 4 each
     - Delay-cell code, valid in the clock in which its output changes
   * - ``i_latch``
     - in
     - 2
     - LATCH input levels from the converters
   * - ``i_latch_fine``
     - in
     - 2 x 4
     - LATCH phase codes, valid in the clock of a level change

Datagram byte interface
~~~~~~~~~~~~~~~~~~~~~~~

The frame-processing unit parses datagrams and presents one byte slot per
strobe. A strobe is ``i_dg_valid`` high at an edge, with the register byte
address, the read and write flags and the written byte. The addresses are those
of the register map, so a datagram sees the same registers as the host. A read
returns ``o_dg_rvalid`` high with ``o_dg_rdata`` exactly ``DG_RD_LATENCY``
(4) clocks after the strobe. The engine accepts a strobe on every clock. The
frame ends with ``i_dg_frame_end``, a one-clock strobe that carries the frame's
status on ``i_dg_frame_ok`` and can come with the frame's last byte strobe.

The frame-processing unit must keep the following spacing, which the
sequencer's schedule relies on (section `Arithmetic sequencer`_). The block
checks it with assertions in simulation, and a violation sets a status bit
where the datagram section says so.

.. list-table::
   :header-rows: 1

   * - Pair of events
     - Minimum distance
   * - Port-0 start of frame to the first byte strobe of the frame
     - 42 clocks
   * - Port-0 start of frame to the frame end
     - 42 clocks
   * - Frame end to the next port-0 start of frame
     - 42 clocks

The minimum from start of frame to frame end applies to good frame ends only.
A bad end can come earlier, for example when a link error cuts a frame a few
bytes after its start, and it then sets the bad-frame status alone.

At 100 Mb/s a byte takes 42⅔ clocks and the shortest frame is 64 bytes, so
every real frame keeps this spacing with a wide margin. At 1 Gb/s a byte takes
4 4/15 clocks (8 ns), and strobes come 4 or 5 clocks apart. The first byte
strobe of a register datagram then comes at least 26 bytes (about 111 clocks)
after the port-0 start of frame, and the shortest good frame lasts about 273
clocks. A gigabit receiver can see the interframe gap shrink to 8 bytes, so the
first byte after the next frame's delimiter can follow the last check-sequence
byte by 16 bytes (68.3 clocks), and its start of frame is sampled 4 clocks
later. At 1 Gb/s the frame-processing unit must therefore raise
``i_dg_frame_end`` no more than 24 clocks after the last check-sequence byte
at the PHY, which keeps at least 48 clocks to the next start of frame. The
sequencer's schedule is checked against this table at both speeds, not against
one byte time.

Receive-time pairing also assumes that the master has no other frame in flight
on a loop while it measures the loop, as masters arrange.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Minimal
     - Effect
   * - ``NUM_PORTS``
     - 4
     - 1
     - Ports with receive latches (1 to 4)
   * - ``SYNC1_EN``
     - 1
     - 0
     - SYNC1 output
   * - ``NUM_LATCH``
     - 2
     - 0
     - LATCH inputs (0 to 2)
   * - ``FINE_EN``
     - 1
     - 0
     - Fine codes on the SYNC outputs and LATCH inputs
   * - ``HOLDOVER_EN``
     - 1
     - 0
     - Holdover state of the monitor
   * - ``LOOP_DIFF_EN``
     - 1
     - 0
     - Hardware loop differences
   * - ``GBE_EN``
     - 1
     - 0
     - Gigabit ports. Without it ``i_sof_gbe`` is ignored and every start of
       frame is converted at 100 Mb/s
   * - ``RING_EN``
     - 1
     - 0
     - Cable redundancy: reversed ports, ``RFWD1`` to ``RFWD3``, link status,
       the circulating check and the stale delay (section `Cable redundancy`_)
   * - ``PTP_EN``
     - 1
     - 0
     - PTP time domain: PTP counter, time pairs and LATCH inputs in the PTP
       domain (section `PTP time domain`_)
   * - ``FWD_DEFAULT``
     - 0
     - 0
     - Reset value of ``FWD1`` to ``FWD3``, unsigned {ns[23:0], frac[7:0]}
   * - ``RFWD_DEFAULT``
     - 0
     - 0
     - Reset value of ``RFWD1`` to ``RFWD3``, unsigned {ns[23:0], frac[7:0]}

The registers of a removed feature stay mapped. They read as zero and ignore
writes. The ID register says which features are built.

Fixed constants
---------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``SOF_LATENCY``
     - 3 clocks
     - Start of frame at the PHY to ``i_sof_valid`` at 100 Mb/s
   * - ``SOF_LATENCY_GBE``
     - 4 clocks
     - Start of frame at the PHY to ``i_sof_valid`` at 1 Gb/s
   * - ``LATCH_LATENCY``
     - 2 clocks
     - LATCH pin change to its sampled level change
   * - ``DG_RD_LATENCY``
     - 4 clocks
     - Datagram read strobe to ``o_dg_rvalid``
   * - ``SEQ_BUDGET``
     - 42 clocks
     - Budget from a sequencer request to its last result, which every job
       meets with two clocks to spare (section `Arithmetic sequencer`_)
   * - ``SYNC_GUARD_NS``
     - 256 ns
     - A SYNC target closer than this is late
   * - ``TRIM_CLAMP_MAX``
     - 4,026,531
     - Largest trim magnitude (500 ppm of the tick)
   * - ``SERVO_LATENCY``
     - 8 clocks
     - Applied time difference to its trim at the time base
   * - ``SERVO_SPACING``
     - 6 clocks
     - Closest applied differences that both update the trim

.. include:: spec/host.rst

.. include:: spec/timebase.rst

.. include:: spec/seq.rst

.. include:: spec/ports.rst

.. include:: spec/dgram.rst

.. include:: spec/ring.rst

.. include:: spec/sync.rst

.. include:: spec/servo.rst

.. include:: spec/latch.rst

.. include:: spec/ptp.rst

Concurrent requests
-------------------

The table collects every place where two requests can meet on one register or
resource, with the outcome. The unit sections give the detail.

.. include:: spec/concurrent.rst
