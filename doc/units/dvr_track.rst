dvr_track
=========

``dvr_track`` is the pilot tracker. Every header and data symbol that completes in the FD
buffer is measured on its four pilots, and a second-order loop turns the measurement into a
common phase and an SCO ramp for the detector, a residual frequency for the NCO and, when the
window has drifted by more than half a sample, a slip request for the window unit.

The tracker keeps a small queue of completed symbols (a ``dvr_tag_queue``) and works on one at
a time. For the symbol at the head it reads the pilot bins 43, 57, 7 and 21 (k = -21, -7, 7,
21) on all chains, correlates each bin with the expected pilot of its chain on one complex
multiplier, a chain per cycle, and sums over chains. The four sums go through the one CORDIC
of the unit, which gives an angle and a magnitude per pilot. We subtract the predicted phase
and ramp from the angles and fit a common phase and a slope, with the pilot magnitudes as
weights. The loop then updates its phase, frequency, drift and rate. Every other product of
the unit goes through one shared real multiplier, and the three reciprocals through one
``dvr_recip``. A symbol takes at most 63 cycles from its last bin to the detector output,
against a symbol period of at least 216 cycles, so one symbol in work is enough.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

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
     - ``dvr_event_if.dst``: the FD buffer's completion events, ``{slot, tag, kind, index,
       slips, exponent}`` in bits 30 to 0
   * - ``fd_rd``
     - out
     - ``dvr_fdrd_if.reader``: pilot reads from the FD buffer
   * - ``pilot_chan``
     - in
     - ``dvr_chmat_if.dst``: pilot channels from the channel estimator (see below)
   * - ``pkt``
     - in
     - ``dvr_pkt_if.unit``: ``num_ltf`` and ``short_gi`` by tag, flushes
   * - ``nco_clear``
     - in
     - Pulse at packet start (the NCO reset), forces ``nco_correction`` to 0
   * - ``figure_hold``
     - in
     - High while the loss monitor counts a run of low power, holds the record figures
   * - ``acq_fine``
     - in
     - Signed fine correction of the packet's acquisition, fs / 2^24, for header symbol 0
   * - ``corr_valid``, ``corr_tag``, ``corr_kind``, ``corr_index``
     - out
     - One-cycle strobe per tracked symbol and the symbol it belongs to
   * - ``corr_phase``
     - out
     - Common phase, 2^16 per turn
   * - ``corr_ramp``
     - out
     - Signed phase step per subcarrier index, 2^16 per turn
   * - ``slip_request``
     - out
     - ``dvr_event_if.src``: one-cycle request with the tag, ``data[0]`` 1 to insert a sample
       and 0 to drop one
   * - ``nco_correction``
     - out
     - Signed loop frequency in units of fs / 2^24, to be added to the acquisition frequency
   * - ``figure_valid``, ``figure_tag``
     - out
     - Record figures after every tracked symbol, the last one of a packet is final
   * - ``figure_cfo``
     - out
     - Tracked part of the CFO, fs / 2^24, the same value as ``nco_correction``
   * - ``figure_sco``
     - out
     - Tracked clock offset in units of 2^-24, saturated to 16 bits
   * - ``figure_slips``
     - out
     - Record SLIPS: +1 per insert and -1 per drop carried by the symbol's tag

The detector removes ``corr_phase + corr_ramp x k`` from subcarrier k. Because the tracker
finishes a symbol while the detector still works on the one before, the strobe is one cycle
long and the integration must hold the values per symbol (a two-entry FIFO is enough).

Pilot channels
--------------

The channel estimator sends a pilot set per estimate on ``pilot_chan`` with ``pilot`` high,
four transfers per set in any order, ``subcarrier`` holding the pilot index p (0 to 3 for
k = -21, -7, 7, 21) and ``data[s][c]`` the channel of stream s on chain c. ``ready`` is always
high, so the same transfers can go to the prep unit. The first set of a tag is taken as the
legacy estimate, of which only stream 0 is used, and the second as the MIMO estimate, whose
``nss_m1`` gives the number of streams. Header symbols wait for the legacy set and data
symbols for the MIMO set. The T1 slot of a tag clears both sets of that tag. A flush does
not clear them, because no job of the flushed tag is left to use them and its next T1 clears
them anyway. A clear at the flush would also drop a set of another tag completing in the
flush cycle, or hide a T1 announced in it. A missed T1 clear would let the new packet's
legacy set go to the MIMO bank and its header be tracked against the last packet's channels.

