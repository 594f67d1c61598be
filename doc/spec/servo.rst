Drift servo and monitor
-----------------------

.. note::

   The drift servo and the monitor are specified here but not built yet. Until
   they are, the trim stays zero and their registers read as zero.

The servo steers the trim from each applied time difference e (section
`Time-datagram engine`_), in units of 2^-8 ns, where a positive e means that
this node is ahead of the reference. It runs once per applied difference:

.. code::

   P      = shift(e, p)
   I'     = I + shift(e, i)       (kept within the clamp)
   target = -(P + I')             (limited to the clamp)
   trim   = previous + limit(target - previous, slew)

shift(x, n) is a left shift for n >= 0 and an arithmetic right shift for
n < 0, saturated to the 23-bit signed range instead of wrapping. The shift
counts p and i are signed 5-bit values (-16 to +15) taken from the gains of the
current state. The integrator is not updated in a direction in which the output
is already held at the clamp (anti-windup). The clamp is the smaller of
``TRIM_CLAMP`` and 4,026,531 (500 ppm). The slew limit bounds every change of the
applied trim, whatever its source.

Removing one 2^-8 ns of error within one cycle needs about 1,000 trim units at
a 31.25 µs cycle and about 250 at 125 µs. The following gains are starting
points for a line at +100 ppm.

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

Monitor states
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Trim
     - Leaves for
   * - Free-run
     - Moves toward ``HOST_TRIM`` by at most the acquire slew limit every
       ``FREERUN_INTERVAL`` clocks
     - Acquire, at the first applied difference with ``CTRL.SERVO_EN`` set on a
       node that is not the reference
   * - Acquire
     - Servo with the acquire gains and slew limit
     - Track after ``LOCK_COUNT`` consecutive differences with
       \|e\| < ``LOCK_THRESH``
   * - Track
     - Servo with the track gains and slew limit
     - Acquire when \|e\| > ``UNLOCK_THRESH``
   * - Holdover
     - Frozen at its value when the reference was lost
     - Acquire when a difference is applied again

The reference is lost when ``REF_TIMEOUT`` clocks pass without an applied
difference in acquire or track. With ``HOLDOVER_EN`` = 0 the monitor returns to
free-run instead. Clearing ``CTRL.SERVO_EN`` or setting ``CTRL.REFERENCE``
returns it to free-run from any state, starting from the trim in force.

A step of the time (section `Time base`_) discards any difference computed
before it. On a step the monitor enters acquire only when the servo is enabled
and the node is not the reference. Otherwise it stays in, or returns to,
free-run, so a reference node or a follower whose servo is not yet enabled
never reaches holdover through a step. No state ever steps the time.

Phase and frequency alarms compare \|e\| with ``PHASE_ALARM`` and \|trim\|
with ``FREQ_ALARM`` at each update. Each sets a sticky status bit and raises
its interrupt.

Registers
~~~~~~~~~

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
     - [1:0] state (0 free-run, 1 acquire, 2 track, 3 holdover), [4] phase
       alarm, [5] frequency alarm, [6] reference lost (bits 4 to 6 sticky,
       write one to clear)
   * - 0x064
     - ``HOST_TRIM``
     - RW
     - 0
     - Signed trim that free-run moves toward
   * - 0x068
     - ``SERVO_GAIN``
     - RW
     - 0x0206_0409
     - [4:0] acquire p, [12:8] acquire i, [20:16] track p, [28:24] track i,
       each signed
   * - 0x06C
     - ``TRIM_CLAMP``
     - RW
     - 4,026,531
     - [22:0] frequency clamp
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
     - Lock threshold, 2^-8 ns
   * - 0x07C
     - ``UNLOCK_THRESH``
     - RW
     - 25,600
     - Unlock threshold, 2^-8 ns
   * - 0x080
     - ``LOCK_COUNT``
     - RW
     - 16
     - [15:0] consecutive differences to lock
   * - 0x084
     - ``REF_TIMEOUT``
     - RW
     - 0x0010_0000
     - Clocks without a difference before the reference is lost
   * - 0x088
     - ``FREERUN_INTERVAL``
     - RW
     - 16,667
     - Clocks between free-run trim moves
   * - 0x08C
     - ``PHASE_ALARM``
     - RW
     - 0xFFFF_FFFF
     - Phase alarm limit, 2^-8 ns
   * - 0x090
     - ``FREQ_ALARM``
     - RW
     - 4,026,531
     - Frequency alarm limit, trim units
