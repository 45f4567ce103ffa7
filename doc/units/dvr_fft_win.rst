dvr_fft_win
===========

``dvr_fft_win`` sits between the front end and the FFT pipelines. Every derotated sample set
is written into a circular buffer of 256 samples per chain (a ``dvr_ram_2p`` of 256 x 24 bits
with ``OUT_REG``, one 2P 256x32 macro in synthesis), and a symbol timer started by the fine
boundary works out where each window of the packet lies. When the last sample of a window
is in the buffer, the window is queued, and one reader per FFT pipeline sends it as two bursts
of 64 samples, chain 2p first and then chain 2p+1. The unit also picks the packet's FFT
exponent, lets the tracker's sample slips through in a guard interval and stops a packet that
has no FD slot for its next symbol.

The unit is split into four files. ``dvr_fft_win`` holds the buffers, the write index and the
read queue, ``dvr_fft_win_timer`` the window placement, slips and overrun,
``dvr_fft_win_level`` the level pass that chooses the exponent, and ``dvr_fft_win_reader`` one
pipeline's burst reader with its output FIFO.

Sample indices
--------------

The unit counts the sets that arrive on ``samples`` in a 16-bit wrapping write index, and
every position in this note is such a sample index. The index starts at 0 after reset and
after every restart of the sample count (see Count restart below). Set n is written to
address (n + A) mod 256 of every chain's buffer, where the address offset A is 0 after reset
and is moved at each restart so that the buffer address simply runs on. The counts do not
depend on the mode: in narrow mode a set arrives every 6 cycles instead of 3, and nothing else
changes.

The boundary event carries the index of the first sample of the T1 window in ``data[15:0]``,
counted the same way by the sync unit, which sees the same derotated stream. The window start
already contains the sync unit's backoff, the later of 2 samples before the first path and 4
before the last significant pair of matched-filter outputs (the reference model backs off 3
before its last significant output). That backoff keeps the legacy cyclic shifts of up to -6 samples inside the guard, and the
window unit adds no offset of its own. The event arrives at most 196 samples after that index
(194 in narrow mode). The last search position needs sample set c + 194 for a coarse boundary c,
the boundary is never earlier than c + 2, and the event follows that set by 12 cycles, in which
at most 4 more sets (2 in narrow mode) are written. A typical boundary arrives about 168 samples
after T1's start, during the header. At age 196, T1 and T2 are read about 76 and 140 cycles before
their first samples are overwritten.

Window placement
----------------

With b the boundary index, N_LTF training symbols and data guard GI (16, or 8 with the short
guard), the windows start at the positions below. This is the placement of the reference
receiver, and every window is 64 samples long.

===============  ==========================================  ======================
Window           Start                                       Waits for the header
===============  ==========================================  ======================
T1               b                                           no
T2               b + 64                                      no
H1, H2 (n=0,1)   b + 144 + 80 n                              no
S1               b + 304                                     no
S(n), n >= 1     b + 304 + 80 n                              yes
D(i)             b + 288 + 80 N_LTF + (64 + GI) i + GI       yes
===============  ==========================================  ======================

The timer keeps the start of the next window. A window is complete in the cycle its last
sample arrives (write index plus the arriving set minus the start is 64), and the timer then
pushes it to the read queue and adds 64 plus the next guard to the start. After S1 the next
guard and kind depend on N_LTF and the short-guard bit, so the timer stops at the end of S1
and waits for the packet parameters. They arrive on ``pkt`` (``param_valid`` with the packet's
tag, fields ``num_ltf``, ``num_sym`` and ``short_gi``). Parameters that come before S1 is
complete are kept, so an early header result costs nothing. After the last data symbol the
timer goes idle.

For example, a one-stream packet with the short guard has S1 at b + 304 to b + 367 and D0 at
b + 376. Its header result comes about 540 cycles (180 samples in normal mode) after the last
header sample at b + 287, so at about b + 467. D0 is then already complete and is queued at
once, 91 samples after its start.

Tags
----

Every burst carries ``burst_tag_t`` and the exponent, both constant over the burst.

============  ==================================================================
Field         Value
============  ==================================================================
``tag``       Packet tag from the boundary event
``kind``      ``SYM_T1``, ``SYM_T2``, ``SYM_HDR``, ``SYM_TRAIN`` or ``SYM_DATA``
``index``     Index within the kind, from 0 (H1 and H2 are 0 and 1)
``chain``     Chain of the burst, 2p or 2p+1 on pipeline p
``slips``     Slips executed in this packet before the window, drop +1, insert -1
============  ==================================================================

FFT exponent
------------

