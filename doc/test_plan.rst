Test plan
=========

Every test is a self-checking testbench in ``dv/tb/<test>/``, run by ``make test`` with
assertions on, from random initial state and on fixed seeds. Expected values come from the
reference model in ``model/`` or from an independent implementation in the test's
``gen.py``, never from the design. Top-level tests drive ``dvr_rx`` through the shared
testbench models: the transceiver model (gain, settling, clipping and 12-bit quantization as
given on the Air interface page), the APB driver and the AXI4-Stream host with random
backpressure. Unless a test says otherwise, every top-level case runs in both builds.

The State column says whether the testbench exists in ``dv/tb``. A top-level case that exists
but fails on the design says so, with the reason.

Checks in every top-level test
------------------------------

The stream scoreboard compares the output with the model's ``expect.txt`` and checks these
rules on every packet, against the model's record or, where the model's fine boundary sits on
a tie (see Boundary ties below), against the one candidate record whose SCO lies nearest the
design's:

- exactly one record per expected packet, in detection order, with consecutive sequence
  numbers and the 0xA mark,
- framing: payload beats with ``tuser`` 0 and contiguous ``tkeep``, then eight record words
  with ``tuser`` 1 and ``tlast`` on word 7 only, and no change on a stalled beat,
- payload bytes equal to the expected bytes, and no payload for causes 1 to 3. After causes
  4 to 8 any whole-word prefix up to the model's bytes is accepted, and after cause 5 the
  record may carry more whole words, up to the reach that the Interface page gives for a
  signal-loss record, of which only the model's bytes are compared. Where the model's
  payload CRC fails with cause 0, the design's must fail too and its record is held to the
  tolerances below, but the payload bytes are not compared, because the wrong bytes follow
  the window and the rules let the two place it a sample apart at low SNR. Wherever the
  model's CRC passes, the payload must be bit-exact,
- cause, CRC flags and the whole of word 2 as the model decoded it, for every cause (0 before
  the header), and BYTES equal to the payload bytes sent,
- DATA_SYMS equal to N_SYM for cause 0, 0 for causes 1 to 3 and within 1 of the model for
  causes 4 to 8,
- RSSI within 2 dB, SINR within 0.5 dB (2 units) on well-conditioned channels, CFO within
  2 kHz (for an acquisition-timeout record, which carries the coarse estimate alone, within
  2.7 kHz with four chains and 4.9 kHz with two, as derived below), SCO within 2 ppm (for
  the 3 dB packets of ``stray`` within 21 ppm with four chains and 33 ppm with two, as
  derived below) and SLIPS within 1 of the model,
- GAIN within 2 of the gain that puts the model's strongest chain at ``AGC.TARGET``, within 1
  of the same rule applied to the record's own RSSI, and seen on ``rf_gain`` between the
  detection and the record,
- DET_TIME within 48 cycles before and 960 cycles after the STF start,
- a packet flagged truncated only where the test expects it, with the byte count that the
  buffer rule gives,
- counters and ``IRQ_STATUS`` read at the end agree with the records seen, with no packet in
  flight and an empty output buffer, and ``CNT_LOST_DET`` equals the detections that the
  case's buffer rule loses (none unless the row says so),
- the cycle watchdog of the testbench never fires.

The coarse estimate of a timeout record follows the rule of the ``dvr_agc_det`` page in the
model and in the design: the angle of the delay-16 products summed from the settled gain
after the detection (set ``det_index`` + 38) to the falling edge (set n_f - 16). We drew 300
short trainings at 8 dB in 50 ns multipath per chain count, sent from as many antennas as
there are chains, as the weak packets of ``order`` and ``false_trigger_drain`` are, and
found each one's detection and falling edge with the model's rules. The span then holds 69
products on average (58 to 88) and the estimate has a standard deviation of 3.7 kHz with four
chains and 6.8 kHz with two. Once the model restarts and starts its sum where the design
does, the two sums differ only by the products at the two ends, where the detection and the
falling edge can each fall a set or two apart, up to 4 products in all. Their difference
therefore has a standard deviation of about sqrt(4 / 69) = 0.24 of the estimate's, and 3 of
those give the tolerance: 0.72 x 3.7 = 2.7 kHz with four chains and 0.72 x 6.8 = 4.9 kHz with
two. Both also add the 128 products from before the gain change, weighted by
10^(-s / 10) for a gain step of s dB. The weak packets' gain rises by 30 to 41 dB at the
detection, so that part carries a thousandth of the weight or less. The 2 kHz tolerance stays
in force where it is larger.

At 3 dB the record SCO of a short packet says little about the clock, and the design and the
model can part for reasons both are allowed. We drew 150 packets as in ``stray`` (one stream,
MCS 0, 100 bytes, 3 dB on every chain, 50 ns multipath, no clock offset) per chain count, and
80 more that were taken late in their short training behind a stray burst, and ran the model
on each. Against the true offset of 0 the record SCO has a standard deviation of 50 ppm (59
for the late takes) with two chains and 33 ppm (36) with four, because every symbol's drift
error of about 0.2 samples moves the rate by tens of ppm. The design sees the same noise, so
the two agree closely when they take the same windows. At 3 dB the ``dvr_sync`` page holds
the design's boundary to a window around the true T1 start and not to the model's boundary,
and when we moved the model's boundary by one sample on the same draws its record SCO moved
with a standard deviation of 10 to 11 ppm with two chains and 5 to 7 ppm with four, about a
fifth of the spread. With two chains 2 of the 386 moves exceeded 60 ppm, because a slip came
a symbol earlier or later. Moving the coarse estimate by 3 kHz moved the record SCO by 0.3 to 0.6 ppm
only, but at a late take a gain step of one or two dB decides whether the correlator restarts
and which products the coarse sum holds, and seed 4 of ``stray`` with two chains gives 471 or
426 depending on it. Three times the one-sample figure gives the tolerance: 3 x 7 = 21 ppm
(352 units) with four chains and 3 x 11 = 33 ppm (554 units) with two, set with ``+sco_tol``
on the two ``stray`` runs, whose packets all come at 3 dB. Every other scenario runs its
decoded packets at 30 dB or more, where the 2 ppm stays. For example, the design reports -460
for seed 5 with two chains, where the model gives -531 and, with its boundary one sample
earlier, -455.

Boundary ties
~~~~~~~~~~~~~

The fine boundary is decided by threshold tests on the outputs of the 1-bit matched filter
(see the ``dvr_sync`` page). Each output is tested against a fraction of the window peak for
the first path and the single output, each sum of two neighbours against a fraction of the
largest sum for the last path, and each output against the peak itself, because the peak
decides how far ahead of it the first path may lie. The model runs these tests on its
floating-point samples, and the design on 12-bit codes after the AGC gain, the half-band
filter and the NCO table. A few sign flips at the filter's input move an output by tens of
counts, so a test that lies that close to its threshold can go either way. The two then
place T1 a sample apart, and the record SCO of a short packet moves by 2 to 5 ppm per sample.

We measured how far the design's input precision moves the tests with ``model/tie_margin.py``.
It draws 800 packets of 100 bytes (MCS 0 to 7, one stream up to one per chain, two and four
chains, normal and narrow mode on both half-band phases, 30 to 40 dB in 50 ns multipath) and
turns each capture into the sets that the design searches: the transceiver's 12-bit codes at
the model's locked gain, the front end's integer half-band filter in narrow mode, and the
model's early and coarse frequencies rounded to the CORDIC's 2^-16 of a turn, then the NCO
with its 1/1024-turn table and its product rounding. DC removal subtracts the held estimate
rounded to an integer, which is 0 on these captures. Every test of the model's best window is
then evaluated on both sets. The change of a test's value from the model's sets to the
design's, in output counts, is:

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Test
     - sd, 2 chains
     - sd, 4 chains
     - sd, all
     - Largest
   * - Output against a fraction of the peak
     - 11.1
     - 17.3
     - 14.5
     - 104
   * - Pair against a fraction of the largest pair
     - 15.4
     - 24.0
     - 20.1
     - 143
   * - Output against the peak
     - 14.1
     - 21.7
     - 18.3
     - 125

The script's sets are close to the design's. In ``short_guard_second_large`` they give 1,250
for the output ahead of the peak, as the design does, where the model has 1,228 against a
threshold of 1,231.5.

The model takes a boundary as tied when a test lies within three standard deviations of its
threshold: 44 counts for an output against a fraction of the peak, 60 for a pair and 55 for an
output against the peak. It then reverses each test within those margins, alone and together
with each other one (at most one peak test at a time), and each boundary that the rules then
give other than its own is a candidate. For each candidate the model receives the packet again
with the boundary forced there and the fine CFO taken at it, and ``expect.txt`` carries that
record as an ``alternate`` block after the packet's own. The scoreboard picks the candidate
whose SCO lies nearest the design's (the model's own on equal distance) and holds every field
to that one record with the tolerances above. The payload stays bit-exact wherever that
record's CRC passes. A packet without a tie has one record, as before.

On the 800 draws the boundary is tied in 166 packets. The design's sets moved the boundary of
19 packets, and the candidates held the moved boundary in all 19. Reversing one test at a time
would have held 17, because in the other two packets two tests within the margins moved
together, and reversing three at a time adds no candidate on these draws. With margins of
about two standard deviations (30, 40 and 35 counts) 110 packets tie and the candidates held
18 of the 19.

