dvr_sync
========

``dvr_sync`` turns a detection into a symbol boundary and a carrier estimate. It takes the
coarse boundary and the coarse CFO correlation from ``dvr_agc_det``, sets the NCO frequency
from the correlation's angle, searches a 1-bit matched filter on the derotated sets for the
start of the long training, and corrects the frequency from the T2 against T1 correlation at
the boundary it found. One ``dvr_cordic`` in vectoring mode serves both angles. The unit
works on one set per 3 cycles (6 in narrow mode), and every search runs on values as they
arrive, with no pass over stored data.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Description
   * - ``cfg``
     - in
     - Live configuration. The unit uses ``enable``, ``chain_mask``, ``acq_window`` and
       ``fine_fraction``
   * - ``rot_in``
     - in
     - ``dvr_sample_if.dst``, derotated sets from the front end
   * - ``det_valid``, ``det_index``
     - in
     - Detection from ``dvr_agc_det``, starts an acquisition
   * - ``coarse_valid``, ``coarse_index``, ``coarse_corr_re``, ``coarse_corr_im``
     - in
     - Coarse boundary and correlation from ``dvr_agc_det``
   * - ``acq_abort``
     - in
     - Stops the acquisition without a timeout, when packet control closes the packet
   * - ``nco_freq``
     - out
     - NCO frequency, signed ``FREQ_W`` bits in units of fs / 2^24
   * - ``nco_update``, ``fine_valid``
     - out
     - ``nco_freq`` changed, and the change was the fine correction
   * - ``nco_fine``, ``nco_jump``
     - out
     - With ``fine_valid``: the fine correction in units of fs / 2^24, and the NCO phase jump
       that goes with it in units of 2^-24 of a turn
   * - ``boundary_valid``, ``boundary_index``
     - out
     - Symbol boundary strobe and the index of the first set of the T1 window
   * - ``acq_timeout``
     - out
     - No boundary was found within ``ACQ.WINDOW`` x 16 sets of the detection

Indices count derotated sets from 0 while ``CTRL.ENABLE`` is set, like the raw set count of
``dvr_agc_det``. The front end must give one derotated set for every raw set during
acquisition (it slips samples only later), so both counts name the same sets.

Coarse frequency
----------------

The coarse correlation is shifted right until its larger part fits in 14 bits, and the CORDIC
(16 iterations, 22 cycles) returns its angle a in units of 2^-16 of a turn. The angle of the
delay-16 correlation is 2 pi x 16 x CFO, so ``nco_freq`` is set to 16 a, which is the CFO in
units of fs / 2^24 (range +-625 kHz in normal mode). The coarse estimate replaces the previous
NCO frequency, because it is measured on raw sets. It reaches the front end about 25 cycles
after the coarse boundary, which is some 20 sets after the end of the short training.

Every detection sets ``nco_freq`` to 0, and the tracker's part of the NCO frequency is cleared
at the same time, so that a packet never sees the previous packet's frequency. The NCO phase is
reset by the same pulse. From the first set after the detection until the coarse estimate,
every set also sends the detector's running coarse sum (``early_corr_re``, ``early_corr_im``)
through the CORDIC, and its angle sets ``nco_freq`` as an early estimate.
The running sum is the one the coarse estimate will take at the falling edge, so the last
early estimate differs from the coarse one only by the products of its last few sets, and the
sets of T1 that the coarse update can miss are turned at nearly the right frequency. Early
estimates come without ``nco_update``, so no record carries one. The CORDIC takes an input at
most every other cycle, and a coarse correlation that arrives right after an early input waits
one cycle.

The phase of the derotated sets follows from these events, and the search and the legacy
estimate depend on it, because the 1-bit filter is sensitive to the constant phase of the
sets. With d the detection set (``det_index``) and n_f the falling edge (``coarse_index`` +
15), all in raw sets, set k is derotated with the phase P_k, where P is 0 at the reset set and
P_{k+1} = P_k + f_k. The frequency f_k that steps set k is 0 up to the first early estimate,
then the early estimate of set k (the angle of the coarse sum up to the product of the set
given below, held sum included, over 2 pi x 16), and from the coarse update on the coarse
estimate:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Event
     - Normal mode
     - Narrow mode
   * - Set with phase 0
     - d + 5
     - d + 3
   * - First set stepped by an early estimate
     - d + 14
     - d + 8
   * - Last product in the early sum that steps set k
     - k - 29
     - k - 23
   * - First set stepped by the coarse estimate
     - n_f + 13
     - n_f + 7

