SYNC generator
--------------

The SYNC generator drives ``o_sync0`` and ``o_sync1`` from the system time.
You write a start time, a cycle time and a pulse width into shadow registers
and activate the output. The generator then computes each target time with the
sequencer (``JOB_SYNC0`` and ``JOB_SYNC1``), arms a 32-bit compare when the
target is close, and places the output edge on the fine grid of the delay cell.
SYNC1 follows SYNC0: it fires after every Nth SYNC0 target, shifted by a fixed
time. With ``SYNC1_EN`` = 0 the SYNC1 output is tied low and its registers read
as zero.

All times are whole nanoseconds of system time. A target T is written as a
timestamp with an 8-bit fraction of zero.

Registers
~~~~~~~~~

Datagram writes to these registers are ignored. The configuration registers
are shadows: activation and the update command copy them, and you can rewrite
them at any time without disturbing a running output.

.. list-table::
   :header-rows: 1
   :widths: 10 22 12 8 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - ``SYNC_CTRL``
     - RW
     - 0
     - [0] ACT0, [1] ACT1, [3:2] MODE (0 cyclic, 1 single-shot,
       2 acknowledged, 3 reserved). ACT0 and ACT1 read back whether SYNC0 and
       SYNC1 run, MODE reads back the value written.
   * - 0x204
     - ``SYNC_CMD``
     - WO
     - 0
     - [0] UPDATE, [1] ACK0, [2] ACK1. Write one to act. Reads as zero.
   * - 0x208
     - ``SYNC_STATUS``
     - RO, W1C
     - 0
     - [0] SYNC0 runs, [1] SYNC1 runs, [2] update pending, [8] START_LATE,
       [9] CFG_ERR, [10] LATE0, [11] LATE1, [12] OVERRUN0, [13] OVERRUN1.
       Bits 8 to 13 are sticky and cleared by writing one.
   * - 0x210, 0x214
     - ``SYNC0_START_LO``, ``_HI``
     - RW, 64-bit
     - 0
     - Start time of SYNC0, ns
   * - 0x218
     - ``SYNC0_CYCLE``
     - RW
     - 0
     - [31:0] cycle time, ns
   * - 0x21C
     - ``SYNC0_WIDTH``
     - RW
     - 0
     - [17:0] pulse width, ns (at most 262,143)
   * - 0x220
     - ``SYNC1_SHIFT``
     - RW
     - 0
     - [31:0] shift of SYNC1 after its SYNC0 target, ns
   * - 0x224
     - ``SYNC1_DIV``
     - RW
     - 1
     - [15:0] divider N, at least 1
   * - 0x228, 0x22C
     - ``SYNC0_NEXT_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - SYNC0 target most recently loaded or computed, ns
   * - 0x230, 0x234
     - ``SYNC1_NEXT_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - SYNC1 target most recently loaded or computed, ns

Bits not listed read as zero and ignore writes. Offset 0x20C is not mapped.
The SYNC1 registers and ACT1 read as zero when ``SYNC1_EN`` = 0, and ACK1 is
then ignored.

``SYNC0_NEXT`` and ``SYNC1_NEXT`` change only when an output loads a time and
when the sequencer returns a target. An activation that passes the
configuration check in clock a, the clock in which its write is on the register
path, loads the start into ``SYNC0_NEXT``, and with ACT1 into ``SYNC1_NEXT``, so
both read the start from clock a + 1. SYNC1 loads each later base in the same
way, which is the SYNC0 target that it follows, without the shift. A computed
target shows from clock j + 6, where j is the clock in which its computation
starts, when the sequencer grants the job in its request clock j + 2. Each
clock that the job waits for its grant adds one clock, and so does each clock
in which a step holds the request back. Without a step the target shows by
clock j + 41, within the sequencer bound.

For SYNC0, j is the clock of the compare hit of a rise (`Edge timing`_). The
activation check returns the start unchanged. For SYNC1, j is the clock in
which it loads a base, and ``SYNC1_NEXT`` reads the base from clock j + 1 until
the SYNC1 target shows. At activation j = a. Later, without a step, j is the
later of two clocks, the clock after the previous SYNC1 rise compare hit and
the third clock after ``SYNC0_NEXT`` first shows the base.

