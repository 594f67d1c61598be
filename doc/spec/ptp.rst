PTP time domain
---------------

With ``PTP_EN`` = 1 the block keeps a second clock beside system time: PTP
time, which a PTP stack in host software steers to its grandmaster while the
drift servo keeps steering system time to the EtherCAT reference. Both clocks
advance on the same edges of ``i_clk``, so a time pair taken in one clock
relates them exactly. PTP time has the system time format, 64-bit nanoseconds
with a 32-bit fraction, and its own rate trim, load and step. The time pair
takes both clocks at once, on request or at a SYNC0 edge, and each LATCH input
can stamp either clock. The domain adds no port and no sequencer job.

In this section P(k) is the PTP time in clock k and T(k) the system time in
clock k (section `Time base`_).

PTP counter
~~~~~~~~~~~

In every clock without a landing request PTP time advances by

.. code::

   P(k+1) = P(k) + 1 ns + (0xE000_0000 + PTP_TRIM(k)) * 2^-32 ns

where ``PTP_TRIM(k)`` is the value that a read of ``PTP_TRIM`` on the
register path in clock k returns. The drift servo never moves this rate. The
PTP stack owns it, as it owns the frequency of any PTP hardware clock.

A write of ``PTP_TRIM`` on the register path in clock c is saturated to
±4,026,531 (±500 ppm of the tick) as it is written. ``PTP_TRIM`` reads the
held value from clock c + 1, and the increment from P(c + 1) to P(c + 2) is the
first to use it. The write is not slew-limited. Bytes whose strobe is low count
as zero, and a write with every strobe low changes nothing.

``PTP_LOAD`` and ``PTP_STEP`` are write-only 64-bit command registers that
behave exactly as ``LOAD`` and ``STEP`` of the time base. The high-word write
with at least one strobe set, on the path in clock c, makes the request. It
lands at the edge that ends clock c + 2, and P(c + 3) is the first time to show
it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request in clock c
     - PTP time in clock c + 3
   * - Load of L
     - P(c + 3) = L ns with a fraction of zero
   * - Step by D (signed)
     - P(c + 3) = P(c + 2) + increment + D ns

The increment is the one of clock c + 2. A load always lands, and a step of
zero is dropped. The counter has the structure of the time base, so every
64-bit step lands in one edge, including a step of -1 ns or across the wrap of
the low word, and no reader sees a torn value. The register path carries one
access per clock, so a PTP load and a PTP step never arrive in one clock. Two
requests on consecutive clocks land on consecutive clocks, each with its own
strobe.

A landed PTP load or step raises the PTP step strobe for one clock, clock
c + 3. It reaches only the LATCH unit and the time pair. It disarms no SYNC
compare, discards no port measurement and raises no ``IRQ_STEP``. A system
load or step does not move PTP time, and a PTP load or step does not move
system time. The two counters share the request pipeline
of the time base, and the register path carries one request per clock, so a
system request and a PTP request never land in one clock.

Reading PTP time
~~~~~~~~~~~~~~~~

``PTP_TIME`` reads like ``SYSTIME``. A host read of ``PTP_TIME_LO`` on the path
in clock c returns P(c).ns[31:0], snapshots P(c).ns[63:32] for the following
``PTP_TIME_HI`` read and stores P(c).frac, which ``PTP_TIME_FRAC`` returns to
host reads until the next ``PTP_TIME_LO`` read, and zero before the first. A
datagram read of the ``PTP_TIME`` group reads the whole of P(c) in the clock c
of its read access, and a datagram read of ``PTP_TIME_FRAC`` returns the
current fraction.

Two software stacks
~~~~~~~~~~~~~~~~~~~