The offsets come from the pipeline between the detector's correlator and the front end. The
correlator's output trails the set entering the front end by 5 sets (3 in narrow mode), and an
early sum reaches ``nco_freq`` 8 sets (4 in narrow mode) after the set that took it. We read
them set by set from the bench's front-end stand-in in ``small_tx4_30`` and ``narrow30``. The
reference model turns its floating-point capture by the same phase, with its early sums
formed by the coarse rule of the ``dvr_agc_det`` page at each set, so the model and the unit
search sets of the same constant phase, up to the rounding of the CORDIC and the NCO table.

Fine timing
-----------

The matched filter takes the signs of the real and imaginary parts of the last 64 derotated
sets of each chain and correlates them with the signs of the long-training body (the
generated package ``dvr_sync_ltf_pkg``, from ``rtl/gen_sync_ltf.py``, where three exactly zero
parts are masked). Each correlation is a count of sign disagreements, its magnitude is
approximated as max(8 M, 7 M + 4 m) of its larger and smaller parts M and m, and the chains'
magnitudes are summed. A clean match gives 1,024 per chain and noise about 80.

The search runs over the positions around the expected end of T1, which is the expected start
of T2, 96 sets after the coarse boundary. Positions from 28 before to 35 after it are taken in
order. For each of the 49 windows of 16 positions, starting 28 before to 20 after, the unit
forms the window's energy (the moving sum of squared outputs), its peak, and the earliest
position whose output reaches ``ACQ.FINE_FRACTION`` / 16 of that peak and lies at most 4
positions ahead of the peak (the earlier position wins a tie for the peak). The window with
the largest energy wins (the first one on a tie), and its earliest position is the first path
of T2. The limit of 4 keeps noise out of the first path at 3 dB, where an output 9 positions
ahead of the peak was seen to pass half of it, while the paths of 50 ns multipath lie within
a few positions of the strongest.

The same window also gives the last path. The unit adds every two neighbouring outputs, and
the last path is the later start of a pair, at most 6 positions after the first path, whose
sum reaches half of the largest sum in the window. A pair that starts 5 or 6 positions after
the first path counts only if one of its two outputs reaches 9/16 of the peak, or if every pair
from 4 positions after the first path up to it reaches half of the largest sum as well. A
single output at most 5 positions after the first path that reaches half of the window peak
counts as well. The boundary is placed a body (64 sets) ahead of the latest of three points,
2 sets before the first path, 4 sets before the last pair and 5 sets before that single output.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Transmit antennas
     - First path
     - Last path
     - Boundary
   * - 1
     - 0
     - 0 to 2
     - -2
   * - 2
     - -4
     - 0 to 2
     - -3 to -2
   * - 4
     - -6
     - 0
     - -4

The table gives typical positions against the true start of T2 and T1. Packets from several
antennas carry the legacy fields with cyclic shifts of 0, -4, -2 and -6 samples, so the first
path is the earliest copy, and a boundary taken from it alone falls 6 to 8 sets ahead of T1,
which is outside the guard. A rule on single outputs does not suit the 1-bit filter,
because its sidelobes at 10 dB reach half the peak 3 to 4 positions after a single path and
put some one-antenna windows late. The hard limiter also splits the peak of a copy over two
positions. A pair sum collects a split peak, while a lone sidelobe usually stays under half of
the largest sum. The span of 6 reaches from the -6 copy to the unshifted one.

The extra test on the pairs 5 and 6 positions after the first path keeps the window off the
sidelobes of a strong first path. Take a channel with two strong paths 2 samples apart, such as
taps of 0.58 and 0.49 at delays 0 and 2 on one chain. Its peak is not split, the outputs 4
positions after the first path fall to about 0.2 of the peak, and 6 to 9 positions after it
the hard limiter gives outputs of 0.34 to 0.49 of the peak, whose pairs reach half of the
largest pair in about one window in ten. A bare pair rule then takes the pair 6 positions after
the first path as the last path, the T1 window starts 2 sets after the first and strongest
path, and every window takes inter-symbol interference (MCS 5 to 7 payloads fail at 38.6 dB).
The copies of several antennas behave differently. With two antennas the unshifted copy lies
4 positions after the first path, and with four antennas the -2 copy does, so the pairs from
there on usually stay above half of the largest pair. Where they do not, the late copy mostly
holds an output above 9/16 of the peak.