A target that its check finds late shows in the register, because the
sequencer returns the target before the check result. An activation refused
with CFG_ERR changes neither register, and one refused with START_LATE leaves
the start in ``SYNC0_NEXT``. After an output stops, its register keeps its
value until an activation loads it again. If it stops before the sequencer
returns its target, it keeps the value from before that computation, which for
SYNC1 is the base. The one exception is the SYNC1 check that a step requested,
which still ends after a late SYNC0 target (subsection Steps) and can then
return the SYNC1 target.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Source
     - Event
   * - ``IRQ_SYNC0``, ``IRQ_SYNC1``
     - One clock at each rising edge of the output, in the clock after the edge
   * - ``IRQ_SYNC_ERR``
     - One clock after any of START_LATE, CFG_ERR, LATE0 or LATE1 is set
   * - ``IRQ_SYNC_OVERRUN``
     - One clock after OVERRUN0 or OVERRUN1 is set

Activation
~~~~~~~~~~

You activate SYNC0 by writing ``SYNC_CTRL`` with ACT0 set while SYNC0 is not
running. In that clock the generator checks the shadow configuration with the
MODE of the write (see `Refused configurations`_). If the check passes, it
copies start, cycle, width, shift and divider into the active set at once and
loads the start time as the first target. If it fails, it sets CFG_ERR and
SYNC0 stays off. Set ACT1 in the same write to run SYNC1 as well. Later writes
to ``SYNC0_START`` affect only the next activation.

SYNC1 starts only together with SYNC0. A write with ACT0 set while SYNC0 runs
changes nothing but the stored MODE, which takes effect at the next
activation, and its ACT1 is ignored unless it is clear. A write with ACT0 clear
deactivates both outputs, and a write with ACT1 clear deactivates SYNC1. While
SYNC0 is off, every write of ``SYNC_CTRL`` deactivates a single-shot SYNC1 that
still runs from the earlier activation (subsection SYNC1), whatever it writes.
A deactivated output is low from the next clock, with code 0.

The first targets are checked like every other (see `Targets and the window`_).
If the start, or with SYNC1 the start plus the shift, is late, the activation
is refused: START_LATE is set and both outputs stop.

An activation that passes the configuration check in clock a ends every job
that either output requested before it. A result of such a job never acts in
clock a or later: it sets no status bit, raises no interrupt, arms no compare
and changes no target, ``SYNC0_NEXT`` and ``SYNC1_NEXT`` included. The rule
holds for every job: the first check, a check after a step, the check of a
waiting target and the next target with its pulse end. It covers the SYNC1
check that a step requested and that goes on after a late SYNC0 target
(subsection Steps), and the jobs of a single-shot SYNC1 that still runs after
SYNC0 has stopped, whether the activating write sets ACT1 or clears it. The
jobs of the new activation run as they would without the earlier job, except
that each output requests its first check only when its earlier job has
delivered its last result, at most 42 clocks after clock a. A job whose last
result comes in clock a is over by clock a + 1 and delays nothing.

Modes
~~~~~

.. list-table::
   :header-rows: 1

   * - Mode
     - Behaviour
   * - Cyclic
     - A pulse of the active width at every target. The next target is the
       previous one plus the active cycle time.
   * - Single-shot
     - One pulse at the start time, and the cycle time is not used. SYNC0
       stops in the clock of its falling compare hit (`Edge timing`_), so ACT0
       and status bit 0 read zero from the next clock while the output falls
       at its placed edge. A deactivation before that clock drops the output
       at once, and one after it changes nothing.
   * - Acknowledged
     - Each pulse rises at its target and stays high until you write ACK0
       (ACK1 for SYNC1). A target that is reached while the output is still
       high is an overrun. It makes no edge, sets OVERRUN0 (OVERRUN1), and the
       next target is computed as usual.