The FFT cannot scale T1 by a level it has not yet measured, so we measure it in the time
domain. Once T1 is complete and no other window is waiting, the level pass reads the first 32
samples of T1 from every chain at once and sums re^2 + im^2 per chain. The largest sum E over
the chains chooses the legacy exponent e as the number of steps 13 x 2^(21 + 2k) (k = 0, 1, 2)
that E exceeds. Disabled chains read zero and do not count.

By Parseval, twice E is the energy of the whole window, and the mean power of the 52 used bins
is 64/52 of that. The steps keep the rms bin at or below 8192 x 2^e, which is 12 dB under the
16-bit rail on T1.

==================================  ===========  ==============  =================
E (32 samples, largest chain)       Legacy exp.  Training, data  Sample rms
==================================  ===========  ==============  =================
0 to 27,262,976                     0            1               up to 923
27,262,977 to 109,051,904           1            2               up to 1,846
above 109,051,904                   2            3               above 1,846
==================================  ===========  ==============  =================

At the AGC target of 20 dB below full scale the sample rms is 205, so e = 0 and the T1 bins
sit near 1,800 rms, 25 dB under the rail. Stream training and data use e + 1, which halves
them again and leaves room for beamformed data 6 dB above the preamble, 64-QAM corners and
fading peaks. A 12-bit input cannot reach the third step, so the exponent never exceeds 3.
Half of T1 is enough for a choice in 6 dB steps and saves 32 cycles in front of T1.

Burst reads
-----------

The read queue holds four windows, each with its buffer address, tag and exponent. Each
reader walks the queue with its own pointer, so the two pipelines of the large build run
independently when one of them is stalled. A reader issues one read per cycle, chain 2p for
64 cycles and then chain 2p+1. The buffers use ``OUT_REG``, so the data comes 2 cycles later
and goes through an 8-entry FIFO to ``bursts[p]``. A read is issued only when the FIFO has room
for it and for the reads in flight, so ``ready`` low from the FFT holds the reader and never
loses a sample.

The unit does not know the chain mask. A chain disabled in ``CTRL.CHAIN_MASK`` is written as
zeros by the front end and still sent as a burst, and the FD buffer drops it.

==============================================================  ========
Step after the window's last sample arrives (cycle w)           Cycle
==============================================================  ========
Window queued                                                   w
First read issued                                               w + 1
First sample on ``bursts[p]``                                   w + 4
Last sample of chain 2p+1                                       w + 131
Last bin of chain 2p+1 out of ``dvr_fft``                       w + 215
==============================================================  ========

Each pipeline needs 128 cycles per symbol, against 216 cycles for a short-guard symbol in
normal mode. The 215 cycles meet the budget of 220 from a window's last sample to its last
bin when the FFT is not stalled.

Three kinds of windows are read later on purpose. T1 and T2 wait for the boundary and the
level pass (about 37 cycles). With the boundary 40 samples after the end of T1, T1's last bin
leaves 374 cycles after its last sample in normal mode and 494 in narrow mode. In normal mode
the reads of T1 and T2 then end about 10 cycles before H1 is complete, so H1 is on budget as
long as the boundary comes no later than about 43 samples after the end of T1. Windows that complete
while the timer waits for the header result are queued when it arrives, and the windows
right behind them wait until this backlog is read, at 128 cycles per symbol. With the header
result 540 cycles after the header, the worst of these took 301 cycles in normal mode (361
with the result 60 cycles later). In narrow mode the result comes 490 cycles after the header,
before D0 is complete, and no window is held.

Buffer budget
-------------

Every write replaces the sample written 256 writes earlier, which must not belong to a window
that is still queued or being placed. The checker asserts this on every write, counting the
writes since reset, so that the rule also holds across a restart of the sample count. The
header result usually arrives when the buffer holds about 100 samples since the end of S1. If
the header result has not come when 200 samples have arrived since the end of S1 (about 840
cycles after the last header sample in normal mode), or a complete window cannot be queued for
200 samples, the timer stops the packet and raises the overrun event with reason 2, before any
sample of that window can be overwritten.

Slips
-----

The tracker asks for a slip on ``slip_request`` (``data[0]`` set for an insert) with the
packet's tag, and the timer holds one request. The request is raised to the front end on
``slip_valid`` and ``slip_insert`` once the timer is placing a window that has a guard in front
of it and the write index is between the start of that guard and 3 samples before the window.
The front end executes it on the next set it forwards, which is at most one sample after the
write index, so the slip always lands in the guard. A slip that comes during a window is
therefore executed on the first sample of the next guard.

