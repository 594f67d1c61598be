Host interface
--------------

The host reaches every register through a 32-bit APB4 slave on ``i_clk``. The
host interface owns a single register path that every unit answers on, and the
datagram engine is a second master on that path. The host interface also holds
the identification, control, interrupt and system-time registers itself, and
collects the interrupt events of every unit into ``o_irq``.

APB transfers
~~~~~~~~~~~~~

Every transfer has a setup phase of one clock and an access phase of two clocks
when no datagram access competes for the path in its setup clock, so
``o_pready`` is low for one clock of the access phase (one wait state). The
access is placed on the register path at the end of the setup clock. The
addressed unit answers in the next clock, and the read data and the error flag
are registered from that answer. The table shows a read or write with the setup
phase in clock 0. The transfer completes at the rising edge that ends clock 2.

.. list-table::
   :header-rows: 1
   :stub-columns: 1

   * - Clock
     - 0
     - 1
     - 2
     - 3
   * - ``i_psel``
     - 1
     - 1
     - 1
     - 0 or next setup
   * - ``i_penable``
     - 0
     - 1
     - 1
     - 0
   * - ``o_pready``
     - 0
     - 0
     - 1
     - 0
   * - Register path
     - idle or datagram
     - host access
     - free
     - free
   * - ``o_prdata``, ``o_pslverr``
     -
     -
     - valid
     -

A new setup phase can follow in clock 3, so back-to-back transfers take three
clocks each. ``o_prdata`` is meaningful only with ``o_pready`` high on a read.
``o_pslverr`` is only ever high together with ``o_pready``.

The datagram engine has priority on the path. Each datagram access competes
for the path in one clock and is on the path in the next clock. Section
`Register path accesses`_ gives that clock for every datagram access, counted
from the edge at which its byte strobe or frame end is sampled. A read strobe
of a new group sampled at edge n, for example, competes in clock n + 1 and is on
the path in clock n + 2.

A host access competes from its setup clock S on. It is placed in the first
clock c, at or after S, in which no datagram access competes. The access is then
on the path in clock c + 1, and the transfer completes at the edge that ends
clock c + 2 with c - S + 1 wait states. With datagram accesses competing in k
consecutive clocks starting with S, the transfer therefore has 1 + k wait
states. A datagram access that competes after the host access has been placed
does not delay the transfer, and neither does one that competes before S. The
table shows k = 2, with the two datagram strobes sampled at edges S - 1 and S.

.. list-table::
   :header-rows: 1
   :stub-columns: 1

   * - Clock
     - 0
     - 1
     - 2
     - 3
     - 4
   * - ``i_psel``, ``i_penable``
     - 1, 0
     - 1, 1
     - 1, 1
     - 1, 1
     - 1, 1
   * - Datagram access competes
     - yes
     - yes
     - no
     - any
     - any
   * - Register path
     -
     - datagram
     - datagram
     - host access
     - datagram or free
   * - ``o_pready``
     - 0
     - 0
     - 0
     - 0
     - 1

The datagram engine uses the path for at most one clock per byte strobe and
for two clocks after a good frame end, or three with ``RING_EN`` = 1. With byte
strobes at least two clocks apart, as at 100 Mb/s, its longest run is three
clocks, so a host transfer has at most four wait states. With ``RING_EN`` = 1
the run is four clocks and a transfer has at most five wait states. Byte
strobes on consecutive clocks can hold a host transfer off for as long as they
last.

``i_pprot`` is ignored, so every protection level reaches every register.
``i_paddr[1:0]`` are ignored and the access goes to the 32-bit word at
``i_paddr[11:2]``. On a write, ``i_pstrb`` selects the bytes that are written,
and on a read it is ignored.
A write with every strobe low is still passed to the owning unit, which writes
no byte. A write-only command register (``LOAD``, ``STEP``) takes an unwritten
byte as zero.

Errors
~~~~~~