We measured the rule with the model's acquisition on 2,000 packets per build of such a channel
(MCS 5 to 7 at 38.6 dB, CFO up to 150 kHz, SCO up to 20 ppm). The bare pair rule started 146
windows with four chains and 241 with two 2 sets after the first path. The present rule starts
every window 1 or 2 sets before the first path, also on 1,000 packets per build at 30 and at
20 dB. A test at half of the peak instead of 9/16 left 3 windows late at 20 dB. On the legacy
study below, run with 100 packets per point (3,600 windows), the rule moved 34 windows 1 to 4
sets earlier and none later, and 42 windows lay more than 6 sets ahead of T1, against 36 with
the bare pair rule. The same study with the model's acquisition at CFO up to 150 kHz (75 kHz in
narrow mode) moved 35 windows earlier, among them the only window that the bare rule placed
after T1, and left 58 windows more than 6 sets ahead of T1, against 43.

The reference model runs this rule on the same 1-bit filter, with the same magnitude
approximation and energy bound, on its floating-point samples after its own coarse
correction. An output reaches a fraction when 16 times the output is at least the fraction
times the peak, in integers on both sides. The hard limiter is sensitive to the phase of the
samples, so the model's windows follow the design's only as far as the coarse estimates
agree. A few hundred hertz turn the samples at T2 by a few degrees, which flips the signs of
a few percent of the parts and moves a first path that sits near the fraction by a sample.
The model therefore sums the same delay-16 products as the detector, from the settled gain to
the set before the falling edge, and finds the falling edge at half the correlation average
of the detection set, not at half the plateau's mean. In the narrow-mode MCS 5 packet of the
top-level ``mcs`` case with two chains the two references put the edge 2 sets apart, which
moved the model's coarse estimate by 250 Hz, its window by a sample and its SCO from 107 to
142.

The constant phase matters in the same way, which is why the model follows the NCO phase
given under Coarse frequency. While the model started its phase at the first sample of the
capture, the searched sets of packet 2 of ``small_tx4_30`` were 0.017 of a turn from the
unit's, and the model's rule put that packet's boundary 6 sets ahead of T1 at 2 of 32 phases
(steps of 1/128 of a turn), one of them the model's own, and 4 ahead at every other phase,
the front end's included. With the front end's phase the model gives 4 ahead, as the unit
does.

With four transmit antennas and the 8-sample short guard, the backoff of 4 from the last path
leaves 4 samples of guard for the channel. We tried a backoff of 3 when the last pair lies the
full span of 6 after the first path. It places most four-antenna windows 3 ahead of T1, but
with two antennas the tail of a 50 ns channel puts the last pair at 1 or 2 after the unshifted
copy, right at the span limit. A one-position change of the last path then moves the window
by 2, and the design and the model (the NumPy rule of the bench) parted by 2 in ``tx2_10``,
``tx2_30``, ``tx4_10``, ``small_tx2_10`` and ``small_bf4_10``. Every rule that backs off less
for a wider spread has such a step, so the backoff stays at 4.

The single output catches a later copy that the pair rule misses because the first copy's
peak is split. In narrow mode a copy can fall between two positions, depending on which of
every two input samples the half-band decimator keeps. In the 2-stream, short-guard, MCS 7
packet of 4,095 bytes in ``latency_full`` (small build), played so that the decimator keeps
the second sample, the -4 copy gave 783 and 833 at two neighbouring positions, a pair of
1,616, and the unshifted copy 4 positions later gave 456 and 219, a pair of 675 (0.42 of the
largest). Without the single output no last pair was found, the boundary fell 2 sets before
the first path, about 6.5 samples ahead of T1, and every data window took 2 more samples of
the 8-sample guard, where the decimator's response at the half-sample phase still carries the
previous symbol. The model failed the packet as well. The output of 456 reaches half of the
peak, and the boundary moves 2 sets later. With a span and a backoff of 5 the single output
never puts the boundary after the first path, so the sidelobes 3 to 5 positions after a
single path cannot make a window late. A pair fraction of 6/16 also found that copy, but in a
NumPy run of 10 packets per point it put 2 of 120 one-antenna windows after T1. On 20 packets
per point from one, two and four antennas at 10 and 30 dB with two and four chains, in normal
mode and on both narrow-mode phases (720 windows, the NumPy rule at the true end of the short
training without offset), the single output moved 2 narrow-mode windows from 6 to 5 sets
ahead of T1 and left the others where they were, none after T1.

