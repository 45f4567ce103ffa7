dvr_chest
=========

``dvr_chest`` turns the training symbols in the FD buffer into channel estimates. For every
packet it first makes the legacy estimate from T1 and T2, together with the noise variance and
an SNR estimate, and streams it to prep as a one-stream channel so that the header can be
equalized. Once the header parameters and every stream-training slot are in, it removes the
cover, smooths across subcarriers when the SNR calls for it, and streams one channel matrix
per subcarrier. The pilot subcarriers always come first.

Packet flow
-----------

We learn about slots from the FD buffer's ``done`` stream. A T1 completion queues its tag,
and packets are handled in that order, one at a time. The T2 slot, the training slots (by
their symbol index, 0 to 3) and the parameters from ``pkt.param_valid`` are recorded per tag
as they arrive, so a packet's symbols may come in while the previous packet is still being
estimated. A flush of a tag clears its record and removes it from the queue, and if it is the
packet in progress we drop everything in flight and go back to idle without releasing
anything (the buffer frees the slots itself). The flush already counts in its own cycle. A
T1 completion of the tag announced in that cycle is not queued, and a packet at the head of
the queue whose tag is flushed in that cycle does not start its sum pass, because its slots
are free from the next cycle on. For the same reason the output beat of the packet in progress
is withheld in its flush cycle, so neither prep nor the tracker's pilot store takes it.

The work for one packet runs in these steps:

#. Sum pass. T1 and T2 are read at the 52 used bins (104 reads) and we accumulate
   ``D``, the sum of ``|T1 - T2|^2``, ``S``, the sum of ``|T1 + T2|^2``, and ``X``, the sum
   of ``Im(T2 conj(T1))``, over all enabled chains.
#. Phase alignment, which turns ``D`` and ``S`` into the aligned sums ``D2`` and ``S2``
   (29 cycles, which delay the legacy pass and the header result by as much).
#. Noise variance, SNR and kernel choice, from ``D2`` and ``S2``.
#. Legacy pass. T1 and T2 are read again in output order and the estimate goes out with
   ``nss_m1 = 0``. The last reads release T1 and T2.
#. Wait until the parameters and all N_LTF training slots of the tag are in.
#. Estimate pass. Every used bin of the N_LTF training slots is read, the cover is removed
   and the matrix goes out. The last reads release the training slots. The reads start
   while the noise variance of the pass is still being computed. It is ready three cycles
   later, before the first beat can leave. With smoothing, the pass reads in the order given
   under Smoothing below.

Output order and rate
---------------------

Each pass sends 52 beats on ``chmat``: the pilots p = 0 to 3 (``pilot`` set,
``subcarrier = p``), then the data subcarriers d = 0 to 47 (``subcarrier = d``), with ``last``
on d = 47. Pilot beats go out as soon as they are ready. Data beats are paced to exactly one
per 2 x N_ss cycles while ``chmat.ready`` stays high, and later when it does not. The legacy
pass counts as N_ss = 1. Streams at or above N_ss carry zero, and so do disabled chains.

Every pilot beat is also shown to the tracker on the pilot port in the cycle of its
handshake. ``chmat.legacy`` is high on every beat of the legacy pass and low on every beat of
the estimate pass, and ``pilot_legacy`` carries the same flag to the tracker. The detector
uses it to tell the header's estimate from the packet's MIMO estimate of the same tag.

An output queue of five beats (``dvr_chest_queue``, a circular buffer of registers) sits in
front of ``chmat``. The last read of every subcarrier that makes a beat waits until a place in
the queue is reserved for it, so backpressure from prep stops the reads and never loses a
beat. A smoothed one-stream beat returns its place eight cycles after that read, and such
beats must leave every two cycles, so four places are needed and the fifth is spare.

Fixed-point rules
-----------------

All bins and estimates are 16-bit integers (``bin_t``, ``chan_t``). ``>>`` is an arithmetic
shift to the right, ``sat16`` clamps to -32768 to 32767, and L[k] is the long-training value
of the air interface (+1 or -1).

Legacy estimate
~~~~~~~~~~~~~~~

For every chain and used bin, on real and imaginary parts alike::

   H = sat16((L[k] (T1 + T2) + 1) >> 1)

Cover removal
~~~~~~~~~~~~~