A transfer ends with ``o_pslverr`` high when no unit maps its word address,
that is when no register of the register map below sits at that address. Such a
read returns zero and such a write changes nothing. Nothing else is an error.
A write to a read-only register, or to a read-only field, is ignored. A
register of a feature removed by a build parameter is still mapped, reads as
zero and ignores writes. A low-word write to a 64-bit register is always
accepted without error, because it is only staged (`64-bit registers`_).

Register path
~~~~~~~~~~~~~

The host interface places at most one access per clock on the register path,
from the host or from the datagram engine. Each unit answers the access with
the 8-byte group that holds the addressed word, and writes the bytes that the
strobes select at the end of the clock in which the access is on the path.

Accesses land in the order in which they are placed, and a read sees every
write that was on the path in an earlier clock. A datagram access that competes
in clock n is on the path in clock n + 1. When a datagram access and a host
access compete in the same clock, the datagram access goes first and the host
access follows in a later clock. A datagram write and a host write of one
register that compete in one clock therefore land in that order, and the host's
value stays. A host write whose setup clock comes before the clock in which the
datagram write competes is placed first, and the datagram value stays, unless
other datagram accesses hold the host write off until after that clock.

Datagram accesses never touch the host's staging and snapshot registers, and a
datagram read returns the current value of a 64-bit register, including the
current fraction for ``SYSTIME_FRAC``. The registers of the host interface
ignore datagram writes, so a datagram can neither change ``CTRL`` nor clear an
interrupt.

Datagram commits and host writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next table gives the outcome of a host write of ``DELAY`` and a ``DELAY``
commit of a good frame end sampled at edge F. The commit competes in clock
F + 1 and is on the path in clock F + 2. The table holds in the same way for a
host write of ``OFFSET_HI`` and an ``OFFSET`` commit when the frame wrote no
``DELAY`` byte. It assumes that no other datagram access competes in clocks
F - 1 to F + 2. A host setup phase sampled at F - 2 or earlier lands before the
commit, and one sampled at F + 3 or later lands after it. When the frame also
wrote ``RING``, its commit competes in the clock after the last ``DELAY`` or
``OFFSET`` commit, and a host write that still waits in that clock waits one
clock more.

.. list-table::
   :header-rows: 1

   * - Host setup phase sampled at edge
     - Host write on the path in clock
     - Transfer completes at edge
     - Value that stays
   * - F - 1
     - F
     - F + 1
     - Datagram
   * - F
     - F + 1
     - F + 2
     - Datagram
   * - F + 1
     - F + 3, after one clock of waiting
     - F + 4
     - Host
   * - F + 2
     - F + 3
     - F + 4
     - Host

When the frame wrote both ``DELAY`` and ``OFFSET``, the ``DELAY`` commit
competes in clock F + 1 and the ``OFFSET`` commit in clock F + 2, on the path in
clock F + 3. A host write of ``DELAY`` then behaves as in the table above,
except that a setup phase sampled at F + 1 or F + 2 also waits for the
``OFFSET`` commit, is on the path in clock F + 4 and completes at F + 5, with
the host value staying. A host write of ``OFFSET_HI`` has these outcomes:

.. list-table::
   :header-rows: 1

   * - Host setup phase sampled at edge
     - Host write on the path in clock
     - Transfer completes at edge
     - Value that stays
   * - F - 1
     - F
     - F + 1
     - Datagram
   * - F
     - F + 1
     - F + 2
     - Datagram
   * - F + 1
     - F + 4, after two clocks of waiting
     - F + 5
     - Host
   * - F + 2
     - F + 4, after one clock of waiting
     - F + 5
     - Host

A datagram arm of ``RX_ARM`` sampled at edge A competes in clock A + 1 and
reaches the receive latches in clock A + 2. With no other datagram access
competing in clocks A - 1 to A + 2, a host write of ``RX_ARM`` with its
setup phase sampled at A - 1 or A is on the path in clock A or A + 1, so its arm
is pending when the datagram arm arrives, and the datagram arm then acts on it
as section `Port receive latches`_ describes. A setup phase sampled at A + 1
waits one clock, and at A + 2 it does not wait. In both cases the host write is
on the path in clock A + 3, after the datagram arm, and its arm stays pending
for the next port-0 start of frame. The transfer completes at edge A + 4.

