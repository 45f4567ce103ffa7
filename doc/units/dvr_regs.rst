dvr_regs
========

``dvr_regs`` is the APB4 completer of the receiver. It holds every register of the map on the
Registers page, drives the live configuration to the receive path, takes the configuration
snapshot at each detection, counts the receiver's events and raises ``irq``. It sits directly
behind the APB ports of ``dvr_rx``, so its APB ports are the flat top-level signals.

The receive path reports to it over ``dvr_stat_if``. Every counter has its own increment
strobe, every ``IRQ_STATUS`` bit has its own event strobe, and the read-only ``STATUS`` fields
arrive as levels. A detection strobe loads the snapshot.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 14 62

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset, active low
   * - ``psel`` to ``pprot``
     - in
     - as ``dvr_rx``
     - APB4 request, ``pprot`` is ignored
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - as ``dvr_rx``
     - APB4 response
   * - ``stat``
     - in
     - ``dvr_stat_if.dst``
     - events and receiver state
   * - ``cfg``
     - out
     - ``cfg_t``
     - live configuration
   * - ``snapshot``
     - out
     - ``cfg_t``
     - configuration at the latest detection
   * - ``restart``
     - out
     - 1
     - one-cycle pulse, the search must start afresh
   * - ``irq``
     - out
     - 1
     - interrupt level

The parameters are ``NUM_CHAINS`` and ``NUM_STREAMS`` as on ``dvr_rx``. They only show in
``ID`` and in the chain mask and ``CNT_SAT`` counters of absent chains.

Status interface
~~~~~~~~~~~~~~~~

Every signal of ``dvr_stat_if`` is driven by the unit that owns the event, on the clock edge
rules below, and must be 0 when it has nothing to report.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signals
     - Width
     - Meaning
   * - ``cnt_det`` to ``cnt_drop``
     - 1 each
     - one increment of the counter of the same name (``cnt_det`` for ``CNT_DET``)
   * - ``cnt_sat``
     - ``MAX_CHAINS``
     - one increment of ``CNT_SAT0`` to ``CNT_SAT3``, bit c for chain c
   * - ``irq_record`` to ``irq_fft_overflow``
     - 1 each
     - sets the ``IRQ_STATUS`` bit of the same name
   * - ``armed``, ``on_air``, ``in_flight``, ``gain``, ``out_words``
     - 1, 1, 3, 7, 12
     - ``STATUS`` fields, read as they are in the access phase
   * - ``detect``
     - 1
     - a detection took a table entry, loads ``snapshot``

A strobe is high for one cycle per event. The counter strobes and the interrupt strobes are
separate, even where they come from the same record, so the owner of the record decides both.
``STATUS`` has no storage in this block, so its reset value (``GAIN`` 0x40) is whatever the
owners drive in the first cycle after reset.

Operation
---------

Accesses
~~~~~~~~

``pready`` is ``rst_n``, so every access takes exactly a setup and an access cycle once reset
is released and an access held in reset waits. ``paddr[11:2]`` is decoded combinationally
into one of 36 mapped words, and the response follows the APB section of the Interface page.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Access
     - ``pslverr``
     - ``prdata``
     - Effect
   * - read of a mapped word
     - 0
     - register
     - none
   * - write to ``CTRL`` to ``CHEST``, ``CNT_CTRL``, ``IRQ_STATUS`` or ``IRQ_ENABLE``
     - 0
     - 0
     - at the edge ending the access phase
   * - write to ``ID``, ``STATUS`` or a counter
     - 1
     - 0
     - none
   * - read or write of an unmapped word
     - 1
     - 0
     - none

A write merges ``pwdata`` into the current value byte by byte under ``pstrb``, so a write with
``pstrb`` = 0 rewrites the old value and changes nothing. ``CNT_CTRL.CLEAR`` and the W1C bits
of ``IRQ_STATUS`` take effect only where their byte strobe is set. The chain mask keeps
only the bits of present chains, so in the small build a write of 0xF0 to ``CTRL`` reads back
0x30.

Configuration and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfg`` is the register contents, one ``cfg_t`` member per RW field of ``CTRL`` to ``CHEST``,
with the same names and widths as the map gives. A write shows on ``cfg`` from the cycle after
the access phase. On ``stat.detect`` we copy ``cfg`` as it is in that cycle into ``snapshot``,
so ``snapshot`` holds the detection's configuration from the next cycle until the next
detection. A write in the detection cycle is therefore left out of the snapshot, as the
Interface page requires. Packet control copies ``snapshot`` into the table entry it took.
Both outputs reset to the reset values of the map.