Measurement
-----------

For pilot p of symbol n (n = 0 and 1 on the header, 2 onwards on data) the expected value on
chain c is ``E = sum_s H[c][s][p] x c_n x P[s][(p + n) mod 4]``, which is a signed sum of the
stored 16-bit channels (18 bits). ``c_n`` comes from a 127-bit table, and n mod 127 is the sum
of the 7-bit digits of n with one conditional subtraction.

.. list-table:: Datapath formats
   :header-rows: 1
   :widths: 28 22 50

   * - Quantity
     - Format
     - Rule
   * - ``u_p = sum_c conj(E) x Y``
     - 37-bit signed parts
     - One complex product per chain and cycle, summed as they come out, exact
   * - CORDIC input
     - 16-bit signed parts
     - All four ``u_p`` are shifted right (arithmetic, truncating) by one common amount, the
       smallest that fits the largest part into 16 bits
   * - Angle ``a_p``, magnitude ``w_p``
     - 16 bits each
     - ``dvr_cordic`` in vectoring, ``ITER`` = 12, latency 16
   * - Residual angle ``t_p``
     - 16-bit signed, wraps
     - ``a_p - phase_pred - round(k_p x r_pred / 1024)``
   * - Phase error ``e``
     - 16-bit signed
     - ``sum w t / sum w``, rounded half up
   * - Drift error ``d``
     - 23-bit signed, 2^-20 samples
     - ``1024 x sum w k (t - e) / sum w k^2``, rounded half up, limited to about 1 to 2 samples
       by clamping the scaled quotient to 22 bits

Both divisions use the unit's ``dvr_recip``. The numerator is scaled by the reciprocal's
exponent with 4 guard bits before the 22 x 16-bit product, so the quotient keeps 4 more bits
than the result needs. When every pilot magnitude is 0 the errors are taken as 0.

The common phase is the magnitude-weighted mean of the residual angles. The reference model
takes the angle of the weighted vector sum instead. The two agree to the third order in the
spread of the residual angles, which after the first symbol is a few hundredths of a radian.

Loop
----

The loop runs in samples from the start of T1. Window starts are 32 for the legacy estimate
(the mean of T1 and T2), 144 + 80i for header symbol i, 304 + 80j for training symbol j and
288 + 80 N_LTF + GI + i (64 + GI) for data symbol i. The MIMO estimate sits at the mean of
its training windows, 264 + 40 N_LTF.

.. list-table:: Loop state
   :header-rows: 1
   :widths: 22 28 50

   * - Register
     - Format
     - Meaning
   * - ``phase``
     - 16 bits, 2^16 per turn
     - Common phase against the estimate in use
   * - ``freq``
     - 40-bit signed, 2^-40 turns per sample
     - Residual CFO, the NCO gets ``round(freq / 2^16)``
   * - ``drift``
     - 32-bit signed, 2^-20 samples
     - How late the window sits against the symbol, before slips
   * - ``rate``
     - 28-bit signed, 2^-36 samples per sample
     - Clock offset, the record gets ``round(rate / 2^12)``
   * - ``epoch``
     - 32-bit signed, 2^-20 samples
     - Timing of the estimate in use, 0 for the legacy one
   * - ``requested``
     - 8-bit signed
     - Slip count asked for, in the sign of the tags

For a symbol at window start x with tag slip count s, after a symbol at x0:

#. ``drift_pred = drift + floor(rate x (x - x0) / 2^16)`` and the residual
   ``r_pred = drift_pred + s x 2^20 - epoch``.
#. The predicted phase is ``phase``. The NCO already removes ``freq``, so the phase does not
   advance between symbols. Header symbol 0 adds ``h = round(112 x acq_fine / 2^8)`` (see
   below).
#. ``phase += e``, ``drift = drift_pred + d``. The detector gets the predicted phase plus
   ``e``, so ``h`` reaches it for header symbol 0 but stays out of ``phase``.
#. ``freq += e x 2^21 / T`` (gain 1/8 on the phase error per sample) and
   ``rate += d x 2^11 / T`` (gain 1/32), with T the distance to the previous symbol in
   samples. ``1/T`` comes from the same ``dvr_recip``, and both increments are rounded half up.