64-bit registers
~~~~~~~~~~~~~~~~

A 64-bit register occupies one 8-byte group, with the low word at the lower
address. The 64-bit registers are ``SYSTIME``, ``LOAD``, ``STEP``, ``OFFSET``,
``RX0``, ``SYNC0_START``, ``SYNC0_NEXT``, ``SYNC1_NEXT`` and the four LATCH
timestamps. Other registers are 32 bits wide, even where two of them share a
group.

Reading. A host read of the low word returns the low word and takes a snapshot
of the high word in the same clock, tagged with the register. The next host read
of the high word of that register returns the snapshot and releases it. The
host interface keeps one snapshot only.

* A high-word read returns the current high word when the snapshot holds
  another register or none.
* A low-word read of another 64-bit register replaces the snapshot, so an
  interleaved read of two 64-bit registers can tear the first one.
* Reads of 32-bit registers, writes and datagram accesses leave the snapshot
  as it is.
* A second high-word read after the first returns the current high word.
* A host write to the register between the two reads leaves the snapshot as it
  was, so the high-word read returns the value from before the write.
* A low-word read of ``SYSTIME_LO`` also stores the fraction.
  ``SYSTIME_FRAC`` returns that stored fraction for any number of reads until
  the next ``SYSTIME_LO`` read, and zero before the first.

Read ``SYSTIME_LO``, then ``SYSTIME_HI`` and ``SYSTIME_FRAC`` in either order,
to get all 96 bits of one clock. That clock is the one in which the
``SYSTIME_LO`` read is on the register path, the first clock of its access phase
when no datagram access delays it. The same low-then-high order gives a
consistent value for every other 64-bit register.

Writing. A host write of the low word is not passed on. It is staged with its
byte strobes and tagged with the register, and the transfer completes without
error. A host write of the high word passes the whole group to the owning unit
in one access, so the unit sees all 64 bits change at once. That access carries
the staged low word with its strobes when the staging holds the same register,
and carries no low-word strobes otherwise. The host interface keeps one staging
register.

.. list-table::
   :header-rows: 1

   * - Host writes, in order
     - Outcome
   * - Low of A, high of A
     - One access to A with both words and the strobes of both writes. The
       staging is empty afterwards.
   * - High of A, nothing staged for A
     - One access to A with the high word alone. The low bytes of A keep their
       value, or count as zero in a command register.
   * - Low of A, high of B
     - One access to B with its high word alone. The low word of A stays staged
       for a later high-word write of A.
   * - Low of A, low of B, high of A
     - The staged word of A is replaced by that of B, so A receives its high
       word alone. The staging keeps the word of B.
   * - Low of A twice, high of A
     - The second low word and its strobes replace the first.
   * - Low of A, then reads, 32-bit writes or datagram accesses, high of A
     - The accesses between leave the staging alone. A receives both words.
   * - Low of A, high of A with every strobe low
     - One access to A with the staged low word and its strobes and no
       high-word byte. The staging is empty afterwards. For ``LOAD`` and
       ``STEP`` the access requests nothing (section `Time base`_).

A read-only 64-bit register is staged in the same way, so a low-word write to
it can displace a pending low word of another register. A reset empties the
staging and the snapshot.