``restart`` is high for one cycle, the first one in which the new ``CTRL`` value shows on
``cfg``, after a write that changes ``CTRL.NARROW`` or ``CTRL.CHAIN_MASK`` or clears
``CTRL.ENABLE`` from 1 to 0. A write that sets ``ENABLE`` or leaves all three fields as they
were gives no pulse, because an idle receiver starts its search from the reset state anyway.
Consumers close the packet on air with cause 7 on ``restart`` and hold idle while
``cfg.enable`` is 0.

Counters
~~~~~~~~

Each of the 20 counters is 32 bits and counts one per strobe up to 0xFFFFFFFF, where it stays.
Writing 1 to ``CNT_CTRL.CLEAR`` clears all of them at the edge ending the access phase, and an
increment in that cycle is lost. A read returns the value at the start of the access phase,
so a read in the cycle of an increment or a clear sees the old value. ``CNT_SAT`` counters of
absent chains ignore their strobe and read 0.

Interrupt
~~~~~~~~~

An event strobe sets its ``IRQ_STATUS`` bit at the end of its cycle. A W1C clears a bit at the
same edge unless its event fires in that cycle, in which case the bit stays set.
``IRQ_ENABLE`` is a plain RW byte. We register ``irq`` from the next values of the status and
the enable, so in every cycle ``irq`` equals the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` as a
read in that cycle would return them, without a combinational path to the port. Enabling a
bit that is already set raises ``irq`` in the cycle after the write.

Reset
~~~~~

One edge with ``rst_n`` low resets every register, the counters, ``snapshot``, ``restart``
and ``irq``. While ``rst_n`` is low ``pready``, ``pslverr`` and ``prdata`` are 0 and no
access takes effect. In the first cycle after reset an access completes normally and reads
reset values.

Timing
------

The longest path runs from ``paddr`` through the 36-way read mux and the byte merge into the
register inputs and the ``restart`` compare. It holds about ten levels of logic. The counters
use a 32-bit incrementer with an all-ones detect. ``prdata`` and ``pslverr`` are
combinational from the APB inputs, which the Interface page allows.

Verification
------------

The checker ``dvr_regs_chk`` is bound to every instance. It checks the APB4 request rules
(``penable`` only in an access phase that follows a setup phase, request stable from setup to
completion), that ``pready`` equals ``rst_n`` and that ``pready``, ``pslverr`` and read data
are known, that ``pslverr`` and ``prdata`` are 0 outside their phases, that ``irq`` equals the
OR of status AND enable in every cycle, and that ``restart`` is a single-cycle pulse after a
write.

The testbench ``dv/tb/regs`` instantiates ``dvr_regs`` alone. Its ``gen.py`` imports the
register map from ``sw/gen_regs.py`` and writes every register's offset, reset value and
access masks for the build, and every field, into the run folder. The testbench builds a
cycle model from that table alone and compares ``prdata``, ``pslverr``, ``pready``, ``cfg``,
``snapshot``, ``restart`` and ``irq`` with it in every cycle, on top of the directed checks.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Checks
   * - reset
     - a read held through reset and a write whose access phase is the first cycle after reset
       both complete, reset value of every register
   * - read and write
     - random data and ``pstrb`` to every RW register, read back
   * - errors
     - write and read of every RO and unmapped word (random ``paddr[1:0]``), nothing changes
   * - interrupts
     - each bit set, ``irq`` against enable, W1C with ``pstrb`` off, W1C in the cycle of the
       bit's own event (stays set) and of the other bits' events
   * - counters
     - each counter incremented, read in an increment cycle, clear with the strobe off, clear
       in the cycle of an increment
   * - snapshot
     - taken at detection, a write in the detection cycle and later writes left out
   * - restart
     - 64 ``CTRL`` writes that change or keep each field
   * - random traffic
     - random accesses over the whole window with random events and ten resets in mid traffic
   * - hold (``large_hold``)
     - every counter incremented for 3,000,000 cycles in a row, then read while incrementing

The cases are ``large`` (4/4), ``small`` (2/2) and ``large_hold``, run with
``python3 dv/run_tests.py regs``. The hold length is the plusarg ``+saturate=N``. With
``+saturate=4294967293`` (and ``+max_cycles=4295000000``) every counter runs into saturation,
but that takes about 2^32 cycles, which is well over an hour in Verilator, so it is not one of
the cases.

The saturation is proved instead. ``dv/formal/dvr_regs_counters_formal.sv`` holds a read of
one counter, chosen freely, in every cycle and asserts that the value either stays or grows
by one, and stays at 0xFFFFFFFF once there. No write reaches ``CNT_CTRL`` in that harness, so
the clear is left to the simulation. The proof runs by k-induction with depth 4 in a few
seconds as part of ``make formal``. It has no planted-fault task, because saturation lies far
beyond any bounded run from reset. With the saturation taken out of the counter, its induction
step fails.