#. The detector gets ``phase`` and ``ramp = round((drift + s x 2^20 - epoch) / 2^10)``.

On the first data symbol the loop switches to the MIMO estimate. It keeps ``freq``, ``drift``
and ``rate``, predicts the phase as 0 and sets ``epoch`` to the predicted drift at the MIMO
epoch plus the slips of the last training symbol. Both errors of that symbol are measured
against the new estimate, so T of both updates runs from the MIMO epoch. With one training
symbol and the long guard this is 384 - 304 = 80 samples. Measuring the drift update from the
last header symbol instead (160 samples) halves the first data symbol's weight in ``rate``, and
the drift error there is often the largest of the packet, because it also carries the timing
difference between the two estimates. A packet of a few data symbols then reports an SCO
several ppm away from the converged loop's.

A header symbol with index 0, or a symbol of a tag other than the loop's, starts a new packet
with every register at 0 and the origin x0 at 32.

Header symbol 0 is the only symbol that runs at the coarse frequency alone. The acquisition
unit holds its fine correction f until the guard of header symbol 1 and jumps the NCO phase so
that every later symbol keeps the phase of the legacy estimate. Header symbol 0 lies 112
samples after the legacy estimate, so it arrives turned by 112 f, which we predict as ``h``.
Without it the loop would take the residual of the coarse estimate for a frequency error and
move ``freq`` by 1/8 of it, which the NCO then adds to the acquisition's own correction. In
the top-level tests at 40 dB that put 180 to 440 units of false frequency into the loop,
turned the stream-training symbols of 3- and 4-stream packets against each other, and moved
the record SCO of short packets by up to 4 ppm.

Record SCO
----------

The record's SCO is ``rate`` after the last tracked symbol, rounded to 2^-24, as the Interface
page gives it: the loop above with the window starts of the Loop section, updated by every
header and data symbol in order, starting from 0 at header symbol 0, with T from the legacy
estimate (112) for header symbol 0 and from the MIMO epoch for data symbol 0. The reference
model runs the same loop in floating point, so the two differ only by measurement noise and the
design's rounding. Both depart from it only where a symbol's pilots see something the other
does not. That was the case for header symbol 0 and the stream training, which the design
derotated at frequencies the model never applied (see ``dvr_sync``), and for a signal-loss
record, which now stops at the loss (below). A slip changes neither the rate nor the rule,
because the ramp uses the slip count of the symbol's own tag and the MIMO epoch takes the
slips of the last training symbol.

Slips
-----

After each update the tracker compares ``drift + requested`` with half a sample. Above +0.5
it asks for an insert and ``requested`` goes down by one, below -0.5 it asks for a drop and
``requested`` goes up by one. A new request waits until the tags carry the previous one
(``requested`` equals the symbol's slip count). A slip in the opposite direction to the one
before needs 0.75 samples, because right after a slip the residual sits near the other
threshold and measurement noise would otherwise undo it. The ramp always uses the slip count
of the symbol's own tag, so it stays right however late the window unit executes the slip.

At +40 ppm the window drifts by 0.0032 samples per 80-sample symbol, which gives an insert
about every 156 symbols, the first one near data symbol 150.

NCO and record
--------------

``nco_correction`` follows ``freq`` while the loop owns the NCO. ``nco_clear`` sets it to 0
until the next packet's first header symbol, so a new packet acquires with only its own
coarse and fine estimate. A flush of the loop's tag does the same, except in the cycle in
which the loop starts on a new packet of another tag. The record's CFO is the
acquisition frequency plus ``figure_cfo``, in fs / 2^24 as the Interface page gives it.
``figure_slips`` counts +1 per insert, which is the record's sign, while the tags count -1
per insert. Note that the reference model counts slips with the sign of the tags.

While ``figure_hold`` is high the tracker keeps tracking and steering the NCO, but sends no
figures, so the record keeps those of the last symbol before the power fell below the loss
level. The hold comes from the loss monitor, which counts while the power stays below that
level and clears when it recovers. A signal-loss record is declared after PKT.LOSS_TIME x 16
samples of such a run, so its figures are those of the last symbol reported before the run,
as the Interface page requires. Symbols tracked during a short fade that recovers give no
figures, and the next symbol after it does.

A new frequency reaches the NCO a few cycles after the update, about 280 cycles after the
symbol's last sample entered the window buffer (220 for the window and FFT, about 60 in the
tracker). With the long guard a symbol lasts 240 cycles, so a data symbol's update lands near
the start of the second symbol after it, and the loop runs with two symbols of delay. The
header updates wait for the legacy pilot set and come out late. With one stream they land
after the only stream-training symbol, but with two or more they land while the second
training symbol arrives, so the training symbols are not all derotated at the same
frequency. Holding them back until the first data symbol moved the recorded SCO of 28 two-stream
short packets by at most 15 units of 2^-24 and brought none of the three farthest from the
reference model any closer, so the tracker sends them at once.