An acknowledge that is on the register path in clock c while the output is
high drops the output at the end of clock c with fine code 0. The output is
therefore low from clock c + 1, the clock in which ``o_pready`` is high. An
acknowledge while the output is low is ignored, even when the compare of the
next rise has already hit. An acknowledge that arrives in the compare clock of
a target (see `Edge timing`_) or later is too late for that target. In cyclic
and single-shot mode ACK0 and ACK1 are ignored, also while the output is high,
and the pulse ends at its falling edge.

Update
~~~~~~

Writing UPDATE while SYNC0 runs marks an update pending. At the next SYNC0
target (a rising edge, or an overrun in acknowledged mode) the generator checks
the shadow cycle, width, shift and divider with the active mode. If the check
passes they become active, and the next target is computed with the new cycle,
so a period only changes at a cycle boundary. The pulse that starts at that
target keeps the old width, and so does its SYNC1 pulse, with the old shift.
The check therefore also refuses a new cycle that leaves no room for these
pulses: in cyclic and acknowledged mode, one below the active width plus
256 ns, or with SYNC1 on below the active width plus the active shift plus
352 ns (w as in `Refused configurations`_). If the check fails, CFG_ERR is set
and the old settings stay. Either way the pending flag clears.

The next SYNC0 target in this sense is the first one whose rise compare hit
(clock k in `Edge timing`_) comes after the clock in which the UPDATE is on the
register path, so an UPDATE on the path in clock k itself waits for the
following target. With ``FINE_EN`` = 0, clock k is the clock that ends at the
rising edge of the output. With ``FINE_EN`` = 1 it is one clock earlier, or two
clocks earlier when i = 16.

``SYNC_STATUS`` [2] shows the pending update. An UPDATE on the register path in
clock c sets it at the end of clock c if SYNC0 runs in that clock (ACT0 reads
one), and it is ignored otherwise. The bit clears at the end of the clock of
the next compare hit of a SYNC0 rise, and at the end of the clock of a
deactivation, of a write of ``SYNC_CTRL`` with ACT0 set while SYNC0 is off, and
of a late SYNC0 target (after which START_LATE or LATE0 reads one). An UPDATE
in the clock of a compare hit sets it again. After SYNC0 has stopped, a pending
update is never applied, and the bit keeps its value until the next write of
``SYNC_CTRL`` with ACT0 set clears it. The bit stays set in this way after an
UPDATE that follows the compare hit of a single-shot pulse or that meets a late
target in its clock, and when an update is pending as a late first SYNC1 target
stops SYNC0.

SYNC1
~~~~~

SYNC0 targets are numbered from 0 at activation. After an applied update the
numbering starts again at 0 with the first target computed with the new
settings. A SYNC0 target whose number is a multiple of N is the base of a SYNC1
target

.. code::

   T1 = base + SYNC1_SHIFT
   E1 = T1 + SYNC0_WIDTH

so N = 1 gives the shift mode and a shift of 0 the multiple mode. SYNC1 uses
the active mode and width, and it is acknowledged with ACK1. Its first target
is the start plus the shift, requested together with the first SYNC0 check.
Later bases are taken when their SYNC0 target has passed its check, and SYNC1
takes a new base only after its previous target has fired. A base that is still
waiting when the next one arrives is replaced by it. Each SYNC1 target is
computed with the shift and width that are active when SYNC1 takes its base.
A later check of the same target, after a step or while it waits beyond the
window, keeps them even when an update has applied in between.
In single-shot mode SYNC1 makes one pulse at the start time plus the shift, and
it stops after that pulse even when SYNC0 has already stopped. It stops in the
first clock in which SYNC0 has stopped and its output is low after its pulse,
so ACT1 and status bit 1 read zero from the next clock. A write of
``SYNC_CTRL`` before then deactivates it (subsection Activation), so a pulse in
progress ends in the clock of the write, and an edge that its compare has
placed but that has not reached the output is dropped. If the write activates
SYNC0 with ACT1, SYNC1 starts again in the same clock, with the start plus the
new shift as its first target and its placement errors e cleared like those of
any activation.