With ``PTP_EN`` = 1 the 64-bit registers of the PTP block (``PTP_TIME``,
``PTP_LOAD``, ``PTP_STEP``, ``PAIR_SYS`` and ``PAIR_PTP``) have a staging
register and a snapshot of their own, which follow the rules above among
themselves and never touch those of the other 64-bit registers (section `PTP
time domain`_, subsection Two software stacks).

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A datagram access and a host access that compete in the same clock
     - The datagram access is on the path first. The host access is placed in
       the first clock in which no datagram access competes
   * - A datagram write and a host write of one register that compete in the
       same clock
     - The datagram write lands first, so the host value stays
       (`Datagram commits and host writes`_)
   * - A datagram commit of ``OFFSET`` between the host's low-word and
       high-word writes of ``OFFSET``
     - The commit lands first. The host pair then writes both of its words
       in one access, and its bytes replace those of the commit
   * - A unit update of a register in the clock in which a host read of it is
       on the path
     - The read returns the value from before the update, and a low-word read
       snapshots the high word from before the update too
   * - An interrupt event and a host clear of the same bit in one clock
     - The bit stays set
   * - A datagram write and a host write of ``CTRL``, ``IRQ_STATUS`` or
       ``IRQ_ENABLE``
     - The datagram write is ignored

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - build
     - [2:0] ports built (``NUM_PORTS``), [5:4] LATCH inputs built
       (``NUM_LATCH``), [8] SYNC1 built, [9] fine codes built, [10] holdover
       built, [11] loop differences built, [12] gigabit ports built, [13] cable
       redundancy built, [14] PTP time domain built, [23:16] version, major
       in [23:20] and minor in [19:16] (0x13, release 1.3), [31:24] magic number (0xDC)
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``SERVO_EN``, the servo may steer the trim, [1] ``REFERENCE``, this
       node is the reference
   * - 0x008
     - ``IRQ_STATUS``
     - RO, W1C
     - 0
     - [17:0] one sticky bit per interrupt source
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [17:0] one enable bit per interrupt source
   * - 0x020
     - ``SYSTIME_LO``
     - RO
     - 0
     - System time ns[31:0]
   * - 0x024
     - ``SYSTIME_HI``
     - RO
     - 0
     - System time ns[63:32]
   * - 0x028
     - ``SYSTIME_FRAC``
     - RO
     - 0
     - System time fraction, 2^-32 ns, stored at the last ``SYSTIME_LO`` read

Bits not listed read as zero and ignore writes. ``ID`` reads 0xDC13_7F24 in the
default build and 0xDC13_0001 in the minimal build. ``CTRL`` drives the servo,
the monitor and the datagram engine (sections `Drift servo and monitor`_ and
`Time-datagram engine`_).

Interrupts
~~~~~~~~~~

Every interrupt source pulses an event for one clock. The event sets its bit in
``IRQ_STATUS`` at the end of that clock, and the bit stays set until the host
writes a one to it. When an event and a clear of the same bit meet in one clock,
the bit stays set. ``o_irq`` is a register that is high when at least one bit
is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. For an enabled bit it rises
two clocks after the event clock. A host write of ``IRQ_STATUS`` or
``IRQ_ENABLE`` that is on the register path in clock c changes the bits at the
end of clock c, and ``o_irq`` follows in clock c + 2, the clock after the
transfer completes. A clear of the last enabled bit therefore takes ``o_irq``
low in that clock, and so does a write that disables it, while enabling a bit
that is already set raises ``o_irq`` there.