With Y_n the n-th training symbol, P the cover of the air interface and
s0 = 0, 1, 2 for N_LTF = 1, 2, 4::

   H[s] = sat16((L[k] sum_n P[s][n] Y_n + (2^s0 >> 1)) >> s0)

Only additions and subtractions are used. The sum needs 19 bits with four training symbols and
18 with two, which covers T1 + T2 of the legacy estimate as well. With one to four streams the
result is exact, since there is no other rounding.

In the design the sum of a subcarrier starts from the rounding term 2^s0 >> 1 at its first
read, and its last read writes the shifted and saturated result in place of the sum. The
estimate therefore leaves a register, and the scaling stays off the path through the smoothing
rotators, which was the longest path of the unit when the scaling followed the accumulators.

Phase alignment
~~~~~~~~~~~~~~~

T1 and T2 enter the window buffer before the fine CFO is known, so they are derotated with the
coarse estimate only. The coarse error (up to 4 kHz at 30 dB and 12 kHz at 10 dB, see
``dvr_sync``) turns T2 against T1 by 2 pi x 3.2 us x CFO, which is 0.04 rad for 2 kHz. In
``|T1 - T2|^2`` that phase counts as noise, and at high SNR it dominates. At 30 dB with four
chains and a 2 kHz error the difference sum doubles, and every post-detection SINR of the
packet comes out 3 dB low. We therefore measure the noise after turning T2 back by the phase
of C, the sum of ``T2 conj(T1)``. With ``A``, the sum of ``|T1|^2 + |T2|^2``, the aligned sums
are ``A - 2|C|`` and ``A + 2|C|``. We keep them doubled, so that they come out in integers::

   P  = S - D                         (4 Re C)
   Q  = 4 X                           (4 Im C)
   D2 = max(S + D - |P + jQ|, 0)      (2 (A - 2|C|))
   S2 = S + D + |P + jQ|              (2 (A + 2|C|))

``|P + jQ|`` is computed as follows. Both parts are taken as magnitudes and scaled down by
``r = max(n - 31, 0)``, where n is the bit length of the larger one, with rounding half up, so
that each is at most 2^31. The squares are formed from 16-bit halves with one 16 x 16
multiplier over six cycles, and a restoring square root takes two result bits per cycle. The
root ``m`` is rounded to nearest (``m + 1`` when the remainder exceeds ``m``) and shifted back
by ``r``. The scaling limits the error of ``D2`` to about 2^-31 of ``S + D``. That is
5.6e-6 of ``D2`` at 40 dB, well below the 16-bit mantissa of the noise variance.

When T1 and T2 have the same phase, ``D2`` is ``2 D`` up to rounding, and ``S2`` is ``2 S``.

Noise variance
~~~~~~~~~~~~~~

The noise variance per bin is D2 / (4 x 52 x N_c), where N_c is the number of enabled chains.
It leaves as a 16-bit mantissa M and a signed 7-bit exponent E (``noise_t``, 23 bits, exponent
in the upper bits), and stands for M x 2^E squared ``chan_t`` LSBs, the format prep expects.
A fixed LSB would not do, because the estimate pass at 40 dB sends a variance of a few squared
LSBs, where one LSB is a tenth of the value. The mantissa keeps the precision of ``D2`` at any
level.

We compute it without a divider. ``D2`` is normalized to a 16-bit mantissa ``m`` by its
leading one at bit position ``l``, dropping ``l - 15`` low bits or shifting left by
``15 - l`` when ``l`` is below 15. Then::

   M = (m R + 2^15) >> 16
   E = l + 5 - Q - 2 e

where e is the exponent step below and R and Q depend on N_c.

==========  =======  ====
N_c         R        Q
==========  =======  ====
1           40330    27
2           40330    28
3           53773    29
4           40330    29
==========  =======  ====

R is 2^Q / (3328 N_c) rounded, so ``m R`` lies between 2^30 and 2^32 - 2^15 and the rounding of
M never carries out. M therefore lies between 20,165 and 53,772 unless ``D2`` is 0, which gives
M = 0, taken by prep as no noise.

The legacy beats use e = 0. The estimate pass uses e = exponent of the training slots minus
exponent of T1, which is 1 under the scaling rule of the FFT, so the noise variance drops by
a factor 4 with the bins it describes. The estimate pass reuses ``D2`` of the sum pass and
does not repeat the alignment.

