LATCH unit
----------

The LATCH unit stamps the rising and falling edges of two input pins against
system time, or with ``PTP_EN`` = 1 against PTP time for an input that
``PTP_CTRL`` puts in the PTP domain (section `PTP time domain`_). Each input
has a slot for its rising edges and a slot for its falling edges, four slots
in all. A slot captures the raw time of an edge and
has the sequencer convert it to a 64-bit nanosecond timestamp with an 8-bit
fraction (``JOB_LATCH0`` to ``JOB_LATCH3``). In single-event mode a slot keeps
the first edge after you arm it, and in continuous mode it keeps the newest.

.. list-table::
   :header-rows: 1

   * - Slot s
     - Input n
     - Edge
     - Job
     - Timestamp register
   * - 0
     - 0
     - rising
     - ``JOB_LATCH0``
     - ``LATCH0_RISE``
   * - 1
     - 0
     - falling
     - ``JOB_LATCH1``
     - ``LATCH0_FALL``
   * - 2
     - 1
     - rising
     - ``JOB_LATCH2``
     - ``LATCH1_RISE``
   * - 3
     - 1
     - falling
     - ``JOB_LATCH3``
     - ``LATCH1_FALL``

Edges and timestamps
~~~~~~~~~~~~~~~~~~~~

Each input arrives from its converter as a synchronous level, ``LATCH_LATENCY``
(2) clocks after the pin. Input n has an edge in clock k when ``i_latch[n]`` in
clock k differs from ``i_latch[n]`` in clock k - 1. It is a rising edge when the
new level is 1 and a falling edge when it is 0, so an input has at most one
edge per clock. Its code c is ``i_latch_fine[n]`` in clock k.

An edge that the slot keeps gets the timestamp

.. code::

   ts = {T(k).ns, T(k).frac[31:24]} - (960 + 30 * c + 15)      (mod 2^72)

where T(k) is the system time in clock k (section `Time base`_). This is the
rule of `Timestamps and phase codes`_ with ``LATCH_LATENCY`` = 2, and it is the
result of ``JOB_LATCH`` with ``a = {T(k).ns, T(k).frac[31:24]}`` and the code c.
An input in the PTP domain takes PTP time P(k) in place of T(k), with the same
job (section `PTP time domain`_, subsection LATCH inputs in the PTP domain).

With ``FINE_EN`` = 0 the unit ignores ``i_latch_fine`` and converts every edge
with c = 8. The timestamp then lies within 1 ns of the pin edge, because c = 8
places it near the middle of the clock in which the edge fell.

Modes and arming
~~~~~~~~~~~~~~~~

``LATCH_CTRL`` sets the mode of each input, continuous when its bit is one and
single-event when it is zero. Writing a one to an arm bit arms both slots of its
input. An arm bit reads as zero, and ``LATCH_STATUS`` shows which slots are
armed.

An edge finds its slot open when the input is in continuous mode or the slot is
armed. Both are taken as they stand at the start of the clock of the edge, so a
``LATCH_CTRL`` write on the register path in clock c acts on edges from clock
c + 1 on. The domain bit of the input in ``PTP_CTRL`` is taken in the same
way. An edge that finds its slot closed is ignored and changes nothing.

An edge that finds its slot open is taken:

* If the slot is free, the edge is captured and converted. A slot is free when
  it has no conversion running, or when the result of its conversion is on the
  sequencer bus in the clock of the edge.
* If the slot is busy, the edge is dropped. The OVERRUN bit of the slot is set
  and the timestamp being converted is kept.
* In single-event mode a taken edge, captured or dropped, clears the arm of the
  slot. The slot then ignores edges until you arm it again. In continuous mode
  the arm is left as it is, and it is used by the first edge taken after you
  switch the input to single-event mode.

Arming clears nothing else. The timestamp, NEW and OVERRUN keep their values,
and a conversion that is running when you arm still lands, within 42 clocks of
its edge, and sets NEW. In single-event mode a conversion runs only between an
armed edge and its landing, so if you clear NEW and arm again after the
previous NEW, the next NEW belongs to an edge after the arm.

