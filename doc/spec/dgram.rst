Time-datagram engine
--------------------

The datagram engine serves the byte slots of datagrams that address the register
map while the frame passes. It inserts the compensated time into reads of
system time, pairs a written reference time with the same frame's start of
frame to form the time difference, stages datagram writes of the offset, the
delay, the ring orientation and the time pair's arm until the frame ends good,
and serves reads of every other register from a snapshot.

Frame context
~~~~~~~~~~~~~

A port-0 start of frame opens a frame and ``i_dg_frame_end`` closes it. Byte
strobes outside a frame are ignored. This includes the bytes after reset until
the first port-0 start of frame. A read strobe outside a frame still returns
``o_dg_rvalid`` with data 0, and a write outside a frame has no effect and is
not counted. A frame end outside a frame is ignored.

A port-0 start of frame while a frame is open aborts the open frame. Its staged
writes and its reference write are discarded, and the sticky bit ABORT is set.
A frame end in the same clock as a port-0 start of frame is treated the same
way. It counts as part of the abort and not as a frame end, so it does not set
SPACING. A byte strobe in the clock of a port-0 start of frame belongs to the
frame state before it. Outside a frame it is ignored, and in an open frame it
is served in that frame and sets SPACING.

The compensated time of a frame is ``JOB_FRAME`` result ``sel1``, computed when
the frame opens (section `Port receive latches`_):

.. code::

   comp = t0 - DELAY                                            (mod 2^72)

with ``t0`` the frame's start-of-frame timestamp and ``DELAY`` the register in
force when the conversion is granted. It is the same for the whole frame.

The speed of a frame is the speed bit of the port-0 start of frame that opened
it (section `Port receive latches`_, subsection Gigabit ports).

Read latency
~~~~~~~~~~~~

Every read strobe, inside a frame or not, returns ``o_dg_rvalid`` high with
``o_dg_rdata`` exactly ``DG_RD_LATENCY`` (4) clocks later. A strobe in clock n
gives the byte in clock n + 4. The engine takes a strobe in every clock, and
``o_dg_rvalid`` is low in every clock that has no byte.

Reads of system time
~~~~~~~~~~~~~~~~~~~~

A read of byte 0x020 + i (i = 0 to 7) returns byte i of ``comp`` in whole
nanoseconds, ``comp[8*i+15:8*i+8]``. Every read in the frame sees the same
value, so the bytes of a multi-byte read always belong together. The byte is
taken three clocks after its strobe. If the frame has no compensated time by
then, the byte is 0 and the sticky bit NOT_READY is set. With the byte-interface
spacing this cannot happen. Reads of 0x028 to 0x02B (``SYSTIME_FRAC``) are
ordinary register reads.

Reference writes
~~~~~~~~~~~~~~~~

A write of system time (bytes 0x020 to 0x027) is a reference write. The engine
collects its bytes in the frame, and a later byte to the same address replaces
the earlier one. At a good frame end the written bytes decide:

.. list-table::
   :header-rows: 1

   * - Bytes written
     - Outcome
   * - None
     - No difference
   * - 0 to 3 exactly
     - 4-byte difference
   * - 0 to 7
     - 8-byte difference
   * - Any other set
     - Ignored, sticky bit PARTIAL

For a difference the engine requests ``JOB_TDIFF`` with ``a = comp`` and
``b = {W, 0x80}``, where W is the written value (a 4-byte write uses its low 32
bits only). The half nanosecond takes the written value as the middle of its
nanosecond, because the node that inserted it truncated. The result is

.. code::

   8-byte: diff = comp - {W, 0x80}                    (signed, 72 bits)
   4-byte: diff = (comp - {W, 0x80}) mod 2^40, sign-extended from bit 39

A positive difference means that this node is ahead of the reference. If
``diff`` lies within -2^31 to 2^31 - 1 (units of 2^-8 ns) it is written to
``TIME_DIFF`` as signed ``{ns[23:0], frac[7:0]}``. Otherwise ``TIME_DIFF``
saturates to 0x8000_0000 or 0x7FFF_FFFF and the sticky bit RANGE is set.

