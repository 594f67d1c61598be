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
   * - A host load or step against an offset step, in one clock or in
       neighbouring clocks
     - `Time base`_, subsection Colliding requests
   * - Every sequencer source requesting in one clock
     - `Arithmetic sequencer`_, subsection Scheduling
   * - A start of frame against the conversion of its own slot, and an arm
       against a capture or a conversion in progress
     - `Port receive latches`_, subsections Arming and Busy slots and lost
       arms
   * - A step against an open frame or a receive-time measurement
     - `Time-datagram engine`_, subsection Offset and delay, and
       `Port receive latches`_, subsection Steps during a
       measurement
   * - A datagram that reads and writes system time, or reads and writes one
       register
     - `Time-datagram engine`_, subsections Reference writes and Reads of
       other registers
   * - A SYNC start time rewritten during activation, an update and an
       acknowledge in one clock, a step during activation
     - `SYNC generator`_, subsection Requests that meet
   * - An interrupt event and a clear of the same status bit in one clock
     - `Host interface`_, subsection Requests that meet