Targets and the window
~~~~~~~~~~~~~~~~~~~~~~

Every target is computed and checked by the sequencer. A request carries
a = the base target, b = the increment, c = the width, and d = the system time
{ns, frac[31:24]} taken when the request is raised. The results are T (rising
edge), E = T + width (falling edge) and R = T - d.

.. list-table::
   :header-rows: 1

   * - Request
     - a
     - b
     - mode[0]
   * - SYNC0 activation, or a check of an existing target
     - target
     - (unused)
     - 1
   * - Next SYNC0 target, raised in the clock after the compare hit of a rise
     - previous target
     - active cycle
     - 0
   * - New SYNC1 target
     - SYNC0 base (the start at activation)
     - active shift
     - 0

At activation both outputs raise their first request in the same clock when
neither has an earlier job in flight after the activating clock, so they take
the same d and SYNC1 is late only when SYNC0 is. A later SYNC1 request can follow its SYNC0 target by up to
one sequencer budget, and the SYNC1 refusal rule below leaves room for that.

The clock in which d is taken does not show at the ports. For the activation
it lies within ``SEQ_BUDGET`` + 2 clocks after the clock in which the
activating write is on the register path. A start less than 256 ns ahead of the
time of that clock is always late, one more than 256 ns plus 82.5 ns ahead
(44 ticks) never is, and in between either outcome is allowed.

The check has three outcomes:

* Late, R < ``SYNC_GUARD_NS`` (256 ns): the output stops. For the first target
  after activation this sets START_LATE, otherwise LATE0 (LATE1). A late SYNC0
  target stops SYNC1 too.
* In the window, not late and R < 2^19 ns: the compare is armed.
* Beyond the window: the target is checked again (mode[0] = 1, d = the new
  time) after each change of system-time bit ns[18], every 262,144 ns. Until
  then the target stays at least 2^18 ns less four sequencer budgets
  (261,976 ns) ahead, so the check of a waiting target is never late.

Each output has one compare. It compares the window {ns[19:0], frac[31:20]}
of the time with the armed target as a signed 32-bit difference, which is
meaningful within ±524 us. The falling edge is armed in the clock after the
rising hit and the next rising edge after the falling hit, so only one compare
runs per output.

Edge timing
~~~~~~~~~~~

Every time and error in this subsection is in units of 2^-8 ns. One fine step
is 30 units and one nominal tick is 480. X is the armed target (T or E), a
whole number of units. t(k) is the system time in clock k (the clock that ends
at edge E(k)) with its whole 32-bit fraction, so it is in general not a whole
number of units.

With ``FINE_EN`` = 0 the compare hits in the first clock k with
t(k) >= X, and the output changes at E(k) with code 0.

With ``FINE_EN`` = 1 the compare hits one tick early, in the first clock k with
t(k) > X - 960 units (3.75 ns). The edge is placed from that clock:

.. code::

   P   = floor(X - t(k)) - 450                always in 29 .. 509
   g   = floor(P / 30)
   q   = P - 30 * g                           0 .. 29
   up  = (g == 0) or (e + q > 15)
   i   = g - 1 + up                           0 .. 16
   e  <= up ? 30 - q : -q

If i < 16, the output changes at E(k+1) with code i. If i = 16, it changes at
E(k+2) with code 0. e is the placement error of the previous edge of the same
kind (rising or falling) of the same output. It is cleared to 0 when the output
is activated and updated only by edges that are driven.

The rule predicts the edge at t(k) + 480 units and places the output on the
grid point below the target (floor) or the one above it (floor + 1). It takes
the one whose error is closer to the error of the previous edge, with a tie
going to the floor. An edge therefore lies within one fine step of its target,
and the period from edge to edge follows the ideal period instead of jumping
between two roundings. The prediction ignores the trim for one tick, which
moves the grid by at most 0.94 ps at the ±500 ppm clamp. The falling edge at
E = T + width uses the same rule with its own error e.

Jitter
~~~~~~