Over the ``top_e2e`` cases of both builds that the bench held when the candidates were
counted, the model gives 80 of its 574 records a second candidate and 11 of those a third. Of
the 91 candidates, 80 lie one sample from the model's own boundary and the others two or
three samples. About half of the ties come from packets sent from several antennas, whose
copies of T2 put outputs and pairs near half the peak, and no candidate changes the cause or
the CRC flags of its record. A packet without a tie keeps the single record, so a fault that
moves the boundary still fails on every such packet where the move takes the SCO out of its
tolerance.

For example, the design reports an SCO of 44 for the 200-byte packet of
``short_guard_second_large``. The model gives 8 with its own boundary and 46 with the
candidate a sample earlier, and the scoreboard takes that candidate. With 50 units (3 ppm)
taken off both candidates the case fails (44 against -42 and -4), and so does ``smoke_large``
with 50 units added to the expected SCO of a packet without a tie (11 against 68). With the
candidate's CFO moved beyond the tolerance the case fails on the CFO, although the model's own
record holds that field.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 13 61 8

   * - Test
     - Unit
     - Checks
     - State
   * - common_ram
     - RAM wrappers
     - read-after-write behaviour of ``dvr_ram_1p`` and ``dvr_ram_2p`` at several widths and
       depths, with and without output register, and the read data across resets, with reads
       issued in reset and in the first cycle after it
     - exists
   * - common_fifo
     - ``dvr_fifo``
     - random push and pop with stalls and flushes against a scoreboard queue, flop and RAM
       versions at several depths
     - exists
   * - common_cmult
     - ``dvr_cmult``
     - products against exact NumPy products at several widths and shifts
     - exists
   * - fft
     - ``dvr_fft``
     - bins against NumPy within 2 LSB rms for random, tone, OFDM, special and saturating
       inputs, every exponent, gaps, backpressure and two pipelines, overflow flag
     - exists
   * - viterbi
     - ``dvr_viterbi``
     - decoded bits equal to the model decoder at rates 1/2, 2/3 and 3/4, 10,000 steps with no
       gap, short blocks, backpressure, windows of 64 and 96 steps. Rate-3/4 64-QAM LLRs over
       faded subcarriers at 23 dB decode as the model's full traceback does
       (``qam64_full_traceback``)
     - exists
   * - hdr
     - ``dvr_hdr``
     - CRC-8, field extraction and support check against the model, flushes, both builds
     - exists
   * - demap
     - ``dvr_demap``
     - LLRs against the integer formula of its unit note, with and without stalls
     - exists
   * - deint
     - ``dvr_deint``
     - trellis steps against the model's deinterleaver and depuncturer for every MCS and stream
       index, rate check, input and output stalls
     - exists
   * - payload
     - ``dvr_payload``
     - bytes and CRC result against the model from per-stream decoded bits, stalls, flushes
       and backpressure, both builds
     - exists
   * - mimo
     - prep and detector
     - coefficient rows and SINR against the model within 0.5 dB on well-conditioned channels,
       near-singular band, both modes, 1 to 4 streams, the ready rule on every cycle, the row
       order, ``wr_first``, ``wr_done`` and the store's row count of every pass, passes that
       follow one another at the accept limit with every change of stream count and mode,
       input gaps (rows equal bit for bit to the same pass without gaps), passes cut without
       ``last`` and followed by another tag, back-to-back passes of one stream count. The
       cases where a pass with longer QR jobs is followed at once fail on the design, as listed
       under Known issues in the README
     - exists
   * - mimo_scale
     - ``dvr_mimo_prep_scale``
     - q, sum and difference bit for bit against the exact rounded and saturated product for
       every exponent from -128 to 29 and the zero pivot, both builds' row counts
     - exists
   * - regs
     - ``dvr_regs``
     - reset values, RW, RO and unmapped errors, ``pstrb``, W1C and clear races, counter
       saturation, ``irq`` level
     - exists
   * - outbuf
     - ``dvr_outbuf``
     - stream order, record staging, reservation, truncation, long backpressure
     - exists

   * - common_cordic, common_recip
     - ``dvr_cordic``, ``dvr_recip``, ``dvr_rsqrt``
     - angle, magnitude and relative error bounds against NumPy, exhaustive 16-bit inputs
     - exists
   * - fe
     - ``dvr_fe``
     - integer model of DC removal with its relearn at a gain change, saturation counts and
       the clip flag of every raw set in normal and narrow mode, derotation phase, half-band
       response,
       strobe rule, drop and insert, restart, rate and latency, both builds
     - exists
   * - agc_det
     - ``dvr_agc_det``
     - gain sequence from weak, strong and saturating starts, detection in multipath at 10 and
       30 dB, none on noise, coarse boundary, stray trigger and tone re-arm rules, the gain
       held under a continuous interferer that clips at the search gain, the tail of a
       detection lost for lack of record space over a packet of 11,280 sets, both builds,
       and with four chains preemption and a close of the old packet or a restart of the
       search between a decision and its ``det_valid``
     - exists
   * - sync
     - ``dvr_sync``
     - coarse and fine CFO and fine boundary in multipath, normal and narrow mode, acquisition
       timeout without long training
     - exists
   * - fft_win
     - ``dvr_fft_win``
     - window placement for every symbol, late and early header result, slips, exponent
       choice, overrun, flush, backpressure, latency
     - exists
   * - fdbuf
     - ``dvr_fdbuf``
     - slot ownership, three readers with random release order, flush, bursts of a flushed
       tag that still come after the flush, overrun, priority reads of the chest, both builds
     - exists
   * - chest
     - ``dvr_chest``
     - legacy estimate, noise variance, SNR, cover removal, smoothing choice and output,
       pilot-first order and cadence, the cycle of the SNR report after the sum pass,
       estimates while the tracker and detector ports compete for the FD buffer, also in every
       cycle in which the chest asks for priority
     - exists
   * - track
     - ``dvr_track``
     - phase, ramp, NCO frequency and SCO against the model's tracker, slips at plus and minus
       40 ppm, latency, flush, 1 to 4 streams
     - exists
   * - pkt_ctrl
     - ``dvr_pkt_ctrl``
     - records for every cause, ordering, flushes, parameters, watchdog, table full, lost
       detections, reset
     - exists

The reference model has its own pytest suite in ``model/tests`` (air-interface functions,
transmitter, channel, MIMO detection, demapper, Viterbi decoder, the boundary-tie rule and a
transmit-receive round trip), which ``make test`` runs as well.

Top-level tests
---------------

The top-level cases share one testbench, ``dv/tb/top_e2e``, so that each build is compiled
once. Its ``gen.py`` writes one scenario (``+scenario=NAME``) as a list of case folders in
``plan.txt``, each with its host setup, and the testbench plays them in order and then checks
the counters. A case is named ``top_e2e.<scenario>_<build>``, for example
``top_e2e.order_small``. Scenarios too long for CI run with
``python3 dv/tb/top_e2e/extra.py SCENARIO...``, ``make sweep`` runs ``mcs_full`` and ``make latency`` runs ``latency_full``
that way and prints the latency table. Every case runs at 30 dB in 50 ns multipath unless
the row says otherwise. The transceiver does not know which of every two samples the
receiver's half-band decimator keeps, so narrow-mode waves are played on both phases. Each
case folder names its phase (0 when the decimator keeps the wave's first sample, 1 when it
keeps the second), the harness starts the wave that many samples after an even sample count
from the front end's last restart, and the model decimates with the design's filter from the
same sample. In CI scenarios the narrow-mode packets alternate between the two phases in
order, starting with phase 0, and ``mcs_full`` and ``latency_full`` play every narrow-mode
packet on both.

