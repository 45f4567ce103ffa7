Interface
=========

This page gives everything that can be seen at the ports of ``dvr_rx``: the transceiver
side, the APB4 register interface, the AXI4-Stream output with its status records, the
interrupt and reset. The host-side models and checks of the testbench are written from this
page alone. The air-interface rules are on the Air interface page.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 19 9 10 62

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``NUM_CHAINS``
     - 4
     - 2
     - receive chains, 1 to 4
   * - ``NUM_STREAMS``
     - 4
     - 2
     - spatial streams, 1 to ``NUM_CHAINS``

Ports
-----

All ports belong to the one clock ``clk``. Inputs are sampled on its rising edge. The reset
value column gives what an output shows while ``rst_n`` is low.

.. list-table::
   :header-rows: 1
   :widths: 15 4 18 10 53

   * - Port
     - Dir
     - Width
     - Reset value
     - Description
   * - ``clk``
     - in
     - 1
     -
     - 60 MHz clock
   * - ``rst_n``
     - in
     - 1
     -
     - synchronous reset, active low
   * - ``adc_valid``
     - in
     - NUM_CHAINS
     -
     - sample strobe per chain
   * - ``adc_i``
     - in
     - NUM_CHAINS x 12
     -
     - I sample per chain, two's complement
   * - ``adc_q``
     - in
     - NUM_CHAINS x 12
     -
     - Q sample per chain, two's complement
   * - ``rf_gain``
     - out
     - 7
     - 0x40
     - gain index to the transceiver, 1 dB per step
   * - ``psel``
     - in
     - 1
     -
     - APB select
   * - ``penable``
     - in
     - 1
     -
     - APB enable
   * - ``pwrite``
     - in
     - 1
     -
     - APB write
   * - ``paddr``
     - in
     - 12
     -
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     -
     - APB write data
   * - ``pstrb``
     - in
     - 4
     -
     - APB write byte strobes
   * - ``pprot``
     - in
     - 3
     -
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - 0
     - APB read data
   * - ``pready``
     - out
     - 1
     - 0
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - 0
     - APB error
   * - ``m_axis_tvalid``
     - out
     - 1
     - 0
     - stream valid
   * - ``m_axis_tready``
     - in
     - 1
     -
     - stream ready
   * - ``m_axis_tdata``
     - out
     - 32
     - 0
     - stream data, byte 0 in bits 7:0
   * - ``m_axis_tkeep``
     - out
     - 4
     - 0
     - valid bytes of the beat
   * - ``m_axis_tuser``
     - out
     - 1
     - 0
     - 0 on payload beats, 1 on record words
   * - ``m_axis_tlast``
     - out
     - 1
     - 0
     - 1 on record word 7
   * - ``irq``
     - out
     - 1
     - 0
     - interrupt, active-high level

Chain c uses bit c of ``adc_valid`` and bits 12c+11 to 12c of ``adc_i`` and ``adc_q``.
``rf_gain``, ``m_axis_*`` and ``irq`` are driven from registers. ``pready`` equals ``rst_n``,
and ``prdata`` and ``pslverr`` are decoded from registers and the APB inputs in the access
phase, so the APB has a combinational path from input to output.

Clock and reset
---------------

There is one clock and one reset. ``rst_n`` is synchronous and active low, and a single
rising edge with ``rst_n`` low resets every control register of the design. Memory contents
are not reset and are never read before they are written.

While ``rst_n`` is low no port accepts a transfer: ``pready`` is low, so an APB access waits,
``m_axis_tvalid`` is low, sample strobes are ignored and ``m_axis_tready`` is ignored.
``rf_gain`` shows 64, the reset value of ``AGC.SEARCH_GAIN``. A reset in the middle of a
packet ends everything in flight without a record, and a stream that was in the middle of a
packet stops where it was. The host must treat a reset of the receiver as the end of any
packet it was collecting.

The first cycle after reset is the first cycle in which ``rst_n`` is high, so the clock edge at
its end is the first one at which the logic runs. In that cycle an APB access completes
normally with zero wait states and reads reset values (a write takes effect at the end of the
cycle). A sample strobe is ignored, because ``CTRL.ENABLE`` resets to 0, and it is not counted
as dropped. ``m_axis_tvalid`` is low, so ``m_axis_tready`` has no effect. The cycle counter
behind the record's detection time reads 0 in that cycle, and the record sequence number
restarts at 0.