An exponent above 12 is sent as M = 65,535 and E = 12, just under 2^28 squared LSBs, a noise
level of 16,384 LSB rms. The FFT exponent keeps the rms T1 bin at or below 8192 LSB, so even a
packet of pure noise stays 6 dB under the limit. For example, a packet at 5 dB SNR with T1 bins
at 4,000 LSB rms has a noise variance near 5,000,000 squared LSBs, which is sent with E = 7 and
M near 39,000. The lowest exponent, -54, comes with a step of 15, so E always fits its 7 bits.

SNR and smoothing choice
~~~~~~~~~~~~~~~~~~~~~~~~

The SNR of the model, the mean of ``|H|^2`` over the noise variance, is S2 / 2D2. We take
base-2 logarithms of ``S2`` and ``D2`` in units of 1/32 with ``dvr_agc_det_log2`` and form::

   snr_log = log2(S2) - log2(D2) - 32
   snr_db  = (385 snr_log + 128) >> 8          (1/16 dB)

A threshold of T dB becomes ``(680 T + 32) >> 6`` in the same units. The kernel is chosen as
follows, with T = ``smooth_snr``:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Condition
     - Kernel
     - ``smooth_kernel``
   * - snr_log >= threshold(T)
     - none
     - 0
   * - threshold(T - 10) <= snr_log < threshold(T)
     - 1, 2, 1
     - 1
   * - snr_log < threshold(T - 10)
     - 1, 2, 2, 2, 1
     - 2

With the reset value T = 20 these are the 20 dB and 10 dB steps of the reference model. The
logarithms are good to about 0.1 dB each. The kernel is reported with ``snr_valid`` after the
sum pass, and beamformed packets are never smoothed.

Smoothing
~~~~~~~~~

Smoothing works on the 52 used subcarriers in ascending order of k, with the DC gap closed.
Each stream's estimate first has its known cyclic shift taken out, because a shift of 12
samples turns the phase by more than a radian per subcarrier. With q = 0, -2, -1, -3 for
streams 0 to 3 (the stream shift divided by 4), C[m] = round(16384 exp(2 pi j m / 16)) and
``rot(x, m) = (x C[m] + 8192) >> 14`` on each part, every raw estimate becomes::

   v[i] = rot(H[i], (k_i q) mod 16)

For every centre i we add the weighted neighbours that exist, divide by the sum W of their
weights through a reciprocal, and put the ramp back::

   u = sum_j w_j v[i + j]
   t = (u Rw + 32768) >> 16,   Rw = 21845, 16384, 13107, 9362, 8192 for W = 3, 4, 5, 7, 8
   H'[i] = sat16(rot(t, (-k_i q) mod 16))

Stream 0 has no rotation (C[0] = 16384). On the same integers the result stays within 2 LSB
per part of the reference model's floating-point smoothing.

Smoothing is done on the fly. Each raw estimate has its ramp taken out and is shifted into a
window of five entries, and a step whose centre we want produces one beat. The centre is h
subcarriers behind the newest entry, where h = 2 for the five-tap kernel and h = 1 for the
three-tap kernel. The reads come in two parts:

#. Pilot neighbourhoods. For each pilot p = 0 to 3 we read the 2h + 1 subcarriers around
   it, and the last of them produces the smoothed pilot. The pilots sit at ascending
   positions 5, 19, 32 and 46, so every neighbourhood is complete.
#. Data stream. We read positions 0 to 51 in ascending order and then take h steps that read
   nothing and only push an empty entry. The step at position i produces the beat of
   position i - h unless that is a pilot. The first step marks the older entries empty, so
   the edges use only the neighbours that exist.

For example, with the five-tap kernel and two streams (N_LTF = 2) the pass makes 20 + 54
steps and 144 reads, and data beat 0 is produced by the read of position 2.

Schedule and multipliers
------------------------

All products of the unit come from one bank of three multipliers per chain
(``dvr_chest_lanes``). The sum pass uses them for the power sums, the estimate pass for the
smoothing rotators, and the noise block borrows the first multiplier of chain 0 in between.
These uses never overlap, because a packet is handled one step after the other, so the bank
chooses its operands from whichever side is active and forms a single product per
multiplier. The bank registers every product, so a product comes back on the cycle after its
operands. The power sums and the noise block read that register as their own product
register, with the same timing, and the smoothing rotators finish their rows from it.