.. list-table::
   :header-rows: 1
   :widths: 15 59 19 7

   * - Test
     - Checks
     - Covers
     - State
   * - top_reset
     - outputs in reset, no stream beat during reset, reset alone and in mid-traffic, an APB
       access, a strobe and ``tready`` in the first cycle after each reset
     - reset rules
     - exists
   * - ``smoke``
     - one 100-byte 1-stream packet at MCS 0 and one at MCS 7, long guard, normal mode
     - end-to-end path
     - exists
   * - ``mcs``
     - 1-stream packets covering every MCS, both guards, both modes and 5 to 4,095 bytes
     - modes
     - exists
   * - ``mcs_full``
     - every MCS x guard x mode at 5, 100, 1,500 and 4,095 bytes, 1 stream, every narrow-mode
       packet on both half-band phases, outside CI
     - modes
     - exists
   * - ``mcs_streams``
     - packets of 100 to 103 bytes with every MCS and 2 to NUM_STREAMS streams at 40 dB, the
       guard and the mode alternating, bit-exact
     - modes
     - exists
   * - ``sco_part``
     - 12 draws of the SCO study below for each stream count, evenly spread over its clock
       offsets (draws 0, 4, 9, 13, 18, 22, 27, 31, 36, 40, 45 and 49), which covers every MCS
       and SNRs of 30 to 40 dB, every record field against the model
     - records, clock offset
     - exists
   * - ``sco_draw``
     - draw 31 of the 2-stream SCO study, an MCS 7 short-guard packet of 103 bytes at 39 dB
       that the former 64-step Viterbi window lost (review row F15)
     - decoder window
     - exists
   * - ``order``
     - a false trigger and a weak packet that time out, each detected while the previous
       packet drains, records in detection order, normal and narrow mode
     - review 1
     - exists
   * - ``back_to_back``
     - packets 2 us apart, with 35% and 50% random ``tready`` and without backpressure
     - re-arm time, host
     - exists
   * - ``stall_8k``
     - three 4,095-byte packets with the host stalled until the second is decoded, the second
       truncated to exactly 4,000 bytes with its record, the third complete
     - review 2
     - exists
   * - ``stall_2ms``
     - forty 64-byte packets back to back while the host holds off for 2 ms, all complete and
       no detection lost. The buffer rule below is applied, but the forty packets take only 960
       of the 2,048 words, so it truncates nothing and loses no detection
     - review 2
     - exists
   * - ``stall_full``
     - five 4,095-byte packets while the host holds off past the fourth. The second is
       truncated to 4,000 bytes, the third keeps its record with no payload, the fourth finds
       no record space and counts once in ``CNT_LOST_DET`` without a record, and the fifth is
       complete
     - review 2, lost detection
     - exists
   * - ``high_snr``
     - three packets 1,000 samples apart and one narrow-mode packet at 40 dB, one record each
       and no detection in the noise between them
     - false triggers
     - exists
   * - ``preempt``
     - a packet 10 dB and one 20 dB (saturating) stronger arriving in the middle of the
       payload, exactly two records each, the first preempted with its byte count and the
       figures of its last symbol reported before the close, the second decoded
     - review 3, corner case
     - exists
   * - ``preempt_loss``
     - a 100-byte MCS 3 packet preempted by a 400-byte one 20 dB stronger that arrives 292
       samples after it (294 in the small build), so that the first packet's fine boundary
       comes 2 cycles after the preempting decision, while the detection is in flight. The
       first packet ends under the second, whose signal vanishes half way through its
       payload. Exactly two records, the first preempted with no payload, the second cause 5
       with the bytes written, and at least one boundary seen with the detection in flight
     - loss monitor, corner case
     - exists
   * - ``preempt_phases``
     - as ``preempt`` with a 2-stream packet and the stronger packet arriving 20 samples into
       the long training, the header and the stream training, exactly two records each, the
       first with no payload. These three close before the header result, so their first
       records carry no header. A fourth, in narrow mode, arrives 60 samples into the stream
       training and closes after the header result and before the first data window, so its
       first record has HDR_CRC_OK 1 and DATA_SYMS 0, and the case fails on any other flush
       point
     - review 3
     - exists
   * - ``preempt_estimate``
     - a NUM_STREAMS-stream MCS 3 packet preempted by one 10 dB stronger 50 to 150 samples
       after its first data symbol (90 and 110 in the small build), so the flush lands while
       the chest's estimate pass runs, then the stronger packet decodes. Each arrival keeps
       its offset and up to 24 redraws are searched for a draw the model decodes with the
       design's 96-step decoder window, which the model uses here instead of full traceback,
       and decodes as well with the stronger packet only 9 dB above the first. The last
       arrivals (150 samples in the large build, 110 in the small one) flush 47 and 46
       cycles after the chest's estimate pass has ended, so they cut no pass
     - review C3, E1 to E3
     - exists
   * - ``one_chain``
     - ``CHAIN_MASK`` 1 with a 2-stream header (cause 3), then a 1-stream packet that decodes
       on chain 0 alone
     - header rules, chain mask
     - exists
   * - ``chain_mask``
     - one 300-byte packet with ``CHAIN_MASK`` 1, 2, 4 and 8 (one stream, MCS 4) and 5 and 10
       (two streams, MCS 3) in the large build, and 1 and 2 in the small build, one case per
       mask (``chain_mask<mask>_<build>``), bit-exact with the record as the model's
     - chain mask
     - exists
   * - ``max_packet``
     - 4 streams, MCS 7, short guard, 4,095 bytes at 30 dB, bit-exact, latency at most 20 us,
       large build only. The decoder's idle cycles are not visible at the ports and are
       checked by ``deint`` and ``viterbi``
     - review 4
     - exists
   * - ``latency``
     - last sample to last payload byte at most 20 us for one-symbol and 4,095-byte MCS 7
       packets with 1 and NUM_STREAMS streams, short guard, normal mode, 40 dB
     - review 5
     - exists
   * - ``latency_full``
     - as above for every stream count, both guards and both modes, with the table printed by
       ``make latency``. A figure is matched to its packet by the header word, so it survives
       an extra record ahead of it
     - latency target
     - exists
   * - ``narrow_mcs7_long``
     - the last two packets of ``latency_full`` in the small build (two streams, MCS 7, short
       guard, narrow mode, one symbol and 4,095 bytes, 40 dB), bit-exact, on half-band phase
       0. The second follows the first with no front-end restart
     - review F14
     - exists
   * - ``narrow_mcs7_long_second``
     - the same two packets on half-band phase 1, small build
     - review A3
     - exists
   * - ``beamformed``
     - beamformed 1- and 2-stream packets from 4 antennas at 30 dB, MCS 3 to 7, bit-exact,
       ``CNT_FFT_OVF`` 0
     - review 7
     - exists
   * - ``tone``
     - a 1 ms tone 10 dB above the noise gives one acquisition-timeout record and one rejected
       plateau (``CNT_LONG_PLATEAU`` 1), and a packet after the tone decodes
     - review 8
     - exists
   * - ``short_guard``
     - 1-stream packets with the short guard, whose first data windows lie ahead of the
       header result, one data symbol to 700 bytes, both modes
     - review 9
     - exists
   * - ``cover_cancel``
     - 2- and NUM_STREAMS-stream 16-QAM packets on a channel with one path per antenna pair,
       delayed to undo the stream shifts and signed by the cover rows, so S1 cancels on every
       chain whose cover row differs from the first while the later training symbols and the
       data add up there, bit-exact at 30 dB, ``CNT_FFT_OVF`` 0. The model decodes about one
       4-stream MCS 4 draw in four there, so up to 12 redraws are searched for one it decodes
     - S1
     - exists
   * - ``stray``
     - stray-trigger seeds 1 to 6 at 3 dB (two chains in the small build, four in the large):
       an acquisition-timeout record for the burst, then the packet as the model receives it
     - S2, C2
     - exists; fails, see below
   * - ``late_detect``
     - a stray burst at 30 dB whose timeout falls 140 and 120 samples into a packet's short
       training, so the packet is detected that late and still decodes
     - C1
     - exists
   * - ``false_trigger_drain``
     - the review's first case: a NUM_STREAMS-stream MCS 7 short-guard packet at 40 dB (30 dB
       in the small build) still decoding when a false trigger, detected as soon as detection
       re-arms, closes early, then a weak packet that times out and a third packet
     - review 1
     - exists
   * - ``saturation``
     - a packet 30 dB over the AGC target (+10 dBFS per chain at the search gain) and then a
       packet at the usual level, normal and narrow mode, both decoded as the model, and
       ``CNT_SAT`` nonzero on every enabled chain. With the default ``AGC.SAT_STEP`` of 20 dB
       the AGC steps down within the short training, so the converter clips through its first
       part only. At least one saturation step (the gain falling by 20 dB outside a detection
       after the transceiver clipped) in each mode
     - corner case
     - exists
   * - ``saturation_narrow``
     - narrow mode only: the packets of ``saturation`` and a pair with a packet 50 dB over the
       target, whose short training still clips after the first step, at least three
       saturation steps in all
     - corner case
     - exists; fails in the small build, see below
   * - ``saturation_slope``
     - ``saturation`` with the transceiver model's offset moving by 1 LSB per gain step from 0
       at gain 64 (``+dc_slope=10``), so the gain steps of the short training move the offset
       by up to 32 LSB while the estimates are held. Every packet bit-exact with its record
     - DC removal, AGC
     - exists
   * - ``saturation_offset``
     - ``saturation`` with the offset of ``interferer_dc`` (``+dc_offset=40``) on quiet air
     - DC removal
     - exists
   * - ``interferer_dc``
     - a continuous OFDM interferer 1 MHz off the carrier, 6 dB under full scale at the search
       gain and 14 dB over the noise, so it clips at the search gain and the AGC steps down
       between packets, with a DC offset of 30 to 60 LSB on every rail of every chain added in
       the transceiver model (``+dc_offset=60``). Three MCS 3 packets 16 dB above the
       interferer at 30 dB SNR, 200 us apart, in normal and in narrow mode, each decoded as
       the model, which sees neither the clipping nor the DC offset. No other record is
       allowed. The mean of the DC-removed raw stream, over the sets at a gain below the
       search gain that come at least 200 sets after the last gain change and outside packets
       and their tails, must lie within 3 LSB on every rail, over at least 2,000 sets in each
       mode, and each mode needs at least one saturation step. Each mode takes the first seed
       (1150 and 1151, then 1,000 up) whose interferer comes within 6 dB of full scale on its
       strongest chain before the first packet, because the flat Rayleigh gains of the
       two-chain narrow-mode draw of seed 1151 put it 13 dB under
     - DC removal, AGC
     - exists
   * - ``interferer_dc_slope``
     - ``interferer_dc`` with the offset moving by 1 LSB per gain step as well
       (``+dc_offset=60 +dc_slope=10``), the same checks
     - DC removal, AGC
     - exists
   * - ``singular``
     - a channel whose second column nearly equals the first on subcarriers 9 to 15, so the
       matrix is near-singular there, 2 and NUM_STREAMS streams at MCS 1, record and CRC
       result as the model
     - corner case
     - exists
   * - ``signal_loss``
     - the signal vanishes half and a third of the way through the payload (normal and
       narrow mode), cause 5 with the bytes written, and a packet 2 us after the close decodes
     - corner case
     - exists; fails, see below
   * - ``early_loss``
     - the signal vanishes after the detection and before the fine boundary, 120 samples into
       the short training and 40 samples into T1 (normal and narrow mode), giving the
       acquisition-timeout record with the coarse CFO, and the next packet decodes
     - corner case
     - exists
   * - ``slip``
     - BPSK packets with SCO of +40 and -40 ppm and CFO of +200 and -200 kHz (all four
       pairs), slips land in guard intervals, bit-exact at 30 dB, SLIPS as the model within 1.
       The packets are 1,500 bytes, which still gives two slips each, because 4,095-byte
       packets take too long for CI
     - corner case, offset tolerance
     - exists; fails, see below
   * - ``header_errors``
     - bad header CRC, MCS 9, LDPC, SEED 0 and more streams than chains enabled, each a record
       with cause 2 or 3 and no payload, followed by a packet that decodes
     - header rules
     - exists
   * - ``header_rules``
     - the rest of the header rules: MCS 8, STBC, 40 MHz and LENGTH 4, each a record with
       cause 3 and no payload, followed by a packet that decodes
     - header rules
     - exists
   * - ``reset``
     - reset while packets are on air and in the stream, an APB read, a strobe and ``tready``
       in the first cycle after it, no beat after it, then a packet from sequence number 0
     - reset rules
     - exists
   * - ``disable``
     - ``CTRL.ENABLE`` cleared over APB 120 samples into a packet's short training, 100
       samples into its long training, in its second header symbol and half way between two
       data windows of a 2-stream payload, and once 60 samples after a packet's last sample
       while it drains. Each packet on air gives exactly one record with cause 7, as the
       model gives it when closed at the write: no header, payload or SINR before the header
       result, CFO 0 before the falling edge, the coarse estimate before the fine one, and
       the whole words decoded before the close. The record is never truncated, BYTES equals
       the bytes sent, and the record and its counters and ``IRQ_STATUS.ABORT`` agree. The
       draining packet decodes with cause 0 and its record comes after the write. While the
       receiver is off ``STATUS`` shows neither ARMED nor ON_AIR and ``rf_gain`` holds the
       search gain from the second cycle after the write. Detection is armed within 2 us of
       setting the enable again, and a packet 2 us later decodes bit-exact. The payload case
       also rewrites ``CTRL`` unchanged in the next packet's payload, which must decode. Every
       close keeps 25 samples from the events that change its record, and the packets carry
       100 kHz of carrier offset
     - disable rule, snapshot
     - exists
   * - ``flush_chest``
     - one stream, MCS 2, 300 bytes over a flat channel with ``PKT.LOSS_TIME`` 1, 2 and 3. The
       signal vanishes 300 to 480 samples after the packet's first sample, in steps of 12, so
       the loss flush falls near the cycle in which the packet's T2 slot completes. The packet
       closes with cause 1, 2 or 5 as the model gives it, and the next packet, 600 samples
       after the vanish, decodes
     - flush, FD buffer
     - exists
   * - ``flush_track``
     - packet A (MCS 0, 40 bytes, -55 dBFS) is preempted by packet B (10 dB stronger, MCS 2,
       60 bytes) that starts 0 to 15 samples after the start of A's data symbol 6, so the
       preemption lands near the cycle in which one of A's data slots reaches the tracker. A
       closes with cause 4 and B decodes
     - flush, preemption
     - exists
   * - ``acq_window``
     - with ``ACQ.WINDOW`` at 0 and at 1, a lone 160-sample short training at 30 dB times out
       at once with cause 1, as the model gives it with that window. ``ACQ`` goes back to its
       reset value 40 samples after the burst, and a 300-byte MCS 4 packet that starts at the
       burst's timeout under the reset window decodes
     - acquisition timeout, re-arm
     - exists
   * - ``snapshot``
     - ``PKT`` written once ``STATUS.ON_AIR`` reads 1 leaves the packet on air alone. A 400-byte
       MCS 0 packet at 32 dB whose signal vanishes half way through data symbol 30 gets
       ``LOSS_THRESHOLD`` or ``LOSS_TIME`` 255, and must still leave the air 160 to 200 samples
       after the vanish with cause 5. A clean packet gets ``LOSS_THRESHOLD`` 0 and
       ``LOSS_TIME`` 1 and decodes. With ``PREEMPT_MARGIN`` 0 written after a packet's
       detection, a packet 3 dB stronger arriving 1,500 samples in (4.8 dB over the locked
       level) does not preempt it
     - snapshot rule
     - exists
   * - ``slip_loss``
     - one-stream MCS 2 packets of 300 bytes at 34 dB and +40 or -40 ppm, whose signal vanishes
       3 to 20 symbols into the data with the default ``PKT.LOSS_TIME``, in normal and narrow
       mode. The loss flush then meets a slip request of the tracker on noise, and the slip
       handshake checkers must hold. Each packet closes with cause 5 and the next one, at the
       same clock offset, decodes
     - slip handshake
     - exists
   * - ``two_path``
     - 20 one-stream packets at MCS 5 to 7 and 100 to 400 bytes, at 38.6 dB over the fixed
       two-path channel (one 50 ns draw that reaches every chain with the same response up to
       a complex gain), with CFO up to 150 kHz and SCO up to 20 ppm of either sign. Every
       packet decodes bit-exact as the model, which needs the T1 window at or before the first
       path
     - fine boundary
     - exists
   * - ``unfollowed_tail``
     - a loud packet (300 bytes at MCS 0, -20 dBFS, 44 dB SNR) fails its header CRC and
       closes with cause 2 while its body goes on. Four packets of 20 to 100 bytes at -34 dBFS
       and MCS 2, 5, 0 and 3 follow, each 300 samples after the one before, and each gives
       exactly its one decoded record
     - DC removal, packet tail
     - exists
   * - ``late_chain_mask``
     - with chains 0 and 1 enabled, ``CTRL.CHAIN_MASK`` drops chain 0 117 to 123 samples into a
       32-byte MCS 3 packet at 32 dB over a flat channel. The packet closes with cause 7 as the
       model gives it closed at the write, is detected again on chain 1 and decodes as the
       model gives it on chain 1 alone. The window unit's boundary-age assertion must hold, and
       the next packet decodes on both chains
     - snapshot rule, boundary age
     - exists
   * - ``restart_history``
     - a 2,000-byte MCS 0 packet preempted 85% into its payload by a 300-byte MCS 2 packet
       10 dB stronger, then ``CTRL.ENABLE`` cleared two-thirds into the data of a 1,000-byte
       MCS 3 packet, some 50,000 samples after the enable, where the sample count is large.
       That packet gives one record with cause 7 as in ``disable``, the next packet decodes,
       and no window of the closed packet is pushed after the restart
     - sample count restart
     - exists
   * - ``restart_narrow``
     - as ``restart_history`` with ``CTRL.NARROW`` set by the write instead
     - sample count restart
     - exists
   * - ``restart_mask``
     - as ``restart_history`` with chain 1 switched off by the write instead
     - sample count restart
     - exists
   * - ``on_air_enable``
     - the receiver is disabled before a loud packet (300 bytes at MCS 0, -20 dBFS, 44 dB
       SNR) and enabled 2,000 or 5,000 samples into its body, so it never sees the packet's
       start. Three packets of 20 to 100 bytes at -34 dBFS and any MCS follow, each 300
       samples after the one before, and each gives exactly its one decoded record, as the
       model gives them from the enable on. Neither the loud body nor its end gives a record
     - DC removal, packet tail
     - exists
   * - ``on_air_mask``
     - the loud packet of ``on_air_enable`` fails its header CRC and closes with cause 2,
       and chain 1 is switched off in ``CTRL.CHAIN_MASK`` 2,000 or 5,000 samples into its
       body and on again 1,000 samples later. The quieter packets each give exactly their
       one decoded record, as the model gives them from the second write on
     - DC removal, packet tail
     - exists
   * - ``on_air_narrow``
     - as ``on_air_mask`` with ``CTRL.NARROW`` set for the 1,000 samples instead
     - DC removal, packet tail
     - exists
   * - ``noise_tail``
     - with ``DET.THRESHOLD`` at 0x4C, a 300-sample tone 1.5 dB under the noise trips the
       detector and times out with cause 1. Its end lowers the power by only 2.3 dB, as a
       false trigger on noise does. 1,500 samples after the tone ``AGC.SEARCH_GAIN`` goes from
       64 to 84, and the transceiver's offset of up to 20 LSB moves by up to 1 LSB per gain
       step (``+dc_offset=20 +dc_slope=10``). The DC estimates must follow the new gain, so
       the tone and a packet 6,000 samples after it give exactly one record each, as the
       model gives them
     - DC removal, packet tail
     - exists
   * - ``on_air_reset``
     - the loud packet of ``on_air_mask`` gives its cause-2 record, and ``rst_n`` is held low
       for 8 cycles 2,000 or 5,000 samples into its body. The testbench writes the
       configuration again at once. ``STATUS`` shows neither ARMED nor ON_AIR in the first
       cycle after the reset, and ARMED within 2 us of the writes. The quieter packets each
       give exactly their one decoded record, numbered from sequence number 0, as the model
       gives them from the ``CTRL`` write on
     - DC removal, reset rules
     - exists
   * - ``fine_fraction``
     - ``ACQ.FINE_FRACTION`` holds 4 at the detection and is written to 15 once
       ``STATUS.ON_AIR`` reads 1, before the fine search, for MCS 7 packets at 32 dB over a
       channel whose first path has half the amplitude of a second one 4 samples later.
       The record must match the model with the snapshot's fraction, which takes the first
       path. With the written fraction the model starts T1 two samples after the first path
       and gives a record more than 1 dB of SINR or 2 ppm of SCO away, so a fraction read
       after the detection fails the case
     - snapshot rule
     - exists
   * - ``restart_disable``
     - the history of ``restart_history``, then ``CTRL.ENABLE`` cleared as the second-last
       data window of a packet is queued, with the sample count above 32,768, and set again
       2 samples later while the packet's last symbol is on air. No window of the closed
       packet may be queued after the count restarts (``no_pending_overwrite``). The record
       is the model's, closed at the write, with one data symbol fewer allowed, and the next
       packet, 20 samples after the first one's end, decodes
     - disable rule
     - exists
   * - ``slip_flush``
     - narrow-mode MCS 2 packets of 300 bytes at 34 dB and -40 ppm whose signal vanishes
       47 or 48 samples into a data symbol, drawn so that the loss flush comes in the cycle
       in which a slip request of the tracker, on noise by then, is raised to the front end,
       or while it waits for the next set. A raised request holds until its acknowledge
       (``a_request_held``, ``slip_stable``), the packet closes with cause 5 and the next
       packet decodes
     - corner case
     - exists
   * - ``flush_track_pop``
     - ``flush_track`` on draws where packet B's detection flushes packet A in the cycle
       after one of A's data slots is announced to the idle tracker. The tracker must not
       pop that slot (``a_read_owned``), A closes with cause 4 and B decodes
     - corner case
     - exists
   * - ``dc_enable``
     - an 80-byte MCS 2 packet at 40 dB (-24 dBFS) over a flat channel, with 2,600 samples of
       noise around it. The estimates are cleared by a mask with no chain, and
       ``CTRL.ENABLE`` is set 3 to 40 samples before the packet, so that their fast start runs
       over its short training. The packet gives its decoded record and nothing follows it
     - DC removal, packet's end
     - exists
   * - ``dc_chain_enable``
     - the ``dc_enable`` packet with chain 0 alone searching and the other chains enabled 3 to
       40 samples before it
     - DC removal, packet's end
     - exists
   * - ``dc_reset``
     - the ``dc_enable`` packet with ``rst_n`` low for 8 cycles so that the configuration
       written after it enables the receiver 3 to 40 samples before the packet
     - DC removal, packet's end
     - exists
   * - ``dc_watch_clear``
     - 1,000 sets of another packet's data at -34 dBFS, with no preamble, end 16 to 76
       samples before the ``dc_enable`` packet. The level watch clears the estimates after
       the body, and their fast start runs over the packet's short training. Only the
       packet's record may come
     - DC removal, packet's end
     - exists
   * - ``dc_interferer``
     - a wideband noise burst 30 dB over the noise for 1,000 sets, then a 100-byte MCS 2
       packet at 30 dB 0 to 48 samples after it. The estimates learn the burst, and only the
       packet's record may come
     - DC removal, packet's end
     - exists
   * - ``dc_narrow``
     - the bursts of ``dc_interferer`` with ``CTRL.NARROW`` set for 200 of their sets, so
       that the search restarts over a signal that the estimates have learned
     - DC removal, packet's end
     - exists
   * - ``dc_mask``
     - the bursts of ``dc_interferer`` with chain 1 switched off for 200 of their sets
     - DC removal, packet's end
     - exists
   * - ``dc_unfollowed``
     - a 100-byte MCS 0 packet at 40 dB (-24 dBFS) over a flat channel that is not followed
       to its end. Its header CRC fails, its header gives MCS 9, or its short training comes
       alone with fresh noise in place of the rest. ``DET.PLATEAU`` is 8, the start is cleared
       as in ``dc_enable`` and ``CTRL.ENABLE`` is set 3 or 11 samples before the packet, so that
       the fast start runs over the short training. The packet gives its record with cause 2, 3
       or 1, and nothing may follow in the 2,600 samples of noise after the body (5,720 after a
       short training alone). After a body the model's records are taken up to its end, and the
       model started 48 sets after it must find nothing. RSSI and GAIN are held to 5
       (``+rssi_tol=5 +gain_tol=5``), because the plateau of 8 qualifies before the sums have
       refilled after the fast start
     - DC removal, packet's end
     - exists
   * - ``dc_unfollowed_plateau``
     - ``dc_unfollowed`` with the reset ``DET.PLATEAU``. Five short trainings alone start 3 to
       23 samples after the enable, four of them on draws where a residual qualified. A header
       CRC failure starts 3 samples and an MCS 9 header 11 samples after the enable, on draws
       that the model locks at the search gain, so that no gain change at the packet's end
       relearns the estimates. Each packet gives only its own record
     - DC removal, packet's end
     - exists
   * - ``dc_interferer_unfollowed``
     - the bursts of ``dc_interferer`` end 0 to 48 samples before the packets of
       ``dc_unfollowed``, with the receiver enabled throughout: header CRC failures and MCS 9
       headers on draws locked at the search gain, and short trainings alone. The estimates
       learn the burst, and each packet gives only its own record
     - DC removal, packet's end
     - exists
   * - ``dc_after_chain_enable``
     - the ``dc_chain_enable`` packet with the other chains enabled 3 or 20 samples before
       it, in six endings: a failed header CRC, MCS 9, its short training alone (cause 1),
       its signal lost half way through the payload (cause 5), ``CTRL.ENABLE`` cleared 47
       samples into data symbol 4 and set again 100 samples later in the body or 20 samples
       after the packet, and a preemption half way through the payload by a 300-byte packet
       10 dB stronger that outlasts it and decodes. Each gives exactly the model's records
       (the disabled one closed at the write), and nothing may follow in the 2,600 samples
       of noise after the packet
     - DC removal, packet tail
     - exists
   * - ``dc_after_enable``
     - the fast start of ``dc_enable`` 3 or 20 samples before the packet, with the signal
       loss, disable and preemption endings of ``dc_after_chain_enable``
     - DC removal, packet tail
     - exists
   * - ``dc_after_reset``
     - the endings of ``dc_after_chain_enable`` with ``rst_n`` low for 8 cycles so that the
       configuration enables the receiver 3 or 20 samples before the packet
     - DC removal, packet tail
     - exists
   * - ``dc_after_watch_clear``
     - the endings of ``dc_after_chain_enable`` after the body of ``dc_watch_clear``, which
       ends 24 or 48 samples before the packet
     - DC removal, packet tail
     - exists
   * - ``dc_after_interferer``
     - the burst of ``dc_interferer`` ending 0 or 24 samples before its 100-byte packet at
       -34 dBFS, with the signal loss, disable and preemption endings
     - DC removal, packet tail
     - exists
   * - ``dc_after_narrow``
     - the endings of ``dc_after_chain_enable`` for the ``dc_after_interferer`` packet, with
       ``CTRL.NARROW`` set for 200 of the burst's sets as in ``dc_narrow``
     - DC removal, packet tail
     - exists
   * - ``dc_after_mask``
     - as ``dc_after_narrow`` with chain 1 switched off for the 200 sets instead
     - DC removal, packet tail
     - exists
   * - ``tail_meet``
     - every chain on, then all but the last one dropped from ``CTRL.CHAIN_MASK`` 119 to 122
       samples into a 20- to 56-byte MCS 3 packet at 32 dB over a flat channel, on draws
       where the packet, detected again after its short training, times out while its body
       goes on and the transient of the body's end would qualify a plateau at the tail's 32nd
       quiet set. ``no_decision_in_restart`` must hold. The mask goes back 300 samples after
       the body and a packet follows 200 samples later. The records are the model's closed at
       the write, from the write on with the remaining chain, and from the restoring write on
     - packet tail
     - exists
   * - ``dc_relearn``
     - the ``dc_unfollowed`` packets (header CRC failures, MCS 9 headers and short trainings
       alone), headers naming MCS 8 and the ``dc_enable`` packet decoded to its end, each at
       40 dB over -64 dBFS of noise on a flat channel, with ``DET.PLATEAU`` at 8 and
       ``CTRL.ENABLE`` set 3 to 11 samples before the packet after a cleared start. Chain 0
       searches alone at every lead, where a residual qualifies soonest, and every chain
       searches at leads 3, 7 and 11, 60 draws in all. The fast start runs over the short
       training, the detection rewinds the estimates and the end of its hold relearns them.
       Each packet gives only its own record, and nothing may follow in the 2,600 samples
       (130 us) of noise after it. RSSI and GAIN are held to 5 as in ``dc_unfollowed``
     - DC removal, packet's end
     - exists
   * - ``dc_relearn_plateau``
     - ``dc_relearn`` with the reset ``DET.PLATEAU`` on other draws, with the usual
       tolerances and without the short trainings alone on chain 0, 51 draws in all. With
       the longer plateau such a training is detected only after the fast start, so its
       coarse CFO takes noise after the training, which the model does not see
     - DC removal, packet's end
     - exists
   * - ``dc_burst_restart``
     - 1,500 sets of noise at -64 dBFS, then a wideband noise burst 35 dB over it for 1,500
       sets, and 24, 48, 96 or 192 sets into the burst one ``CTRL`` write that switches the
       last chain off or sets ``CTRL.NARROW``, so that the search starts again while the
       estimates follow the burst. The old value is written back 1,500 sets after the burst,
       and a 100-byte MCS 2 packet at 30 dB comes 4,000 sets after it. The level watch must
       clear the estimates after the burst, so the packet's record is the only one
     - DC removal, packet tail
     - exists
   * - ``dc_reenable``
     - ``CTRL.ENABLE`` cleared 400 samples into a 100-byte MCS 0 packet at 30 dB, which closes
       with cause 7 as the model closes it at the write, and set again 300 samples after the
       packet's end, or the same two writes on noise alone. An 80-byte MCS 2 packet at 12 or
       30 dB starts 40 or 20 samples before the enable, with it, or 10, 20 or 40 samples
       after it, and must decode as the model decodes it from the enable on. The enable arms
       detection at once and keeps the estimates (Interface, Front end), so the packet must
       be detected as the model, started at the enable, detects it: ``STATUS.ON_AIR`` must
       read 1 at most 32 samples after the model's detection. The margin covers the lag of
       the design's correlator behind the model's, whose sums start empty at the enable,
       while a fresh 64-set DC start at the enable would hold the detection back by more at
       every lead, or past the short training. The packet must also leave the air within 16
       samples of its last sample, and the model must decode every draw with the packet 2 dB
       weaker as well
     - DC removal, disable rule
     - exists
   * - ``flush_chest_mask``
     - large build only. Every chain searches, and 546 samples into a 42-byte MCS 0 packet at
       30 dB over a flat channel ``CTRL.CHAIN_MASK`` goes from 0xF to 0x9, so that packet
       control flushes the chest's tag in the cycle after the chest offers a legacy
       channel-matrix beat that the prep has not taken. No assertion may fail, and the packet
       closes with cause 7 as the model closes it at the write. The mask goes back 300
       samples after the packet, and a packet 200 samples later decodes
     - corner case
     - exists
   * - top_strobe
     - chain strobes one cycle apart, a missing strobe and early strobes, dropped sets counted
       in ``CNT_DROP``, packets still decode
     - strobe rule
     - planned
   * - top_mode_change
     - writes to ``NARROW`` and ``CHAIN_MASK`` during the header, training and payload, cause
       7 for the packet on air, draining packets complete, snapshot kept (``ENABLE`` is
       covered by ``disable``)
     - snapshot rule
     - planned
   * - top_regs
     - register map at the top level, PSLVERR cases, counters against the records, W1C and
       clear in the cycle of an event, ``irq`` level
     - registers
     - planned
   * - top_watchdog
     - a unit held off by the testbench past the watchdog limit gives cause 6, an FD slot held
       busy gives cause 8, the receiver searches again within 2 us
     - watchdog, internal cause
     - planned