A drive with this domain usually runs two software stacks on one APB port.
The PTP stack owns the PTP block (0x400 to 0x45F), and the DC driver owns every
other register. Outside the PTP block the PTP stack writes only bits that act
when written as one (LATCH arm bits, NEW, OVERRUN and ``IRQ_STATUS`` bits), so
neither stack needs a read-modify-write of a register of the other. The
LATCH domain bits sit in ``PTP_CTRL`` for this reason, so that no
read-modify-write of ``LATCH_CTRL`` by one stack can undo a write of the
other.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Registers
     - DC driver
     - PTP stack
   * - PTP block (``PTP_CTRL``, ``PTP_TRIM``, ``PTP_TIME``, ``PTP_LOAD``,
       ``PTP_STEP`` and the pair registers)
     - Reads
     - Writes and reads
   * - ``LATCH_CTRL`` mode bits (byte 0)
     - Writes, also for the inputs in the PTP domain
     - Never writes
   * - ``LATCH_CTRL`` arm bits (byte 1)
     - Arms its own inputs
     - Arms the inputs in the PTP domain, writing byte 1 alone
   * - ``LATCH_STATUS``, timestamps and ``LATCH_FRAC``
     - Reads its own slots and clears their NEW and OVERRUN bits
     - Reads the slots of the inputs in the PTP domain and clears their NEW
       and OVERRUN bits
   * - ``IRQ_ENABLE``
     - Writes every enable, ``IRQ_PAIR`` included, because the stacks share
       its bytes
     - Never writes
   * - ``IRQ_STATUS``
     - Clears its own bits
     - Clears ``IRQ_PAIR`` and the LATCH bits of its inputs
   * - Every other register
     - Writes and reads
     - Reads at most

The host interface keeps a second low-word staging register and a second
high-word snapshot for the 64-bit registers of the PTP block (``PTP_TIME``,
``PTP_LOAD``, ``PTP_STEP``, ``PAIR_SYS`` and ``PAIR_PTP``). Each pair follows
the rules of section `64-bit registers`_ on its own set of registers, and an
access of one set never touches the staging or the snapshot of the other. A
``PTP_STEP_LO`` write, an ``OFFSET`` write pair and the ``PTP_STEP_HI`` write,
in that order, therefore step PTP time by the whole 64-bit value. A
``PTP_TIME_LO`` read, a ``SYSTIME`` read pair and the ``PTP_TIME_HI`` read
return one PTP time. Within one set the rules of that section still hold, so
a low-word read of ``PAIR_SYS`` between the two reads of ``PTP_TIME`` replaces
the PTP snapshot.

Time pairs
~~~~~~~~~~

A pair holds the system time and the PTP time of one clock k, each as 64-bit
nanoseconds with an 8-bit fraction: ``PAIR_SYS`` = T(k).ns, ``PAIR_PTP`` =
P(k).ns and ``PAIR_FRAC`` = {P(k).frac[31:24], T(k).frac[31:24]}. You arm the
pair with a mode, and the pair is taken once per arm.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Mode
     - The pair is taken in
   * - ``NOW`` (0)
     - the clock a in which the arm acts
   * - ``SYNC0`` (1)
     - the first clock k after a in which a SYNC0 rising edge is signalled,
       that is the first clock in which ``o_sync0`` is high after a clock in
       which it was low, and the clock of the ``IRQ_SYNC0`` event

An arm that is accepted in clock a clears VALID and STALE and sets MODE at the
end of clock a. A ``NOW`` arm takes the pair in clock a, so VALID is set again
at the end of that clock with the new values and ARMED stays clear. A
``SYNC0`` arm sets ARMED at the end of clock a. The capture in clock k clears
ARMED, sets VALID and sets TRIGGER to the mode that took the pair, all at the
end of clock k, and the ``IRQ_PAIR`` event follows in clock k + 1. An arm while
ARMED is set replaces the mode, so a ``NOW`` arm then takes a pair at once and
clears ARMED. The pair registers change only at a capture, so a reader that
sees VALID reads one consistent pair, by APB or by datagram.

For a ``SYNC0`` pair the SYNC0 target T that you programmed (or read in
``SYNC0_NEXT``) is the time of the edge. With ``FINE_EN`` = 0 the output rises
at the edge that ends the first clock whose time reaches T, and with
``FINE_EN`` = 1 the edge falls on the fine grid one or two clocks after the
compare hit (section `Edge timing`_). In both builds T(k) - T is above zero
and at most two ticks, and the PTP time of the edge is P(k) - (T(k) - T), with
an error far below a picosecond from the rate difference over these few
nanoseconds.

For a ``SYNC0`` pair, a system step whose strobe is high in the capture clock
k is already in T(k), while the edge was placed against T on the time scale
from before the step. For that one pair T(k) - T is off by the step. Both
halves of the pair are from after the step, so the pair still relates the two
clocks and is not STALE.

A ``SYNC0`` arm waits for a rise, and only a running SYNC0 makes one. An arm
while SYNC0 is inactive, or after it has stopped (by a deactivation, at the
end of a single-shot pulse, at a late target or at a refused activation),
stays armed until the first rise after a later activation. A deactivation
while armed leaves the arm in place, and so does a step that drops a pulse,
because neither makes a rise. Nothing but a capture, an arm and a reset
changes ARMED.

