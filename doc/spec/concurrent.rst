.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Requests that meet
     - Where the outcome is given
   * - A datagram access and an APB access competing for the register path in
       one clock, and a datagram commit against an APB write of the same
       register
     - `Host interface`_, subsections Register path and Datagram commits and
       host writes
   * - Host reads or writes of two 64-bit registers interleaved on the one
       snapshot and the one staging register, and a unit update of a register
       in the clock of a host read of it
     - `Host interface`_, subsections 64-bit registers and Requests that meet
   * - A host write and a datagram arm of ``RX_ARM`` in neighbouring clocks
     - `Host interface`_, subsection Datagram commits and host writes
   * - A host load or step against an offset step, in one clock or in
       neighbouring clocks
     - `Time base`_, subsection Colliding requests
   * - Every sequencer source requesting in one clock
     - `Arithmetic sequencer`_, subsection Scheduling
   * - A start of frame against the conversion of its own slot, an arm
       against a capture or a conversion in progress, a further datagram arm
       of an armed frame against a pending host arm, a write of ``FWDk``
       during a measurement, and a measurement that starts in the clock in
       which the previous one sets DONE or completes
     - `Port receive latches`_, subsections Arming and Busy slots and lost
       arms
   * - A status event and a write of one to the same bit of ``RX_STATUS`` in
       one clock, or a measurement start in that clock
     - `Port receive latches`_, subsection Registers
   * - A write of ``FWDk`` or ``FWD_SPEED`` in the grant clock of its port
       job, a speed change and a clear of SPEED_CHANGED or CODE_RANGE in one
       clock, and starts of frame at other speeds on several ports in one clock
     - `Port receive latches`_, subsections Arming, Gigabit ports and
       Registers
   * - A write of ``DELAY`` in the clock of a port-0 start of frame at the
       other speed, and a frame that writes ``DELAY`` and makes a reference
       write
     - `Time-datagram engine`_, subsections Delay and link speed and Requests
       that meet
   * - A step against an open frame or a receive-time measurement
     - `Time-datagram engine`_, subsection Offset and delay, and
       `Port receive latches`_, subsection Steps during a
       measurement
   * - A ``RING`` write in the clock of a port-0 start of frame or while a
       measurement is armed, a reversed start of frame in the clock of a
       port-0 start of frame, a write of ``RFWDk`` or ``FWD_SPEED`` during a
       port job, a stale event next to a ``DELAY`` write or a measurement
       start, several causes to drop one difference, and a link change
       against a clear of its CHANGED bit
     - `Cable redundancy`_, subsection Requests that meet
   * - A datagram that reads and writes system time, or reads and writes one
       register, a frame that writes ``OFFSET`` and makes a reference write,
       and a read of system time between reads of one register group
     - `Time-datagram engine`_, subsections Requests that meet and Reads of
       other registers
   * - A frame end in the clock of a port-0 start of frame
     - `Time-datagram engine`_, subsection Frame context
   * - A frame end in the clock of a byte strobe, and the byte's access
       against the commits of the frame end
     - `Time-datagram engine`_, subsection Register path accesses
   * - A host transfer whose setup or access phase falls in a clock of reset
     - `Host interface`_, subsection Reset
   * - A SYNC start time rewritten during activation, an update and an
       acknowledge in one clock, a step during activation, a step that makes
       both targets late or lands at a compare hit
     - `SYNC generator`_, subsection Requests that meet
   * - An interrupt event and a clear of the same status bit in one clock
     - `Host interface`_, subsection Requests that meet
   * - A LATCH edge against its slot's conversion, edges of both inputs in one
       clock, an arm, mode change, step or host read against an edge or a
       conversion
     - `LATCH unit`_, subsection Events that meet
   * - A PTP load or step next to a load or step of system time, and a
       ``PTP_TRIM`` write against the next increment
     - `PTP time domain`_, subsection PTP counter
   * - Host and datagram arms of the time pair in one clock, an arm of the
       side that does not own the pair, a ``PTP_CTRL`` write against an arm,
       a capture against a load or step of either domain, a frame that writes
       ``OFFSET`` and arms a ``NOW`` pair, a ``SYNC0`` arm against a rise, an
       activation, a deactivation or a stopped SYNC0, and accesses of the PTP
       block interleaved with 64-bit accesses of other registers
     - `PTP time domain`_, subsections Two software stacks, Time pairs, One
       owner and Steps and STALE
   * - A LATCH domain write against an edge or a waiting capture
     - `PTP time domain`_, subsection LATCH inputs in the PTP domain