Let s be the slew term, the largest change of the ideal SYNC0 period from one
period to the next, measured on the fine grid. With the slew limit L (trim
units) and one servo update per cycle of C ns,
s = L * 2^-32 * (C / 1.875) ns. With k updates per period the term is k * s.

Consecutive SYNC0 periods differ by a whole number of fine steps. Write
s = 30 m + r units with 0 <= r < 30. The difference is at most

.. code::

   m + 1 steps                if r <= 13 units (50.8 ps)
   m + 2 steps                otherwise

The rule therefore meets "slew term plus one fine step" whenever r is at most
13 units. The track slew of 2,000 at a 125 us cycle gives s = 7.95 units, so
the period difference is at most one step. With four updates per period
(s = 31.8 units) it is two steps. The acquire slew of 161,000 at 125 us gives
s = 640 units and 22 steps. At a 125 us cycle with one update per period a
slew limit of 1 adds 0.003974 units, so limits up to 3,271 meet the target,
and so do those from 7,550 to 10,821, and in general every limit whose term
modulo 30 units is at most 13 units.

No placement rule that puts each edge at floor or floor + 1 meets the target
for every slew term. For s = 21 units the ideal edges can be chosen one at a
time, each from the choices made so far, so that by the tenth edge every
sequence of choices has moved a period by two steps. On a lattice of 1/8 unit
a longer sequence does the same for s = 20.125 units, and so for every s from
there up to 30 units. This holds even for a rule that knows every earlier
ideal edge exactly, and such a rule can meet the target up to s = 20 units.
The rule above keeps only the last error and reaches 13 units. A compare that
hits in the last possible clock (g = 0) leaves it only the step up, and
without that case it would reach 14 units.

The script ``dv/sync_place_check.py`` checks the rule exhaustively. It tracks
the phase of the ideal edge within the fine step on a lattice of 1/8 of
2^-8 ns, the period modulo one step and the two previous choices, and visits
every state reachable from activation under every period change within the
slew term. Where the phase lies within 0.24 units below a grid point, which
the trim clamp allows for g = 0, it also follows the forced step up. It checks
the one-step error and the bound above for the largest slew term of each of
the first three bands of m (r = 13 units and r just below 30 units), since
every later band has the same constraints as the third. It then solves the
placement as a game for r = 20 and r = 21 units on a lattice of 1 unit, which
shows that a rule exists for the first and none for the second, and prints
the choice of ideal edges that defeats every rule. The finer lattice is
solved by the same script with ``--game 20.125 --game-sub 8``. It models the
grid as uniform, so the prediction error above is not in it.

With ``FINE_EN`` = 0 each edge lies on a clock edge, at or up to one clock
after its target. Consecutive SYNC0 periods then differ by a whole number of
clocks, less than s plus two clocks (3.75 ns). Two clocks can occur with any
slew term above zero, when an edge lands on its target between two edges that
land almost a clock late.

Steps
~~~~~

A step of the system time (a host load, a host step or an offset step)
arrives as a one-clock strobe in the clock in which the time first shows the
new value. In that clock both compares are disarmed, an edge waiting in the
placement stage is dropped, and an output that is high falls at the end of
that clock with code 0. No rising edge happens in that clock. A pulse that a
step cut short is not resumed, and in single-shot mode the output stops.

A compare that would hit in the clock of the strobe is disarmed and does not
count, so its target is checked again. A rising edge whose compare hit came in
an earlier clock, but whose output change would come in the clock of the
strobe or later, is dropped. It makes no pulse and no ``IRQ_SYNC0``
(``IRQ_SYNC1``), and its target counts as taken, so the output goes on to the
next target.

Each output then checks its pending target again from the new time: the target
that was armed or waiting, or, after a rising edge, the next target (computed
first if its request had not finished). Only that check can arm the compare
again or declare the target late. A backward step therefore delays the edges
to the same system-time targets, and a forward step past a target stops the
output with LATE0 (LATE1).