A source that the build leaves out has neither a status bit nor an enable
bit. Both read as zero and ignore writes. These are ``IRQ_SYNC1`` without
``SYNC1_EN``, ``IRQ_LATCH0`` and ``IRQ_LATCH_OVERRUN`` with ``NUM_LATCH`` = 0,
``IRQ_LATCH1`` with ``NUM_LATCH`` below 2, ``IRQ_SPEED`` without ``GBE_EN``,
``IRQ_LINK`` without ``RING_EN`` and ``IRQ_PAIR`` without ``PTP_EN``.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Raised by
   * - 0
     - ``IRQ_SYNC0``
     - SYNC generator, SYNC0 pulse
   * - 1
     - ``IRQ_SYNC1``
     - SYNC generator, SYNC1 pulse
   * - 2
     - ``IRQ_SYNC_ERR``
     - SYNC generator, late start, late target or refused configuration
   * - 3
     - ``IRQ_SYNC_OVERRUN``
     - SYNC generator, edge due before an acknowledge
   * - 4
     - ``IRQ_RX_DONE``
     - Port receive latches, armed measurement complete
   * - 5
     - ``IRQ_TIME_DIFF``
     - Datagram engine, time difference applied
   * - 6
     - ``IRQ_DG_ERR``
     - Datagram engine, error status
   * - 7
     - ``IRQ_LATCH0``
     - LATCH unit, new timestamp on input 0
   * - 8
     - ``IRQ_LATCH1``
     - LATCH unit, new timestamp on input 1
   * - 9
     - ``IRQ_LATCH_OVERRUN``
     - LATCH unit, slot overrun
   * - 10
     - ``IRQ_LOCK``
     - Monitor, lock state change
   * - 11
     - ``IRQ_PHASE_ALARM``
     - Monitor, phase alarm
   * - 12
     - ``IRQ_FREQ_ALARM``
     - Monitor, frequency alarm
   * - 13
     - ``IRQ_REF_LOST``
     - Monitor, reference lost
   * - 14
     - ``IRQ_STEP``
     - Time base, a load or step has landed
   * - 15
     - ``IRQ_SPEED``
     - Port receive latches, a start of frame at the other speed than the
       port's last one
   * - 16
     - ``IRQ_LINK``
     - Port receive latches, a link change on a built port
   * - 17
     - ``IRQ_PAIR``
     - PTP time domain, a time pair taken

The unit sections say exactly when each event is raised. A source of a feature
that is not built never sets its bit.

Reset
~~~~~

No transfer completes during reset, because ``o_pready`` is low in every clock
of reset (section `Clock, reset and time`_). The control and interrupt
registers clear, and the staging and the snapshot are emptied. A transfer whose
setup phase falls in the first clock after reset completes normally, in three
clocks.

A transfer that is still in its access phase when reset is asserted is not
completed during reset. The host port takes it up again in the first clock after
reset, as if that clock were its setup phase, and completes it at the edge that
ends the third clock after reset, as it would complete a transfer set up in the
first clock after reset. A write of such a transfer lands after reset. The same
holds for a transfer whose setup phase falls in a clock of reset, the first and
the last one included.

Register map
~~~~~~~~~~~~

