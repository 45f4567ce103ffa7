dvr_mimo_det
============

``dvr_mimo_det`` equalizes the data subcarriers of every header and data symbol with the rows
that ``dvr_mimo_prep`` left in the coefficient store and hands one soft symbol per stream and
subcarrier to the demapper. It reads the received bins from the FD buffer itself and takes the
common phase and SCO ramp of each symbol from the tracker. The core works on one stream row per
cycle, so a symbol takes 48 x N_ss cycles (192 with four streams), and the same datapath serves
both detection modes and the header.

For every subcarrier we read its N_ss rows in detection order. Each row gives
``z = F y`` on ``NUM_CHAINS`` complex multipliers (``dvr_cmult``), shifted back by the row's
shift. One more complex multiplier turns ``z`` back by the common phase and SCO ramp of the
symbol, with a unit phasor that is computed while the products are formed. The decisions
of the streams already detected on this subcarrier are then subtracted with the row's
cancellation terms, the result is the soft symbol, and it is sliced to the constellation so
that the next row can use it. Soft symbols leave through a 48-entry FIFO with valid/ready,
whose 48 x 63 bits sit in a ``dvr_ram_2p`` and are built from two 2P 64x32 macros in both builds.

Reading the FD buffer
---------------------

The reader (``dvr_mimo_det_reader``) keeps two queues of eight entries, both instances of the
common ``dvr_tag_queue``. The first holds the header and data slots in the order of their
completion events on ``slot_done``, the second the tracker's strobes with their phase and ramp.
Every strobe belongs to a slot that the detector has not released yet, so neither queue can
hold more entries than the FD buffer has slots. When the head slot and the head strobe are both
present they must name the same tag, kind and index (the checker asserts this), and the reader
then starts on that symbol.

The 48 data subcarriers are read in order, d = 0 to 47. Data subcarrier d sits at frequency
k = -26 to 26 without 0 and the pilots at -21, -7, 7 and 21, and its FD bin is k mod 64, so
d = 0 reads bin 38 and d = 47 reads bin 26. The last read sets ``req_release``, which ends the
detector's ownership of the slot. Each response enters a four-entry vector FIFO together with
the subcarrier, ``last``, the tag, the pass and the symbol's stream count, modulation, phase
and ramp. A read is only issued while fewer than four vectors are outstanding, which is just
enough to cover the two cycles of the buffer and the FIFO at one vector per cycle. The reader
moves on to the next symbol while the core still drains the previous one.

The symbol kind decides how a vector is detected:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Kind
     - Streams
     - Modulation
     - Rows
   * - Header
     - 1
     - BPSK
     - Legacy pass
   * - Data
     - ``nss_m1`` of the tag
     - MCS of the tag
     - MIMO pass

Stream count and MCS are stored per tag from ``pkt.param_valid``. Header symbols ignore them,
so a parameter broadcast that arrives before the header does no harm.

With the core ready, the FD buffer grants at least one read every four cycles however busy
the other ports are. That keeps up with four streams, and with two or three the 48 reads of a
symbol still take at most 192 cycles of the 216-cycle symbol. With one stream (and the header)
the core needs a read every cycle, which it gets whenever the chest and the tracker leave
the buffer alone.

Legacy and MIMO rows
--------------------

Prep first writes the legacy pass of a tag (the one-stream estimate for the header, 48 rows)
and, once the header is decoded, its MIMO pass into the same store. ``coef.wr_legacy`` tells
the two apart. It comes with ``wr_tag``, one cycle after each row write, so it always belongs
to the row count that ``rows_written`` shows. A vector is taken when all of these hold:

* ``wr_tag`` equals the vector's tag and ``wr_legacy`` is set exactly for a header vector,
* ``rows_written`` is at least (d + 1) x N_ss,
* the output FIFO has room for N_ss more rows beyond those in flight,
* the previous subcarrier is in its last read cycle.

Without the pass check, a data symbol that completes while the legacy rows are still in the
store would be equalized with them, because the legacy count of 48 already covers its first
subcarriers. The rule has one consequence for the system. Prep must not start the MIMO pass of
a tag before the detector has taken the last vector of its header, or the header would wait
for legacy rows that are gone. The MIMO pass follows the header result, which comes after that
point. Tag and pass do not tell apart two packets that get the same tag, and the rows of an
early-closed packet stay in the store until the next pass writes its first row. When that
pass is the header pass of a new packet on the same tag, its first row always lands before
the packet's first header vector can be taken (``dvr_mimo_prep`` page, Flushes).

