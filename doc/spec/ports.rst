Port receive latches
--------------------

The receive latches stamp the start of frame on every port against system time
and give the master ready-made receive times and loop differences. Port 0 is
the processing port. Every port-0 start of frame that the latches accept opens a
frame context, and ports 1 to 3 then capture the first start of frame that comes
back on them. A measurement is armed by a write to ``RX_ARM`` and keeps one
frame's captures, converted by the sequencer, until the next arm.

Captures
~~~~~~~~

A port-0 start of frame sampled at edge E captures the raw time
``raw0 = {time(E).ns, time(E).frac[31:24]}``, its phase code ``c0`` and its
speed bit ``g0``, and requests ``JOB_FRAME`` with the delay and offset in force.
Its results are kept for the frame:

.. code::

   t0     = raw0 - K(g0, c0)                                    (mod 2^72)
   local0 = t0 - OFFSET_IN_FORCE * 256                          (mod 2^72)

The offset in force is the offset that the datagram engine applies (section
`Time-datagram engine`_). If it changes while the frame is converted, a step
lands inside the frame and any measurement of it is flagged invalid (see
`Steps during a measurement`_).

After every accepted port-0 start of frame, each built port k of 1 to 3 captures
the first start of frame that arrives on it, sampled at edge E, into its own
holding slot (a reversed port takes an earlier one, section `Cable
redundancy`_):

.. code::

   rawk = {time(E).ns[31:0], time(E).frac[31:24]}               (40 bits)
   tk   = rawk - K(gk, ck)                                      (mod 2^40)

K(g, c) is the correction of `Timestamps and phase codes`_ for the speed bit g
(1455 + 30c at 100 Mb/s, 1928 + 16c at 1 Gb/s), taken with the code and speed
bit of the same event.

Later starts of frame on that port are ignored until the next port-0 start of
frame. The capture happens whether or not a measurement is armed, because a
short loop returns the frame long before the arm byte arrives. A port-k start of
frame in the same clock as an accepted port-0 start of frame is ignored, so a
port never pairs a frame with itself.

Arming
~~~~~~

You arm a measurement by writing ``RX_ARM``. The data are ignored and any
written byte of the register arms. Both ends of every loop difference always
come from one frame.

* A datagram write arms the current frame, the one opened by the last accepted
  port-0 start of frame. Port 0 takes that frame's time and each port k takes
  its first capture after that start of frame, whether it is already held or
  still to come.
* A host write (APB) leaves the arm pending. It takes effect at the next
  accepted port-0 start of frame and then behaves as a datagram arm of that
  frame. A host arm in the same clock as a port-0 start of frame waits for the
  following one.

A datagram arm in the same clock as an accepted port-0 start of frame arms the
frame that this start of frame opens.

The arm acts in the clock in which its write reaches the unit on the register
path. A datagram arm is forwarded at its byte (section `Time-datagram engine`_),
so the frame being armed is the one carrying the byte. Once a measurement has
started on the current frame, by a datagram arm or by a host arm at its start
of frame, every further datagram byte of ``RX_ARM`` in that frame has no
effect. This holds while the measurement runs and after it has completed, and
a pending host arm stays pending.

When a measurement starts, ``RX_STATUS`` bits DONE, INVALID, VALID and
LOOP_RANGE are cleared, and ``RX_ARM`` bit ARMED is set. A port-0 value that is
already converted is written at once. Each port k is converted as soon as its
capture and the port-0 value are both present, through ``JOB_PORTk`` with
``b = t0[39:0]`` and ``c = FWDk``. The job reads ``FWDk`` and its speed tag in
``FWD_SPEED`` in its grant clock, so a write of either that is on the register
path in clock w is used by jobs granted from clock w + 1 on. Write ``FWDk``
while no measurement runs. The registers receive:

.. list-table::
   :header-rows: 1

   * - Register
     - Value
   * - ``RX0_LO``, ``RX0_HI``
     - ``local0[71:8]``, the local time of port 0 in ns
   * - ``RXk``
     - ``localk[39:8]`` with ``localk = (tk - OFFSET_IN_FORCE * 256) mod 2^40``
   * - ``RX_FRAC``
     - The fraction byte ``[7:0]`` of ``local0`` and of each ``localk``
   * - ``LOOPk``
     - ``d = ((tk - t0[39:0]) mod 2^40) - FWDk`` as a signed number, written as
       signed ``{ns[23:0], frac[7:0]}``

If ``d`` lies outside -2^31 to 2^31 - 1 (units of 2^-8 ns), ``LOOPk`` saturates
to 0x8000_0000 or 0x7FFF_FFFF and bit LOOP_RANGE of port k is set. The master
computes each propagation delay from ``LOOPk`` alone. The wrap of the 32-bit
nanosecond counter between port 0 and port k is handled by the modulo.

The pairing assumes that the master has no other frame in flight on the loop
while it measures it, as masters arrange.

``JOB_PORTk`` is requested from clock x + 1 until its grant, where x is the
first clock in which all of these hold:

* the measurement needs port k, from the clock after the measurement starts,
* the port holds its capture, from the clock after its start of frame (for a
  reversed port, section `Cable redundancy`_, from the clock after the port-0
  start of frame that takes it),
* t0 is known, from the clock after the measured frame's last ``JOB_FRAME``
  result, or from the clock after a datagram arm that finds port 0 already
  converted. With ``LOOP_DIFF_EN`` = 0 the job does not wait for t0.

A held capture whose t0 arrives in the clock s of an accepted port-0 start of
frame (the case of subsection `Busy slots and lost arms`_) is raised in clock
s and requested from s + 1. The grant follows the rules of section `Arithmetic
sequencer`_.

Completion
~~~~~~~~~~

A measurement is complete when ``RX0`` is written and every built port k of 1 to
3 has either written ``RXk`` (and ``LOOPk``) or been closed without a capture by
the next accepted port-0 start of frame. A port that never sees the frame come
back therefore completes at the next port-0 start of frame, and its VALID bit
stays clear with its registers unchanged. ARMED falls and DONE is set at the
end of the clock before the completion clock, so a read in the completion clock
already shows them, and the ``IRQ_RX_DONE`` event pulses for one clock in the
completion clock:

* the clock after the last register write of the measurement, when that write
  is a conversion result at the end of clock r (completion in clock r + 1),
* the clock after the closing port-0 start of frame in clock s (completion in
  clock s + 1),
* two clocks after the arm with ``NUM_PORTS`` = 1, when a datagram arm in
  clock a finds port 0 already converted and writes ``RX0`` at the end of
  clock a (completion in clock a + 2).

Gigabit ports
~~~~~~~~~~~~~

With ``GBE_EN`` = 1 every built port can run at 100 Mb/s or at 1 Gb/s, and one
node can mix speeds. The speed bit ``g`` of a start of frame on port p is
``i_sof_gbe[p]``. With ``GBE_EN`` = 0 it is 0 for every event, none of the
status bits below is ever set and ``FWD_SPEED`` reads zero. The speed bit is
captured with the raw time and the code and travels with them to the
conversion, so a port that changes speed between frames needs no register
write.

A gigabit start of frame with code 30 or 31 is converted as code 29, and it is
otherwise captured as usual. Such an event on a built port in clock s, whether
it is captured or not, sets the sticky bit CODE_RANGE at the end of clock
s + 1. A 100 Mb/s event never sets it, whatever bit 4 of its code holds.

Each built port keeps the speed of its last start of frame, counting every
start of frame on the port outside reset, captured or not. The first one after
reset only records its speed. A start of frame in clock s at the other speed
sets the port's sticky bit SPEED_CHANGED at the end of clock s + 1, raises the
``IRQ_SPEED`` event in clock s + 1 and records the new speed. Starts of frame
on several ports in one clock count each.

``RX_STATUS`` bit SPEED of port p holds the speed bit of the capture that
wrote ``RXp`` in the current measurement. It is set with VALID bit p and
cleared when a measurement starts, so the master can pick the forwarding
constant and cable model that fit.