A raised request holds, with the same ``slip_insert``, until ``slip_ack``. A flush of the
packet's tag does not withdraw it, because the front end may take it in any cycle, so a slip
can still be executed up to one set after the packet has been flushed. The flush only stops
new requests: a request that is pending but not yet raised is dropped, also when the flush
comes in the cycle in which the request would have been raised. Only a restart of the sample
count withdraws a raised request, in the first cycle of ``index_clear``, which is also the
cycle in which the front end restarts and drops the handshake.

A drop removes one set, so later windows start one air sample later. An insert repeats one
set, so they start one air sample earlier. The window positions in sample indices do not
change, and every window placed after the acknowledge carries the new slip count. The count
starts at 0 at the boundary. There is no slip between T1 and T2, because they have no guard
between them, and a request that is still pending but not raised when the packet ends is
dropped.

FD slots and overrun
--------------------

The FD buffer raises ``fd_slot_free`` while it has a slot for the next symbol. The timer
samples it in the cycle a window is complete. If it is low, the window is not queued, the
timer stops the packet and ``overrun`` pulses with the packet's tag and reason 1. Packet
control then closes the packet with cause 8 and flushes its tag.

============  =============================================================
Reason        Raised when
============  =============================================================
1             a window is complete and ``fd_slot_free`` is low
2             200 samples arrived beyond a window still being placed
============  =============================================================

Flush and packet changes
------------------------

A flush of the packet's tag on ``pkt`` stops the timer and drops a slip request that is not
raised yet. Queued windows of that tag are marked dead from the cycle of the flush on, and a
reader skips a dead window at the start of its next burst, which may be the window's second
burst. A burst that has started always finishes with its 64 samples and ``last``, because the
FFT frames by burst. A new boundary restarts the timer for the new tag even while an older
packet is being placed, and the old packet's queued windows are still read unless its tag is
flushed. The level pass of the new packet waits until the queue is empty.

Count restart
-------------

``index_clear`` is high while ``CTRL.ENABLE`` is clear and for two cycles at every write that
changes ``CTRL.NARROW`` or ``CTRL.CHAIN_MASK``. The write index is held at 0 meanwhile, so the
set after it has index 0, as in the sync unit's count. The restart closes the packet on air
with cause 7, and packet control flushes its tag about two cycles later. Because the packet's
window positions are in the old count, we stop it already in the first cycle of
``index_clear``:

- the timer goes idle and queues no window, starts no level pass and raises no overrun for it
  (a window that completes in that cycle is not queued);
- its queued windows are marked dead as at a flush, so no reader starts one of them;
- a raised slip request is withdrawn and a pending one dropped.

The packet on air is the one the timer is placing, or the one whose last window was queued in
the two cycles before the restart, because packet control counts that window two cycles
later. Packets that have left the air finish. Their windows that still wait in the queue keep
their buffer addresses, and since the write address runs on across the restart, they are
overwritten no sooner than without it. The level pass of a packet that has just received its
boundary may still run to its end, but its result is not used.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Port
     - Dir
     - Description
   * - ``NUM_CHAINS``
     - param
     - Chains of the build (2 or 4), one FFT pipeline per two chains
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``index_clear``
     - in
     - Restart of the sample count, high while ``CTRL.ENABLE`` is clear and for two cycles
       after a mode or chain-mask change. Holds the write index at 0 and stops the packet on
       air
   * - ``samples``
     - ``dvr_sample_if.dst``
     - Derotated sample sets, with the front end's drops and repeats applied
   * - ``boundary``
     - ``dvr_event_if.dst``
     - Fine boundary, ``data[15:0]`` the index of T1's first window sample
   * - ``pkt``
     - ``dvr_pkt_if.unit``
     - Packet parameters by tag, flush by tag
   * - ``slip_request``
     - ``dvr_event_if.dst``
     - Slip request from the tracker, ``data[0]`` 1 for an insert and 0 for a drop
   * - ``slip_valid``, ``slip_insert``
     - out
     - Slip command to the front end, held until ``slip_ack`` or a count restart
   * - ``slip_ack``
     - in
     - Front end executes the command in this cycle
   * - ``fd_slot_free``
     - in
     - The FD buffer has a slot for the next symbol
   * - ``overrun``
     - ``dvr_event_if.src``
     - Packet stopped, ``data[1:0]`` the reason
   * - ``data_window``
     - ``dvr_event_if.src``
     - One pulse with the tag, one cycle after each data window is queued, for packet
       control's count of data windows
   * - ``bursts[p]``
     - ``dvr_burst_if.src``
     - Bursts for FFT pipeline p, p = 0 to NUM_CHAINS/2 - 1

Verification
------------