Flushes
-------

``pkt.flush_valid`` marks every queued slot and strobe of ``pkt.flush_tag`` dead, and the
reader pops a dead head without starting on it. The flush also stops the reads of a symbol of
that tag without releasing its slot (the FD buffer frees it), and discards what is already
inside. Vectors and rows of other tags can sit in front of the flushed ones, so the reader and
the core each count their entries per tag. On a flush the count becomes the number still to be
dropped, and entries of that tag are removed without a handshake as they reach the head of the
vector FIFO or the output FIFO. No mean SINR is reported for a flushed symbol.

The flush counts in its own cycle. A slot of the tag announced in that cycle is queued dead,
a strobe of the tag is not queued, a head slot of the tag does not start its reads, and a vector or soft symbol of
the tag at the head of its FIFO is withdrawn at once. The core therefore never takes a vector
in the cycle that flushes its tag.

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
     - Chains and streams of the build
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``slot_done``
     - in
     - ``dvr_event_if.dst``, the FD buffer's completion events with ``{slot, tag, kind, index,
       slips, exponent}`` in bits 30 to 0
   * - ``fd_rd``
     - out
     - ``dvr_fdrd_if.reader``, the detector read port of the FD buffer
   * - ``pkt``
     - in
     - ``dvr_pkt_if.unit``, ``mcs`` and ``nss_m1`` by tag, flushes
   * - ``corr_valid``, ``corr_tag``, ``corr_kind``, ``corr_index``
     - in
     - Tracker strobe, one cycle per header and data symbol, and the symbol it belongs to
   * - ``corr_phase``, ``corr_ramp``
     - in
     - Common phase and SCO ramp of that symbol
   * - ``coef``
     - in
     - ``dvr_coef_if.det``, row reads, ``rows_written``, ``wr_tag`` and ``wr_legacy``
   * - ``soft_out``
     - out
     - ``dvr_soft_if.src``, soft symbol, SINR, stream, subcarrier, modulation, last, tag
   * - ``sinr_mean_valid``, ``sinr_mean``, ``sinr_mean_tag``
     - out
     - Mean SINR per stream, one pulse per symbol

Phase and ramp
--------------

Angles have ``PHASE_W = 16`` bits with 2^16 for a full turn. For data subcarrier k the
detector forms ``angle = phase + ramp * f(k)`` modulo 2^16, where ``ramp`` is signed and
``f(k)`` is the signed frequency index of the subcarrier (-26 to 26 without 0 and the pilots
at -21, -7, 7 and 21, so ``f(0) = -26`` and ``f(47) = 26``). The received vector is taken to
be turned by ``+angle``, and ``z`` is turned by ``-angle``. For example, ``phase = 0x4000``
and ``ramp = 0`` undo a common rotation of 90 degrees. The subcarriers of a symbol are taken in
order from d = 0, so ``ramp * f(k)`` is built up by adding ``ramp`` (or ``2 ramp`` where
``f`` steps over a pilot or DC) to the previous subcarrier's value, starting from
``-26 ramp``. The row address ``d x N_ss`` is built up the same way. The checker asserts the
order.

Arithmetic
----------

All steps are on integers, every rounding is half up and every narrowing saturates.

1. ``acc = sum(filter[c] * y[c])`` at full precision (33 bits per product).
2. ``z = (acc + 2^(shift-1)) >> shift``, saturated to 22 bits with 12 fraction bits. The
   range of ±512 covers the large values that weak streams reach before cancellation.
3. ``z`` is multiplied by the conjugate of the phasor ``p = cos(angle) + j sin(angle)``
   (Q2.15 in 17 bits) and shifted back by 15 bits to 23 bits with 12 fraction bits.
4. The cancellation terms are brought to constellation units at fraction 14,
   ``c' = (cancel * S + 2^10) >> 11``, with the scale ``S`` of the modulation in Q1.15
   (32767, 23170, 10362 and 5056 for BPSK, QPSK, 16-QAM and 64-QAM). Only the terms of the
   streams detected at earlier steps of the subcarrier are scaled, and they are kept by
   step, so the row at step j carries j terms.
