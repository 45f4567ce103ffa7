dvr_pkt_ctrl
============

``dvr_pkt_ctrl`` keeps the packet table. Every detection the detector reports takes an entry,
and the entry collects what the other units report about its packet until the packet closes.
The unit then flushes the tag if the packet closed early, hands the record to the output
buffer and frees the entry once the buffer has written it. Because the output buffer writes
records strictly in detection order, the table is a ring. Tags are handed out in the order
0, 1, 2, 3, 0, and entries are freed in the same order.

The unit is split into three files. ``dvr_pkt_ctrl`` holds the table, the close logic, the
flush and record hand-off and the register block events. ``dvr_pkt_ctrl_watchdog`` runs one
watchdog per entry, and ``dvr_pkt_ctrl_sinr`` turns the detector's mean SINR into the record's
quarter-dB code.

Table entry
-----------

An entry is taken in the cycle ``det_valid`` is high. It holds:

- the sequence number, the detection time and the gain and RSSI from the detection,
- the configuration snapshot, copied from ``snapshot`` in the next cycle, after the register
  block has loaded it on ``stat.detect``,
- the header fields and flags, N_SYM, and the count of data windows taken,
- the acquisition frequency, the tracker's last CFO, SCO and slip figures and the SINR per
  stream,
- the byte count and CRC flag of the payload unit's ``done`` event,
- the close cause and three flags: open, flush pending and record pending.

The sequence number counts detections from 0 after reset. Since every detection yields
exactly one record and records leave in detection order, this is the record count that SEQ
asks for. The detection time is a free-running 32-bit cycle counter that reads 0 in the first
cycle after reset.

Arming
------

``room`` tells the detector that a detection can be taken. It is high while the entry at the
allocation pointer is free and the output buffer reports ``space_ok``, and it has no register
between those inputs and the output. The detector samples it when a plateau qualifies and
raises ``det_valid`` two cycles later, and neither condition can go away in between, because
only a detection takes an entry or reserves record space. The detector itself adds the rest
of the arming rule (enable, chain mask, packet on air, re-arm after a timeout) and reports a
plateau that met no room on ``lost_det``. In the cycle of ``det_valid`` we raise
``reserve_valid`` with the new tag, so the output buffer reserves the record's 8 words at the
same edge.

Acquisition is timed by ``dvr_sync``, which raises ``acq_timeout`` when no fine boundary came
within ``ACQ.WINDOW`` x 16 samples, and the re-arm rule with its latched correlation fall
lives in ``dvr_agc_det``. Packet control closes the packet with cause 1 on ``acq_timeout`` and
takes a detection in any later cycle, or in the same cycle, so a plateau that the detector
accepts at the timeout gets its own entry at once.

Packet on air
-------------

One packet at a time is on air. It goes on air with its detection and leaves when its header
was good and as many data windows as N_SYM have been taken, or when it closes. On leaving, or
on any close except causes 1 and 4, ``air_done`` pulses for one cycle so that the detector
re-arms and the AGC returns to the search gain. For cause 1 the detector already sees
``acq_timeout``, and for cause 4 the new packet is on air in the same cycle. ``air_left``
pulses with ``air_done`` when the packet leaves, and not at a close, so that the detector
starts no tail. ``acq_abort`` pulses with ``air_done``
when the packet closes before its fine boundary, so the sync unit stops searching.

The fine boundary from ``dvr_sync`` goes out on ``boundary`` one cycle later with the tag of
the packet on air and the index in ``data``. This is the event the window unit starts its
timer from. Only the first boundary of a packet is passed on.

Header result
-------------

A header result for an open entry is stored whatever it says, so the record's word 2 holds the
decoded fields also when the CRC failed. If ``crc_ok`` is low the packet closes with cause 2,
and if ``crc_ok`` is high and ``supported`` low it closes with cause 3. Otherwise we broadcast
the parameters in the next cycle on ``pkt`` with ``param_valid`` and the tag. ``num_sym`` and
``num_ltf`` come from the header unit, ``narrow`` from the packet's snapshot and the other
fields from the header. The payload unit only starts on a broadcast, so a packet that closed
with cause 2 or 3 sends no payload.

Close causes
------------

A packet closes when one of the events below arrives for its open entry. If several arrive in
the same cycle the lowest cause is taken, and events for an entry that is already closed are
ignored.