The testbench in ``dv/tb/fft_win`` drives the unit with a front-end model that sends one set
every 3 or 6 cycles and drops or repeats a set on a slip acknowledge as ``dvr_fe`` does. For a
count restart it raises ``index_clear`` and sends no set until it falls, and its packet
control flushes the closed packet two cycles after the restart starts. Real
``dvr_fft`` instances take the bursts, so FFT stalls reach the unit through ``ready``. ``gen.py``
lays out packets, computes every window from the placement rule above and the packet layout of
the air interface, and predicts where each slip lands and which exponent each packet gets.
Where a flush or a restart meets a packet, it also predicts which bursts were started before
it, from the cycle each window is queued and the 128 cycles a reader spends on a window, and
it refuses a layout in which such a start lies within 12 cycles of the flush or restart.
Every sample carries its own air index and chain (``re`` = index mod 4096, ``im`` = chain x
1024 + index / 4096, as 12-bit codes), except the first 32 samples of T1 in the level case,
which have exactly chosen energies. The testbench checks the tag, exponent and every sample of
every burst, the overrun events and their order, and that no burst is missing or extra. It
also counts the ``data_window`` pulses, which must equal the data windows of the packets and
the data bursts read, in every case without a flush or an overrun.

Latency is taken from the arrival of a window's last sample to the FFT's last bin of the
window's second burst. With ``+check_latency`` every window except T1, T2 and the header
backlog described above must stay within 220 cycles. The bound checker ``dvr_fft_win_chk``
asserts that no write overwrites a queued or pending window, that the buffer address runs on
across a restart, that no window is queued during ``index_clear``, that every executed slip
lies in a guard clear of the next window and that a raised slip request holds until its
acknowledge unless ``index_clear`` is high, the queue and level-pass rules, and the burst
framing and hold rules on each reader.

Run all cases with ``python3 dv/run_tests.py fft_win``. All 26 cases pass, with the figures
below. The header result comes 540 cycles after the header in normal mode and 490 in narrow
mode unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 24 46 10 10 10

   * - Case
     - Stimulus
     - Bursts
     - Worst latency
     - T1 latency
   * - ``streams_large``, ``_narrow``
     - 1, 2 and 4 streams, both guards
     - 280
     - 215
     - 374, 494
   * - ``streams_small``, ``_narrow``
     - 1 and 2 streams, both guards, 2 chains
     - 80
     - 215
     - 374, 494
   * - ``header_large``, ``header_small_narrow``
     - header result 30 cycles after the header, at the usual time and 60 cycles later
     - 148, 74
     - 215
     - 374, 494
   * - ``slip_large``, ``slip_small_narrow``
     - two packets, 2 drops and 3 inserts requested during data windows
     - 100, 50
     - 215
     - 374, 494
   * - ``level_large``, ``level_small``
     - 7 packets with E at a third of the first step, on each step, one above it, and
       between, largest on a different chain each time (exponents 0, 0, 1, 1, 1, 2, 2)
     - 196, 98
     - 215
     - 374
   * - ``overrun_large``, ``overrun_small``
     - FD slot flag low from the middle of D2, then a packet whose header never comes
       (reasons 1 and 2), then a clean packet
     - 84, 42
     - 215
     - 374
   * - ``flush_large``, ``flush_small_narrow``
     - flush in the middle of D2 and of H2, then a clean packet
     - 84, 42
     - 215
     - 374, 494
   * - ``backpressure_large``, ``backpressure_small_narrow``
     - FFT output ready low 30 % of the time
     - 168, 76
     - not checked
     - not checked
   * - ``late_boundary_large``, ``_narrow``, ``late_boundary_small``, ``_narrow``
     - boundary ages 194 to 196 samples
     - 100, 50
     - not checked
     - not checked
   * - ``restart_due_large``, ``restart_due_small_narrow``
     - count restart above index 32,768 in the cycle D3 completes, for 40 cycles (a disable)
       and for 2 cycles (a mode change), then a clean packet in the new count
     - 68, 34
     - 215
     - 374, 494
   * - ``restart_queue_large``, ``restart_queue_small_narrow``
     - late header results queue D0 and D1 together. A restart closes the first packet while
       D0 is read and D1 waits, and a second restart comes after the next packet has left the
       air with the same backlog, whose D1 lies at buffer addresses 0 to 63
     - 86, 43
     - 215
     - 374, 494
   * - ``slip_flush_large``, ``slip_flush_small_narrow``
     - flush in the cycle a drop request reaches its guard (dropped), and in narrow mode two
       cycles after it is raised (executed), then a clean packet
     - 64, 33
     - 215
     - 374, 494

The unit lints clean with ``verilator --lint-only -Wall`` (with ``rtl/dvr_unit_lint.vlt``)
and ``slang --allow-toplevel-iface-ports`` for both builds, and Yosys (``read_slang``,
``proc``, ``check -assert``) finds no latch.