The buffer rule that ``stall_2ms`` and ``stall_full`` apply to the model's records works in
detection order. Each detection reserves the record's 8 words if 8 unreserved words are free
and is otherwise lost, leaving no record. A payload word goes in only while 8 unreserved words
remain after it. A packet's payload and record are taken as written 1,200 cycles after its
last sample, and the host reads one word per cycle once its stall is over. No top-level case
fills the packet table, because a packet leaves it once its record is in the buffer, which the
host cannot hold off, and four packets are never decoding at once. A lost detection for lack
of a table entry is therefore covered by ``pkt_ctrl`` alone.

A record that closes early carries what the design knows at the close, and the model times
that knowledge with the design's budgets. In a signal-loss record the tracker figures count
from the report times that the Interface page gives, and a symbol that those spans, or one
sample at the start of the loss run, leave open gets a candidate record of its own, as under
Boundary ties. In other early records a symbol's tracker figures count from 284 cycles after
its window's last sample (220 for the window and FFT, 64 for the tracker). The header
counts from 540 cycles after the last header sample in normal mode and from 490 in narrow
mode, as the Interface page gives. The stream
SINR counts once the first data symbol's mean has left the detector, 308 + 48 x N_ss cycles
after that symbol's window (the tracker's 284, the detector's 24 and N_ss cycles per
subcarrier), which is 119 samples with one stream and 167 with four in normal mode. These
are budgets rather than exact figures, so no stimulus closes a packet within 25 samples of
the header or SINR limit. The nearest is the 150-sample arrival of ``preempt_estimate`` in
the large build, whose close comes 29 samples before the SINR.