Conversion timing
~~~~~~~~~~~~~~~~~

The table follows one captured edge of slot s in clock k. The slot requests its
job from clock k + 1, and the grant comes in clock g following the schedule in
`Arithmetic sequencer`_. The result is on the bus in clock r = g + 3. With no
other job waiting or running g = k + 1 and r = k + 4, and in every case
r ≤ k + 42.

.. list-table::
   :header-rows: 1

   * - Clock
     - What happens
   * - k
     - Edge at the input. The raw time T(k), or P(k) in the PTP domain, the
       code and the domain are captured at the end of the clock
   * - k + 1 to r - 1
     - Slot busy. A taken edge of the slot is dropped
   * - r
     - Result on the sequencer bus. At the end of the clock the timestamp, its
       ``LATCH_FRAC`` byte, NEW, STEPPED and DOMAIN are written. A taken edge
       of the slot in this clock is captured
   * - r + 1
     - A read on the register path returns the new value and NEW set.
       ``IRQ_LATCH0`` (slots 0 and 1) or ``IRQ_LATCH1`` (slots 2 and 3) pulses
   * - r + 3
     - ``o_irq`` is high if the interrupt is enabled

A dropped edge in clock k sets OVERRUN at the end of clock k, so a read on the
path in clock k + 1 shows it, and ``IRQ_LATCH_OVERRUN`` pulses in clock k + 1.
Edges dropped by several slots in one clock give one pulse.

In continuous mode with no other job running, two edges of one slot are both
kept when they are at least 4 clocks apart (7.5 ns). With every sequencer
source busy the spacing can grow to 42 clocks.

Steps
~~~~~

A conversion uses only the raw time captured at the edge, so a step never
changes it. A timestamp is always on the time scale of the clock of its edge.
The STEPPED bit of a slot tells you that a step of the slot's domain landed
after the edge and before its timestamp was written. It is written with every
timestamp and is one when the step strobe of that domain was high in any clock
from k + 1 to r. For a capture in the system domain this is the step strobe of
the time base, and for one in the PTP domain the PTP step strobe, and a step of
the other domain never sets it. A step whose strobe is high in clock k itself
is already in the raw time of clock k.

Registers
~~~~~~~~~

The bits and registers of a removed input read as zero and ignore writes (see
`Removed inputs`_). Offsets 0x308, 0x30C and 0x334 are not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``LATCH_CTRL``
     - RW
     - 0
     - [0] input 0 continuous, [1] input 1 continuous, [8] arm input 0,
       [9] arm input 1 (write one, reads zero)
   * - 0x304
     - ``LATCH_STATUS``
     - RO, W1C
     - 0
     - See the next table
   * - 0x310, 0x314
     - ``LATCH0_RISE_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Slot 0 timestamp, ns [63:0]
   * - 0x318, 0x31C
     - ``LATCH0_FALL_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Slot 1 timestamp, ns [63:0]
   * - 0x320, 0x324
     - ``LATCH1_RISE_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Slot 2 timestamp, ns [63:0]
   * - 0x328, 0x32C
     - ``LATCH1_FALL_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Slot 3 timestamp, ns [63:0]
   * - 0x330
     - ``LATCH_FRAC``
     - RO
     - 0
     - Fraction of the timestamp in 2^-8 ns: [7:0] slot 0, [15:8]
       slot 1, [23:16] slot 2, [31:24] slot 3

A timestamp register holds ``ts[71:8]`` and its ``LATCH_FRAC`` byte holds
``ts[7:0]``.

.. list-table:: LATCH_STATUS
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - [3:0]
     - NEW
     - W1C
     - Bit s: a timestamp was written to slot s
   * - [7:4]
     - OVERRUN
     - W1C
     - Bit 4 + s: an edge of slot s was dropped because the slot was busy
   * - [11:8]
     - ARMED
     - RO
     - Bit 8 + s: slot s is armed
   * - [15:12]
     - STEPPED
     - RO
     - Bit 12 + s: a step of the slot's domain landed between the edge of the
       timestamp and its writing
   * - [19:16]
     - DOMAIN
     - RO
     - Bit 16 + s: the timestamp of slot s is PTP time (section `PTP time
       domain`_). Zero with ``PTP_EN`` = 0