Searching T2 instead of T1 means every searched set was derotated with the coarse frequency
already. The last output of the search arrives about 194 sets after the coarse boundary,
during the header.

Both ends of the search matter. A detection late in the short training finds the falling
edge on the refilled correlator, which puts the coarse boundary up to about 25 sets late.
When T2 lies near the start of the search, only the few windows that begin there hold it, and
many windows of header outputs alone compete with them, so at 3 dB one of those can have more
energy. A falling edge hidden by the refill (see the ``dvr_agc_det`` page) puts the coarse
boundary up to about 31 sets early instead, and the end of the search must reach that far. The
search therefore starts 28 positions ahead of the expected T2 and ends 35 after it, 64
positions in all. T1 enters it only when the coarse boundary is 36 or more sets early. By the
end of such a search the fine sum of a boundary near its start has left the 64-set history,
so the sum is read whenever a window becomes the best one (see Fine frequency).

For example, packet 1 of ``one_late130_3`` (one chain, detected 143 sets into the short
training) has its coarse boundary 18 sets late. When the search started 20 positions ahead of
the expected T2, T2 sat 2 positions into it, and the model's rule on the sets the front end
gives put the boundary 34 sets late at 4 of 32 constant phases, the front end's among them.
From 28 ahead it puts the boundary 2 sets ahead of T1 at all 32. We also ran the NumPy rule
by hand on 300 one-chain packets at 3 dB in 50 ns multipath, with the coarse boundary moved
from 32 sets early to 28 late in steps of 4. The present search placed 246 windows 0 to 6
sets ahead of T1 at 20 sets late, 243 at 24 and 226 at 28, where the search from 20 ahead
placed 226, none and none. From 32 early to 8 late the two placed the same number within one
(252 to 260).

The result is only taken when T2 is present, which the unit judges from the energy of the
filter outputs over 8 consecutive positions, the largest such energy anywhere in the search.
A packet sent from several antennas carries its legacy fields with cyclic shifts of 0, -4,
-2 and -6 samples, so the filter sees up to four copies of T2 within 6 positions, and the
hard limiter splits the peak between them. A copy then gives about a third of the single
antenna peak, while the 8-position energy collects all of them. The energy bound is given
as the rms over the 8 positions, summed over the enabled chains:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Chains
     - Bound
     - Noise alone passes
   * - 1
     - 195
     - 3.3% of searches
   * - 2
     - 364
     - 0.08%
   * - 3
     - 507
     - 0.13%
   * - 4
     - 644
     - 0.05%

When T2 is judged absent, and when no coarse boundary arrives, ``acq_timeout`` is pulsed at
the set ``det_index`` + ``ACQ.WINDOW`` x 16 of the derotated stream, and any later search
result for that detection is ignored. The unit compares each set it takes with that deadline
as at or past it, because ``det_valid`` arrives a few sets after ``det_index``. A window of 0
therefore times out at the first set after ``det_valid``, 3 sets after ``det_index`` in the
bench, and the packet closes with cause 1 at once. No detection can be pending in the detector
then, because its own gain change at the detection restarts the correlator, which gives no
ready set for about 40 sets.

Fine frequency
--------------

For every set m the unit keeps the moving sum over 64 sets of
sum over enabled chains of r(m) conj(r(m - 64)), and stores it for 64 sets. For a boundary t
the sum ending at t + 127 (T2 against T1, 2 sets shifted into the guard) gives the fine
correction. The unit reads that sum whenever a window becomes the best one in the search, with
t the window's boundary, and holds it, because a boundary near the start of the search would
have left the history by the time the search ends. The checker asserts that every such read
finds its sum still stored. The angle a of the held sum gives the fine correction 4 a, which
is added to ``nco_freq``. Its range is +-156 kHz in normal mode.