=====  ================================================================================
Cause  Event
=====  ================================================================================
0      ``pay_done`` with the tag, after a good header
1      ``acq_timeout`` while the packet is on air and has no fine boundary
2      ``hdr_result`` with ``crc_ok`` low
3      ``hdr_result`` with ``crc_ok`` high and ``supported`` low
4      ``det_valid`` with ``det_preempt`` while the packet is on air
5      ``signal_loss`` while the packet is on air and past its fine boundary
6      the entry's watchdog expired
7      ``restart`` from the register block, or ``cfg.enable`` low, while the packet is on air
8      ``win_overrun`` or ``fd_overrun`` with the tag
=====  ================================================================================

The detector's loss monitor may fire before the boundary, so we ignore ``signal_loss`` there.
A short training without long training then closes with cause 1, as it should. ``restart``
comes in the first cycle in which the new ``CTRL`` value shows, so a detection in the cycle of
a write that clears ``ENABLE`` is taken and closes with cause 7 in the next cycle.

Every close other than cause 0 sets the entry's flush flag. One flush goes out per cycle on
``pkt.flush_valid``, lowest tag first, one cycle after the pick. A record goes out on
``record_valid`` only after its flush, so no unit can still hold data of the tag when the
output buffer writes the record.

For example, a packet that closes with cause 2 in cycle n has its flush on ``pkt`` in cycle
n + 2 and its record on ``record_valid`` in cycle n + 3.

The other units learn of the close only from the flush, so they can still report on the tag
in the two cycles between. An entry takes events only while it is open, which ends at the
close, so these reports are ignored. We send the parameters and the fine boundary one cycle
after an open entry takes them, and not at all when the entry closes in that cycle, so they
reach the units at least two cycles before the tag's flush.

Watchdog
--------

Each entry has a 20-bit cycle counter that starts at the packet's fine boundary, and a limit.
The limit is built in three pipeline stages, once at the boundary and again after a good
header, from the snapshot's ``PKT.WATCHDOG_MARGIN`` m, ``CTRL.NARROW`` and, after the header,
N_SYM, N_LTF and the guard.

=================  ================================================================
Phase              Limit in cycles
=================  ================================================================
Before the header  (288 + 80 m) x P + 1,200
After the header   (288 + 80 N_LTF + N_SYM x L + 80 m) x P + 1,200
=================  ================================================================

P is 3 in normal mode and 6 in narrow mode, and L is 80, or 72 with the short guard. The
multiplications are shifts and adds. The record of a packet that closes with cause 6 follows
five cycles after the counter reaches the limit (the compare register, then the close, flush
and record steps), and the testbench accepts 0 to 8 cycles past the limit. The smallest pre-header limit
is 2,064 cycles, which is much longer than the three cycles the limit takes to build.

Record
------

The record is assembled from the entry in the cycle it is picked and registered onto
``record``. The output buffer adds the two fields it owns, BYTES for causes 4 to 8 (from the
words it accepted) and TRUNCATED, when it writes the record. We fill BYTES only from the
``done`` event of a packet that closes with cause 0.

==============  ====================================================================
Field           Source
==============  ====================================================================
SEQ, DET_TIME   the detection
CAUSE           the close
HDR_CRC_OK      ``crc_ok`` of the header result, 0 without a header result
PAY_CRC_*       checked for cause 0, OK from bit 13 of the ``done`` event
Word 2          header bits 0 to 29 once a header result arrived, 0 before
BYTES           bits 12:0 of the ``done`` event for cause 0, else 0 from us
DATA_SYMS       data windows taken, counted on ``data_window``
RSSI            ``det_rssi``, 0x80 for chains absent or off in the snapshot
SINR            last ``sinr_mean`` of the tag after a good header, in quarter dB,
                0 for unused streams and packets without a good header
CFO             acquisition frequency plus the tracker's last ``figure_cfo``
SCO, SLIPS      the tracker's last figures, 0 without one
GAIN            ``det_gain``
==============  ====================================================================

The tracker sends no figures while the detector's loss monitor counts a run of low power
(``figure_hold``), so the record of a packet closed by a signal loss keeps the figures of the
last symbol reported before that run.

The detector also reports a mean SINR for every header symbol, from the legacy rows in
stream 0. Those reports come before the header result and are not a stream SINR of the
packet, so an entry takes ``sinr_mean`` only once its header was good. A packet preempted in
its stream training therefore reports SINR 0 on every stream, as the Interface page asks
until the detector has reported a data symbol.