Power sums
~~~~~~~~~~

The sum pass reads T1 and T2 at one bin per cycle, so a new pair arrives every two cycles, and
each pair needs six products per chain. The three multipliers of a chain form the squares of
the real and imaginary parts of T2 - T1 and Im T2 x Re T1 on the cycle after T2 arrives, and
the squares of T2 + T1 and Re T2 x Im T1 on the next. The alignment's six partial squares and
the noise scaling come after the sum pass and go through the first multiplier of chain 0,
whose signed 17-bit inputs take their unsigned 16-bit operands. A single logarithm takes the
signal sum and, one cycle later, the difference sum.

From the sum pass to the legacy pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the FD buffer grants the last read of the sum pass, nothing up to the legacy pass waits
for another unit, so the steps run on a fixed schedule. Counted from that grant (cycle 0):

===========  =================================================================
Cycle        Step
===========  =================================================================
0            last read of the sum pass granted (T2 at the last used bin)
2            its bins return from the FD buffer
3, 4         the pair's two product cycles
5, 6         chain sums added to ``D`` and ``X``, then to ``S`` and ``X``
7            sums complete, the alignment takes the magnitudes of P and Q
8            scale ``r`` found
9            both parts scaled
10 to 15     six partial squares issued, one per cycle
11 to 16     the products come back and are added, one cycle after their issue
17           square stage closes
18 to 33     square root, two result bits per cycle
34           root rounded, ``D2`` and ``S2`` formed
35           ``D2`` and ``S2`` replace ``D`` and ``S``
36           noise variance starts, logarithm of ``S2`` starts
37           logarithm of ``D2`` starts
39           noise variance and both logarithms ready
40           ``snr_valid``, and the legacy pass requests its first read
===========  =================================================================

The alignment is the 29 cycles from 7 to 36. A longer square stage or root moves every later
step, and the bench measures the whole span at the unit's ports.

Smoothing
~~~~~~~~~

The smoothing works on one stream row at a time, that is on the N_c entries of one stream
across the chains. With four streams a beat has to leave only every eight cycles, so one row
of hardware can take the raw estimate in and the mean out within that time. The window is
kept per stream row (five entries of N_c values each), with one set of valid flags for all
rows.

A step lands in the smoothing on the cycle L after its last read returns, which is always
three cycles after that read was issued. Stream 0 needs no rotation (C[0] = 16384 is exact),
so its raw row goes into the window at L. The other raw rows are copied into a hold register
and issued to the rotators at L to L + N_ss - 2, one row per cycle, the first straight from
the cover removal. The products are registered in the bank, so a row issued at cycle R lands
at R + 1, where its rotation is finished with the output additions and the rounding. A
producing step then forms its means row by row, rows 1 to N_ss - 1 first and row 0 last. The
weighted sum of row s is taken at L + s, in the cycle in which raw row s lands, and it takes
the landing row as its newest tap, so the windows of rows 1 and up keep only the four older
entries. The reciprocal scaling follows one cycle later, and the rotation back is issued as
soon as the rotators are free, at L + s + 2 at the earliest, and lands in the beat at
L + s + 3. Raw rows always go first, and a scaled mean row waits in its own register. Row 0
is clamped straight after its scaling, and the beat enters the output queue on the cycle after
its last row has landed. The reciprocal scaling uses three shared additions per value, since
21845 = 5 x 17 x 257, 13107 = 3 x 17 x 257 and 9362 = 2 (9 x 513 + 64).

The product register splits every path through the rotators. The operand selection, the
value sum and the multiplier take about 9.5 ns at the slow corner, and the output additions,
the rounding and the sum or clamp behind them about 5.5 ns, of the 16.7 ns period (Synthesis
below).

We keep a reservation vector of the future rotator cycles, the cycles in which rows are issued
to the multipliers. The last read of a step is issued only when the cycles that the step will
need are free: L to L + N_ss - 2 for the raw rows and, if it produces a beat, L + 3 to
L + N_ss + 1 for the mean rows. After a producing step the next step may land no earlier than
L + N_ss, because row 0 and the valid flags of the window are read up to that cycle. These rules give the smallest step spacings below, in cycles from
one landing to the next. The reads need N_LTF cycles per step in any case, and the output
queue adds the 2 x N_ss pacing of data beats.