Transceiver interface
---------------------

Sample strobe
~~~~~~~~~~~~~

The transceiver delivers one sample set every third cycle, nominally with the same
``adc_valid`` pulse on every enabled chain. Each chain captures its own I and Q in every cycle
in which its own ``adc_valid`` bit is high. The strobe of the lowest enabled chain (the
reference chain) decides when a set is taken. The set holds, for every enabled chain, the I
and Q of its latest strobe up to and including the cycle after the reference strobe. A chain
that strobes in the same cycle as the reference chain, or one cycle before or after it, is
therefore in step, and its data is held between strobes like the transceiver holds it. A
chain that skews further, or misses a strobe, contributes a sample of the neighbouring set
and never stops the receiver. Inputs of disabled and absent chains are ignored.

A reference strobe that comes less than 3 cycles after the previous accepted one is dropped,
the set is not taken, ``CNT_DROP`` counts it and ``IRQ_STATUS.DROPPED`` is set. The next strobe
is again measured from the last accepted one. Gaps longer than 3 cycles are accepted as they
come. Strobes are ignored while ``CTRL.ENABLE`` is 0 or no chain is enabled, and are then
neither taken nor counted.

An accepted set in which a chain's I or Q equals -2048 or +2047 counts once in that chain's
``CNT_SAT`` counter. In narrow mode the front end decimates the accepted sets by 2.

The front end removes a DC offset on every chain. Its estimates are kept across changes of
``CTRL.NARROW``, ``CTRL.CHAIN_MASK`` and ``CTRL.ENABLE``, and a chain starts afresh after reset
and when the chain itself is enabled. Detection then stays disarmed until that chain's
estimate has learned from 64 accepted sets (3.2 us), and the detector's sums refill for about
40 sets after that, so a packet whose short training starts within about 5 us of the first
enable after reset, or of enabling a chain, can be missed or detected late. Setting
``CTRL.ENABLE`` again after a disable arms detection at once.

Gain index
~~~~~~~~~~

``rf_gain`` changes only on a clock edge. The AGC waits at least 16 accepted sample sets (0.8
us) between two changes and ignores the 16 sets that follow a change, during which the
transceiver settles as given on the Air interface page. While ``CTRL.ENABLE`` is 0,
``rf_gain`` follows ``AGC.SEARCH_GAIN`` from the second cycle after the write's access phase.
While the receiver searches it starts from the search gain and steps down by ``AGC.SAT_STEP``
(limited at 0) after every settled set in which a chain saturates. Saturation is taken from
the codes as received at 20 MS/s, the ones ``CNT_SAT`` counts, so in narrow mode a decimated
set saturates when either of the two received sets that complete it does. If no plateau
qualifies within 160 sample sets of the last change, or of the end of the last packet on air,
a gain above the search gain returns to it, and a gain below it rises to the gain that puts
the strongest enabled chain at ``AGC.TARGET``, but not above the search gain. A continuous
signal that clips at the search gain therefore holds the gain where it sits at the target
instead of stepping it up and down. On detection the AGC sets the gain so that the strongest
enabled chain sits at ``AGC.TARGET``, and the gain is then locked to the end of the packet on
air. After an acquisition timeout the gain is unlocked and stays where it is. After any other
abort, or once the packet has left the air, it returns to the search gain, and after a
preemption it steps down from its current value by the measured power rise.

APB4 register interface
-----------------------

The APB completer has zero wait states. ``pready`` is high in every cycle in which ``rst_n``
is high, so every access takes exactly a setup and an access cycle. ``paddr[11:2]`` selects
a 32-bit register and ``paddr[1:0]`` is ignored. ``pprot`` is ignored.

``pslverr`` is high in the access phase of these accesses, and low otherwise:

- a read or write to an offset that is not in the register map (0x024 to 0x02C, 0x038,
  0x03C and 0x090 to 0xFFC),
- a write to a register whose fields are all RO (``ID``, ``STATUS`` and the counters).