The top-level cases that fail, and why, are listed in the README under Known issues.

Record SCO against the true offset
----------------------------------

``python3 dv/tb/top_e2e/extra.py sco_study`` (outside CI) plays 50 short packets per stream
count in each build, as in ``mcs_streams`` (100 to 103 bytes, every MCS, guard and mode
alternating), at 30 to 40 dB with the true clock offset spread evenly over -40 to +40 ppm. It
prints the record SCO of the model and of the design against the truth for every packet that
both give cause 0. The slope is the least-squares fit of the record on the truth, and the last
two columns compare the design with the model. All figures are in ppm.

.. list-table::
   :header-rows: 1

   * - Build, streams
     - Model mean
     - Model spread
     - Model slope
     - Design mean
     - Design spread
     - Design slope
     - Design minus model, mean
     - Design minus model, spread
   * - large, 1
     - -0.02
     - 15.24
     - 0.39
     - -0.04
     - 15.26
     - 0.39
     - -0.02
     - 0.32
   * - large, 2
     - 0.18
     - 17.92
     - 0.26
     - 0.10
     - 17.95
     - 0.26
     - -0.09
     - 0.46
   * - large, 3
     - 0.54
     - 18.82
     - 0.22
     - 0.42
     - 18.86
     - 0.21
     - -0.12
     - 0.36
   * - large, 4
     - -0.08
     - 19.70
     - 0.18
     - 0.01
     - 19.81
     - 0.17
     - 0.09
     - 0.49
   * - small, 1
     - 0.08
     - 15.15
     - 0.39
     - 0.06
     - 15.12
     - 0.39
     - -0.02
     - 0.41
   * - small, 2
     - -0.07
     - 17.73
     - 0.27
     - -0.17
     - 17.83
     - 0.27
     - -0.10
     - 0.78