A forwarding constant holds only for the speeds at which it was measured. Each
``FWDk`` therefore has a speed tag in ``FWD_SPEED``: the speed of port 0 and the
speed of port k that the constant belongs to. Write the tag with the constant.
``JOB_PORTk`` reads the tag in its grant clock, like ``FWDk``, and compares it
with the speed bits of the measured frame's port-0 capture and of the port-k
capture:

* Tag and speeds match: ``LOOPk`` is formed as above. A loop difference across
  a pair of mixed speeds is exact, because each end carries its own
  correction.
* They differ: ``RXk`` and its ``RX_FRAC`` byte are written, VALID bit k is set,
  and ``LOOPk`` keeps its previous value. LOOP_RANGE bit k is not set, and the
  sticky bit TAG_MISMATCH of port k is set in the clock in which VALID bit k
  is set.

With ``LOOP_DIFF_EN`` = 0 no loop difference is formed, no tag is compared and
TAG_MISMATCH is never set.

When port 0 is slower than port k, the frame-processing unit must store part
of the frame before it can forward it at the higher rate. The forwarding time
then depends on the frame length, and a constant measured with one frame length
holds only for that length. In the other direction, a node whose port k is
slower than its port 0 must store a frame that returns on port k before it
forwards it upstream at the higher rate. That time also depends on the frame
length, and it lands in the loop difference of the node upstream, which no
forwarding constant of this node covers. Measure loops with frames of the
length that the constants and the master's model assume.

Steps during a measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~

A step of system time that lands inside a measurement makes its values
inconsistent. The measurement is flagged with INVALID if the step strobe of the
time base is high in any clock from the clock of the measured frame's port-0
start of frame to the clock of the last conversion result of a value it keeps
(port 0 always, and each port k that captured). INVALID is set together with
DONE, at the end of the clock before the completion clock. Steps while the
measurement only waits for ports that never capture do not count. Repeat a
flagged measurement.

Busy slots and lost arms
~~~~~~~~~~~~~~~~~~~~~~~~

A capture never overwrites a value that is waiting for its conversion. Two
events can find their slot busy, and both are ignored and set the sticky bit
OVERRUN:

* A port-0 start of frame that arrives while the previous frame is still being
  converted (before the clock of its last ``JOB_FRAME`` result; one in that same
  clock is accepted). The latches keep the previous frame as the current one.
  With the byte-interface spacing this cannot happen, because port-0 starts of
  frame are then at least 84 clocks apart. The block checks that spacing with
  an assertion.
* The first start of frame on port k after a port-0 start of frame, while the
  slot still holds the previous frame's capture waiting for its conversion
  grant. That port then has no capture for the new frame.

OVERRUN is set at the end of the clock in which the start of frame is ignored,
which for a reversed port is the clock s of the port-0 start of frame (section
`Cable redundancy`_).

A port-0 start of frame that is accepted in the clock of the previous frame's
last ``JOB_FRAME`` result, which also breaks the spacing, closes only the ports
of a running measurement that have no capture. A port that holds its capture
converts it as usual.

A datagram arm while a measurement of an earlier frame is still converting is
ignored and sets the sticky bit ARM_LOST. This includes an arm in the clock of
an accepted port-0 start of frame, which would otherwise arm the new frame. A
datagram arm before the first port-0 start of frame after reset has no frame and
is ignored without a status bit. A datagram arm that starts a measurement
cancels a pending host arm, and a datagram arm that is ignored leaves it
pending. A host arm that is pending when a port-0 start of frame arrives while
conversions of the previous measurement still run stays pending until the next
port-0 start of frame.

If the next measurement starts in the clock in which DONE is set, or in the
completion clock, the ``IRQ_RX_DONE`` event still pulses, and DONE, INVALID,
VALID and LOOP_RANGE describe the new measurement.

Registers
~~~~~~~~~