Every register of the block, with its owner. Access is RW (read and write), RO
(read only), WO (write only, reads zero) or W1C (write one to clear). Two
entries such as "RO, W1C" give the read and the write behaviour, and "write
arms" or "write clears" means that a write of any byte acts, whatever its data.
A read changes no register. A host read changes only the snapshot and the
stored fraction of the host interface (`64-bit registers`_), and a datagram
read only the snapshot of the datagram engine (section `Time-datagram
engine`_). The fields
are in the owner's section. An address that is not in this table returns an
error.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Owner
     - Access
     - Width
   * - 0x000
     - ``ID``
     - Host interface
     - RO
     - 32
   * - 0x004
     - ``CTRL``
     - Host interface
     - RW
     - 32
   * - 0x008
     - ``IRQ_STATUS``
     - Host interface
     - RO, W1C
     - 32
   * - 0x00C
     - ``IRQ_ENABLE``
     - Host interface
     - RW
     - 32
   * - 0x020
     - ``SYSTIME_LO``, ``SYSTIME_HI``
     - Host interface
     - RO
     - 64
   * - 0x028
     - ``SYSTIME_FRAC``
     - Host interface
     - RO
     - 32
   * - 0x030
     - ``LOAD_LO``, ``LOAD_HI``
     - Time base
     - WO
     - 64
   * - 0x038
     - ``STEP_LO``, ``STEP_HI``
     - Time base
     - WO
     - 64
   * - 0x040
     - ``TRIM``
     - Time base
     - RO
     - 32
   * - 0x048
     - ``DELAY``
     - Datagram engine
     - RW
     - 32
   * - 0x04C
     - ``TIME_DIFF``
     - Datagram engine
     - RO
     - 32
   * - 0x050
     - ``OFFSET_LO``, ``OFFSET_HI``
     - Datagram engine
     - RW
     - 64
   * - 0x058
     - ``DG_STATUS``
     - Datagram engine
     - RO, W1C
     - 32
   * - 0x05C
     - ``DG_IGNORED``
     - Datagram engine
     - RO, write clears
     - 32
   * - 0x060
     - ``SERVO_STATUS``
     - Servo and monitor
     - RO, W1C
     - 32
   * - 0x064 to 0x090
     - ``HOST_TRIM``, ``SERVO_GAIN``, ``TRIM_CLAMP``, ``SLEW_ACQ``,
       ``SLEW_TRACK``, ``LOCK_THRESH``, ``UNLOCK_THRESH``, ``LOCK_COUNT``,
       ``REF_TIMEOUT``, ``FREERUN_INTERVAL``, ``PHASE_ALARM``, ``FREQ_ALARM``
       (one every 4 bytes)
     - Servo and monitor
     - RW
     - 32 each
   * - 0x100
     - ``RX_ARM``
     - Port receive latches
     - RO, write arms
     - 32
   * - 0x104
     - ``RX_STATUS``
     - Port receive latches
     - RO, W1C
     - 32
   * - 0x108
     - ``RX0_LO``, ``RX0_HI``
     - Port receive latches
     - RO
     - 64
   * - 0x110, 0x114, 0x118
     - ``RX1``, ``RX2``, ``RX3``
     - Port receive latches
     - RO
     - 32 each
   * - 0x11C
     - ``RX_FRAC``
     - Port receive latches
     - RO
     - 32
   * - 0x120, 0x124, 0x128
     - ``LOOP1``, ``LOOP2``, ``LOOP3``
     - Port receive latches
     - RO
     - 32 each
   * - 0x130, 0x134, 0x138
     - ``FWD1``, ``FWD2``, ``FWD3``
     - Port receive latches
     - RW
     - 32 each
   * - 0x13C
     - ``FWD_SPEED``
     - Port receive latches
     - RW
     - 32
   * - 0x140, 0x144, 0x148
     - ``RFWD1``, ``RFWD2``, ``RFWD3``
     - Port receive latches
     - RW
     - 32 each
   * - 0x14C
     - ``RING``
     - Port receive latches
     - RW, datagram writable
     - 32
   * - 0x150
     - ``LINK``
     - Port receive latches
     - RO, W1C
     - 32
   * - 0x200
     - ``SYNC_CTRL``
     - SYNC generator
     - RW
     - 32
   * - 0x204
     - ``SYNC_CMD``
     - SYNC generator
     - WO
     - 32
   * - 0x208
     - ``SYNC_STATUS``
     - SYNC generator
     - RO, W1C
     - 32
   * - 0x210
     - ``SYNC0_START_LO``, ``SYNC0_START_HI``
     - SYNC generator
     - RW
     - 64
   * - 0x218
     - ``SYNC0_CYCLE``
     - SYNC generator
     - RW
     - 32
   * - 0x21C
     - ``SYNC0_WIDTH``
     - SYNC generator
     - RW
     - 32
   * - 0x220
     - ``SYNC1_SHIFT``
     - SYNC generator
     - RW
     - 32
   * - 0x224
     - ``SYNC1_DIV``
     - SYNC generator
     - RW
     - 32
   * - 0x228
     - ``SYNC0_NEXT_LO``, ``SYNC0_NEXT_HI``
     - SYNC generator
     - RO
     - 64
   * - 0x230
     - ``SYNC1_NEXT_LO``, ``SYNC1_NEXT_HI``
     - SYNC generator
     - RO
     - 64
   * - 0x300
     - ``LATCH_CTRL``
     - LATCH unit
     - RW
     - 32
   * - 0x304
     - ``LATCH_STATUS``
     - LATCH unit
     - RO, W1C
     - 32
   * - 0x310 to 0x328
     - ``LATCH0_RISE``, ``LATCH0_FALL``, ``LATCH1_RISE``, ``LATCH1_FALL``
       (``_LO`` and ``_HI`` each)
     - LATCH unit
     - RO
     - 64 each
   * - 0x330
     - ``LATCH_FRAC``
     - LATCH unit
     - RO
     - 32