The difference reaches the servo at a fixed clock. For a good frame end
sampled at edge F the engine requests ``JOB_TDIFF`` in clock F + 1, holds the
result when it comes, and delivers it in clock F + 43 (``SEQ_BUDGET`` + 1),
whatever the sequencer's schedule. The 42-clock bound of the sequencer always
has the result in by then when the byte interface keeps its spacing. In the
delivery clock every new ``TIME_DIFF`` raises ``o_irq_tdiff`` for one clock,
and ``TIME_DIFF`` takes the new value at its end, so a read on the register
path sees it from clock F + 44. When ``CTRL.reference`` is 0 in the delivery
clock, ``o_tdiff_valid`` is high in that same clock as ``o_irq_tdiff`` with
``o_tdiff`` equal to the new ``TIME_DIFF``, and the servo uses it, saturated
values included. A reference node updates ``TIME_DIFF`` for status and never
raises ``o_tdiff_valid``. RANGE is set in the delivery clock too. ``o_tdiff``
keeps the delivered value for at least the four clocks after the delivery
clock, because the next frame's compensated time, the first value to replace
it, arrives no earlier than five clocks after that frame's start, which the
spacing puts no earlier than clock F + 42. A new difference starts only at a
frame end after the delivery clock of the previous one, so deliveries are at
least 44 clocks apart.

A difference is dropped, without writing ``TIME_DIFF``, in these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Status bit
   * - The frame ends bad
     - BAD_FRAME
   * - The frame is aborted by a port-0 start of frame
     - ABORT
   * - A step strobe in any clock from the frame's port-0 start of frame to
       the delivery clock F + 43, both included
     - STALE
   * - The frame has no compensated time at its end
     - NOT_READY
   * - The previous difference is not yet delivered (its delivery clock is
       F or later), or its ``JOB_TDIFF`` result has not yet come
     - SPACING
   * - A port-0 start of frame sampled at an edge from F + 1 to F + 41, which
       breaks the spacing after the frame end
     - SPACING
   * - The result has not arrived by clock F + 42, which only a broken
       spacing can cause
     - SPACING
   * - The frame's speed differs from the speed recorded with ``DELAY``
       (`Delay and link speed`_)
     - SPEED

With ``RING_EN`` = 1 a difference is also dropped with CIRC or OLD_DELAY
(section `Cable redundancy`_).

Each drop sets its bit in one clock. A bad end, a step strobe from the port-0
start of frame to the frame end, a missing compensated time and an undelivered
previous difference are decided at the frame end, and no ``JOB_TDIFF`` is
requested. When more than one of a step strobe, a missing compensated time and
an undelivered previous difference holds, only the first of them in this order
sets its bit (STALE, NOT_READY or SPACING). SPEED, CIRC and OLD_DELAY are set in
clock F whenever they hold, beside each other and beside any of those bits. An
abort and an early start of frame set their bits in the clock of the start of
frame. A step strobe in clocks F + 1 to F + 43 and a missing result set their
bits in the delivery clock F + 43.

Staged writes
~~~~~~~~~~~~~

Datagram writes of ``DELAY`` (0x048 to 0x04B) and ``OFFSET`` (0x050 to 0x057)
are staged byte by byte, and so are those of ``RING`` (0x14C to 0x14F) with
``RING_EN`` = 1. At a good frame end they are committed through the register
path as datagram accesses, ``DELAY`` first, ``OFFSET`` after it and ``RING``
last, in the clocks given in `Register path accesses`_. Each commit writes only
the bytes written in the frame, and the other bytes of the register keep their
value. A bad frame end sets BAD_FRAME and an abort sets ABORT, and both discard
the staged bytes.

A port-0 start of frame that comes while a commit of the previous frame end has
not yet competed does not discard that commit's bytes, and the commit writes
them in its clock. Only a broken spacing brings a new frame this early. A
``DELAY``, ``OFFSET`` or ``RING`` byte of the new frame sampled at an edge before
the clock in which the last commit of the previous frame end competes is
dropped. It is neither staged nor counted, and it sets SPACING as every early
byte does. A byte sampled in that clock or later is staged for the new frame.
The commits of a frame end therefore never wait behind those of an earlier one.