In the top-level tests the coarse frequency reaches the front end within about 3 sets of the
T1 start, before or after it, so the first sets of T1 can still be turned at the last early
estimate. A product whose older set came before the coarse frequency took effect would mix the
two frequencies into the sum, so the unit leaves out every product until 64 sets after the
coarse update (plus the 3 sets by which the NCO runs ahead of the unit's count). The sum then
has a few products fewer than 64, all at one frequency. The T1 window of the legacy estimate
still holds those first sets. The model leaves out the products whose T1 set comes before the
first set stepped by the coarse estimate, and its legacy estimate takes the sets as the NCO
turned them.

The fine correction is not applied as soon as its angle is known, which is in the middle of
header symbol 0, because a frequency change inside a window spreads energy across the
subcarriers. The unit holds it until the guard of header symbol 1, 216 sets after the T1
start. T1, T2 and header symbol 0 therefore all run at the coarse frequency, apart from the
first sets of T1 that an early coarse update can leave at the last early estimate. With the fine
correction the NCO phase also jumps by the correction times the sets since the middle of T1
and T2 (sample 64 from the T1 start), which is where the legacy estimate takes its phase. From
header symbol 1 on the sets then carry the phase they would have had if coarse and fine had run
from the legacy estimate on. The reference model derotates T1 and T2 with the NCO phase of the
Coarse frequency section, which holds the coarse estimate alone, and every later sample with
the fine estimate as well, the fine part's phase counted from sample 64 of T1. Header symbol
0 still lies 112 samples after the legacy estimate at the coarse frequency,
so its phase is off by 112 times the fine correction, and the tracker predicts that phase from
``nco_fine``. For example, a coarse estimate 3 kHz off in normal mode (a fine correction of 2,517)
turns header symbol 0 by 0.017 of a turn, for which the tracker would otherwise move its
frequency by 375 Hz.

Multipliers
-----------

The delay-64 products of the fine frequency use one product set (four 12 x 12 products) per
two chains. A set stays in its input register and in the delay line's output register for 3
cycles, so chain 2m is multiplied in stage 2 and chain 2m + 1 in stage 3, where it is added to
the first members' sum. The moving sum is updated in stage 4 as before, so the stored sums and
their timing do not change. The checker asserts that the two member stages never hold a set at
the same time and that the set's samples are unchanged in the second one.

The table gives every product of the large build (4 chains) with its share of busy cycles at
one set every 3 cycles. The CORDIC uses shifts and adds, and the span bounds are constants.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Product
     - Width
     - Count before
     - Count now
     - Busy now
   * - Delay-64 products, r(m) conj(r(m - 64))
     - 12 x 12
     - 16 (4 per chain)
     - 8 (4 per two chains)
     - 2/3
   * - Square of the matched-filter output, for the window and span energies
     - 14 x 14
     - 1
     - 1
     - 1/3
   * - Window peak times ``ACQ.FINE_FRACTION``
     - 18 x 4
     - 1
     - 1
     - 1/3

The two products that occur once per set are one per unit and stay under half of the cycles,
because the unit has no other product of their kind to share them with.

Memories
--------

The delay line and the history of fine sums are ``dvr_ram_2p`` instances, and in synthesis
both are built from 2P 64x32 macros (see Common blocks, RAM wrappers). The line of products
for the moving sum is a shift register in flops.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Store
     - Size
     - Large build
     - Small build
   * - Delay line (``delay_line``), 64 derotated sets, with ``OUT_REG``
     - 64 x 24 bits per chain
     - 64 x 96 bits, three macros
     - 64 x 48 bits, two macros
   * - Fine-sum history (``fine_line``)
     - 64 x 64 bits
     - two macros
     - two macros
   * - Product line
     - 64 x 54 bits
     - flops
     - flops

The product line moves in stage 4, and its last entry is the product that leaves the sum, so
it needs no address. The history has no output register. It is read only when a window
becomes the best one, at the position its boundary gives, and the word goes straight into a
64-bit holding register.

Verification
------------

The testbench ``dv/tb/sync`` runs ``dvr_agc_det`` and ``dvr_sync`` together on model bursts of
packets in 50 ns multipath. The waves go through the library's ``dvr_wave`` and
``dvr_xcvr_model``, and a front-end stand-in derotates each set as the receiver does.
``nco_freq`` and ``nco_jump`` reach its NCO through one register, every detection clears the
NCO phase, the phase is rounded to the front end's table of 1/1024 of a turn with its sine
amplitude and product rounding, and each derotated set reaches the unit 7 cycles after its raw
set, which is the front end's ``rot_out`` latency less its ``raw_out`` latency. An earlier
stand-in turned each set with the NCO state 10 sets after the raw set and never cleared the
phase, so every frequency change reached the unit 10 sets early, and the 1-bit filter saw other
phases than the receiver gives it. Run by hand beside ``dvr_fe`` on the same transceiver output
(normal mode, DC estimates held) in ``small_stray_end`` and ``small_tx4_30``, the stand-in gave
every set bit for bit as the front end, with the same timing against the raw sets. In narrow
mode the wave is the capture after the model's decimator (the front end's half-band filter in
floating point, phase 0), played at one set per 6 cycles. ``gen.py`` gives the true T1 start,
the model's matched-filter rule (the NumPy rule below) on the ideally derotated capture, and
the acquisition of the model receiver on the same capture, with the phase of the Coarse
frequency section.
The tolerances are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Tolerance
   * - Boundary
     - 6 sets early to 0 late against the true T1 start (the guard is 16), and within 1 of
       the model's own acquisition, which searches at its coarse estimate (the NumPy rule on
       the ideally derotated capture where the model finds no boundary), or within 1 of a
       candidate that a tie of the model's path tests allows
   * - Timeout
     - exactly at ``det_index`` + ``ACQ.WINDOW`` x 16, and for a window of 0 at most 8 sets
       after ``det_index``
   * - Coarse CFO
     - 12 kHz at 10 dB and 4 kHz at 30 dB with four chains, times sqrt(4 / chains)
   * - Fine CFO at 30 dB
     - 0.5 kHz from the model's estimate, times sqrt(4 / chains)
   * - Fine CFO at 10 dB
     - 4 kHz from the applied offset, times sqrt(4 / chains)
   * - NCO frequency after a detection
     - exactly 0 in the cycle after every detection
   * - Early estimate in force at the coarse update
     - twice the coarse tolerance from the applied offset, where the boundary is checked
       against the NumPy rule

