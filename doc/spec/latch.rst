LATCH unit
----------

.. note::

   The LATCH unit is specified here but not built yet. Its registers read as
   zero until it is.

Each LATCH input arrives from its converter as a synchronous level with a 4-bit
code, ``LATCH_LATENCY`` clocks after the pin. A change of ``i_latch[n]`` between
two samples is an edge, and ``i_latch_fine[n]`` in the sampling clock of the
change is its code. The edge's timestamp follows `Timestamps and phase codes`_
at 64-bit nanoseconds with the 8-bit fraction. Rising and falling edges have a
slot each, four slots in all, converted by the sequencer (``JOB_LATCH0`` to
``JOB_LATCH3`` for input 0 rising, input 0 falling, input 1 rising and input 1
falling).

In single-event mode a slot keeps the first edge of its polarity after the
input is armed and ignores later ones until it is armed again. In continuous
mode a slot keeps the newest converted edge. An edge that arrives while the slot
is still converting the previous one cannot be kept, so it is dropped and sets
the slot's overrun bit.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``LATCH_CTRL``
     - RW
     - 0
     - [0] input 0 continuous, [1] input 1 continuous, [8] arm input 0,
       [9] arm input 1 (write one, reads zero)
   * - 0x304
     - ``LATCH_STATUS``
     - RO, W1C
     - 0
     - [3:0] slot holds a new timestamp, [7:4] slot overrun, both sticky
   * - 0x310, 0x314
     - ``LATCH0_RISE_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Input 0 rising edge, ns
   * - 0x318, 0x31C
     - ``LATCH0_FALL_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Input 0 falling edge, ns
   * - 0x320, 0x324
     - ``LATCH1_RISE_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Input 1 rising edge, ns
   * - 0x328, 0x32C
     - ``LATCH1_FALL_LO``, ``_HI``
     - RO, 64-bit
     - 0
     - Input 1 falling edge, ns
   * - 0x330
     - ``LATCH_FRAC``
     - RO
     - 0
     - Fractions: [7:0] input 0 rising, [15:8] input 0 falling, [23:16]
       input 1 rising, [31:24] input 1 falling

Each new timestamp raises ``IRQ_LATCH0`` or ``IRQ_LATCH1`` and each overrun
``IRQ_LATCH_OVERRUN``.