A failed access has no effect, and a failed read returns 0. A write with ``pstrb`` = 0 to a
writable register is not an error and changes nothing. ``pstrb`` bit b enables bits
8b+7 to 8b of the write for RW, W1C and W1P fields. Reads ignore ``pstrb``.

``prdata`` is 0 except in the access phase of a read of a mapped register, where it holds
the register value at the start of that cycle. A write updates the register at the clock edge
that ends the access phase, and the new value is seen by the receive path and by reads from
the next cycle on. Reserved bits read 0 and ignore writes, and so do the ``CHAIN_MASK`` bits of
absent chains.

Registers
---------

.. include:: registers.rst
   :start-after: .. registers-start
   :end-before: .. registers-end

Configuration and the snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers hold the live configuration. The search (AGC, detection and the front end)
always uses the live values. At each detection the whole configuration is copied into the
packet's table entry, and the packet uses that snapshot to its end, whatever is written
later. A write in the same cycle as a detection is not in its snapshot.

.. list-table::
   :header-rows: 1
   :widths: 43 57

   * - Field
     - Used by
   * - ``CTRL.ENABLE``
     - the search, and closes the packet on air when cleared
   * - ``CTRL.NARROW``, ``CTRL.CHAIN_MASK``
     - the search and the packet's snapshot
   * - ``DET.*``, ``AGC.SEARCH_GAIN``, ``AGC.SAT_STEP``
     - the search only
   * - ``AGC.TARGET``
     - the gain set at detection
   * - ``ACQ.*``, ``PKT.*``, ``CHEST.SMOOTH_SNR``
     - the packet's snapshot. The live ``PKT.PREEMPT_MARGIN`` also drives the search's
       power-rise rule, which starts new plateaus, while the preemption of the packet on air
       uses its snapshot

A write that changes ``CTRL.NARROW`` or ``CTRL.CHAIN_MASK`` restarts the search: the AGC
returns to the search gain, and the detector and front-end filters start afresh. The packet on
air (from its detection until its header result is known and its last data sample has been
received), if any, closes with cause 7 (disabled). Packets that have left the air finish with
their snapshot. Clearing ``CTRL.ENABLE`` does the same and then holds the receiver idle.
Records and payload already in the output buffer, and those of the packets that finish, are
still delivered. A write that leaves these three fields unchanged has no effect on the search.

Counters
~~~~~~~~

Every counter is 32 bits wide, counts up by one per event and saturates at 0xFFFFFFFF. No
counter has more than one event per cycle. Writing 1 to ``CNT_CTRL.CLEAR`` clears all
counters at the end of the access phase. The record counters (``CNT_RECORD`` to
``CNT_TRUNC``) count once the record's last word is in the output buffer. That can be up to 4
cycles after the record's first word has left on the stream, and it is always before its last
word can leave. A record with cause 0 whose CRC-32 failed counts in ``CNT_PAY_CRC``, and a
truncated record counts in ``CNT_TRUNC`` as well as under its cause. ``CNT_DET`` counts when
a table entry is taken. Until the first clear, it equals ``CNT_RECORD`` plus
``STATUS.IN_FLIGHT``.

Interrupt
~~~~~~~~~

A hardware event sets its ``IRQ_STATUS`` bit at the clock edge of the event, and writing 1
clears it. ``irq`` is high in every cycle in which ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is
nonzero, both as they read in that cycle. It is a level, so it stays high until software has
cleared every enabled bit that is set, and enabling a bit that is already set raises it.

Requests that meet
~~~~~~~~~~~~~~~~~~