In the ``late`` cases a packet detected up to 148 sets into the short training must decode,
and a later one may instead close with a timeout, after which the next packet must be
detected. One chain at 3 dB is the exception: there the matched filter's energy can stay
below its bound at any detection time, so a timeout is accepted for every packet. The boundary is held to the window above but not to the NumPy rule, which at 3 dB
moves between neighbouring paths. The coarse CFO must be within 52 kHz, a third of the fine
range, and the fine CFO within 4 kHz at 20 dB and 9 kHz at 3 dB, both times
sqrt(4 / chains).

In the ``stray`` cases every detection of a stray burst must time out, and every packet that
the model receiver decodes must be acquired with the 3 dB tolerances above. A packet that the
model loses as well may be missed or time out, and so may a packet whose 8-position rms in the
model lies within 10% of the energy bound. At 3 dB the design's coarse estimate lies up to 52
kHz from the model's, which moves that rms by several percent (seed 10 with two chains reads
348 without offset and 365 at -25 kHz, against a bound of 364). A seed whose burst gives the
model no detection is left out (seed 18 with four chains, 7 and 16 with two). With two chains
seeds 10 (1.038 of the bound), 12 (1.034), 19 (1.070) and 24 (1.020) may go either way, and
with four chains none. The runs acquire 22 of 23 packets with four chains and 21 of 22 with
two, against 22 and 20 for the model. Seed 10 with two chains, which once timed out with its
energy under the bound, is acquired since the stand-in turns the sets as the front end does.
The stray burst's timeout and the in-progress take worked on every seed, and every loss comes
from the 3 dB statistics of the packet itself, so it would happen without the stray burst as
well. The ``small_stray_end`` case runs seed 2 alone with a stricter rule, under which a packet
counts as lost only when the model does not acquire it, so the packet must be acquired although
the model fails its payload CRC.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Chains
     - Seed
     - Loss
   * - 4
     - 7
     - No plateau qualifies in the packet's short training (its correlation stays at 0.42 to
       0.50), model and design
   * - 2
     - 2
     - The plateau in progress ends just before the timeout, and the next one qualifies on
       the last set of the short training, which hides the falling edge (see the
       ``dvr_agc_det`` page). The model acquires the packet but fails its payload CRC. The
       design acquires it with its boundary on the true T1 start, in the sequence and alone.
       On the model's capture at the design's coarse estimate and search start, the model's
       rule gives that boundary at 2 of 32 constant phases, the front end's among them, and 1
       set later at 29. The design put it 1 set late while the stand-in turned the sets at
       other phases.
   * - 2
     - 9
     - No plateau qualifies in the packet's short training, model and design

Before the first path was limited to 4 positions ahead of the peak, the design also lost seed
12 with four chains and seed 14 with two (boundaries 11 and 8 sets early), and the model lost
seed 23 with two chains (its window 13 samples early).

