Time base
---------

The time base holds the system time, a 64-bit count of nanoseconds with a
32-bit fraction in units of 2^-32 ns. Every other unit takes the time straight
from its register, so no adder sits between the time and its readers. All 96
bits change at one clock edge, so no reader ever sees a value that is half old
and half new. You read the time through ``SYSTIME_LO``, ``SYSTIME_HI`` and
``SYSTIME_FRAC`` (section `Host interface`_), and you change it in three ways:
a load of an absolute time, a host step by a signed amount, and an offset
step, which every write of ``OFFSET`` requests.

In this section T(k) is the system time in clock k, which is time(E) for the
edge E that ends clock k (section `Time of a clock edge`_). Arithmetic on the
nanoseconds is modulo 2^64, so a step can wrap the time.

Increment and trim
~~~~~~~~~~~~~~~~~~

In every clock without a landing request the time advances by the increment:

.. code::

   T(k+1) = T(k) + 1 ns + (0xE000_0000 + trim(k-1)) * 2^-32 ns

trim(k-1) is the signed trim that the servo presented in clock k-1. The time
base registers the trim together with the nominal fraction, so a new trim
first advances the time from clock k+1 to clock k+2 when it is presented in
clock k. The servo keeps the trim within ±4,026,531 (500 ppm), and the time
base relies on that without clamping it again. ``TRIM`` reads the trim that is
used for the increment in the clock of the read. With the trim at zero the
time advances by exactly 1.875 ns per clock.

Load, step and offset step
~~~~~~~~~~~~~~~~~~~~~~~~~~

``LOAD`` and ``STEP`` are write-only 64-bit command registers. Write the low
word first and the high word second. The host interface holds the low word and
passes both words on with the high-word write, so the time base sees one
64-bit request (section `Host interface`_). The request is made by a high-word
write with at least one byte strobe set. A byte that was not written in the
pair of writes counts as zero, and a high-word write with every strobe low
requests nothing.

An offset step is requested by every write of ``OFFSET`` on the register
path, from the host or from a datagram commit (section `Time-datagram
engine`_). Its amount D is the value of ``OFFSET`` after the write minus the
value before it, modulo 2^64, so only the written bytes count and a write that
leaves ``OFFSET`` as it was steps by zero. The time base forms D itself from
the write data and the old value, and the sequencer takes no part in it.

A request reaches the time base in clock c, which is the clock in which the
write is on the register path (for an APB write without wait states, the
first clock of its access phase). It lands at the edge that ends clock c+2,
and the time in clock c+3 is the first to show it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Request in clock c
     - Time in clock c+3
   * - Load of L
     - T(c+3) = L ns with a fraction of zero
   * - Host step by D (signed)
     - T(c+3) = T(c+2) + increment + D ns
   * - Offset step by D (signed)
     - T(c+3) = T(c+2) + increment + D ns

The increment is the one of clock c+2 from `Increment and trim`_. For a
datagram commit of ``OFFSET`` the clock c follows from the frame end as the
table of `Register path accesses`_ gives. The commit of a good frame end
sampled at edge F is on the path in clock F + 2, one clock later when the frame
also wrote ``DELAY``, one clock later again when a byte strobe in the clock of
the frame end made an access, and one more when a broken spacing lets an access
of a new frame go ahead of it. The time therefore first shows the step in clock
F + 5, F + 6 or F + 7, or F + 8 under a broken spacing.

A load always lands, including a load of zero. A step of zero, from the host
or from the offset, is dropped. The time then advances by the increment alone,
no step strobe is raised, and nothing that a step would disarm or discard is
touched.

Colliding requests
~~~~~~~~~~~~~~~~~~

The time base has no queue and never waits. All three requests come from
writes on the register path, which carries at most one access per clock, so
at most one request arrives in any clock. Every request lands exactly three
clocks after it arrives, whatever else is in flight, so requests land in the
order in which they arrived, each at its own edge and with its own step
strobe. Writes of ``OFFSET`` in consecutive clocks therefore step in
consecutive clocks, and the sum of their steps is the last value of
``OFFSET`` minus the value before the first write.

With ``PTP_EN`` = 1 the loads and steps of PTP time pass through the same
request pipeline to their own counter (section `PTP time domain`_), so at most
one request of either counter arrives in any clock, and a PTP request never
delays a request of system time.

Step strobe
~~~~~~~~~~~

The time base raises its step strobe for exactly one clock, clock c+3, in
which the time first shows a landed load or step. The SYNC generator, the port
latches, the datagram engine and the monitor react to it in that clock as their
sections describe, and it pulses the ``IRQ_STEP`` event.

Reset
~~~~~

While ``i_rst_n`` is low the time is held at zero, the applied trim is zero and
no request is accepted. A reset drops every request that has not landed. In
the first clock after reset the time is zero, and it has advanced by one
increment in the clock after that. A request in the first clock after reset
lands three clocks later as usual.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x030, 0x034
     - ``LOAD_LO``, ``LOAD_HI``
     - WO, 64-bit
     - 0
     - New system time in ns. Reads zero.
   * - 0x038, 0x03C
     - ``STEP_LO``, ``STEP_HI``
     - WO, 64-bit
     - 0
     - Signed step in ns. Reads zero.
   * - 0x040
     - ``TRIM``
     - RO
     - 0
     - Applied trim, signed, in 2^-32 ns per clock