Flush
-----

A flush of a tag marks its queued symbols dead, ends the loop if it belongs to that tag
and, if the symbol in work belongs to it, stops the reads, waits for the reads already
granted and drops the result. No slot of a flushed tag is released, because the FD buffer
frees it itself. The flush counts in its own cycle. A symbol of the tag announced in that
cycle is queued dead, and a queue head of the tag is not started as a job in that cycle,
because its slot is free from the next cycle on.

Latency and throughput
----------------------

From the cycle the last bin of a symbol is written, the tracker needs 3 cycles until its
first read is granted and 2 cycles of read latency. From the first response on, the
multiplier walks the 4 pilots x ``NUM_CHAINS`` chains one per cycle, taking each pilot as
soon as its bins arrive, and the four sums are complete 18 cycles later in the large build
(10 in the small one). The CORDIC takes pilot 0 in the cycle of the last sum and returns
pilot 3 19 cycles later. The weights and sums take 3 cycles, the reciprocal 7, and the two
divisions, the gain products and the update 8, which gives 60 cycles in all for the large
build and 52 for the small one. The FD buffer arbitrates round robin among three readers, and
with a priority read of the chest (see ``dvr_fdbuf``) each read can wait up to 3 cycles. In
the large build only the wait of the first read adds to the latency, because the later reads
arrive no slower than the multiplier takes them, so a symbol takes at most 63 cycles against
the budget of 64. In the small build every wait can add, at most 12 in all, which also gives
at most 64. The bench measured 60 and 52 cycles with the detector stand-in reading
the buffer at the same time.
One symbol is in work at a time, and the queue holds 8 symbols, as many as the FD buffer has
slots.

Multipliers
-----------

A symbol arrives every 216 cycles at the top rate and the tracker works on it for about 60,
so the rate alone would let one multiplier do everything. The latency sets the sharing
instead. The correlation alone is 16 complex products in the large build, which one real
multiplier would need 64 cycles for, and the scalar products lie one after another on the
path through the fits. We therefore keep one complex multiplier for the correlation, one real
multiplier and one reciprocal for everything else, and turn the products with the pilot index
k into shifts and adds. Every multiplier stays below half of the cycles, because latency and
not the rate limits the sharing.

The table gives the multipliers at the large build's parameters, busy cycles per 216-cycle
symbol. The small build has the same list with ``NUM_CHAINS`` = 2, so the correlation
takes 8 cycles.

.. list-table:: Multipliers before the folding
   :header-rows: 1
   :widths: 40 16 14 30

   * - Product
     - Bits
     - Real multipliers
     - Busy
   * - Correlation, one ``dvr_cmult`` per chain
     - 16 x 18
     - 16
     - 4 cycles (1.9 %)
   * - ``w t``, ``w k``, ``w t k``
     - 17 x 16, 17 x 6, 34 x 6
     - 3
     - 4 cycles (1.9 %)
   * - Phase quotient, numerator ``e sum w k``, slope quotient
     - 22 x 17, 16 x 23, 22 x 17
     - 3
     - 1 cycle (0.5 %)
   * - Rate times the step to the symbol and to the MIMO epoch
     - 28 x 11
     - 2
     - 1 cycle (0.5 %)
   * - Loop gains ``e / T`` and ``d / T``
     - 16 x 17, 23 x 17
     - 2
     - 1 cycle (0.5 %)
   * - Reciprocal of ``sum w`` and ``sum w k^2`` (``dvr_recip``)
     - 18 x 11, 11 x 21
     - 2
     - 2 cycles (0.9 %)
   * - Reciprocal of T (second ``dvr_recip``)
     - 18 x 11, 11 x 21
     - 2
     - 1 cycle (0.5 %)
   * - CORDIC gain (constant, in ``dvr_cordic``)
     - 23 x 17
     - 1
     - 4 cycles (1.9 %)