Both depart from the truth in the same way. A short packet gives the loop 2 header symbols
and a few data symbols, and with a gain of 1/32 on the drift error the rate has moved only
part of the way from 0 when the record is written, so the record holds 17% to 39% of the
true offset and the error grows with it (a spread of 15 to 20 ppm over the +-40 ppm range,
with the mean near 0 because the range is symmetric). The model follows the loop of the
tracker page, and the design follows the model to within 0.12 ppm on average, with a
spread of 0.3 to 0.8 ppm. These figures come from the run after the model took the detector's
coarse span for its acquisition. One packet lay more than 2 ppm from the model, the 2-stream
MCS 5 packet of the small build (-61 against 2, about 4 ppm), where the run before gave a
3-stream MCS 4 packet of the large build (87 against 35) as well. Before the model derotated
T1 and T2 with the coarse estimate alone, 9 of 50 packets with three and with four streams
were more than 2 ppm apart.

The MCS 5 packet sat on a step of the path rules. On the model's samples turned by each of
32 constant phases, the 1-bit filter gives the model's boundary at 16 of them and a boundary
one sample later at the other 16, where the model reports -58 as the design does (-61). The
same run showed three 4-stream packets at 36 to 39 dB whose SINR codes were 3 below the
model's on two streams, from the coarse noise variance of review row F5, and a 2-stream MCS 7
short-guard packet of the small build at 39 dB that the model decodes and whose payload failed
its CRC-32 in the design (review row F15). With the noise variance as a mantissa and exponent,
every record SINR of the study lies within 2 codes of the model, and the design minus the
model runs from -2 to +1 codes (-3 to +1 before). The 39 dB packet decodes since the Viterbi
window has 96 steps. One 4-stream MCS 7 packet at 31 dB, below the large build's 10% PER point
with four streams, fails its CRC-32 in the model and in the design with different wrong bytes.

The small build's study was run again with the tie rule of Boundary ties, and it passes. Since
the model turns its capture by the front end's NCO phase it gives -58 for the MCS 5 packet with
its own boundary, and every record of the run lies within 33 units (2 ppm) of the model's own
record. The design minus the model is -0.06 and -0.02 ppm on average with one and two streams,
with spreads of 0.42 and 0.47 ppm. 31 of the 100 packets carry a second candidate, and the
scoreboard took 7 of them, each within the tolerance of the model's own record as well.

``sco_part`` keeps 12 of the 50 draws per stream count in CI, and ``sco_draw`` the 39 dB
packet on its own. Both run in both builds, and ``sco_part2_small`` holds the MCS 5 packet at 32 dB, which passes
since the model turns its capture by the front end's NCO phase.

Target runs
-----------

The requirement targets are measured by ``dv/tb/top_targets``, a top-level testbench on the
shared harness. Its ``gen.py`` writes one case folder per capture with the packets sent
(``sent.txt`` for the testbench, ``sent.json`` with the payloads for the scripts) and, on the
same capture, the verdict of the floating-point receiver. The testbench plays the folders in
order, waits after each capture until ``STATUS`` shows nothing on air, in flight or in the
output buffer, and writes every record with its payload to ``got.txt``.