A datagram write of ``RX_ARM`` (0x100 to 0x103) is forwarded at its byte and
reaches the receive latches two clocks after its strobe, so the measurement
arms in the frame that carries it. An arm byte that a broken spacing makes
meet waiting commits can be dropped instead (`Register path accesses`_). Note
that an arm byte sampled at edge n followed by a port-0 start of frame sampled
at edge n + 1 or n + 2, which aborts the frame, arms the frame that this start
of frame opens.

With ``PTP_EN`` = 1 and ``PAIR_DG`` set, a byte written at 0x444
(``PAIR_ARM``) is staged as the frame's pair arm and acts eight clocks after a
good frame end, without a register-path access (section `PTP time domain`_,
subsection One owner). With ``PAIR_DG`` clear it counts as an ignored write.

Writes of any other address in a frame are ignored. Each such byte adds one to
``DG_IGNORED``, which stops at 65,535, and sets the sticky bit IGNORED.

Reads of other registers
~~~~~~~~~~~~~~~~~~~~~~~~

Reads of every other address are served through the register path from a
snapshot of the register's 8-byte group (the address with bits [2:0] cleared).
The first read byte of a group in a frame reads the whole group on the path two
clocks after its strobe. Later read bytes of the same group return the
snapshot, as long as no other group was read in between. A read of another group
replaces the snapshot, and the next port-0 start of frame clears it. Reads of
system time (0x020 to 0x027) come from the compensated time and leave the
snapshot as it is, so later reads of the group still return it. A datagram
that reads and writes one register therefore returns the value held before the
datagram. Unmapped addresses read as 0. When a byte reads and writes
``RX_ARM``, its read and its arm go out as one access, and the read sees the
value before the arm. A group read that is dropped behind waiting commits
(`Register path accesses`_) returns 0 and leaves the snapshot as it is.

Register path accesses
~~~~~~~~~~~~~~~~~~~~~~

The engine places its accesses on the register path of the host interface
(section `Register path`_). Each access competes for the path in one clock, and
wins it, so it is on the path in the next clock. A host access that competes in
the same clock waits. The table counts the clocks from the edge n at which the
byte strobe or the frame end is sampled.

.. list-table::
   :header-rows: 1

   * - Sampled at edge n
     - Access
     - Competes in clock
     - On the path in clock
   * - Read strobe in a frame of a group that the snapshot does not hold,
       outside 0x020 to 0x027
     - Read of the 8-byte group
     - n + 1
     - n + 2
   * - Write strobe in a frame of ``RX_ARM``
     - Arm write, with the group read when the strobe also reads
     - n + 1
     - n + 2
   * - Good frame end with ``DELAY`` bytes staged
     - ``DELAY`` commit
     - n + 1
     - n + 2
   * - Good frame end with ``OFFSET`` bytes staged and no ``DELAY`` byte
     - ``OFFSET`` commit
     - n + 1
     - n + 2
   * - Good frame end with ``DELAY`` and ``OFFSET`` bytes staged
     - ``OFFSET`` commit
     - n + 2
     - n + 3
   * - Good frame end with ``RING`` bytes staged, k of the ``DELAY`` and
       ``OFFSET`` commits before it (k = 0 to 2)
     - ``RING`` commit
     - n + 1 + k
     - n + 2 + k

No other strobe or frame end uses the path. Reads of system time, reads served
from the snapshot, staged writes, ignored writes, strobes outside a frame and bad
frame ends make no access.

The frame end can come in the same clock as the last byte strobe of the frame.
That byte belongs to the frame and counts toward the frame end like every
earlier byte. A system-time byte joins the reference write that the frame end
decides on, and a ``DELAY`` or ``OFFSET`` byte is staged and committed with the
others. When that byte makes an access (a group read or an ``RX_ARM`` write),
the access competes in clock n + 1 as the table gives, and each commit of the
frame end competes one clock later than the table gives. The ``DELAY`` commit,
or the ``OFFSET`` commit without ``DELAY`` bytes, then competes in clock n + 2,
the ``OFFSET`` commit after a ``DELAY`` commit in clock n + 3, and the ``RING``
commit in clock n + 2 + k. No status bit is set for this.