.. list-table:: Multipliers after the folding
   :header-rows: 1
   :widths: 40 16 14 30

   * - Product
     - Bits
     - Real multipliers
     - Busy
   * - Correlation, one chain per cycle
     - 16 x 18
     - 4
     - 4 x ``NUM_CHAINS`` = 16 cycles (7.4 %)
   * - Shared multiplier, 11 products (see below)
     - 28 x 17
     - 1
     - 11 cycles (5.1 %)
   * - Shared reciprocal of ``sum w``, ``sum w k^2`` and T
     - 18 x 11, 11 x 21
     - 2
     - 3 cycles (1.4 %)
   * - CORDIC gain (constant, in ``dvr_cordic``)
     - 23 x 17
     - 1
     - 4 cycles (1.9 %)
   * - ``w k`` and ``w t k``
     - shifts and adds
     - 0
     -

The shared multiplier is combinational between registers, so each user takes its product in
the cycle it asks, as the separate multipliers did. Its users come in a fixed order within a
job and never meet:

.. list-table:: Shared multiplier schedule
   :header-rows: 1
   :widths: 45 55

   * - Cycle
     - Product
   * - Prediction steps 2 and 3
     - Rate times the step to the symbol, then to the MIMO epoch
   * - The 4 cycles after the CORDIC
     - ``w t`` of each pilot
   * - Reciprocal of ``sum w`` plus 1, 2 and 4
     - Phase quotient, numerator, slope quotient
   * - Reciprocal of ``sum w`` plus 3
     - ``e / T``, while the measurement leaves the multiplier free
   * - Measurement result
     - ``d / T``

Prediction takes one cycle more than before for its second product, which is far ahead of
the CORDIC output that needs it. The reciprocal takes ``1/T`` at prediction step 3 and the
two sums long after, at the end of the fits. A flush can end a job while its measurement is
still in the pipeline, and the next job's prediction starts 2 cycles later, so every stage
of the measurement carries its job number and drops its data once the tracker starts another
job. The checker asserts that no two users meet on the multiplier or the reciprocal.

At the large build's parameters ``make synth SYN_TOPS=dvr_track`` gives 65,410 cells and
0.88 mm2, buffers included, against 110,935 cells and 1.38 mm2 for the same flow before the
folding. The worst setup slack at the slow corner is 6.1 ns, on the path from the prediction
registers through the shared multiplier.

Verification
------------

The ``track`` bench runs the FD buffer, the tracker and its checker with stand-ins for the
window unit, the channel estimator and the detector. ``gen.py`` builds the pilots of a packet
from random channels, a residual CFO, an SCO and noise, feeds back the NCO setting of each
symbol two symbols later, and runs the model's ``Tracker.update`` with the prediction and
epoch rules above as the reference. The window stand-in executes each slip request two
symbols after the symbol that caused it, and the bench rotates the pilots by the slips the
design asked for.

Each correction is checked against the reference within these tolerances:

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Output
     - Tolerance
     - Reason
   * - Phase
     - 12 LSB
     - CORDIC residual of at most 5.1 LSB after 12 iterations, 0.5 LSB of ramp rounding,
       the division and the weighted-mean form, with margin
   * - Ramp
     - 3 LSB
     - The slope error is at most the angle error times ``sum w |k| / sum w k^2``, at most
       1/7, plus 0.5 LSB of output rounding. The bench adds 1024 per slip when the design
       slipped on another symbol than the reference
   * - NCO
     - 24
     - Up to 5.3 per symbol from a 12 LSB phase difference, accumulating as a random walk
   * - SCO
     - 10
     - Up to 9 per symbol from a 1.3 LSB ramp difference
   * - Slips
     - 1 symbol
     - Same direction and count, at most one symbol from the reference