One owner
~~~~~~~~~

Either the host or datagrams own the pair, as ``PAIR_DG`` in ``PTP_CTRL``
says, so no arm of one side can replace a pair that the other side waits for
or reads.

* With ``PAIR_DG`` = 0 a host write of ``PAIR_ARM`` with the strobe of byte 0
  set is an arm that acts in the clock c in which it is on the register path.
  A datagram byte written at 0x444 is ignored and counted in ``DG_IGNORED``
  with the IGNORED bit, like a byte of any other address that a datagram
  cannot write.
* With ``PAIR_DG`` = 1 a host write of ``PAIR_ARM`` is ignored without error.
  A datagram byte written at 0x444 in a frame is staged with the frame's other
  writes. Bit 0 is the mode, and a later such byte of the same frame replaces
  it. A good frame end sampled at edge F commits the staged arm, which acts in
  clock F + 8. A bad frame end or an abort discards it, as it discards a staged
  ``OFFSET``.

``PAIR_DG`` is read in the clock in which it decides: the strobe clock of a
datagram byte, the path clock of a host arm, and clock F + 8 for a committed
datagram arm, which is dropped without a count when ``PAIR_DG`` is 0 by then.
A ``PTP_CTRL`` write on the path in clock c changes ``PAIR_DG`` from clock
c + 1, so an arm that decides in clock c still sees the old value. A change of
``PAIR_DG`` leaves ARMED, VALID and the held pair as they are. The register
path carries one access per clock, so the only arms of both sides in one clock
are a host arm on the path in clock F + 8 and a datagram arm acting there, and
``PAIR_DG`` accepts exactly one of them. Every committed datagram arm acts
exactly eight clocks after its frame end, so two committed arms act one after
the other in the order of their frames.