The mode bits are written with byte 0 of ``LATCH_CTRL``, the arm bits with
byte 1, and NEW and OVERRUN are cleared with byte 0 of ``LATCH_STATUS``. A byte
whose strobe is low changes nothing.

Reading a timestamp
~~~~~~~~~~~~~~~~~~~

Read the low word of a timestamp first and the high word second. The host
interface snapshots the high word with the low-word read (section
`64-bit registers`_), so the pair is one value even if a new timestamp lands
between the two reads. ``LATCH_FRAC`` is not part of that snapshot. In
single-event mode nothing lands after NEW until you arm again, so the three
words always belong together. In continuous mode clear the slot's NEW bit,
read the low word, the high word and ``LATCH_FRAC``, and then read
``LATCH_STATUS``. If NEW is set again, a new timestamp landed during the reads
and you repeat them.

Datagrams can read every LATCH register. The time-datagram engine does not
forward datagram writes to them (section `Time-datagram engine`_).

Events that meet
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - A taken edge while its slot converts (clocks k + 1 to r - 1)
     - The edge is dropped and sets OVERRUN. The converting timestamp lands as
       usual. In single-event mode the arm is used up
   * - A taken edge in clock r of the result of its own slot
     - The result lands and the edge is captured. Its request follows in clock
       r + 1
   * - Edges on both inputs in one clock (each input rising or falling)
     - Every edge is handled by its own slot as if it were alone. The jobs
       follow the round-robin order of the sequencer, which changes only when
       each timestamp lands, never its value
   * - An edge in the clock of an arm write of its input
     - The edge sees the arm as it was before the write. If the slot was armed
       the edge uses up that arm, and the write arms the slot again, so the
       slot is armed afterwards. If it was not, the edge is ignored and the
       slot is armed afterwards
   * - An edge in the clock of a mode write of its input
     - The edge is handled in the mode before the write
   * - An edge in the clock of a ``PTP_CTRL`` write of its domain bit
     - The edge is stamped in the domain before the write
   * - A domain write while a capture of the input waits for its conversion
     - The capture keeps its domain, and its timestamp lands with that
       domain in DOMAIN
   * - An arm or a mode change while the slot converts
     - The conversion lands as usual and sets NEW. The new arm or mode applies
       to the edges that follow
   * - A step of the slot's domain between an edge and its result
     - The timestamp is the time of the edge before the step, and STEPPED is set
       with it
   * - A host read of a slot in clock r
     - The read returns the value from before the landing, and a low-word read
       snapshots the old high word too. A read in clock r + 1 returns the new
       value
   * - A landing or a dropped edge and a clear of the same bit in one clock
     - The bit stays set
   * - Results of two slots of one input in consecutive clocks
     - Each landing pulses ``IRQ_LATCH0`` or ``IRQ_LATCH1`` for one clock

Removed inputs
~~~~~~~~~~~~~~

``NUM_LATCH`` builds inputs 0 to ``NUM_LATCH`` - 1. A removed input keeps its
pins, which are ignored. Its slots never capture or request a job, its
``LATCH_CTRL`` bits, ``LATCH_STATUS`` bits, timestamp registers and
``LATCH_FRAC`` bytes read as zero and ignore writes, and its interrupt never
pulses. With ``NUM_LATCH`` = 0 every LATCH register reads as zero, and
``IRQ_LATCH_OVERRUN`` never pulses.

Reset
~~~~~

While ``i_rst_n`` is low the unit records no edge. Reset clears
``LATCH_CTRL``, ``LATCH_STATUS``, every arm, every slot and every timestamp,
and a conversion in flight is lost with the reset of the sequencer. After
reset both inputs are in single-event mode and no slot is armed. The earliest
arm or mode write, with its setup phase in the first clock after reset, is on
the path in the second clock and acts from the third, so an edge in the first
two clocks after reset is always ignored.