Hardware writes only ``IRQ_STATUS``, ``STATUS`` and the counters. No RW field is ever changed
by hardware, so a register write cannot race the receiver except in the cases below.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Case
     - Outcome
   * - W1C of an ``IRQ_STATUS`` bit in the cycle its event
     - the bit stays set (the event wins)
   * - sets it again
     -
   * - Read of ``IRQ_STATUS`` or a counter in the cycle of an
     - the read returns the value before the event or clear
   * - event or a clear
     -
   * - ``CNT_CTRL.CLEAR`` in the cycle of a counter's event
     - the counter reads 0 afterwards (the event is not counted)
   * - Event on a counter at 0xFFFFFFFF
     - no change
   * - Write to a configuration field in the cycle of a
     - the snapshot holds the old value, the search uses the new one
   * - detection
     - from the next cycle
   * - Change of ``NARROW`` or ``CHAIN_MASK`` during a packet
     - the packet on air closes with cause 7, the search restarts, packets past the air finish
   * - ``ENABLE`` cleared during a packet
     - as above, and detection stays disarmed
   * - ``ENABLE`` cleared, or ``NARROW`` or ``CHAIN_MASK`` changed,
     - the detection is taken and its packet closes with cause 7
   * - in the cycle of a detection
     -
   * - ``ENABLE`` cleared, or ``NARROW`` or ``CHAIN_MASK`` changed,
     - the detection is dropped, takes no entry and is not counted,
   * - in one of the 2 cycles before a detection
     - and the search restarts
   * - Two close causes for one packet in the same cycle
     - the lower cause number is recorded
   * - Detection while no table entry or record space is free
     - not taken, counted in ``CNT_LOST_DET``
   * - Payload word with no unreserved space left
     - dropped with the rest of the packet's payload, record flagged truncated
   * - Record of packet A ready while packet B's payload is
     - A's record goes first, B's payload waits
   * - decoded
     -
   * - APB access, strobe or ``m_axis_tready`` while ``rst_n``
     - not accepted (``pready`` low) or ignored
   * - is low
     -

Output stream
-------------

The output is an AXI4-Stream manager with 32-bit data. For each packet, in detection order,
it sends the payload beats and then the eight words of the status record. Packets never
interleave. Once ``m_axis_tvalid`` is high, it and the other ``m_axis_*`` outputs hold until
``m_axis_tready`` is high in a cycle. The host may hold ``m_axis_tready`` low for as long as
it likes, because the receiver never stalls the air. When the buffer runs full the payload
that does not fit is dropped as described under truncation.

.. list-table::
   :header-rows: 1
   :widths: 20 17 33 14 14

   * - Beat
     - tdata
     - tkeep
     - tuser
     - tlast
   * - Payload
     - 4 bytes
     - 0xF, or 0x1, 0x3, 0x7 on the last beat
     - 0
     - 0
   * - Record 0 to 6
     - record word
     - 0xF
     - 1
     - 0
   * - Record 7
     - record word
     - 0xF
     - 1
     - 1

Payload byte i of the packet is in beat i / 4 (rounded down), bits 8 (i mod 4) + 7 to
8 (i mod 4). The payload is the full LENGTH bytes including the CRC-32, sent whether the CRC
passed or not. Only the last payload beat of a complete packet can have tkeep other than 0xF.
A packet that closes early or is truncated delivers only whole words, so its byte count is a
multiple of 4. A packet that closes with cause 1, 2 or 3 sends its record only.

Status record
~~~~~~~~~~~~~

.. include:: registers.rst
   :start-after: .. record-start
   :end-before: .. record-end

For a packet that decodes to its end the fields hold the following.

- SEQ counts every record, so a gap in the sequence numbers means lost stream data.
- DET_TIME is the value of a free-running 32-bit cycle counter in the cycle the detection
  took its table entry.
- Word 2 holds header bits 0 to 29 as decoded.
- BYTES is the number of payload bytes sent on the stream for this packet, and DATA_SYMS is
  the number of data symbols whose window was taken.
- RSSI is the per-chain power that the AGC measured to set the locked gain, referred to the
  antenna as given on the Air interface page. A chain that is absent, or disabled in the
  packet's snapshot of ``CTRL.CHAIN_MASK``, reads 0x80.
- SINR of stream s is 4 x 10 log10 of the mean over the 48 data subcarriers of the linear
  post-detection SINR, rounded to the nearest integer and limited to 0 to 255. Streams that
  the packet does not use read 0. The SINR of each subcarrier saturates at 4095.9375
  (36.1 dB) before the mean, so the code never exceeds 144.
- CFO is the acquisition frequency plus the tracked frequency after the last tracked symbol,
  in units of fs / 2^24 with fs = 20 MHz, or 10 MHz in narrow mode. The acquisition frequency
  is the last coarse or fine estimate before the header result. The coarse estimate joins it
  at the falling edge and the fine one 213 samples after the start of T1, in the guard of
  header symbol 1, so a record that closes between the two carries the coarse estimate
  alone. CFO is positive when the transmitter's carrier is above ours. For example, +200 kHz
  in normal mode reads 167,772.
  It is the angle of the delay-16 products summed from the settled gain after the detection
  to the falling edge, over 2 pi x 16, with the span and the sum kept for late detections as
  the ``dvr_agc_det`` page defines them.