The datagram arm makes no register-path access, so it changes no commit clock
of ``DELAY``, ``OFFSET`` or ``RING`` and no host wait state. For the same
reason an arm byte of a new frame is staged even while commits of the previous
frame end still wait, where a ``DELAY``, ``OFFSET`` or ``RING`` byte would be
dropped (section `Register path accesses`_). Clock F + 8 is the
latest clock in which the frame's own ``OFFSET`` step shows (section `Time
base`_), so a frame that writes ``OFFSET`` and arms a ``NOW`` pair gets a pair
that holds its own step, and the step does not mark the pair STALE.

Steps and STALE
~~~~~~~~~~~~~~~

A pair maps times between the domains only as long as neither clock has been
loaded or stepped since it was taken. STALE is a sticky status bit set at the
end of clock s when VALID is set in clock s and a step strobe of either domain
is high in clock s: a system load, host step or offset step (the time base's
step strobe) or a PTP load or step (the PTP step strobe). An arm clears it.

A step strobe marks the first clock that shows its step, so a pair taken in
the clock of a strobe holds the stepped time in both halves and is not STALE,
and a pair taken in the clock before holds the time from before the step in
both halves and becomes STALE at the strobe. A pair is never half before and
half after one step.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Events in one clock
     - Outcome
   * - Capture and a step strobe of either domain
     - The pair holds the stepped time, STALE stays clear
   * - VALID set, a step strobe and an accepted arm
     - The arm clears VALID and STALE (a ``NOW`` arm takes a new pair that
       holds the step)
   * - A ``SYNC0`` rise and an accepted ``SYNC0`` arm
     - The arm is not taken by that rise but by the next one
   * - A ``SYNC0`` rise and a ``NOW`` arm while a ``SYNC0`` arm waits
     - The ``NOW`` arm takes the pair, ARMED is cleared and the rise takes
       nothing

LATCH inputs in the PTP domain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``PTP_CTRL`` holds one domain bit per LATCH input. An input whose bit is set
in the clock k of an edge stamps PTP time: the slot captures
{P(k).ns, P(k).frac[31:24]} in place of the system time, and the same job with
the same operation count converts it, so the timestamp is

.. code::

   ts = {P(k).ns, P(k).frac[31:24]} - (960 + 30 * c + 15)      (mod 2^72)

The domain bit is taken as it stands at the start of the clock of the edge, so
a write on the path in clock c acts on edges from clock c + 1 on, like a mode
write. Each slot keeps the domain of its capture with the raw time, and a
domain write never changes a capture that waits for its conversion. The
landing writes the slot's DOMAIN bit in ``LATCH_STATUS`` with the timestamp.
STEPPED follows the steps of the slot's own domain: it is one when the step
strobe of that domain was high in any clock from k + 1 to the landing.

Registers
~~~~~~~~~

With ``PTP_EN`` = 0 every register of this table stays mapped, reads as zero
and ignores writes, no flop of the domain remains, DOMAIN reads zero and every
LATCH input stamps system time. Offsets 0x414, 0x428 to 0x43C and 0x45C are
not mapped. Datagrams read every register of the table by the group-snapshot
rule of section `Time-datagram engine`_, and every datagram write to it except
a byte at 0x444 is ignored and counted.

.. list-table::
   :header-rows: 1
   :widths: 12 20 16 8 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400
     - ``PTP_CTRL``
     - RW
     - 0
     - [0] ``LATCH0_PTP`` and [1] ``LATCH1_PTP``, set when input n stamps
       PTP time, written with byte 0. [8] ``PAIR_DG``, set when datagrams own
       the pair, written with byte 1. The bit of a removed LATCH input reads
       zero
   * - 0x404
     - ``PTP_TRIM``
     - RW
     - 0
     - Signed trim in 2^-32 ns per clock, saturated to ±4,026,531 on write
   * - 0x408, 0x40C
     - ``PTP_TIME_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - PTP time, ns
   * - 0x410
     - ``PTP_TIME_FRAC``
     - RO
     - 0
     - PTP fraction, 2^-32 ns, stored at the last host ``PTP_TIME_LO`` read
   * - 0x418, 0x41C
     - ``PTP_LOAD_LO``, ``_HI``
     - WO, 64-bit
     - 0
     - New PTP time in ns. Reads zero
   * - 0x420, 0x424
     - ``PTP_STEP_LO``, ``_HI``
     - WO, 64-bit
     - 0
     - Signed PTP step in ns. Reads zero
   * - 0x440
     - ``PAIR_STATUS``
     - RO
     - 0
     - [0] ARMED, [1] VALID, [2] STALE, [3] MODE of the last accepted arm,
       [4] TRIGGER of the held pair (0 ``NOW``, 1 ``SYNC0``)
   * - 0x444
     - ``PAIR_ARM``
     - WO
     - 0
     - [0] MODE (0 ``NOW``, 1 ``SYNC0``). A write of byte 0 arms. Reads zero
   * - 0x448, 0x44C
     - ``PAIR_SYS_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - System time of the pair, ns
   * - 0x450, 0x454
     - ``PAIR_PTP_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - PTP time of the pair, ns
   * - 0x458
     - ``PAIR_FRAC``
     - RO
     - 0
     - [7:0] system fraction, [15:8] PTP fraction, 2^-8 ns

``PAIR_STATUS`` is the lowest address of the pair block, so a datagram that
reads the whole block reads VALID before the values. The ``IRQ_PAIR`` source
is bit 17 of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

Reset
~~~~~

Reset clears PTP time, ``PTP_TRIM``, ``PTP_CTRL``, the fraction store, the pair
status and registers, a datagram arm on its way and the second staging and
snapshot. In the first clock after reset PTP time is zero, and it advances by
exactly 1.875 ns per clock until the first trim write.

Using the domain
~~~~~~~~~~~~~~~~

A PTP stack steers the domain from timestamps of a reference, typically a
pulse per second or a faster pulse train from a grandmaster-locked device or a
MAC's own clock, on a LATCH input in the PTP domain. Set the input's bit in
``PTP_CTRL``, and have the DC driver put the input in continuous mode. Each
timestamp minus the reference time of its pulse is the phase error of PTP
time. Step once with ``PTP_STEP`` to remove a large error, then write
``PTP_TRIM`` from a PI loop on the errors that follow. A timestamp with
STEPPED set was taken before your step landed, so leave it out of the loop.
The drift servo never trims PTP time, so its corrections of system time do
not disturb this loop.

To place a SYNC0 edge on the PTP time scale, arm a ``SYNC0`` pair and read
the pair after VALID is set. With T the target of that edge, the edge falls
at PTP time ``PAIR_PTP`` - (``PAIR_SYS`` - T). Later targets T + n C map with
the ratio of the two rates, which you take from two pairs or from ``TRIM``
and ``PTP_TRIM``. Re-arm after every step, and check STALE before you use a
held pair.