The acquisition frequency is the last ``nco_freq`` that ``dvr_sync`` reported with
``nco_update`` while the packet was on air and before its header result. A packet that closed
before any estimate reports a CFO of 0, and one that closed during acquisition reports the
coarse estimate it had. The sum is 25 bits, sign-extended to 32.

SINR code
~~~~~~~~~

The detector reports the mean SINR of each stream as a 16-bit linear value in units of 1/16.
The record wants 40 log10 of it, rounded to the nearest integer and limited to 0 to 255. Code
k is reached at v >= 16 x 10^((k - 0.5)/40), so we compare v with 144 constant thresholds
(17, 18, 19, ... 61,890) and count how many it reaches. The largest 16-bit value gives 144. The
compares take one cycle and the count another, and the streams are converted one per cycle, so
the code of stream s is stored s + 3 cycles after ``sinr_valid``.

Register block events
---------------------

All strobes are combinational from registered inputs, so each counter moves at the same edge
as the state it matches. ``cnt_det`` and ``detect`` pulse with a detection taken, and
``in_flight`` counts entries from detection to the ``written`` event, so ``CNT_DET`` equals
``CNT_RECORD`` plus ``STATUS.IN_FLIGHT``. The record counters and interrupts decode word 0 of
the ``written`` event, which carries the final TRUNCATED flag.

==========================================  ================================================
Strobe                                      Raised when
==========================================  ================================================
``cnt_record``, ``irq_record``              ``written.valid``
``cnt_acq_timeout`` to ``cnt_internal``     ``written.valid`` with that cause
``cnt_hdr_crc``, ``irq_hdr_crc``            ``written.valid`` with cause 2
``irq_abort``                               ``written.valid`` with cause 1 or 3 to 8
``cnt_pay_crc``, ``irq_pay_crc``            ``written.valid``, CRC checked and failed
``cnt_trunc``, ``irq_truncated``            ``written.valid`` with TRUNCATED
``cnt_lost_det``, ``irq_lost_det``          ``lost_det`` from the detector
``cnt_long_plateau``                        ``long_plateau`` from the detector
``cnt_fft_ovf``, ``irq_fft_overflow``       ``fft_overflow`` of a pipeline, see below
``cnt_drop``, ``irq_dropped``, ``cnt_sat``  the front end's ``drop_inc`` and ``sat_inc``
==========================================  ================================================

The FFT pipelines of the large build can both end an overflowing burst in the same cycle, and
a counter takes one event per cycle. We add them into a 2-bit backlog that drains one per
cycle. Bursts end at most once per 64 cycles per pipeline, so the backlog never exceeds 2.
``STATUS`` comes out as ``armed`` (enable, a chain enabled, no packet on air and ``room``),
``on_air``, ``in_flight``, and the ``gain`` and ``out_words`` levels passed through.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Description
   * - ``NUM_CHAINS``, ``NUM_STREAMS``
     - param
     - Build size
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg``, ``snapshot``, ``restart``
     - in
     - Live configuration, snapshot and restart pulse from ``dvr_regs``
   * - ``det_valid``, ``det_preempt``, ``det_gain``, ``det_rssi``
     - in
     - Detection from ``dvr_agc_det``, preemption flag, locked gain and RSSI per chain
   * - ``lost_det``, ``long_plateau``, ``signal_loss``
     - in
     - Detector events
   * - ``room``, ``air_done``
     - out
     - Table entry and record space free, packet left the air or closed
   * - ``air_left``
     - out
     - With ``air_done``, the packet left the air at its end
   * - ``acq_timeout``, ``nco_update``, ``nco_freq``
     - in
     - From ``dvr_sync``: acquisition timeout, acquisition frequency
   * - ``boundary_valid``, ``boundary_index``
     - in
     - Fine boundary from ``dvr_sync``
   * - ``acq_abort``
     - out
     - The packet on air closed before its boundary
   * - ``boundary``
     - out
     - ``dvr_event_if.src``: fine boundary with the tag for ``dvr_fft_win``
   * - ``hdr_result``, ``hdr_num_sym``, ``hdr_num_ltf``
     - in
     - ``dvr_event_if.dst`` carrying ``hdr_result_t``, with N_SYM and N_LTF from ``dvr_hdr``
   * - ``data_window``
     - in
     - ``dvr_event_if.dst``: one event per data window the window unit queues
   * - ``win_overrun``, ``fd_overrun``
     - in
     - ``dvr_event_if.dst``: overrun of ``dvr_fft_win`` and ``dvr_fdbuf``
   * - ``figure_*``
     - in
     - Record figures from ``dvr_track``
   * - ``sinr_valid``, ``sinr_tag``, ``sinr_mean``
     - in
     - Mean SINR per stream from ``dvr_mimo_det``
   * - ``pay_done``
     - in
     - ``dvr_event_if.dst``: ``done`` of ``dvr_payload``
   * - ``pkt``
     - out
     - ``dvr_pkt_if.ctrl``: parameters and flushes
   * - ``reserve_valid``, ``reserve_tag``
     - out
     - Record space reservation at detection
   * - ``space_ok``
     - in
     - The output buffer has room for one more record
   * - ``record_valid``, ``record_tag``, ``record``
     - out
     - Record hand-off, one cycle, in any order
   * - ``written``
     - in
     - ``dvr_event_if.dst``: the output buffer wrote the tag's record, word 0 in ``data``
   * - ``gain``, ``out_words``, ``drop_inc``, ``sat_inc``, ``fft_overflow``
     - in
     - Levels and events of other units for ``stat``
   * - ``stat``
     - out
     - ``dvr_stat_if.src``