- SCO is the rate of the pilot tracker's timing loop after the last tracked symbol, in units
  of 2^-24, positive when the transmitter's sample clock is faster than ours (+40 ppm reads
  671). SLIPS counts +1 for every sample inserted (repeated, which moves later windows one
  sample earlier) and -1 for every sample dropped, so a positive SCO gives a positive count.
  Both come from the last tracked symbol.
- GAIN is the gain index that was locked for the packet.

The rate is estimated the same way in the reference model and in the design, so that the two
agree for short packets too. Every header and data symbol of the packet is tracked in order.
A symbol whose window starts at sample x, counted from the start of T1, is measured on its
four pilots, which gives a timing error d in samples against the prediction (how late the
window sits, after slips). The prediction moves the loop's timing on by its rate times the
distance from the previous window start, which for header symbol 0 is the legacy estimate's.
The timing then moves by d and the rate by d / (32 T), where T is that same distance, except
for data symbol 0. That symbol is measured against the MIMO estimate, so its T runs from the
MIMO estimate's epoch. The window starts are

- 32 for the legacy estimate (the mean of the T1 and T2 windows),
- 144 + 80 i for header symbol i,
- 264 + 40 N_LTF for the MIMO estimate (the mean of the stream-training windows),
- 288 + 80 N_LTF + GI + i (64 + GI) for data symbol i, with GI 16 or 8.

For example, with two streams (N_LTF 2) and the long guard, the header symbols take steps of
112 and 80 samples and data symbol 0, at 464, a step of 464 - 344 = 120 samples from the MIMO
estimate. The rate starts at 0 for every packet, and no other estimate enters the record.

A packet that closes early keeps what it had collected by the cycle of its close, and the
table below gives every field for every cause. In the table, "with a header" means that the
header result arrived no later than the close, "tracked" means that the pilot tracker
reported at least one symbol of the packet (header symbols included), and N_SS is the
packet's number of streams.

.. list-table::
   :header-rows: 1
   :widths: 16 18 16 16 16 18

   * - Field
     - 0 none
     - 1 acquisition timeout
     - 2 header CRC
     - 3 unsupported
     - 4 to 8
   * - MARK
     - 0xA
     - 0xA
     - 0xA
     - 0xA
     - 0xA
   * - SEQ
     - record count
     - record count
     - record count
     - record count
     - record count
   * - CAUSE
     - 0
     - 1
     - 2
     - 3
     - the cause
   * - HDR_CRC_OK
     - 1
     - 0
     - 0
     - 1
     - 1 with a header, else 0
   * - PAY_CRC_OK
     - CRC-32 passed
     - 0
     - 0
     - 0
     - 0
   * - PAY_CRC_CHECKED
     - 1
     - 0
     - 0
     - 0
     - 0
   * - TRUNCATED
     - 1 if payload was dropped
     - 0
     - 0
     - 0
     - 1 if payload was dropped
   * - DET_TIME
     - detection cycle
     - detection cycle
     - detection cycle
     - detection cycle
     - detection cycle
   * - Word 2
     - header fields
     - 0
     - bits as decoded
     - header fields
     - header fields with a header, else 0
   * - BYTES
     - LENGTH, or the bytes written if truncated
     - 0
     - 0
     - 0
     - bytes of the whole words sent
   * - DATA_SYMS
     - N_SYM
     - 0
     - 0
     - 0
     - data windows taken
   * - RSSI0 to RSSI3
     - RSSI, or 0x80
     - RSSI, or 0x80
     - RSSI, or 0x80
     - RSSI, or 0x80
     - RSSI, or 0x80
   * - SINR s, s < N_SS
     - SINR code
     - 0
     - 0
     - 0
     - SINR code once the detector has reported it, else 0
   * - SINR s, s >= N_SS
     - 0
     - 0
     - 0
     - 0
     - 0
   * - CFO
     - acquisition plus tracked
     - acquisition frequency, 0 without an estimate
     - acquisition plus tracked
     - acquisition plus tracked
     - acquisition frequency (0 without an estimate) plus tracked (0 if not tracked), tracked
       part before the loss for cause 5
   * - SCO, SLIPS
     - last tracked symbol
     - 0
     - last tracked symbol, 0 if not tracked
     - last tracked symbol, 0 if not tracked
     - last tracked symbol, 0 if not tracked, before the loss for cause 5
   * - GAIN
     - locked gain
     - locked gain
     - locked gain
     - locked gain
     - locked gain