Once raised, the last read holds until the FD buffer takes it, like every other read. A read
that is granted a cycle late lands a cycle late, and its plan then has to fit one cycle
further on. With two streams that can fail, because a producing step holds the rotators at
L and L + 3, and a later step can fit its raw row into the gap between them where a cycle
later it would meet the mean row. A last read whose plan fits now but would not fit a cycle
later therefore raises ``fd.req_priority``, and the FD buffer grants it in the same cycle (see
``dvr_fdbuf``). With three and four streams the reserved cycles leave no gap that a later
step fits, and in the bench only two-stream passes ask. Since only last reads ask and a
two-stream step has two reads, the chest asks at most once between two of its reads granted
in turn, which is what the FD buffer requires.

=========  ======  ===============  ==================  =================
N_ss       N_LTF   Step, no beat    Step with a beat    Beat spacing
=========  ======  ===============  ==================  =================
1          1       1                1                   2
2          2       1                2                   4
3          4       2                5                   6
4          4       3                6                   8
=========  ======  ===============  ==================  =================

The means of pilots 0 to 2 reserve no rotator cycles. They take the free cycles between the
raw rows of the next neighbourhood (one in four with four streams), so the pilot reads run at
the full read rate, and each of these pilots leaves within the next neighbourhood, ahead of
the following pilot. Pilot 3 and the data beats reserve their cycles, since the data steps
that follow would otherwise take every free cycle.

Multipliers
~~~~~~~~~~~

The table lists every multiplier of the unit with its busy fraction at the top rate (four
streams, one beat every eight cycles), counted over the pass that uses it. Constant
factors are formed with shifts and additions and are listed for completeness.

==============================  ===================  ===================  ====================
Group                           Width (bits)         Count, large build   Busy
==============================  ===================  ===================  ====================
Power sums and rotators         19 x 17, 2 of        3 per chain (12),    sum pass 2 of 2
(shared bank)                   18 x 17 per chain    6 in the small       cycles, smoothing 6
                                                     build                of 8 (3 of 4 in the
                                                                          pilot reads)
Alignment, noise scaling        first multiplier of  none of their own    6 and 1 cycles per
                                chain 0                                   pass
Mean scaling (x Rw)             constants, 3 adds    2 per chain (8)      4 of 8 cycles
SNR, thresholds, ramp index     constants, adds      none                 once per pass
Cover removal, logarithm        additions, table     none                 every read, twice
                                                                          per pass
==============================  ===================  ===================  ====================

The small build has 6 multipliers. With two streams its rotators work 2 of every 4 cycles in
the data stream.

Before this schedule the unit had 62 multipliers in the large build: 24 for the power sums
(16 of 17 x 17 and 8 of 16 x 16, each busy 1 of 2 cycles of the sum pass), two 16 x 16 for the
alignment and the noise scaling (6 cycles and 1 cycle per pass), and 36 for the rotations (one
rotator per stream above 0 and chain, each busy 2 of 8 cycles). It also had 32 mean scalers
of seven additions each (1 of 8 cycles) and two logarithms.

Stores
------

All stores are registers, sized by ``NUM_STREAMS`` (N_s) and ``NUM_CHAINS`` (N_c), and the
wide ones are packed arrays, which synthesis keeps as plain registers instead of memories with
a write port per shift. The figures are for the large build, with the small build in
parentheses.

=====================  ======================================  ================
Store                  Organization                            Bits
=====================  ======================================  ================
Smoothing window       row 0 of 5 entries and N_s - 1 rows of  2,312 (612)
                       4, each entry N_c x 2 x 17
Raw hold               N_s - 1 rows of N_c x 2 x 16            384 (64)
Mean rows              N_s - 1 rows of N_c x 2 x 18            432 (72)
Beat assembly          N_s rows of N_c x 2 x 16                512 (128)
Cover accumulators     N_s x N_c x 2 x 19 (18 with N_s = 2)    608 (144)
Multiplier products    3 N_c products of 36 bits               432 (216)
Output queue           5 beats of N_s x N_c x 2 x 16 + 6       2,590 (670)
Slot records           per tag: T1, T2, the training slots     144 (112)
                       (4, or N_s up to two), exponents,
                       N_ss, beamformed