5. With the decisions ``a`` of the earlier streams on the odd-integer grid,
   ``soft = z_rot - ((sum(c' * a) + 2) >> 2)``, saturated to ``soft_t`` (Q3.12).
6. The slicer compares each part of the unsaturated value with 2, 4 and 6 times the scale
   (4096, 2896, 1295 and 632 per unit), clips to the constellation and returns ±1, ±3, ±5
   or ±7. A value exactly on a threshold goes up, which matches ``floor`` in the model.
   BPSK keeps only the real decision.

Decisions are kept by step as well. The row at step j uses the decisions of steps 0 to j - 1
of its own subcarrier, which the rows before it have just written, and its terms of later
steps are zero, so older decisions never count. The ``sinr`` of a soft symbol is the row's
SINR unchanged (Q12.4, linear). ``last`` is set on every stream's row of subcarrier 47, because each stream's own
deinterleaver ends its symbol there, and the symbol ends for the mean SINR with the final row.

Step 5 closes the loop from one row's decision to the next row in a single cycle. It holds
``NUM_STREAMS - 1`` complex 21 by 4-bit products, a four-input sum, the subtraction and the
slicer compares.

The phasor (``dvr_mimo_det_phasor``) rounds the angle to the nearest 1/256 turn and reads
its cosine and sine from a quarter-wave table of 65 entries (``32768 sin(pi/2 i/64)``). The
remainder ``r`` lies within ±128 angle units (±0.0123 rad) and is turned by
``cos r = 1 - r^2/2`` and ``sin r = r`` in Q.15, whose next terms stay below 0.02 LSB. The
remainder's cosine is ``2^15 - q`` with q at most 2, and its sine has 10 bits, so joining the
two takes two real 17 x 10 products and shifts and adds for q. Over all 65,536 angles the phasor is within 1.6 LSB of
Q.15 (4.8e-5), about the error of the 18-iteration CORDIC it replaces, and it takes 6 cycles
against 22. The rotation product is 22 by 17 bits, somewhat above the one 16 x 16 multiply
per stage that the clock is planned for.

Mean SINR
---------

The record wants the mean of the linear SINR over the 48 subcarriers for every stream. The
detector adds the row SINRs of each stream as the soft symbols leave and, one cycle after the
symbol's last soft symbol, outputs ``(sum * 5461 + 2^17) >> 18`` per stream (5461 is 2^18 / 48
rounded) with ``sinr_mean_valid`` high for one cycle. Every data symbol of a packet gives the
same value, because the rows do not change within a pass. Header symbols report the mean of
the legacy rows in ``sinr_mean[0]``. Each row SINR is multiplied by 5461 as its soft symbol
leaves and the products are summed, which gives the same sum as scaling at the end, on one
constant multiplier for all streams.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Rate, ready held high
     - One stream row per cycle, 48 x N_ss cycles per symbol (measured)
   * - Complete slot with its phase to the first soft symbol, idle detector
     - 20 cycles (measured), 5 of them in the reader
   * - Vector taken to its first soft symbol
     - 15 cycles (measured), of which 4 are the filter and 4 the rotation

The first figure is the one that the detector budget of 24 cycles counts. The phase and ramp
come after the slot is complete, so it runs from the tracker's strobe.

Multipliers
-----------

At the top rate the core takes a row on 192 of every 216 cycles. The filter and the rotation
work on every row, so they keep their multipliers. Everything that works once per subcarrier
or once per symbol is shared or turned into an accumulator, and the cancellation terms are
scaled only where a decision will meet them.

The tables give the multipliers at the large build's parameters, with the fraction of the
216 cycles on which each one does useful work. A multiplier that is clocked on every row but
whose operand is zero on some rows counts only the others.

.. list-table:: Multipliers before the folding
   :header-rows: 1
   :widths: 36 14 14 36

   * - Product
     - Bits
     - Real multipliers
     - Busy
   * - Filter ``F y``, one ``dvr_cmult`` per chain
     - 16 x 16
     - 16
     - 192 cycles (88.9 %)
   * - Rotation ``z p*``
     - 22 x 17
     - 4
     - 192 cycles (88.9 %)
   * - Phasor join (``dvr_cmult``)
     - 17 x 17
     - 4
     - one angle per subcarrier, 48 cycles (22.2 %)
   * - Phasor series ``r^2``, and the constants pi and 79
     - 8 x 8
     - 1, and 2 constant
     - 48 cycles (22.2 %)
   * - Angle ``ramp x f(k)``
     - 16 x 7
     - 1
     - 48 cycles (22.2 %)
   * - Row address ``d x N_ss``
     - 6 x 3
     - 1
     - 48 cycles (22.2 %)
   * - Cancellation scale ``cancel x S``
     - 16 x 17
     - 2 x ``NUM_STREAMS`` = 8
     - 6 of 16 terms per subcarrier are not zero (33.3 %)
   * - Cancellation ``c' a`` in the decision loop
     - 21 x 4
     - 4 x ``NUM_STREAMS`` = 16
     - 6 of 16 per subcarrier (33.3 %)
   * - Mean SINR ``x 5461`` (constant)
     - 22 x 13
     - ``NUM_STREAMS`` = 4
     - once per symbol (0.5 %)

.. list-table:: Multipliers after the folding
   :header-rows: 1
   :widths: 36 14 14 36

   * - Product
     - Bits
     - Real multipliers
     - Busy
   * - Filter ``F y``, one ``dvr_cmult`` per chain
     - 16 x 16
     - 16
     - 192 cycles (88.9 %)
   * - Rotation ``z p*``
     - 22 x 17
     - 4
     - 192 cycles (88.9 %)
   * - Phasor join
     - 17 x 10
     - 2
     - 48 cycles (22.2 %)
   * - Phasor series ``r^2``, and the constants pi and 79
     - 8 x 8
     - 1, and 2 constant
     - 48 cycles (22.2 %)
   * - Cancellation scale, ``NUM_STREAMS / 2`` complex scalers
     - 16 x 17
     - 4
     - 12 of 16 slots per subcarrier (66.7 %)
   * - Cancellation ``c' a`` in the decision loop, by step
     - 21 x 4
     - 4 x (``NUM_STREAMS`` - 1) = 12
     - 6 of 12 per subcarrier (44.4 %)
   * - Mean SINR ``x 5461`` (constant)
     - 16 x 13
     - 1
     - every soft symbol, 192 cycles (88.9 %)
   * - Angle and row address
     - adds
     - 0
     -

Two groups stay below half of the cycles. The phasor must deliver one angle per cycle,
because with one stream (and for the header) the detector takes a subcarrier on every cycle
and a symbol takes 48 cycles. Sharing its two products over two cycles would make that 96
cycles and save one 17 x 10 multiplier. The decision loop must subtract all the terms of a
row in the cycle that row is sliced, and the last row of a four-stream subcarrier has three,
so the loop keeps three complex products although the four rows need six between them.

The scalers serve the rows of a subcarrier as they are read. The term of the stream detected
at step k, for k below the row's step, is taken from the coefficient row into a register in
the first pipeline stage, and scaler k scales it into the second. The multiplier then starts
from flops, so the hold repair of the coefficient row's short paths, which a layout of the
unit on its own needs, does not sit on the multiplier. With four streams the row at step 3
needs three terms, and the third takes the same two stages through a scaler of its own,
whose held step and modulation last one cycle. The row read in the next cycle is a step 0
row, which needs no term, and the checker asserts this and that the rows of a subcarrier come
back to back. In the small build one scaler serves the single term of step 1.

At the large build's parameters ``make synth SYN_TOPS=dvr_mimo_det`` gives 112,550 cells and
1.49 mm2, buffers included, against 127,259 cells and 1.65 mm2 for the same flow before the
folding. The worst setup slack at the slow corner is 6.9 ns, from the coefficient row into
the scalers. The figures were taken with the output FIFO's RAM in flops, where it took 17,947
cells. The wrapper now builds that RAM from two 2P 64x32 macros instead.

Verification
------------

The bench ``dv/tb/mimo`` runs ``dvr_mimo_prep``, ``dvr_coef_store``, the real ``dvr_fdbuf``
and the detector together. ``gen.py`` passes two data symbols per packet with random points of
one modulation (BPSK to 64-QAM, changing per packet) through the quantized channel, adds
noise at 18 to 30 dB, turns every subcarrier by a random phase and ramp, quantizes the bins to
16 bits, and runs ``detect`` of the model on the same bins turned back. The model's soft values
are clipped to the ``soft_t`` range before the comparison.

The bench plays each symbol into the FD buffer as bursts of 64 bins in bit-reversed order,
two chains per pipeline, with the data subcarriers at their natural bins and random values
elsewhere. A tracker stand-in reads the four pilots of every header and data slot, releases
it and strobes the symbol's phase and ramp after 2 to 20 cycles. It holds back the strobe of
the last data symbol until the one before has left the detector, so that the rate and the
latency of that symbol are measured on an idle detector. Packet parameters are broadcast
before the header, so the header must ignore them.

The cases with a header (``+header``) send a legacy pass of a random one-stream channel and
two BPSK header symbols ahead of the data. The header and data slots complete one after the
other while prep writes the legacy rows, so the data symbols wait in the queues until the MIMO
rows arrive. The MIMO pass starts once the detector has taken the last header vector, while
the header rows are still in the pipeline. The flush cases (``+flush=3``) flush every third
packet after 4 to 43 reads of its first data symbol, when the second data slot and usually its
strobe are queued, vectors wait in the reader and rows in the core. The ``flush_take`` cases
(``+flush=2 +flush_on_take=1``) flush every second packet, after its reads have started, in a
cycle in which the core would take a vector of that packet. After a flush the bench
sends no more bursts of that packet and fails on any soft symbol or mean SINR of it. The
contention cases (``+contend``) open every packet with a training slot, which a chest
stand-in reads at random bins on every cycle until the packet is done, so the detector gets
between a third and a half of the reads. After every packet all eight FD slots must be free
again.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Soft symbol, well-conditioned
     - ``|dRe| + |dIm|`` at most 0.01
   * - Soft symbol, random channel
     - At most 0.05
   * - Soft symbol, near-singular band
     - At most 0.05 x (1 + ``|Re| + |Im|`` of the model)
   * - Order, SINR, index, tag, modulation, last
     - Stream as in the model, SINR equal to the row of the right pass, subcarrier, tag,
       modulation and ``last`` exact
   * - Mean SINR
     - One per completed symbol, exactly the rounded mean of the rows, and within 0.5 dB of
       the model on passes whose rows are all well-conditioned
   * - Rate
     - With ready held high and no contention, the last data symbol takes exactly 48 x N_ss
       cycles
   * - Flush
     - No soft symbol or mean SINR of the tag after the flush, all slots free afterwards

The 0.01 limit comes from the formats. A cancellation term in Q5.10 is off by at most 2^-11 in
each part, and a 64-QAM corner point has a magnitude of 1.53, so each of up to three cancelled
streams adds at most 1.5e-3 to ``|dRe| + |dIm|``. The rounding of ``z``, the phasor and the
rounding of the sum add about 1e-3, and the filter error of 1e-4 relative adds up to 8e-4 on
a large ``z``, which gives 6.3e-3 in all. A symbol is not compared when an earlier decision
of the model on that subcarrier lies within 0.1 constellation units of a threshold, because
the hardware may then decide the other way, nor when the row has a cancellation term outside
±32. The cases with ``+stall`` drop ``soft_out.ready`` at random in 30% or 40% of the cycles. The bench
also writes every coefficient row, soft symbol and mean SINR to ``trace.txt`` in the case's
folder, so that two versions of the design can be compared case by case. ``make quant``
compares the rows with the integer model of prep in ``dv/tb/mimo/quant.py``. The shared scalers, phasor and mean SINR
give the same trace as the earlier datapath in all twelve cases.

The checker ``dv/chk/dvr_mimo_det_chk.sv`` asserts that the head slot and the head strobe name
the same symbol, that FD data returns two cycles after every read into a vector FIFO with room,
that a vector is only taken with rows of its own tag and pass and never in the cycle that
flushes its tag, that only written rows are read
and the output FIFO space was reserved, the output handshake (which only a flush of the waiting
symbol's tag may end), that nothing of a flushed tag leaves until a vector of that tag is
taken again, that the subcarriers of a symbol are taken in order, that the rows of a
subcarrier come back to back and that a left-over cancellation term never meets a row that
needs a scaler. The FD buffer's own checker catches any read or release of a slot that the
detector does not own, and the queue checker ``dv/chk/dvr_tag_queue_chk.sv`` that neither queue
overflows and that a flush kills exactly the entries of its tag.

.. list-table:: Measured, ``python3 dv/run_tests.py mimo``
   :header-rows: 1
   :widths: 40 30 30

   * - Result
     - Large build
     - Small build
   * - Largest soft error, well-conditioned
     - 0.0023
     - 0.0016
   * - Largest soft error, random
     - 0.0034
     - 0.014
   * - Soft symbols compared, and skipped
     - 23,597 and 1,135
     - 17,363 and 238
   * - Header soft symbols among them
     - 4,608
     - 4,608
   * - Flushes
     - 17
     - 13