For causes 4 to 8 a header result that arrived before the close always passed, because a
failed or unsupported header closes the packet at once with cause 2 or 3. A header that
arrives in the same cycle as the close still fills word 2 and HDR_CRC_OK, but its packet
gets no SINR. For example, a packet preempted after a good header and two data windows
reports its header fields, HDR_CRC_OK 1, DATA_SYMS 2, the bytes of the whole words it sent,
and the SINR codes if the detector had reported them.

The header result comes about 540 cycles (180 samples) after the last header sample in normal
mode and about 490 cycles (82 samples) after it in narrow mode (Microarchitecture, Symbol
timing and the window buffer). A record therefore carries its header when its close comes at
least that many samples after the last header sample, and none when it comes earlier. For
example, a two-stream packet preempted by a detection 65 samples after its last header sample
closes without a header, even though both header windows were taken. The figure is typical,
not exact, so the testbenches keep every close at least 10 samples away from it.

A signal-loss record (cause 5) needs care, because the loss is declared some time after the
signal vanished. The monitor starts at the fine boundary and declares the loss once the power
has stayed below its level for ``PKT.LOSS_TIME`` x 16 samples, and the 32-sample power
average takes most of its length to fall, so the signal vanished about 16 x ``PKT.LOSS_TIME``
+ 31 samples before the close (192 at reset, 1,152 cycles in narrow mode). Until the close
the receiver takes windows and decodes them, and the bytes of those symbols can reach the
stream before the close flushes the rest. The record may therefore carry the whole words of
every data symbol whose window was taken, which DATA_SYMS counts. Only these bytes are
payload:

- the bytes of the data symbols that ended before the signal vanished,
- less the last 6 decoded bits of each stream, because the code's memory ties them to the
  coded bits of the next symbol, which carries noise,
- rounded down to whole words.

The bytes after them were decoded from noise. For example, an MCS 3 packet whose signal
vanishes right after its 44th data symbol delivers 396 clean bytes less 6 bits, so 392
bytes of payload, and the decoder, running on into the noise of the 45th symbol, may already
get byte 395 wrong.

The symbols tracked after the signal vanished are noise too, so the record does not take its
figures from the last tracked symbol. SCO, SLIPS and the tracked part of CFO come from the
last symbol that the tracker reported before the power fell below the loss level for the run
that closed the packet, that is before the sample PKT.LOSS_TIME x 16 samples ahead of the
close. A data symbol is reported 86 to 88 samples after the end of its window, or 42 to 43
in narrow mode, counted as the detector counts samples. Header symbol 0 waits for the fine
boundary and the legacy estimate and is reported 358 to 370 samples after the start of T1
(259 to 272 in narrow mode). Data symbol 0 waits for the MIMO estimate, 537 to 570 cycles
after the end of the last training window, and each report comes 102 to 105 cycles after the
one before. For example, a loss run that starts 111 samples after the end of header symbol
0's window, 39 samples before its earliest report, leaves SCO 0. The acquisition part of CFO is the one in
force at the close. A packet with no symbol reported before that sample reports SCO 0,
SLIPS 0 and the acquisition frequency alone.

A signal that vanishes between the detection and the fine boundary normally gives no
signal-loss record, because the monitor has not started and the fine boundary needs T2. The
packet closes at the acquisition timeout with the record of cause 1, whose CFO is the coarse
estimate if the falling edge came before the timeout. A loss in the short training makes
that falling edge itself. The fine boundary's check for T2 can pass on noise alone, though,
at the rates the ``dvr_sync`` page gives under Fine timing. The monitor then starts and the
packet closes with cause 5, or with cause 2 when a header decoded from the noise fails its
CRC.

TRUNCATED can be set with any cause that sends payload.