Each of the two checks sets the bit of its own output when its target is late,
whichever of them ends first. A late SYNC0 target stops SYNC1 too, but the
SYNC1 check that the step requested still ends and sets LATE1 if the SYNC1
target is late. A step that passes both pending targets therefore sets LATE0
and LATE1, unless an activation comes before the last result of the SYNC1
check or in its clock, which then ignores it (subsection Activation).

A step while the SYNC1 check that a late SYNC0 target left running is in
flight, or in the clock of its result, repeats it from the new time, and it
still sets LATE1 if the target is late. A write that deactivates SYNC1 in the
clock of the late SYNC0 result also ends that check, so LATE1 is not set. A
later deactivating write does not end it.

Refused configurations
~~~~~~~~~~~~~~~~~~~~~~

A configuration is refused, with CFG_ERR, when any of the following holds.
Let w be the width, or 8 ns in acknowledged mode.

* MODE is 3.
* The width is below 8 ns in cyclic or single-shot mode.
* The cycle is below w + 256 ns in cyclic or acknowledged mode.
* With SYNC1 on: N is 0, or, in cyclic or acknowledged mode, the cycle is
  below w + shift + 352 ns. The SYNC1 pulse then ends a guard interval before
  the next SYNC0 target, and 96 ns more cover the sequencer budget between a
  SYNC0 target and the SYNC1 request that follows it.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``SYNC0_START`` written in any clock after the activating write
     - The running output keeps the start it copied. The new value is used at
       the next activation.
   * - UPDATE and ACK0 in one write
     - Both act. The output drops as for ACK0 alone, and the update waits for
       the next SYNC0 target.
   * - UPDATE on the register path in the clock of the compare hit of a SYNC0
       rise
     - The update applies at the following target (subsection Update).
   * - ACK0 in the compare clock of a target in acknowledged mode
     - The output drops, and the target counts as an overrun.
   * - Step while the activation check is in flight
     - The check is repeated from the new time. A late start then sets
       START_LATE or LATE0, exactly one of them. Which one depends on the
       progress of the check, which the ports do not show. A step that lands
       more than ``SEQ_BUDGET`` + 2 clocks after the activating write's
       register-path clock sets LATE0. Both outcomes are intended, and a
       driver must accept either.
   * - Activation with a start in the band in which the activation check can
       go either way (subsection Targets and the window)
     - The output runs, or the activation is refused with START_LATE. Both
       outcomes are intended, and a driver must accept either.
   * - Step in the clock of a check result
     - The result is stale and the check is repeated.
   * - Step in the clock of a deactivation
     - The output stops.
   * - Activation while a job of the previous activation is in flight, or in
       the clock of its last result
     - The configuration is copied at once. The first check is requested when
       the earlier job has finished, within 42 clocks. Every result of the
       earlier job in the clock of the activation or later is ignored
       (subsection Activation).
   * - Deactivation in the clock in which a check would be requested
     - No request is raised. A request that is already raised is granted and
       its result ignored.
   * - Deactivation in the clock of a check result
     - The result still acts, so a late target sets LATE0 or LATE1 as the
       output stops.
   * - Compare hit in the clock of a deactivation of its output
     - The hit does not count. It checks no pending update and sets no
       OVERRUN0 or OVERRUN1.
   * - ACT1 set while SYNC0 runs
     - Ignored. SYNC1 starts only with an activation of SYNC0.
   * - A write of ``SYNC_CTRL`` while SYNC0 is off and a single-shot SYNC1 of
       the earlier activation still runs
     - SYNC1 is deactivated in the clock of the write, also when the write
       activates nothing or is refused with CFG_ERR. An activation with ACT1
       in the write starts SYNC1 again, so its first rise lies within one fine
       step of the new target even where the old pulse would still be high.
   * - A step that makes both pending targets late
     - LATE0 and LATE1 are both set (subsection Steps)
   * - A step in the clock of a compare hit or of the edge it places
     - Subsection Steps gives which target is then pending

Reset
~~~~~

While ``i_rst_n`` is low, both outputs and their codes are low, the shadow
registers return to their reset values and no output runs. Nothing is armed
after reset until you activate an output.