=====================  ======================================  ================

Latency
-------

Measured from the completion of the last training slot (or the parameters, if later), in
cycles, with ``chmat.ready`` high. Each figure is the worst packet over the bench cases that
keep ``chmat.ready`` high, which is a packet with the most streams of the build:

=============  ================  ===========  ===========
Build          Smoothing         4th pilot    Last beat
=============  ================  ===========  ===========
4 x 4          off               22           402
4 x 4          1, 2, 1           61           447
4 x 4          1, 2, 2, 2, 1     93           483
2 x 2          off               14           204
2 x 2          1, 2, 1           35           227
2 x 2          1, 2, 2, 2, 1     51           245
=============  ================  ===========  ===========

Without smoothing the pilots meet the 32-cycle budget, and with smoothing the 96-cycle one.
The 4th pilot waits for the reads of all four neighbourhoods, 4 (2h + 1) N_LTF of them, and
then for its three mean rows to pass the shared rotators, which with four streams takes two
cycles more than when every row had its own rotator. The data beats leave at one per
2 x N_ss cycles from the first one on, and the first one needs the pilot neighbourhoods and
subcarriers 0 to h as well. The last beat is therefore late by the 9h x N_LTF extra reads
plus the smoothing pipeline. For the five-tap kernel with four streams that is 76 cycles of
reads, and no read order can do better, since every one of those reads must come before the
first data beat. The row schedule adds four cycles to the last beat with four streams and
none with two.

The product register of the multiplier bank made every smoothed pass with two or more streams
one cycle later, at the 4th pilot and at the last beat alike, since each beat's last mean row
lands a cycle after its rotation. Passes without smoothing and smoothed one-stream passes,
which use no rotator, did not change. The step spacings and the data cadence stayed as they
were.

Synthesis
---------

At the large-build parameters (``make synth SYN_TOPS=dvr_chest``) the unit takes 113,549
cells as synthesized and 121,321 as timed, 8,713 of them buffers, and 1.36 mm2, with 9,226
flops and no memory macro. The smoothing takes 35,493 cells, the multiplier bank with its
product register 31,210, the power sums with the noise block and the logarithm 16,394, the
output queue 11,993, and the rest of the unit 18,459. Setup slack at the slow corner is
6.96 ns, on the path from the step flags of a landing (``acc_step``) through the selection of
the rotator's raw row, its value sum and a multiplier of the bank into the product register
(9.5 ns of logic). From the product register the worst path runs through the rotator's output
additions into a weighted sum of the smoothing and keeps 10.96 ns (5.5 ns of logic). Hold
slack at the fast corner is 0.10 ns.

On the same tree without the product register the target gave 3.30 ns, on the path from
``acc_step`` through a multiplier and the rotator's output sum into a smoothed row, which
missed setup by 0.48 ns in the large build's layout after clock tree synthesis. Earlier trees
gave 3.91 ns, and 1.18 ns before the scaling moved ahead of the accumulators, on the path from
the training shift through the scaling into the rotators.