Only a broken spacing lets a new frame open while commits of the previous
frame end wait, and its group reads and ``RX_ARM`` writes then meet them. The
first such access sampled at an edge n before the clock in which the last
waiting commit competes still competes in clock n + 1. Each commit that would
compete in that clock or later competes one clock later, with the commits
behind it. Every later access of the new frame sampled before the clock in
which the last commit competes is dropped. It makes no access, a read returns
0 and leaves the snapshot as it is, and an arm does not reach the receive
latches. The byte sets SPACING as every early byte does. A byte that reads
the group that the snapshot holds needs no read access, so its read is served
from the snapshot even when its arm is dropped.

A commit of a good frame end sampled at edge F therefore competes at most one
clock later than the table gives, and no later than clock F + 5, however many
strobes follow. At most two accesses of the new frame are dropped, each
sampled no later than edge F + 4, so only bytes less than 42 clocks after the
new frame's start of frame, which already break the spacing, can lose their
access.

Offset and delay
~~~~~~~~~~~~~~~~

``OFFSET`` is a signed 64-bit register in ns, and ``DELAY`` is the propagation
delay in unsigned ``{ns[23:0], frac[7:0]}``. ``o_delay`` is the ``DELAY``
register, and the offset in force, ``o_offset``, is the ``OFFSET`` register.
The frame job reads ``DELAY`` when it is granted, and the frame and port jobs
read the offset in force while they run (section `Arithmetic sequencer`_).

Every write of ``OFFSET`` on the register path steps the system time by the
new value minus the old one (section `Time base`_). A write on the path in
clock c changes ``OFFSET`` and the offset in force at the end of clock c, and
the time and the step strobe show the step in clock c + 3. A datagram commit
of a good frame end sampled at edge F is on the path in clock F + 2, or F + 3
after a ``DELAY`` commit, one clock later still when a byte of the frame end
took the path first, and one more when an access of a new frame went ahead of
it (`Register path accesses`_). Host writes and commits that follow each other
on the path step one by one, each three clocks after its own write, and
nothing is merged or queued. A write that leaves
``OFFSET`` unchanged steps by zero, so it raises no step strobe.

The frame job of a port-0 start of frame sampled at edge E is requested in
clock E + 1 and granted by clock E + 35, which its six operations need to end
within the 42-clock bound. The job reads the whole of ``DELAY`` once, in its
grant clock (section `Arithmetic sequencer`_, subsection Request, grant and
result), and every write changes the register in one clock. A ``DELAY`` write
on the register path in clock E or earlier therefore counts for that frame's
compensated time, and one in clock E + 35 or later does not. A write in clocks
E + 1 to E + 34 gives the frame either the value before the write or the value
after it, never a mix of the two and never any other value. Which one it
gives depends on the sequencer's schedule, which does not show at the ports.
When several writes fall in those clocks, the frame takes the value that
``DELAY`` holds in one of the clocks E + 1 to E + 35.

The value that the frame takes holds for everything that follows from its
compensated time: every system-time byte that its datagrams read, and the
difference of its reference write, which is the ``TIME_DIFF`` value, the
``o_tdiff`` value that the servo takes and the RANGE bit. Nothing else that
the engine derives from the frame depends on ``DELAY``. The local time
``local0`` and the receive latches use ``t0`` and the offset, and the speed
record and DELAY_STALE depend on the clock of a write, not on its value.
Datagram commits of ``DELAY`` fall outside these clocks while the byte
interface keeps its spacing, because the spacing puts the frame end at least
42 clocks before the next start of frame. A commit that a broken spacing
brings into them follows the same rule as a host write.

