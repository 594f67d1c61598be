Drift servo and monitor
-----------------------

The servo steers the trim (section `Time base`_) from each applied time
difference e, a signed 32-bit value in units of 2^-8 ns (section
`Time-datagram engine`_), where a positive e means that this node is ahead of
the reference. It is a proportional-integral loop whose gains are shifts, so it
needs no multiplier. The monitor around it decides when the servo may steer,
which gains and slew limit it uses, and when the reference is lost. It runs the
four states free-run, acquire, track and holdover, and it raises the lock,
alarm and lost-reference interrupts.

In this section trim is the applied trim that the servo presents to the time
base, C is the clamp in force and S is the slew limit in force:

.. code::

   C = min(TRIM_CLAMP, 4_026_531)
   S = SLEW_ACQ in free-run and acquire, SLEW_TRACK in track

clamp(x, lo, hi) is lo for x < lo, hi for x > hi and x otherwise.

Servo arithmetic
~~~~~~~~~~~~~~~~

All arithmetic below is exact integer arithmetic, so you can model it with
wide signed integers and never need to consider wrap. The shift of a value x by
a signed count n (-16 to +15) is

.. code::

   shift(x, n) = sat(x * 2^n)              for n >= 0
   shift(x, n) = sat(floor(x / 2^-n))      for n < 0
   sat(v)      = clamp(v, -4_194_304, 4_194_303)     (23-bit signed)

so a right shift rounds toward minus infinity, the same as an arithmetic shift
of the two's-complement value, and a left shift saturates instead of wrapping.
The servo keeps three values between updates: the trim, the integrator I
(23-bit signed) and the windup flag W (+1, 0 or -1). One update with the shift
counts p and i of the state it runs in computes:

.. code::

   P      = shift(e, p)
   D      = shift(e, i)
   hold   = (W = +1 and D < 0) or (W = -1 and D > 0)
   I'     = clamp(I + (hold ? 0 : D), -C, C)
   u      = -(P + I')
   W'     = +1 if u > C, -1 if u < -C, 0 otherwise
   target = clamp(u, -C, C)
   trim'  = clamp(target, trim - S, trim + S)

and then stores trim', I' and W'. The windup flag records that the previous
output was held at the clamp, and the integrator is then not moved in the
direction that pushes the output further out (anti-windup). From rest
(trim, I and W zero) a positive e therefore never moves the trim up, and it
moves it down, which slows the node, whenever P + I' > 0 with C and S above
zero.

The first update after the monitor enters acquire from free-run or holdover
starts from I = -trim and W = 0 instead of the stored values, so that the loop
takes over from the trim in force without a jump. A first update that a step
discards still counts as the first, and the next update uses the stored
integrator and windup flag.

The servo never lets the trim leave ±4,026,531, and never changes it by more
than S in one write. These hold together even when you lower ``TRIM_CLAMP``
below the magnitude of the trim in force. The trim then moves back inside the
new clamp by at most S per write, instead of jumping. The integrator stays
within ±4,026,531, and within ±C of its last update. With S = 0 the trim does
not change at all.

Removing one 2^-8 ns of error within one cycle needs about 1,000 trim units at
a 31.25 µs cycle and about 250 at 125 µs. The following gains are starting
points for a line at +100 ppm. The reset values of ``SERVO_GAIN`` and
``SLEW_TRACK`` are those of the 31.25 µs row.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Acquire p, i
     - Track p, i
     - Slew acquire
     - Slew track
   * - 31.25 µs
     - 9, 4
     - 8, 2
     - 161,000
     - 8,000
   * - 125 µs
     - 7, 2
     - 6, 0
     - 161,000
     - 2,000

Timing of an update
~~~~~~~~~~~~~~~~~~~

The monitor takes every decision in one clock, the decision clock, and its
results (state, counts, sticky bits and interrupt events) show from the clock
after it. A decision uses the register values in force in the decision clock,
which include every write on the register path up to the clock before it. A
difference with ``i_tdiff_valid`` high in clock j is decided in clock j + 1. A
step strobe in clock s and the value of ``CTRL`` in clock d are acted on in
that same clock.

Every trim write, an update or a free-run move, starts in the clock after its
decision clock. It uses the trim presented at ``o_trim`` in that clock, and the
values of ``TRIM_CLAMP``, ``HOST_TRIM``, ``SERVO_GAIN`` and the slew limit in
force in that clock, so a write on the register path in the decision clock
counts for it. Its own trim is presented seven clocks after its decision clock.
For a difference in clock j that is exactly ``SERVO_LATENCY`` (8) clocks:

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - j
     - ``i_tdiff_valid`` high with e
   * - j + 1
     - Decision: state, count, timer and phase alarm
   * - j + 2
     - New state, sticky bits and interrupt events show. The update reads
       its gains, clamp and slew limit
   * - j + 8
     - trim' first presented at ``o_trim``
   * - j + 9
     - ``TRIM`` first reads trim', and the frequency alarm is decided
   * - j + 10
     - Frequency alarm bit and event show

The monitor's ``i_tdiff_valid`` and ``i_tdiff`` are the datagram engine's
``o_tdiff_valid`` and ``o_tdiff``, connected with no register between them.
For a good frame end sampled at edge F the difference is delivered in clock
F + 43 (section `Time-datagram engine`_, under Reference writes), so j is
F + 43, the decision is taken in clock F + 44 and the new trim is first
presented at ``o_trim`` in clock F + 51. The engine raises the ``IRQ_TIME_DIFF``
event in the same clock F + 43, so ``IRQ_STATUS`` shows it from clock F + 44
and, with the bit enabled, ``o_irq`` rises in clock F + 45 (section
`Host interface`_, under Interrupts). The monitor's own events for that
difference, such as ``IRQ_LOCK`` and ``IRQ_PHASE_ALARM``, are raised in clock
F + 45.

The datagram engine holds e on ``i_tdiff`` from the clock of
``i_tdiff_valid`` through the next four clocks. The monitor compares e there
and the update reads it there in its first two clocks, so no copy of e is kept.

Only one update runs at a time. A difference that arrives fewer than
``SERVO_SPACING`` (6) clocks after the last applied difference, while that
difference's update is still running (it has not been discarded), is dropped
and sets the sticky bit DROPPED. It changes nothing else, and it does not count
as an applied difference anywhere in this section.

Note that the datagram engine never delivers two differences that close
together, whatever the byte interface does. It delivers a difference 43 clocks
after the frame end that completes it and drops a frame end that comes before
the previous delivery, so deliveries are at least 44 clocks apart. It also
drops a difference whose delivery clock carries a step strobe. The drop for
spacing and the drop of a difference that arrives with a step (rule 3 below)
are therefore never reached in the block, and only a testbench that drives
the monitor directly can reach them.

When a step or a change of state is decided in clock d, every earlier update
or move that would present its trim in clock d + 2 or later is discarded. A
discarded update sets DROPPED, and a discarded move sets nothing. A discarded
write changes neither the trim, nor the integrator, nor the windup flag. A
change of state includes the return to free-run, and a step is counted even
when the state stays acquire.

Monitor states
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Trim
     - Leaves for
   * - Free-run (0)
     - Moves toward ``HOST_TRIM`` by at most ``SLEW_ACQ`` every
       ``FREERUN_INTERVAL`` clocks
     - Acquire, at an applied difference or at a step
   * - Acquire (1)
     - Servo with the acquire gains and ``SLEW_ACQ``
     - Track after ``LOCK_COUNT`` consecutive differences with
       \|e\| < ``LOCK_THRESH``. Holdover when the reference is lost
   * - Track (2)
     - Servo with the track gains and ``SLEW_TRACK``
     - Acquire at a difference with \|e\| > ``UNLOCK_THRESH``. Holdover
       when the reference is lost
   * - Holdover (3)
     - Frozen at its value when the reference was lost
     - Acquire, at an applied difference or at a step

The monitor leaves every state for free-run when ``CTRL.SERVO_EN`` is 0 or
``CTRL.REFERENCE`` is 1. The state after reset is free-run.

Decisions
~~~~~~~~~

In each decision clock the first of these rules that applies is taken:

#. ``CTRL.SERVO_EN`` = 0 or ``CTRL.REFERENCE`` = 1. The state becomes
   free-run, or stays free-run. A difference decided in this clock is ignored,
   without setting DROPPED, and a step changes nothing.
#. A step strobe. The state becomes acquire, from any state. A difference
   decided in this clock was computed before the step, so it is discarded and
   sets DROPPED.
#. An applied difference, which is one that is not dropped for spacing and
   did not arrive in the clock of a step strobe. The state changes as the next
   table shows, and an update runs with the gains and slew limit of the new
   state. A difference that arrived together with a step strobe was also
   computed before the step, and like one dropped for spacing it sets DROPPED,
   after which the next rule is tried.
#. The reference is lost in acquire or track. The state becomes holdover.

A free-run move is made in every decision clock in which one is due and the
monitor stays in free-run, whichever rule applied, so a reference node and a
node with its servo disabled keep moving toward ``HOST_TRIM``.

.. list-table::
   :header-rows: 1

   * - State
     - Applied difference with
     - New state
     - Lock count
   * - Free-run, holdover
     - Any e
     - Acquire
     - 0
   * - Acquire
     - \|e\| < ``LOCK_THRESH``, count + 1 >= ``LOCK_COUNT``
     - Track
     - 0
   * - Acquire
     - \|e\| < ``LOCK_THRESH``, count + 1 < ``LOCK_COUNT``
     - Acquire
     - count + 1
   * - Acquire
     - \|e\| >= ``LOCK_THRESH``
     - Acquire
     - 0
   * - Track
     - \|e\| > ``UNLOCK_THRESH``
     - Acquire
     - 0
   * - Track
     - \|e\| <= ``UNLOCK_THRESH``
     - Track
     - 0

\|e\| is the magnitude of e, 2^31 for e = -2^31. The difference that enters
acquire is not counted, so a node locks at the ``LOCK_COUNT``-th small
difference after it, and a ``LOCK_COUNT`` of 0 behaves as 1. Every entry to
acquire clears the count. The comparisons use the thresholds in force in the
decision clock, and a change of ``LOCK_COUNT`` applies to a count already
running.

Missing reference
~~~~~~~~~~~~~~~~~

Let R = max(``REF_TIMEOUT``, 1), read in the decision clock d0 of an applied
difference or of a step that leaves the monitor in acquire. If the monitor is
still in acquire or track and no applied difference or step is decided in
clocks d0 + 1 to d0 + R, the reference is lost in decision clock d0 + R. For
the last applied difference in clock j, the state therefore reads holdover from
clock j + R + 2 unless another applied difference arrives in clocks j + 1 to
j + R. A write of ``REF_TIMEOUT`` takes effect at the next applied difference or step.

When the reference is lost, the sticky bit REF_LOST is set and the
``IRQ_REF_LOST`` event is raised. The trim keeps its value in holdover, no
update and no move runs, and the integrator keeps its value. An applied
difference or a step then returns the monitor to acquire, and the first update
starts from I = -trim.

Free-run moves
~~~~~~~~~~~~~~

Let N = max(``FREERUN_INTERVAL``, 8). When the monitor enters free-run in
decision clock d0, the first move is due in decision clock d0 + N, with N read
in clock d0. Each move in clock m makes the next one due in clock m + N, with N
read in clock m. The last clock of reset counts as an entry with N = 16,667, so
the first move after reset is decided in the 16,667th clock after reset ends. A
move computes

.. code::

   trim' = clamp(clamp(HOST_TRIM, -C, C), trim - SLEW_ACQ, trim + SLEW_ACQ)

with the values in force in the clock after its decision clock, and leaves the
integrator and the windup flag alone. A move is made even when
the trim already equals the target, and it then changes nothing. A host write
of ``HOST_TRIM`` therefore never moves the trim by more than ``SLEW_ACQ`` at
once, and a node returns toward ``HOST_TRIM`` at that rate from whatever trim
was in force when it entered free-run.

Steps and control changes
~~~~~~~~~~~~~~~~~~~~~~~~~

A step of the time (section `Time base`_) discards any difference computed
before it, and the monitor enters acquire only when the servo is enabled and
the node is not the reference. Otherwise it stays in, or returns to, free-run,
so a reference node or a follower whose servo is not yet enabled never reaches
holdover through a step. A step in acquire or track keeps the integrator, and
a step from free-run or holdover makes the first update start from I = -trim.
No state ever steps the time.

Clearing ``CTRL.SERVO_EN`` or setting ``CTRL.REFERENCE`` returns the monitor to
free-run from any state, starting from the trim in force. For a ``CTRL`` write
on the register path in clock w the decision is taken in clock w + 1, and
``SERVO_STATUS`` reads free-run from clock w + 2. Setting ``CTRL.SERVO_EN`` again does not leave free-run by
itself. The monitor waits for the next applied difference or step.

Alarms and interrupts
~~~~~~~~~~~~~~~~~~~~~

The phase alarm is decided with every applied difference. When
\|e\| > ``PHASE_ALARM`` it sets the sticky bit PHASE and raises
``IRQ_PHASE_ALARM``, in the clock after the decision. The frequency alarm is
decided one clock after the trim of an update is presented (clock j + 9). A
discarded update presents no trim and has no frequency check. A step or state
change decided in clock j + 7 or later no longer discards the update, and its
frequency alarm is decided as usual. When
\|trim'\| > ``FREQ_ALARM`` it sets the sticky bit FREQ and raises
``IRQ_FREQ_ALARM`` in the next clock. Moves do not check the frequency alarm.
The reset values of both limits never raise an alarm.

``IRQ_LOCK`` is raised with every change of state into or out of track, by a
lock, an unlock, a step, a lost reference or a control change. ``IRQ_REF_LOST``
is raised when the reference is lost. Every event is a one-clock pulse in the
clock after its decision clock, in which ``SERVO_STATUS`` shows its cause, and
the host interface
turns it into an ``IRQ_STATUS`` bit (section `Host interface`_). A sticky bit
that is set and written with a one in the same clock stays set.

Holdover removed
~~~~~~~~~~~~~~~~

With ``HOLDOVER_EN`` = 0 the monitor has no holdover state. A lost reference
leads to free-run instead, as an entry to free-run, and still sets REF_LOST and
raises ``IRQ_REF_LOST``. The trim then moves toward ``HOST_TRIM``.
``SERVO_STATUS`` never reads state 3. Every register stays as described here.

Reset
~~~~~

While ``i_rst_n`` is low every register of this section takes its reset value,
the state is free-run, the trim, the integrator and the windup flag are zero,
the lock count is zero, no update or move is in progress and no event is
raised. The first clock after reset is an ordinary decision clock.

Registers
~~~~~~~~~

A write on the register path in clock w changes the register from clock w + 1.
Only host writes change these registers. Datagram reads return the same values
as host reads. Bits not listed read as zero and ignore writes. The limits on
\|e\| are set in whole nanoseconds, so their fraction bits [7:0] are fixed and
ignore writes. Every comparison with \|e\| uses the register value as it
reads, as an unsigned number of its full width (16 bits for ``LOCK_THRESH``,
24 for ``UNLOCK_THRESH`` and 32 for ``PHASE_ALARM``), against \|e\| from 0 to
2^31. A ``PHASE_ALARM`` of 0x8000_00FF or more therefore never raises the
alarm, and 0x7FFF_FFFF raises it only for e = -2^31.

``TRIM_CLAMP`` and ``FREQ_ALARM`` keep the 22 bits written and read them back
unchanged, also above 4,026,531. The clamp in force is then 4,026,531, and a
``FREQ_ALARM`` of 4,026,531 or more never raises the alarm, because the trim
never leaves ±4,026,531.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x060
     - ``SERVO_STATUS``
     - RO, W1C
     - 0
     - [1:0] state (0 free-run, 1 acquire, 2 track, 3 holdover), [4] PHASE,
       phase alarm, [5] FREQ, frequency alarm, [6] REF_LOST, reference lost,
       [7] DROPPED, a difference or update was discarded. Bits 4 to 7 are
       sticky, write one to clear.
   * - 0x064
     - ``HOST_TRIM``
     - RW
     - 0
     - [22:0] signed trim that free-run moves toward. Bits [31:23] read as
       copies of bit 22 and ignore writes.
   * - 0x068
     - ``SERVO_GAIN``
     - RW
     - 0x0208_0409
     - [4:0] acquire p, [12:8] acquire i, [20:16] track p, [28:24] track i,
       each a signed shift count from -16 to +15
   * - 0x06C
     - ``TRIM_CLAMP``
     - RW
     - 4,026,531
     - [21:0] frequency clamp, used up to 4,026,531
   * - 0x070
     - ``SLEW_ACQ``
     - RW
     - 161,000
     - [22:0] slew limit in free-run and acquire
   * - 0x074
     - ``SLEW_TRACK``
     - RW
     - 8,000
     - [22:0] slew limit in track
   * - 0x078
     - ``LOCK_THRESH``
     - RW
     - 512
     - [15:0] lock threshold, 2^-8 ns. Bits [7:0] read as zero
   * - 0x07C
     - ``UNLOCK_THRESH``
     - RW
     - 25,600
     - [23:0] unlock threshold, 2^-8 ns. Bits [7:0] read as zero
   * - 0x080
     - ``LOCK_COUNT``
     - RW
     - 16
     - [7:0] consecutive differences to lock
   * - 0x084
     - ``REF_TIMEOUT``
     - RW
     - 0x0010_0000
     - [23:0] clocks without a difference before the reference is lost
   * - 0x088
     - ``FREERUN_INTERVAL``
     - RW
     - 16,667
     - [23:0] clocks between free-run moves, at least 8 in effect
   * - 0x08C
     - ``PHASE_ALARM``
     - RW
     - 0xFFFF_FFFF
     - [31:0] phase alarm limit, 2^-8 ns. Bits [7:0] read as ones
   * - 0x090
     - ``FREQ_ALARM``
     - RW
     - 4,026,531
     - [21:0] frequency alarm limit, trim units

The registers sit in pairs in 8-byte groups from 0x060 to 0x08F. The group at
0x090 holds ``FREQ_ALARM`` alone, and 0x094 is not mapped.

Loop model
~~~~~~~~~~

The script ``dv/line/loop_model.py`` holds the trim sequence of every follower
in a line run to a double-precision model of the loop. It reads the records
that the line testbench writes: the oscillator offsets in force in every cycle,
the gains, slew limits and thresholds, and for every applied difference its
value e, the trim before and after the update, the state after it, the true
times of the frame at the reference and at the follower, and the follower's
true error x against the reference at the reference's start of frame. It makes
four checks per follower and fails when any bound is exceeded or a record is
missing, malformed or empty.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Check
     - Compares
     - Bound
   * - States
     - The recorded state after each update with the transitions of
       `Decisions`_ applied to the recorded differences
     - Exact
   * - Replay
     - The recorded trim with the update of `Servo arithmetic`_ in double
       precision, fed with the recorded e and started from the recorded trim
     - 0 with left shifts only, otherwise [p < 0] + m trim units
   * - Measurement
     - e with 256 (x + path) - DELAY + DELAY_ref, where path is the time
       that passes on the follower between the two frame starts, and DELAY and
       DELAY_ref are the follower's and the reference's ``DELAY``
     - The bound of the speed pair below, 163 units of 2^-8 ns (0.64 ns) for
       two 100 Mb/s stamps
   * - Closed loop
     - The recorded trim with the loop run in double precision for up to 8
       updates from each recorded error and trim, measuring x without
       quantization
     - Worst case of the measurement bound through the loop, computed per
       update (see below)

For the states, a gap between two updates longer than ``REF_TIMEOUT`` clocks
of the follower counts as a lost reference. Within 64 clocks of that length
either outcome is accepted, and the recorded state decides. The first recorded
update follows free-run, or a step from it, so it starts from I = -trim.

In the replay, m is the number of updates since the last start from
I = -trim whose integral shift count was negative. A product e * 2^n is exact
in double precision, while a right shift rounds down by less than one unit.
Each proportional term is therefore below the model by less than one, and each
integrator step adds less than one to the integrator's deficit. The clamps and
the slew limit never widen a difference, because the replay starts every update
from the recorded trim. The starting gains have no negative count, so the
replay must match to the unit.

The measurement bound is the sum of the quantization that the specification
allows between a true error and its difference:

* 128 units because the inserted time is truncated to whole nanoseconds and
  read back as the middle of its nanosecond (section `Time-datagram engine`_),
* for each of the two start-of-frame stamps, the reference's and this node's
  port-0 stamps of the frame: half a fine step for the middle of the
  phase-code interval (15 units at 100 Mb/s, 8 units at 1 Gb/s), 1 unit for the
  8-bit fraction, which drops the lower fraction bits, and 1 unit for the
  latency counted in nominal ticks, at most 2.8 ps at 100 Mb/s and 3.75 ps at
  1 Gb/s (section `Timestamps and phase codes`_),
* 1 unit for rounding.

The bound is 163 units when both stamps are taken at 100 Mb/s, 156 units for a
mixed pair and 149 units when both are taken at 1 Gb/s. The loop model takes
the pair from the speeds recorded with each difference.

The closed loop restarts at every update from the recorded error, the recorded
trim and the replayed integrator, and compares its trim with the recorded one
at each of the next 8 updates, so every recorded trim is compared up to 8
times. It takes its gains, and each start from I = -trim, from the recorded
states, which the first check has matched, and a gap in the recorded cycles,
where a step may land, ends its run. The model's difference carries no
quantization, so the recorded
difference can differ from it by up to the bound of its speed pair at every
update, on top of
the effect of earlier trim differences on the follower's error. The script
follows these deviations through the loop as a worst case. Where the model's
value is farther from a saturation, a clamp, an anti-windup decision or the
slew limit than the deviation can reach, the RTL takes the same branch, and the
deviation passes through linearly or stops. Otherwise the deviation after that
step is bounded by its largest input, and by the previous trim deviation plus
twice the slew limit, because each trim moves at most S from its own previous
value. One trim unit is added for rounding.

The horizon is short because no such bound holds from the initial error over a
whole acquisition. While the trim is held at the slew limit the integrator
keeps summing e, and the quantized and the unquantized loop leave the slew
limit at different updates. In ten followers of records generated with the
starting gains at 31.25 µs, a line at +100 ppm and up to 1 µs of initial
error, an integer loop written from this section and the model from the same
start were up to 1,640,000 trim units apart during acquisition. In nine of
them the two were within 27,000 from fifty updates after the recorded lock on,
because the track slew limit lets the quantized loop move 8,000 per update
around the model, and their means were within 1,300. In the tenth the model,
which takes its gains from the recorded states, was still far from lock when
they switched it to the track gains, and the two stayed up to 570,000 apart.
The script prints this whole-run deviation without checking it.
Over 8 updates the bound is at most 85,009 trim units in acquire at 31.25 µs
(the measurement bound times 2^9 + 2^4), and it grows by 2 S per update where
the slew limit may hold either trim. In one generated record an error of 1 ppm
in the recorded oscillator offset of a follower exceeded the bound, and one of
0.5 ppm did not.