The energy bound replaced a bound of 300 per chain on the window peak. In 6,000 NumPy trials of
the rule on noise per chain count, the energy bounds were passed in 2.8%, 0.12%, 0.12% and
0.10% of searches with one to four chains, where the old peak bound passed 13% with one chain
and 0.27% with two. The table's figures come from 6,000 further trials on the 64 positions of
the present search, and the same draws over the 56 positions of the earlier search pass 3.0%
with one chain and as often as the table with more. On 60 packets per point in 50 ns multipath,
from one, two and four transmit antennas and beamformed, at 10 and 30 dB, every packet passes
the energy bound with two and four chains (the weakest 1.0 and 2.4 dB above it), while the peak
bound missed up to 10 of 60 packets from four antennas. A noise pass only matters after a false
trigger, which then closes with a header failure instead of a timeout, about 15 us later.

The coarse tolerance only has to keep the residual well inside the fine range. On 60 packets
at 10 dB with four chains the model's coarse-plus-fine error has a spread of 1.0 kHz and
reaches 2.5 kHz, and the 10 dB fine tolerance is about four times that spread.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Content
   * - ``mp10``, ``mp30``
     - Four packets at 10 and 30 dB with +120 and -180 kHz
   * - ``mp10_zero``
     - Four packets at 10 dB without offset
   * - ``narrow10``, ``narrow30``
     - Three narrow-mode packets at 10 and 30 dB
   * - ``noltf``
     - A packet with its long training cut out: one detection, no boundary, a timeout
   * - ``tx2_*``, ``tx4_*``, ``bf4_10``
     - Six packets from two or four transmit antennas (``bf4`` beamformed, one stream) at 10
       or 30 dB
   * - ``late<q>_<snr>``
     - Four packets at 20 or 3 dB with +60 kHz whose short training is cut at the front, so
       that the plateau qualifies q = 120, 130, 140 or 150 sets into the full short training
   * - ``twopath``
     - Six one-stream MCS 5 to 7 packets of 100 to 400 bytes at 38.6 dB over the two-path
       channel of Fine timing (``TWO_PATH_TAPS`` in ``gen.py``, chains 0 and 1 with two
       chains), each with its own CFO within +-150 kHz and SCO
       within +-20 ppm. Without the test on late pairs the windows of packets 1, 4 and 5 (and
       2, 4 and 5 with two chains) start 2 sets after the first path
   * - ``window0``, ``window1``
     - ``ACQ.WINDOW`` 0 and 1: a short training alone and 2 us later a whole packet, twice.
       Every detection must time out, and the next short training must be detected
   * - ``small_*``
     - ``mp10``, ``narrow30``, ``noltf``, ``tx2_10``, ``tx4_10``, ``tx4_30``, ``bf4_10``,
       ``twopath``, ``window0`` and ``window1`` with two chains
   * - ``one_late*``
     - the ``late`` cases with one chain
   * - ``stray``, ``small_stray``
     - The model's ``stray_trigger`` case at 3 dB on seeds 1 to 24, one after the other, with
       four and two chains
   * - ``small_stray_end``
     - Seed 2 of ``small_stray`` alone, whose plateau qualifies on the last set of the short
       training, held to acquisition whenever the model acquires

In the sync cases of ``make test``, 112 of the 133 one-antenna boundaries were 2 sets ahead of
the true T1 start, 17 were 1 ahead and 4 at 3 dB were on the start. With two transmit
antennas they were 2 or 3 ahead, and with four antennas or beamformed 4 ahead with four chains
(1 of 18 was 3 ahead) and 3 to 6 ahead with two chains. Of the 79 boundaries at 10 and 30 dB,
all but packet 2 of ``small_tx4_30`` matched the NumPy rule within 1, and the fine estimate at
30 dB was within 91 units (0.11 kHz) of the model's. Since the model turns its sets by the
front end's NCO phase and takes the single-output rule, every ``sync`` case passes, packet 2
of ``small_tx4_30`` included (4 sets ahead of T1 in both). On 40 packets per point from one, two and
four antennas and beamformed, at 10 and 30 dB with two and four chains, the NumPy rule placed
637 of 640 windows 1 to 6 sets ahead of T1. The other three were 7 and 8 ahead, from four
antennas with two chains, where no pair after the -6 copy reached half of the largest sum.