Removed ports (``NUM_PORTS``) and, with ``LOOP_DIFF_EN`` = 0, ``LOOP1`` to
``LOOP3``, ``FWD1`` to ``FWD3`` and ``FWD_SPEED`` read as zero and ignore
writes, and so does ``FWD_SPEED`` with ``GBE_EN`` = 0. The tag bits of a removed
port read as zero. Offset 0x12C is not mapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``RX_ARM``
     - RO, write arms
     - 0
     - Write: any byte arms. Read: [0] ARMED, a measurement is running,
       [1] PENDING, a host arm waits for the next port-0 start of frame
   * - 0x104
     - ``RX_STATUS``
     - RO, W1C
     - 0
     - See the next table
   * - 0x108, 0x10C
     - ``RX0_LO``, ``RX0_HI``
     - RO, 64-bit
     - 0
     - Port 0 local receive time, ns [63:0]
   * - 0x110, 0x114, 0x118
     - ``RX1``, ``RX2``, ``RX3``
     - RO
     - 0
     - Port k local receive time, ns [31:0]
   * - 0x11C
     - ``RX_FRAC``
     - RO
     - 0
     - [7:0] port 0, [15:8] port 1, [23:16] port 2, [31:24] port 3 fraction
       (2^-8 ns)
   * - 0x120, 0x124, 0x128
     - ``LOOP1``, ``LOOP2``, ``LOOP3``
     - RO
     - 0
     - Loop difference, signed {ns[23:0], frac[7:0]}
   * - 0x130, 0x134, 0x138
     - ``FWD1``, ``FWD2``, ``FWD3``
     - RW
     - ``FWD_DEFAULT``
     - Forwarding constant, unsigned {ns[23:0], frac[7:0]}
   * - 0x13C
     - ``FWD_SPEED``
     - RW
     - 0
     - Speed tag of ``FWDk``, 1 for 1 Gb/s: bit 2k - 2 the speed of port 0,
       bit 2k - 1 the speed of port k ([1:0] ``FWD1``, [3:2] ``FWD2``,
       [5:4] ``FWD3``). [13:8] hold the tags of ``RFWD1`` to ``RFWD3``
       (section `Cable redundancy`_)

.. list-table:: RX_STATUS
   :header-rows: 1

   * - Bits
     - Name
     - Access
     - Meaning
   * - [0]
     - DONE
     - W1C
     - A measurement completed. Cleared when a measurement starts
   * - [1]
     - INVALID
     - W1C
     - The completed measurement had a step inside it. Cleared when a
       measurement starts
   * - [2]
     - OVERRUN
     - W1C
     - A start of frame was ignored because its slot was busy
   * - [3]
     - ARM_LOST
     - W1C
     - A datagram arm was ignored because the previous measurement was still
       converting
   * - [4]
     - CODE_RANGE
     - W1C
     - A gigabit start of frame came with code 30 or 31
   * - [11:8]
     - VALID
     - RO
     - Bit p: ``RXp`` (and ``LOOPp``) hold a value of the current measurement.
       Cleared when a measurement starts
   * - [15:13]
     - LOOP_RANGE
     - RO
     - Bit 12 + k: ``LOOPk`` saturated. Cleared when a measurement starts
   * - [19:16]
     - SPEED
     - RO
     - Bit 16 + p: ``RXp`` was captured at 1 Gb/s. Set with VALID bit p and
       cleared when a measurement starts
   * - [23:21]
     - TAG_MISMATCH
     - W1C
     - Bit 20 + k: a port-k conversion found speeds other than the tag of
       ``FWDk``, or of ``RFWDk`` for a reversed capture, and left ``LOOPk``
       unchanged
   * - [27:24]
     - SPEED_CHANGED
     - W1C
     - Bit 24 + p: a start of frame on port p came at the other speed than the
       one before it
   * - [31:29]
     - REV
     - RO
     - Bit 28 + k: ``RXk`` was captured reversed (section `Cable
       redundancy`_)

A sticky bit that is set and written with one in the same clock stays set. A
measurement that starts in the clock in which a status bit is written clears it
as listed.

Reset
~~~~~

Reset clears every register of the unit, the pending arm and all slots.
``FWD1`` to ``FWD3`` of built ports return to the build parameter
``FWD_DEFAULT``, ``FWD_SPEED`` returns to zero, and every port forgets
the speed of its last start of frame. After reset the latches wait for a port-0
start of frame, and starts of frame on ports 1 to 3 before it are ignored.