The frame job reads the offset in force in clocks g + 4 and g + 5 of its grant
clock g. An ``OFFSET`` write on the register path in clock E + 4 or earlier
therefore counts for the frame's local time ``local0``, and one in clock E + 40
or later does not. For a write in clocks E + 5 to E + 39 the local time is not
stated and can take one half from each offset. The grant clock does not show
at the ports, because it depends on the jobs of the other units, so neither
window can be narrowed. Such a write steps the time within the measurement
whenever it reaches the job, and the measurement is then flagged invalid (next
paragraph).

The new offset is in force from clock c + 1 and the new time from clock
c + 3. A frame or port job that reads the offset in clock c + 1 or later with a
time captured before clock c + 3 mixes the new offset with the old time, and
one that reads it on both sides of clock c can take a half of each. Every
such job reads the offset at least two clocks before its last result, so that
result comes in or after the step strobe, and the measurement that holds it
is flagged invalid (section `Port receive latches`_, subsection Steps during a
measurement).

Delay and link speed
~~~~~~~~~~~~~~~~~~~~

A propagation delay measured at one port-0 speed is wrong at the other, because
the PHY and forwarding latencies change with the speed. The engine therefore
records the speed that ``DELAY`` belongs to. It keeps the speed bit of the last
port-0 start of frame, counting every one outside reset (0 after reset). A write
of ``DELAY`` on the register path in clock w, a host write with at least one
byte strobe set or a datagram commit, records the speed of the last port-0
start of frame before clock w. A start of frame in clock w itself is not yet
counted. Until the first such write after reset no speed is recorded.

At a good frame end F with a complete reference write (4 or 8 bytes), the
engine compares the frame's speed with the speed recorded by the writes before
clock F. If a speed is recorded and the two differ, the difference is dropped.
No ``JOB_TDIFF`` is requested, ``TIME_DIFF`` and the servo see nothing, and the
sticky bit SPEED is set in clock F, whatever other reasons to drop the
difference apply. A node whose link changes speed therefore drifts into
holdover until the master measures the delay again and writes it, instead of
being pulled away from the reference. With ``GBE_EN`` = 0 no speed is recorded
and no difference is dropped for this reason.

Byte-interface spacing
~~~~~~~~~~~~~~~~~~~~~~

The engine checks the spacing that the frame-processing unit must keep and sets
the sticky bit SPACING when one of these happens:

* A byte strobe less than 42 clocks after the frame's port-0 start of frame.
* A good frame end less than 42 clocks after the port-0 start of frame. A bad
  end that early sets BAD_FRAME alone.
* A port-0 start of frame less than 42 clocks after a frame end.
* A port-0 start of frame before the previous frame's ``JOB_FRAME`` is complete.
  That frame then has no compensated time.
* A reference write complete at a frame end while the previous difference is
  not yet delivered.
* A difference whose result has not arrived by clock F + 42 after its frame
  end F.

The bytes and events are processed as usual apart from the listed drops.

Interrupts
~~~~~~~~~~

``o_irq_tdiff`` pulses for each new ``TIME_DIFF``. ``o_irq_err`` pulses for one
clock in the clock after any clock in which a ``DG_STATUS`` bit is set, whether
or not the bit was already set.

A bit is set at the end of the clock of its event, so a read on the register
path sees it from the next clock, in which ``o_irq_err`` pulses. The events
fall in these clocks, counted as elsewhere in this section (a strobe in clock
n, a frame end sampled at edge F):

.. list-table::
   :header-rows: 1

   * - Bit
     - Clock of the event
   * - NOT_READY
     - n + 3 for a system-time read, or F for a difference
   * - SPACING
     - The clock of the early byte strobe, frame end or start of frame. F for
       a difference that finds the previous one undelivered, F + 43 for a
       missing result
   * - BAD_FRAME
     - F, whatever the frame wrote
   * - ABORT
     - The clock of the aborting start of frame
   * - PARTIAL
     - F
   * - STALE
     - F or F + 43 (`Reference writes`_)
   * - RANGE
     - F + 43
   * - SPEED
     - F
   * - CIRC, OLD_DELAY
     - F
   * - IGNORED
     - n. ``DG_IGNORED`` counts the byte at the end of the same clock

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x048
     - ``DELAY``
     - RW
     - 0
     - Propagation delay, unsigned {ns[23:0], frac[7:0]}
   * - 0x04C
     - ``TIME_DIFF``
     - RO
     - 0
     - Last time difference, signed {ns[23:0], frac[7:0]}
   * - 0x050, 0x054
     - ``OFFSET_LO``, ``OFFSET_HI``
     - RW, 64-bit
     - 0
     - Offset, signed ns
   * - 0x058
     - ``DG_STATUS``
     - RO, W1C
     - 0
     - [10:0] sticky error bits, see the next table. [16] DELAY_STALE (RO).
       Bits 9, 10 and 16 are those of section `Cable redundancy`_
   * - 0x05C
     - ``DG_IGNORED``
     - RO, write clears
     - 0
     - [15:0] ignored datagram write bytes, saturating. A host write with at
       least one byte strobe of the register set clears it, and one with every
       strobe of the register low leaves it