``data_window`` comes from ``dvr_fft_win``, one cycle after the window unit queues a data
window.

Reset
-----

Reset empties the table and clears the sequence number and cycle counter. Packets in flight
end without a record. A detection in the first cycle after reset is taken with SEQ 0 and
DET_TIME 0.

Verification
------------

The testbench ``dv/tb/pkt_ctrl`` plays the neighbours by their event contracts and keeps a
behavioral output buffer that reserves at detection, stages records by tag and writes them in
reservation order with the ``written`` event. Each scenario is a script of events, and the
testbench builds the expected record of every detection from the script alone, including an
independent SINR conversion in real arithmetic. It compares every record word, checks that
each early close flushed its tag once and each good header was broadcast once with the right
parameters, that ``air_left`` comes with ``air_done`` once for every packet that took its last
data window and never otherwise, and compares the counter strobes with the script.

The scenarios run back to back in both builds (cases ``large`` and ``small``): normal packets
with a good and a bad payload CRC and a stale figure after the close, header CRC failure and
unsupported header, acquisition timeouts with a detection three cycles after the timeout and
one in the timeout cycle, a signal loss before the boundary that must be ignored, a long
plateau, a false trigger and a weak packet that time out while the first packet drains,
preemption after two data windows, a preemption after a good header whose header symbols
reported a SINR (the record's SINR stays 0), signal loss, the watchdog before and after the header
and in narrow mode against the formula above, a signal loss and a window overrun in the same
cycle, a good header, a figure and a data window between a signal-loss close and its flush
(all ignored, no parameters), a chain-mask change and a cleared enable, an FD overrun of a
draining packet and a window overrun of the packet on air, a preemption during acquisition, a signal loss after
the boundary and before the header, a window overrun in the cycle of a good header (header
kept, no parameters, SINR ignored), a full table with a lost
detection, no record space, a SINR sweep over both sides of every code step, and a reset in
mid-traffic followed by a detection in the first cycle after reset.

``dvr_pkt_ctrl_chk`` keeps a scoreboard of tags from reservation to the ``written`` event. It
asserts that every detection is taken, that an entry is never taken twice, that each tag gets
exactly one record and the records are written in detection order, that an early close
flushes before its record and a normal one never flushes, that parameters go out once per
packet, that neither parameters nor a boundary go out for a tag in or after the cycle of its
flush, and that ``STATUS.IN_FLIGHT`` matches the scoreboard. After an abort of the packet on
air it asserts ``air_done`` in the next cycle and ``room`` within 120 cycles (2 us), unless the
table is full, the output buffer has no space or the receiver is disabled. It also asserts
that every detection is closed and gets its record. An ``acq_timeout`` closes the packet on air
in its own cycle when the packet has no boundary yet, an open packet with a boundary is closed
within its watchdog limit plus 2 cycles (the checker computes the limit from the snapshot and
the header parameters by the formula above), and the record follows any close within 6 cycles.

``make formal`` proves the same closure on the smallest watchdog instance (margin 0, normal
mode, one long training symbol, up to 3 data symbols) with an acquisition timeout at most
1,152 cycles after the detection. Every accepted detection then gets its record within 4,183
cycles: 1,151 to the boundary, 3,026 to the watchdog's close and 6 to the record.

Run it with ``python3 dv/run_tests.py pkt_ctrl``.