An SNR per chain means what it says. For each packet and each chain, the received signal
power over the noise power is the stated figure. The detection runs therefore draw a 50 ns
exponential multipath channel for every packet and scale each chain of that draw to the
nominal power gain (the model's ``per_chain`` channel), so a packet at 3 dB has 3 dB on every
chain, however the taps fell. The same run on plain Rayleigh draws, where 3 dB is only the
mean over the fading, is printed beside it as information.

A packet counts as detected when a record of any cause has its detection from 16 samples
before the short training to the end of the long training, and as decoded when that record
has cause 0, a good CRC-32 and exactly the payload that was sent. Every run also checks that
each detection was closed by exactly one record: consecutive sequence numbers, ``CNT_DET`` and
``CNT_RECORD`` equal to the records seen, ``CNT_LOST_DET`` at 0 and no framing error. A
missing record, a receiver still busy 600,000 cycles after its capture, a crash or a time-out
fails the run, and the scripts report such a point as not evaluated, which fails the target.

The long runs use ``dv/tb/top_targets/extra.py``, which splits each point into simulations of
a few packets. ``--reuse passed`` resumes an interrupted run and ``--reuse all`` prints the
tables again from the logs. ``--builds``, ``--snr`` and, for the offsets run, ``--channels``
limit a run to part of its points. Each target exits non-zero when it is missed.

The offsets run keeps its counts in ``dv/tb/top_targets/offsets_results.tsv``, which is
committed. Each simulation of 4 packets appends one row as it ends (build, channel, setting,
SNR, first packet, packets, ``ok`` or ``failed``, packet errors) together with a digest of the
RTL, checkers, harness, model and bench sources. A run skips every simulation that the file
holds for the digest of the current sources and ignores rows of other digests, so it resumes
where it stopped, and ``--reuse all`` prints the tables from the file alone. A failed
simulation is kept as ``failed`` and leaves its point not evaluated until the sources change.
With ``--snr`` the run takes those points for every setting and skips the scan.

.. list-table::
   :header-rows: 1
   :widths: 16 50 26 8

   * - Run
     - Runs
     - Pass rule
     - State
   * - ``top_targets.false_alarm``
     - 10 ms of noise (``noise`` case, 200,000 samples per chain at -60 dBFS), both builds, in
       ``make test``
     - at most 5 records, every detection closed by one record
     - exists
   * - ``top_targets.detect``
     - 100 one-stream 40-byte MCS 0 packets at 3 dB SNR on every chain, each on its own
       ``per_chain`` draw, both builds, in ``make test``
     - at least 99 detected
     - exists
   * - ``make detect``
     - as above with ``DETECT_PACKETS`` packets per build (1,000 by default), on ``per_chain``
       draws and, as information, on Rayleigh draws with a 3 dB mean, with the one-sided 95%
       Clopper-Pearson bound and the model's fraction on the same captures
     - detected fraction on ``per_chain`` draws at least 0.99
     - exists
   * - ``make offsets``
     - 4,095-byte MCS 0 packets, one stream, at zero offsets and at each of the four
       combinations of +-200 kHz and +-40 ppm, on 50 ns multipath in the small build and then
       the large one (AWGN with ``--channels los``). Packet n of every offset is drawn from the
       same seed with the model's ``paired`` option, so it has the same payload, channel and
       noise as packet n at zero offsets. Each setting first gets a short scan of 8 packets per
       point, in 2 dB steps from 6 dB (small) or 1 dB (large) until two points 1 dB apart
       straddle 10% PER. Its full points are then the three 1 dB apart around the scan's
       crossing, with ``OFFSET_PACKETS`` packets each (100 by default), and one more below or
       above while they do not straddle 10% PER. A scan point's 8 packets are the first 8 of a
       full point at the same SNR.
     - SNR at 10% PER, interpolated on log PER over the full points, at most 0.5 dB above zero
       offsets on the same channel, for each combination
     - exists
   * - ``make impl_loss``
     - 200-byte MCS 7 packets with ``NUM_STREAMS`` streams, 50 ns multipath, CFO -72.9 kHz and
       SCO -13.7 ppm (-13.7 ppm of 5,320 MHz), ``IMPL_PACKETS`` per point (400 by default) at
       30 to 40 dB in the large build and 26 to 36 dB in the small one, in 2 dB steps, design
       and model on the same captures
     - SNR at 10% PER of the design at most 1.0 dB above the model's
     - exists
   * - ``make quant``
     - every ``mimo`` case, its rows compared with the integer model of prep
       (``dv/tb/mimo/quant.py``), then the SINR loss of the model against the floating-point
       prep per word width on ``QUANT_CHANNELS`` channels per case (150 by default)
     - every row bit-exact, the loss table printed for the Microarchitecture page
     - exists

Note that 99% detection is shown with 95% confidence only from 299 packets without a miss.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the control units at small sizes. Each proof has a wrapper
in ``dv/formal`` that instantiates the unit, assumes what its neighbours guarantee and holds the
property as immediate assertions, because Yosys reads no temporal operators. A property that
speaks of "exactly one" or "in order" follows one arbitrary item: a free input picks it when it
enters, and ghost counters give its ordinal, so the assertion at its exit covers every item. The
wrappers also hold strengthening assertions (pointer, count and ownership invariants, where the
watched item sits inside the unit) that make the property inductive. Each proof is k-induction
with ``smtbmc`` from reset, and each has a cover task whose cover statements reach the
interesting states, for example a record of an aborted packet leaving after its flush or a
write into one deinterleaver buffer while another is read. ``make formal`` runs the 19 tasks,
four at a time (``FORMAL_JOBS``), and prints ``N passed, N failed``. A failed, undecided
(induction step fails) or timed-out task (``FORMAL_TIMEOUT``, 240 s) is a failure.

.. list-table::
   :header-rows: 1
   :widths: 16 24 36 12 12

   * - Proof
     - Instance
     - Property
     - Induction depth
     - Cover depth
   * - ``dvr_pkt_ctrl``
     - packet control with ``NUM_CHAINS`` and ``NUM_STREAMS`` 2, its 4-entry table, and
       ``dvr_outbuf`` with a 32-word ring, packets of up to 3 symbols
     - every accepted detection gets exactly one record, the record of an aborted packet follows
       its one flush and a normal one has none, records are written in detection order, a closed
       entry keeps its record until it is sent, and a staged record at the head is written
       within 10 cycles, with every event, flush and host stall free in every cycle
     - 4
     - 40
   * - ``dvr_pkt_ctrl_progress``
     - as above
     - after an abort that brings no new packet, the detector is armed in the next cycle (far
       inside 120 cycles) unless it is disabled, has no chain, has no record space or has four
       packets in flight
     - 4
     - 40
   * - ``dvr_pkt_ctrl_closure``
     - as above, with watchdog margin 0, normal mode, one long training symbol and an
       acquisition timeout at most 1,152 cycles after the detection
     - every accepted detection gets its record within 4,183 cycles: a packet without a
       boundary closes by the timeout, one with a boundary closes by the watchdog within
       3,026 cycles of it, and the record follows the close within 6 cycles
     - 12
     - 40
   * - ``dvr_agc_det``
     - the detector with two chains and its correlator cut out, so the set strobe, the
       ready, full and above flags and the logarithms are free
     - after ``air_done`` the detector is armed again within 120 cycles (in fact the next
       cycle). After ``acq_timeout`` it is armed at once if the correlation fell or the power
       rose during the detection, and otherwise only at the first set that shows either, with
       no detection and no lost detection before that. The detector is on air while packet
       control is, and otherwise only with a detection in flight or in the cycle of
       ``air_done``, a detection while a packet is on air preempts it, a plateau pending
       after a timeout is decided at a ready set unless a restart (the DC relearn's restart
       is a free input) drops it, and the loss monitor starts only at a boundary that came
       with no detection in flight
     - 8
     - 30
   * - ``dvr_outbuf``
     - 32-word ring (``BUF_WORDS``)
     - every ring write leaves as the host beat of the same ordinal under any ``tready``, the
       ring never holds more than it has, records leave in reservation order with their staged
       contents, a head word is dropped only without room or after an earlier drop of its
       packet, the record carries the drop, and the next packet starts untruncated
     - 4
     - 40
   * - ``dvr_tag_queue``
     - depth 4, 2-bit data
     - a queued entry reads dead exactly when a flush of its own tag came while it was queued
       (or in its push cycle), and keeps its place, tag and data
     - 4
     - 16
   * - ``dvr_fdbuf``
     - 4 chains (two pipelines), 8 slots, symbol indices below 4, RAM contents left free
     - no bin is written into a held slot, a held slot always has an owner, and the last
       release frees the slot
     - 4
     - 30
   * - ``dvr_deint``
     - the unit as built (three buffers), data blocks of up to 3 symbols
     - no subcarrier is written into a buffer between the first and the last read of its symbol
     - 6
     - 60
   * - ``dvr_regs``
     - ``NUM_CHAINS`` and ``NUM_STREAMS`` 2
     - APB4 completer: no wait state, error and read data only in the access phase, registers
       and interrupt enables change only at the end of a write access, and the snapshot changes
       only in the cycle after a detection, to the live configuration
     - 2
     - 8
   * - ``dvr_regs_counters``
     - ``NUM_CHAINS`` and ``NUM_STREAMS`` 4, one counter read in every cycle
     - a counter either keeps its value or grows by one, and stays at 0xFFFFFFFF once there
     - 4
     - none

The environments assume only what the neighbours give: detections only when packet control
has room and, without preemption, nothing on air; in the stand-alone output buffer, tags
reserved in turn with space and one record per reservation; in the FD buffer a fixed chain
mask, bursts of enabled chains only, no chain twice into one symbol and readers that touch only
slots they own; in the deinterleaver 48 subcarriers per symbol with the fields held; and an
APB4 requester that keeps the protocol. The record, ring and FD-buffer RAM contents are cut in
the packet-control and FD-buffer proofs, because no control decision reads them. The FD-buffer
cover uses 4-bin bursts to stay short, and its proof uses 64-bin bursts.

The closure proof follows one detection with a cycle counter kept by the wrapper. Its bound is
the sum of three parts. The timeout comes at most 1,152 cycles after the detection (``ACQ.WINDOW``
at its reset value of 24, that is 384 sets of 3 cycles), so a boundary comes at most 1,151
cycles after the detection. The largest watchdog limit of this instance is
(288 + 80 + 3 x 80) x 3 + 1,200 = 3,024 cycles, compared one cycle after the counter reaches
it and closed one cycle later. The record then waits behind the flushes and records of the
three other tags, 6 cycles in all, which the cover task reaches. The environment adds that
``dvr_sync`` reports a boundary or a timeout only while it searches for the latest detection
and that header results come only after the tag's boundary. The watchdog is the real
``dvr_pkt_ctrl_watchdog``. Its counters and limits are tied to the watched packet by
strengthening assertions, which is why depth 12 is enough for a bound of thousands of cycles.
The cover and fault tasks use an 8-cycle timeout instead, to stay short.

The detector proof keeps the control part of ``dvr_agc_det`` whole and cuts the outputs of
``dvr_agc_det_corr``. The correlator must keep sets 3 cycles apart, report a full set as
ready, and keep reporting ready sets after a ready one until it restarts. Packet control takes
every ``det_valid``, ends the packet on air at ``acq_timeout`` and raises ``air_done`` one
cycle after any other close or a restart of the search, and closes and restarts may come in
any cycle, also between a decision and its ``det_valid``. The proof does not cover the
correlator's refill after the restart at ``air_done`` (about 24 sets), which the 2 us also
has to hold, nor the power-rise compare against the locked level, whose result it takes as
given.

Every proof has been seen to fail. ``make formal_faults`` plants the one-line fault of
``dv/formal/faults.tsv`` in a copy of ``rtl`` and runs the proof's ``fault`` task, a bounded
check without the strengthening assertions, so that the counterexample has to break the
property itself. All nine fail as they should:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Proof
     - Fault
     - Fails on
   * - ``dvr_pkt_ctrl``
     - a record is issued while its flush is still pending
     - the flush ahead of an aborted record, step 4
   * - ``dvr_pkt_ctrl_progress``
     - an abort does not clear the packet on air
     - nothing on air after the abort, step 3
   * - ``dvr_pkt_ctrl_closure``
     - the acquisition timeout closes only a packet that has its boundary
     - closed by the timeout, 8-cycle timeout, step 10
   * - ``dvr_agc_det``
     - a timeout without a fall or rise does not make the detector wait
     - no lost detection while waiting, step 6
   * - ``dvr_outbuf``
     - the output register drops its beat without ``tready``
     - the watched beat at its ordinal, step 9
   * - ``dvr_tag_queue``
     - a flush kills every entry
     - the dead flag of the watched entry, step 3
   * - ``dvr_fdbuf``
     - a slot completes once any chain has landed
     - no write into a held slot, step 5
   * - ``dvr_deint``
     - the read side starts on a buffer that is not full
     - no write into a buffer being read, step 2
   * - ``dvr_regs``
     - the snapshot follows the configuration in every cycle
     - snapshot only at detection, step 3

The same properties are concurrent assertions in the bound checkers, so ``make test`` checks
them in simulation: ``a_flush_once`` and ``a_armed_after_abort`` in ``dvr_pkt_ctrl_chk``,
``a_beat_order``, ``a_drop_reason`` and ``a_written_truncated`` in ``dvr_outbuf_chk``,
``a_model_head`` and ``a_model_empty`` in ``dvr_tag_queue_chk`` (against a reference queue),
``a_write_not_held``, ``a_last_release_frees`` and ``a_free_unowned`` in ``dvr_fdbuf_chk``,
``a_no_overwrite`` in ``dvr_deint_chk``, ``a_cfg_by_write``, ``a_snapshot_hold`` and
``a_snapshot_load`` in ``dvr_regs_chk``, and ``a_rearm_rule``, ``a_on_air_with_packet``,
``a_on_air_own``, ``a_preempt_on_air``, ``a_take_at_ready`` and ``a_loss_own_boundary`` in
``dvr_agc_det_chk``. One record per detection, written order and re-arm
time were already there (``a_record_once``, ``a_written_order``, ``a_rearm``).

Not proved:

- That an accepted detection is closed at all. Closing rests on the acquisition timeout of
  ``dvr_sync`` and the watchdog, which the proof leaves free, so the proof shows that nothing
  is lost or duplicated once a packet closes and not that it closes.
- The re-arm of the whole receiver. The proof covers packet control; the restart of the
  detector in ``dvr_agc_det`` after ``air_done`` is outside it.
- That a closed entry sends its record within a fixed number of cycles. The proof keeps the
  record pending until it is sent, and the fixed-priority issue of four entries bounds the
  wait, but no bound is asserted.
- That the payload words in the ring belong to the head packet. The output-buffer proof
  follows beats through the ring, not packets through the payload path.
- Larger sizes. The table has its design size of four entries, because ``MAX_PACKETS`` is a
  package constant, while the ring has 32 words instead of 2,048 and the FD buffer and
  deinterleaver run at their own sizes.

Coverage
--------

``make test`` builds every bench with Verilator's line, branch and user coverage, and each
case leaves ``coverage.dat`` in its folder, also when it stops on a failure. ``make
coverage`` simulates nothing. It merges the data with ``verilator_coverage`` once per build
and runs ``dv/coverage/report.py``, which prints line and branch figures for every unit and
for the whole design, and the hit count of every cover point. A case named for a build
(``_large``, ``_small``) counts in that build and every other case, which is a unit case, in
both. A source line counts once and is hit when any block that contains it ran, and each arm
of an ``if``, ``case`` or conditional operator is a branch. Sub-modules count in the unit
whose name prefixes theirs, and the header route, the LLR split and the package count in
``dvr_rx``.

The limit is 90% of lines and 90% of branches in every unit and over the design, in both
builds, and at least one hit on every cover point. The report fails on a missing data file,
a line of the data it cannot parse, an exclusion that matches nothing, or an item under the
limit that the README does not list as a known issue (``coverage.<unit>`` or
``coverage.<build>.<unit>``, and ``cover.<point>`` or ``cover.<build>.<point>``).
Exclusions are kept in ``dv/coverage/exclusions.txt``, each with its reason. Only code that
no input can reach is excluded, for example the default arm of a case that lists every
value, never a feature that no test reaches yet.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in the top-level harness, and they are counted over the
``top_e2e`` scenarios only. The ``top_targets`` bench carries the same covergroups without
sampling them, and in its runs their counters start from random values, which once made bins
that no scenario reaches read as hit. The record groups are sampled from every record the
host collects, together with the model's case description (the packet's mode and the
start of the packet that follows it). The AGC group watches ``rf_gain`` and the
transceiver model's clip counts. Only the staging group looks inside ``dvr_rx``, at the
output buffer's reserve, record and written ports, because the records waiting in staging
show at no top-level port.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``records.cause``
     - a record with each cause 0 to 8 enters the stream, one bin per cause
   * - ``decoded.mcs_streams``
     - a packet with each MCS and each stream count of the build decodes with a good CRC-32
   * - ``decoded.guard``, ``decoded.width``, ``decoded.steering``
     - a packet decodes with the long and the short guard, in normal and narrow mode, basic
       and beamformed
   * - ``decoded.decimation``
     - a narrow-mode packet decodes with the wave started on each of the two phases of the
       half-band decimator (``first`` when the decimator keeps the wave's first sample,
       ``second`` when it keeps the second)
   * - ``decoded.last_keep``
     - a decoded packet's last payload beat has ``tkeep`` 0x1, 0x3, 0x7 and 0xF
   * - ``flushes.point``
     - a packet closes early in acquisition (cause 1, or an abort before the header
       result), at the header (causes 2 and 3), in the stream training (an abort after the
       header and before the first data window) and in the payload
   * - ``preemption.phase``
     - a preempting packet starts in the long training, the header, the stream training or
       the payload of the packet on air, from the two start samples in the case (320 and 480 samples mark the
       header and the stream training, twice that in narrow mode)
   * - ``truncation.packet``
     - a record is flagged truncated, and the record after it is complete
   * - ``slips.sign``
     - a record reports a negative and a positive SLIPS count
   * - ``header_rules.rule``
     - a record with cause 2 (``crc``) or cause 3 whose header breaks each rule of the
       header unit: MCS 8, MCS above 8, LDPC, STBC, 40 MHz, more streams than the build,
       more streams than enabled chains, LENGTH below 5 and SEED 0
   * - ``agc.step``
     - ``rf_gain`` steps down and up and returns to the search gain, steps down while the
       transceiver clips (``saturation_step``), and a packet decodes after such a step
       (``saturation_recovery``)
   * - ``staging.in_flight``, ``staging.waiting``
     - 1 to 4 packets reserved in the output buffer and not yet written, and 1 to 4 records
       waiting in staging

Verilator numbers the bins of a bin array from 0, so ``decoded.streams.nss[0]`` counts one
stream, ``decoded.mcs_streams.mcs[7]_x_nss[3]`` MCS 7 with four streams and
``staging.in_flight.packets[3]`` four packets in flight.

These earlier cover points are planned and not yet sampled: a detection lost for a full
table (``pkt_ctrl`` only), every FFT exponent, re-arm after a latched fall and rise, a
plateau rejected for its length (``tone`` checks ``CNT_LONG_PLATEAU``), a dropped early
strobe, the W1C, clear and snapshot races (``regs``) and reset in every phase.