.. list-table:: DG_STATUS
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - [0]
     - NOT_READY
     - A system-time byte or a difference found no compensated time
   * - [1]
     - SPACING
     - The byte interface broke its spacing (see above)
   * - [2]
     - BAD_FRAME
     - A frame ended bad
   * - [3]
     - ABORT
     - A port-0 start of frame aborted an open frame
   * - [4]
     - PARTIAL
     - A reference write was neither bytes 0 to 3 nor bytes 0 to 7
   * - [5]
     - STALE
     - A difference was dropped because of a step
   * - [6]
     - RANGE
     - A time difference saturated
   * - [7]
     - IGNORED
     - A datagram write to a register it may not write was ignored
   * - [8]
     - SPEED
     - A difference was dropped because the frame's speed differs from the
       one recorded with ``DELAY``

Bits that the tables do not list read as zero and ignore writes. A bit that is
set and written with one in the same clock stays set. A write that clears
``DG_IGNORED`` in the clock of an ignored byte leaves it at 1.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A datagram commit and an APB write of ``OFFSET`` or ``DELAY`` that
       compete for the register path in one clock
     - The register path takes the datagram access first and the APB write
       later, so the APB value stays. Each of the two writes steps the time
       by its own change of ``OFFSET``, three clocks after it is on the path.
       Section `Datagram commits and host writes`_ gives the outcome for every
       host setup edge around the frame end
   * - A datagram that reads and writes system time
     - The read returns the compensated time and the write is a reference write
       of the same frame. A reference node that does this updates
       ``TIME_DIFF`` only
   * - A datagram that reads and writes ``OFFSET`` or ``DELAY``
     - The read returns the register before the datagram. The write commits at
       the good frame end
   * - A frame that writes ``OFFSET`` and makes a reference write
     - The frame's own offset step lands in clock F + 5 or later, before the
       delivery clock F + 43, so a step other than zero drops the difference
       with STALE in clock F + 43. The difference was taken against the time
       before the step and would steer the servo the wrong way. A commit that
       leaves ``OFFSET`` unchanged raises no strobe, and the difference is
       delivered
   * - A port-0 start of frame before the frame end (abort)
     - Staged writes and the difference are discarded, ABORT is set, the new
       frame opens
   * - A step during a frame
     - Reads still return the frame's compensated time. The frame's difference
       is dropped with STALE
   * - A write of ``DELAY`` in the clock of a port-0 start of frame
     - The write records the speed of the start of frame before it, not the
       speed of the one in its own clock
   * - A frame that writes ``DELAY`` and makes a reference write
     - The difference is compared with the speed recorded before the frame
       end, and the commit then records the frame's own speed

Reset
~~~~~

Reset clears the registers, the frame context, the snapshot and the read
pipeline. A strobe sampled four edges before the first edge that samples
``i_rst_n`` low still returns its byte in the first clock of reset, and no
later strobe taken before or during reset returns one.
``OFFSET`` returns to zero, the recorded speed and the speed of the last
port-0 start of frame are cleared, and a reset drops an offset step that has not
landed, as it drops every request of the time base. A difference that waits
for its delivery clock is dropped without setting a status bit, and
``o_tdiff_valid`` is low in every clock in which ``i_rst_n`` is low.