Cases with many symbols also check the mean of the last quarter of the packet against the
applied offsets, within 20 units (24 Hz) for the CFO and 25 units (1.5 ppm) for the SCO. The
reference itself jitters by 25 to 38 units per symbol in these cases. Every case checks the
latency, the tags of each correction, the record slip count, that the NCO output equals the
frequency figure and that all slots are free at the end. The flush cases flush the tag
around a symbol and then run the whole packet again on the next tag. They check that the
flushed symbol gives no correction, that no slot stays held, that the NCO output returns to 0
and that the new packet matches the reference from its first symbol. The ``*_flush_announce``,
``*_flush_pop`` and ``*_flush_started`` cases place the flush 0, 1 and 2 cycles after the FD
buffer announces the symbol, so that it meets the push into the queue, the pop into a job and
the first pilot read. The ``*_other_flush`` cases first run a short packet and end it
without a flush. A full packet follows, and another tag is flushed in a cycle in which the
tracker starts on that packet. In the ``*_t1_other_flush`` cases the full packet uses the same tag and the
flush meets its T1. The short packet's pilots and pilot channels are turned by a quarter turn
there, which leaves the outputs unchanged, so a tracker that kept the short packet's channels
is off by 16,384 on the first header symbol. In the ``*_legacy_other_flush``,
``*_mimo_other_flush`` and ``*_start_other_flush`` cases the full packet uses the next tag,
the short packet's tag is flushed, and the flush meets the last beat of the legacy or MIMO
pilot set or the start of header symbol 0. A lost set stalls the tracker, and a loop undone
at its start gives an NCO output that differs from the frequency figure.

The bench also writes every correction, record figure and slip request to ``trace.txt`` in
the case's folder, so that two versions of the design can be compared case by case. The
folded datapath gives the same trace as the one with a multiplier per product in all twelve
cases.

.. list-table:: Results
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - ``large_4ss_phase``
     - 4 chains, 4 streams, 80 symbols, 1.5 kHz, 20 ppm, 0.3 rad offset, no noise
   * - ``large_4ss_noise``
     - 4 streams, 120 symbols, -0.8 kHz, -25 ppm, 20 dB
   * - ``large_2ss_sgi``
     - 2 streams, short guard, 100 symbols, 2.5 kHz, 10 ppm, 30 dB
   * - ``large_1ss_cfo``
     - 1 stream, 300 symbols, 5 kHz, convergence of the frequency
   * - ``large_4ss_sco_plus40``, ``large_3ss_sco_minus40``
     - 480 symbols at +40 and -40 ppm, two inserts and two drops
   * - ``small_1ss``, ``small_2ss_sgi``
     - 2 chains, 1 and 2 streams, 100 and 120 symbols
   * - ``small_2ss_sco_plus40``, ``small_1ss_sco_minus40``
     - 2 chains, 480 symbols at +40 and -40 ppm
   * - ``large_4ss_flush_reads``, ``small_2ss_flush_measure``
     - Flush 5 cycles after data symbol 4 lands, and 30 cycles after data symbol 7 lands
   * - ``large_4ss_flush_announce``, ``small_2ss_flush_announce``
     - Flush in the cycle in which data symbol 4 (7) is announced
   * - ``large_4ss_flush_pop``, ``small_2ss_flush_pop``
     - Flush one cycle after data symbol 4 (7) is announced, when the tracker would pop it
   * - ``large_1ss_flush_started``, ``small_1ss_flush_started``
     - Flush two cycles after data symbol 5 (3) is announced, with its job started
   * - ``large_4ss_t1_other_flush``, ``small_2ss_t1_other_flush``
     - A packet of 2 header and 4 data symbols on tag 2, then one of 40 data symbols on the
       same tag, with tag 3 flushed in the cycle of its T1
   * - ``large_4ss_legacy_other_flush``, ``small_2ss_legacy_other_flush``
     - The same two packets on tags 2 and 3, with tag 2 flushed as the last legacy pilot beat
       of tag 3 is taken
   * - ``large_3ss_mimo_other_flush``, ``small_2ss_mimo_other_flush``
     - As above, with the flush on the last MIMO pilot beat
   * - ``large_4ss_start_other_flush``, ``small_2ss_start_other_flush``
     - As above, with the flush in the cycle in which header symbol 0 of tag 3 starts
   * - ``large_4ss_hold``
     - 60 symbols with ``figure_hold`` high over symbols 30 to 35: no figures come out and the
       outputs keep those of symbol 29, later figures match the reference
   * - ``large_1ss_fine``, ``small_2ss_fine``
     - Header symbol 0 turned by a fine correction of 3,000 and -2,500 units, which the
       tracker must predict. Without the prediction the frequency after header symbol 0 is 411
       and -356 where the reference gives 35 and -44, and both cases fail