At the small-build parameters (the same target with ``SYN_PARAMS_dvr_chest="NUM_CHAINS 2
NUM_STREAMS 2"``) the unit takes 53,080 cells as synthesized, 0.60 mm2 and 3,406 flops, and
its setup slack at the slow corner is 7.33 ns, from the stream count of the pass into the
product register.

Ports
-----

=======================  ===============================  ========================================
Port                     Type                             Meaning
=======================  ===============================  ========================================
``clk``, ``rst_n``       in                               clock, synchronous active-low reset
``chain_mask``           in, ``NUM_CHAINS`` bits          enabled chains from the snapshot
``smooth_snr``           in, 8 bits                       ``CHEST.SMOOTH_SNR`` of the snapshot, dB
``fd_done``              ``dvr_event_if.dst``             slot completions from ``dvr_fdbuf``
``pkt``                  ``dvr_pkt_if.unit``              parameters and flushes
``fd``                   ``dvr_fdrd_if.priority_reader``  chest port of the FD buffer, with
                                                          ``req_priority`` set when the read must
                                                          be granted now
``chmat``                ``dvr_chmat_if.src``             channel matrices to prep
``pilot_valid``          out                              a pilot beat was handed over on ``chmat``
``pilot_index``          out, 2 bits                      pilot p
``pilot_tag``            out                              packet tag
``pilot_legacy``         out                              the beat belongs to the legacy estimate
``pilot_nss_m1``         out                              streams of the estimate, minus one
``pilot_data``           out, ``chan_t`` matrix           pilot channel, streams by chains
``snr_valid``            out                              one cycle per packet after the sum pass
``snr_tag``              out                              packet tag
``snr_db``               out, signed 12 bits              SNR estimate in 1/16 dB
``smooth_kernel``        out, 2 bits                      kernel chosen by SNR (table above)
=======================  ===============================  ========================================

Verification
------------

``dv/chk/dvr_chest_chk.sv`` is bound to the unit. It checks valid/ready stability on
``chmat`` and on the read port, where a raised beat or read holds with its fields until it is
taken. The one exception is a waiting beat in a cycle that flushes the packet's tag, because
the beat is withheld in its flush cycle (see Packet flow above). A waiting read stays raised
in the flush cycle and only goes a cycle later, when we are back in idle. The checker also
checks that only the planned last read of a smoothing step asks for priority, that every
response lines up with a request we made, that the output queue never overflows, the
pilot-first order and ``last`` flag of every pass, and that data beats are at least
2 x N_ss cycles apart. For the smoothing it checks that every step lands exactly three cycles
after its last read was planned, unless the packet's tag is flushed in the plan cycle or in
one of the two after it, which drops the step. It also checks that the rotators take one row
per cycle, that a landing finds the raw hold drained and the window no longer read, that a
mean row is never overwritten while it waits for the rotators, that the weighted sum of every
row above 0 is taken in the cycle in which its raw row lands from the rotators, and that a
beat's rows are all out of the rotators before the next beat's first mean row is written. For
the multiplier bank it checks that the power lanes, the noise block and the rotators never
use it in the same cycle, and that the noise variance only changes while the output queue is
empty.

The testbench in ``dv/tb/chest`` runs the chest on the real ``dvr_fdbuf``. ``gen.py`` builds
random channels for one to NUM_STREAMS streams at SNRs from 0 to 40 dB, turns T2 against T1
by a residual CFO drawn from -12 to 12 kHz, quantizes T1, T2 and the training symbols to
16-bit bins, and writes the expected beats from the integer rules above. In every third packet
six parts of one chain are set so that ``S2`` lands at most 80 above a step of the logarithm,
which makes the SNR report sensitive to an error of a single LSB in ``S2``. Before writing them it checks the rules against the reference model on the same
integers: the legacy estimate and the cover removal within half an LSB per part, the noise
variance within half an LSB plus 2^-14 relative, the SNR within 0.3 dB, the kernel equal to
the model's choice (SNRs within 0.3 dB of a threshold are skipped), and the smoothing within
2 LSB of ``chest.smooth`` with the same kernel. The bench compares every beat, noise variance,
flag (``legacy`` included) and the SNR report exactly, checks the pilot port, measures the
data cadence and fails on any gap other than 2 x N_ss when ``chmat.ready`` stays high. For
every packet it counts the 104 reads of the sum pass and checks that ``snr_valid`` comes
exactly 40 cycles after the last of them, together with the first read request of the legacy
pass. It also reports the latency figures above for each kernel. The ``lowsnr`` cases use
strong bins (4,000 to 5,000 LSB rms) at 3 to 7 dB SNR, and ``gen.py`` keeps only packets whose
legacy noise variance is at least 2^20 squared LSBs, so the exponent runs above 4.

In the ``contend`` cases the tracker and detector ports read a held header slot on 40 % of the
cycles, so that the chest waits for its grants. In the ``contend_last`` cases both ports also
ask in every cycle in which a read of the chest asks for priority, so that every such read
meets two other requests. The bench counts these reads and fails if there is none, or if one
of them met no other request.

The ``flush_t1`` and ``flush_t2`` cases flush the first two or three packets 0, 1 and 2
cycles after the FD buffer announces their T1 or T2 slot, one offset per packet. The flush
then meets the T1 push into the packet queue and, for T2, the move to the sum pass in the
same cycle. The bench fails on any beat or SNR report of a flushed packet, the FD buffer's
checker fails on any read of a freed slot, and the later packets must match as usual.

The ``flush_beat`` and ``flush_read`` cases flush every third packet in the cycle after one of
its beats or reads has waited for its handshake. The beat cases hold ``chmat.ready`` low 40 %
of the time and the read cases run the tracker and detector ports as in ``contend``. Each
flushed packet draws a beat or read count, and the flush follows the first wait from that
count on. The counts are drawn from the sum, legacy and estimate passes in turn (the beat
cases from the legacy and estimate passes), and packets of the header slot's tag are not
flushed in the read cases. Every beat before the flush must match. From the flush cycle on
the bench fails on any beat offered or SNR report of the packet, and from the next cycle on
any read request of it. It also fails if a chosen packet never waits, and 300 cycles after
each flush it checks that every slot but the held header slot is free. The next packet, of
another tag, must match as usual.

Results of ``python3 dv/run_tests.py chest``:

=========================  ===========  ========  ==========================  ====================  ============
Case                       Build        Packets   Kernels none / 3 / 5        Data cadence          Smoothing
                                                                              (cycles, by N_ss)     error (LSB)
=========================  ===========  ========  ==========================  ====================  ============
random_large               4 x 4        24        12 / 9 / 3                  2, 4, 6, 8            1.43
mask_large                 3 of 4 x 4   24        15 / 4 / 5                  2, 4, 6, 8            1.28
smooth_large               4 x 4        16        4 / 10 / 2                  2, 4, 6, 8            1.37
stall_large                4 x 4        24        12 / 9 / 3                  at least 2, 4, 6, 8   1.43
random_small               2 x 2        24        12 / 5 / 7                  2, 4                  1.43
smooth_small               2 x 2        16        4 / 10 / 2                  2, 4                  1.29
lowsnr_large               4 x 4        16        0 / 3 / 13                  2, 4, 6, 8            1.33
lowsnr_small               2 x 2        16        0 / 3 / 13                  2, 4                  1.20
contend_smooth_large       4 x 4        16        4 / 10 / 2                  at least 2, 4, 6, 8   1.37
contend_smooth_small       2 x 2        16        4 / 10 / 2                  at least 2, 4         1.29
contend_lowsnr_large       4 x 4        16        0 / 3 / 13                  at least 2, 4, 6, 8   1.33
contend_last_large         4 x 4        16        4 / 10 / 2                  at least 2, 4, 6, 8   1.37
contend_last_small         2 x 2        16        4 / 10 / 2                  at least 2, 4         1.29
contend_last_lowsnr_large  4 x 4        16        0 / 3 / 13                  at least 2, 4, 6, 8   1.33
=========================  ===========  ========  ==========================  ====================  ============

The cadence is the measured spacing of data beats for N_ss = 1 to 4, and ``stall_large`` holds
``chmat.ready`` low 40 % of the time. The smoothing error is the largest difference, per part,
between the integer rule and ``chest.smooth`` over the smoothed packets of the case.

In the same run the flush cases flushed these packets:

================  =====  ========  =======  ===================================  ==============
Case              Build  Packets   Flushed  Flushed at                           Beats compared
================  =====  ========  =======  ===================================  ==============
flush_t1_large    4 x 4  24        2        T1 announced, 0 and 1 cycles after   2288
flush_t1_small    2 x 2  24        2        T1 announced, 0 and 1 cycles after   2288
flush_t2_large    4 x 4  24        3        T2 announced, 0 to 2 cycles after    2184
flush_t2_small    2 x 2  24        3        T2 announced, 0 to 2 cycles after    2184
flush_beat_large  4 x 4  24        8        waiting beat: 4 legacy, 4 estimate   2087
flush_beat_small  2 x 2  24        8        waiting beat: 4 legacy, 4 estimate   2067
flush_read_large  4 x 4  24        6        waiting read: 2 sum, 2 legacy,       2003
                                            2 estimate
flush_read_small  2 x 2  24        6        waiting read: 2 sum, 2 legacy,       2035
                                            2 estimate
================  =====  ========  =======  ===================================  ==============
